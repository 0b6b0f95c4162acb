// AXI5 read master for page-table reads. Each walk context hands over one
// single-beat read at a time, and the master gives it a free read ID, keeps
// the ID-to-context table and steers every R beat back to its context. An ID
// stays taken until its beat arrives, so only a reset of the memory side
// together with the cluster retires a read early. The write and atomic
// channels stay idle in this release.
module gdt_axi_master
  import gdt_pkg::*;
#(
    parameter gdt_cfg_t Cfg = ReleaseCfg
) (
    input logic clk_i,
    input logic rst_ni,

    // reads from the walk scheduler (present/admit)
    input  logic    rd_req_valid_i,
    output logic    rd_req_ready_o,
    input  ctx_id_t rd_req_ctx_i,
    input  pa_t     rd_req_addr_i,
    input  logic    rd_req_spec_i,

    // read data steered to its context
    output logic                       rd_rsp_valid_o,
    output ctx_id_t                    rd_rsp_ctx_o,
    output logic    [AxiDataWidth-1:0] rd_rsp_data_o,
    output logic                       rd_rsp_error_o,

    output logic    axi_aw_valid_o,
    input  logic    axi_aw_ready_i,
    output axi_aw_t axi_aw_o,
    output logic    axi_w_valid_o,
    input  logic    axi_w_ready_i,
    output axi_w_t  axi_w_o,
    input  logic    axi_b_valid_i,
    output logic    axi_b_ready_o,
    input  axi_b_t  axi_b_i,
    output logic    axi_ar_valid_o,
    input  logic    axi_ar_ready_i,
    output axi_ar_t axi_ar_o,
    input  logic    axi_r_valid_i,
    output logic    axi_r_ready_o,
    input  axi_r_t  axi_r_i,
    output logic    err_unexpected_id_o,  // pulse, made sticky in gdt_apb_regs
    output logic    err_response_o        // pulse
);

  localparam int unsigned NumIds = 2 ** AxiIdWidth;

  localparam logic [2:0] ArSizeDword = 3'd3;
  localparam logic [1:0] ArBurstIncr = 2'b01;
  // privileged data access, secure state unused by the cluster
  localparam logic [2:0] ArProtWalk = 3'b001;
  // write-back, read-allocate only when the read is not speculative
  localparam logic [3:0] ArCacheAllocate = 4'b1111;
  localparam logic [3:0] ArCacheNoAlloc = 4'b1011;

  logic                     running_q;

  logic    [    NumIds-1:0] id_busy_q;
  ctx_id_t                  id_ctx_q     [NumIds];

  logic                     id_free;
  logic    [AxiIdWidth-1:0] free_id;
  logic                     ar_slot_free;
  logic                     issue;
  logic                     r_fire;
  logic                     r_known;

  // Ready and valid outputs stay low until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // lowest free ID
  always_comb begin
    id_free = 1'b0;
    free_id = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_free = 1'b1;
        free_id = AxiIdWidth'(i);
      end
    end
  end

  assign ar_slot_free   = !axi_ar_valid_o || axi_ar_ready_i;
  assign rd_req_ready_o = running_q && id_free && ar_slot_free;
  assign issue          = rd_req_valid_i && rd_req_ready_o;

  // ready follows the released reset at once, as every cluster port does
  assign axi_r_ready_o  = rst_ni;
  assign r_fire         = axi_r_valid_i && axi_r_ready_o;
  assign r_known        = id_busy_q[axi_r_i.id];

  // ID table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
    end else begin
      if (r_fire && r_known) id_busy_q[axi_r_i.id] <= 1'b0;
      if (issue) id_busy_q[free_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) id_ctx_q[free_id] <= rd_req_ctx_i;
  end

  // AR register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_ar_valid_o <= 1'b0;
    end else if (ar_slot_free) begin
      axi_ar_valid_o <= issue;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      axi_ar_o.id    <= free_id;
      axi_ar_o.addr  <= rd_req_addr_i;
      axi_ar_o.len   <= '0;
      axi_ar_o.size  <= ArSizeDword;
      axi_ar_o.burst <= ArBurstIncr;
      axi_ar_o.lock  <= 1'b0;
      axi_ar_o.cache <= rd_req_spec_i ? ArCacheNoAlloc : ArCacheAllocate;
      axi_ar_o.prot  <= ArProtWalk;
      axi_ar_o.qos   <= '0;
      axi_ar_o.user  <= AxiUserWidth'(rd_req_spec_i);
    end
  end

  // R steering
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_rsp_valid_o      <= 1'b0;
      err_unexpected_id_o <= 1'b0;
      err_response_o      <= 1'b0;
    end else begin
      rd_rsp_valid_o      <= r_fire && r_known;
      err_unexpected_id_o <= (r_fire && !r_known) || (axi_b_valid_i && axi_b_ready_o);
      err_response_o      <= r_fire && r_known && axi_r_i.resp[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_fire) begin
      rd_rsp_ctx_o   <= id_ctx_q[axi_r_i.id];
      rd_rsp_data_o  <= axi_r_i.data;
      rd_rsp_error_o <= axi_r_i.resp[1];
    end
  end

  // Write and atomic channels are not used before A/D update is built. A B
  // beat can only be a slave fault, so it is taken and flagged like an R
  // beat with no outstanding ID.
  assign axi_aw_valid_o = 1'b0;
  assign axi_aw_o       = '0;
  assign axi_w_valid_o  = 1'b0;
  assign axi_w_o        = '0;
  assign axi_b_ready_o  = rst_ni;

  logic unused_inputs;
  assign unused_inputs = ^{axi_aw_ready_i, axi_w_ready_i, axi_b_i, axi_r_i.user, axi_r_i.last};

`ifndef SYNTHESIS
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(
      axi_ar_o
  ));
  a_ar_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o |-> axi_ar_o.len == '0 && axi_ar_o.size == ArSizeDword &&
                       axi_ar_o.burst == ArBurstIncr);
  a_ar_id_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o |-> id_busy_q[axi_ar_o.id]);
  a_no_id_reuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !id_busy_q[free_id]);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_fire && r_known |-> axi_r_i.last);
  a_ctx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> int'(rd_req_ctx_i) < Cfg.WalkContexts);
  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !axi_ar_valid_o && !axi_r_ready_o && !axi_b_ready_o && !rd_req_ready_o);
`endif

endmodule
