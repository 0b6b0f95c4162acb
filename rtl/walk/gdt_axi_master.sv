// AXI5 master of the walk contexts. Each context hands over one single-beat
// page-table read at a time, and the master gives it a free ID, keeps the
// ID-to-context table and steers every R beat back to its context. A/D
// updates go out as one AtomicCompare at a time on AW and W, with an ID from
// the same pool, and the context is answered once its R beat and its B are
// both in. An AtomicCompare handed over as speculative is withdrawn before
// AW and W go valid, and its context is answered without error. An ID stays
// taken until its last response arrives, so only a reset of the memory side
// together with the cluster retires one early.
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

  // AtomicCompare from the walk scheduler
  input  logic               at_req_valid_i,
  output logic               at_req_ready_o,
  input  logic               at_req_spec_i,
  input  ctx_id_t            at_req_ctx_i,
  input  pa_t                at_req_addr_i,
  input  logic    [XLEN-1:0] at_req_compare_i,
  input  logic    [XLEN-1:0] at_req_swap_i,

  // AtomicCompare outcome, once R and B are both in
  output logic               at_rsp_valid_o,
  output ctx_id_t            at_rsp_ctx_o,
  output logic               at_rsp_error_o,
  output logic    [XLEN-1:0] at_rsp_data_o,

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

  localparam logic [2:0] SizeDword = 3'd3;
  // privileged data access, secure state unused by the cluster
  localparam logic [2:0] ProtWalk = 3'b001;
  // write-back, read-allocate only when the read is not speculative
  localparam logic [3:0] CacheAllocate = 4'b1111;
  localparam logic [3:0] CacheNoAlloc = 4'b1011;
  localparam logic [7:0] AtomicLen = 8'd1;

  logic                     running_q;

  logic    [    NumIds-1:0] id_busy_q;
  ctx_id_t                  id_ctx_q     [NumIds];

  logic                     id_free;
  logic                     two_free;
  logic    [AxiIdWidth-1:0] low_id;
  logic    [AxiIdWidth-1:0] high_id;
  logic                     ar_slot_free;
  logic                     issue;
  logic                     r_fire;
  logic                     r_read;
  logic                     r_atomic;
  logic                     b_fire;
  logic                     b_atomic;

  logic                     at_busy_q;
  logic                     at_waiting_q;
  logic    [AxiIdWidth-1:0] at_id_q;
  ctx_id_t                  at_ctx_q;
  logic                     at_r_done_q;
  logic                     at_b_done_q;
  logic                     at_error_q;
  logic    [    XLEN-1:0]   at_data_q;
  logic    [    XLEN-1:0]   at_swap_q;
  logic                     at_issue;
  logic                     at_sent;
  logic                     at_complete;
  logic                     aw_fire;
  logic                     w_fire;

  // Ready and valid outputs stay low until the first cycle after reset
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // free IDs, reads from the bottom and the atomic from the top
  always_comb begin
    id_free = 1'b0;
    low_id  = '0;
    high_id = '0;
    for (int i = NumIds - 1; i >= 0; i--) begin
      if (!id_busy_q[i]) begin
        id_free = 1'b1;
        low_id  = AxiIdWidth'(i);
      end
    end
    for (int i = 0; i < NumIds; i++) begin
      if (!id_busy_q[i]) high_id = AxiIdWidth'(i);
    end
  end

  assign two_free = id_free && low_id != high_id;

  // Admission. With one ID left, a read takes it unless an atomic was refused
  // in the previous cycle, in which case the atomic gets it. The flag is a
  // register so that neither ready depends on the other side's valid.
  assign ar_slot_free   = !axi_ar_valid_o || axi_ar_ready_i;
  assign rd_req_ready_o = running_q && ar_slot_free && id_free && (two_free || !at_waiting_q);
  assign issue          = rd_req_valid_i && rd_req_ready_o;

  assign at_req_ready_o = running_q && !at_busy_q && (two_free || (id_free && at_waiting_q));
  assign at_issue       = at_req_valid_i && at_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) at_waiting_q <= 1'b0;
    else at_waiting_q <= at_req_valid_i && !at_req_ready_o && !at_busy_q;
  end

  // response routing
  assign axi_r_ready_o = rst_ni;
  assign axi_b_ready_o = rst_ni;
  assign r_fire        = axi_r_valid_i && axi_r_ready_o;
  assign b_fire        = axi_b_valid_i && axi_b_ready_o;
  assign r_atomic      = r_fire && at_busy_q && axi_r_i.id == at_id_q && !at_r_done_q;
  assign r_read        = r_fire && id_busy_q[axi_r_i.id] && !(at_busy_q && axi_r_i.id == at_id_q);
  assign b_atomic      = b_fire && at_busy_q && axi_b_i.id == at_id_q && !at_b_done_q;
  // An answer that comes before AW and both W beats are taken breaks the
  // protocol. The atomic then completes only once they are, so its ID is
  // never handed out again while AW still carries it.
  assign at_sent       = !axi_aw_valid_o && !axi_w_valid_o;
  assign at_complete   = at_busy_q && at_sent && (at_r_done_q || r_atomic) &&
                         (at_b_done_q || b_atomic);

  // ID table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      id_busy_q <= '0;
    end else begin
      if (r_read) id_busy_q[axi_r_i.id] <= 1'b0;
      if (at_complete) id_busy_q[at_id_q] <= 1'b0;
      if (issue) id_busy_q[low_id] <= 1'b1;
      if (at_issue) id_busy_q[high_id] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) id_ctx_q[low_id] <= rd_req_ctx_i;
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
      axi_ar_o.id    <= low_id;
      axi_ar_o.addr  <= rd_req_addr_i;
      axi_ar_o.len   <= '0;
      axi_ar_o.size  <= SizeDword;
      axi_ar_o.burst <= AxiBurstIncr;
      axi_ar_o.lock  <= 1'b0;
      axi_ar_o.cache <= rd_req_spec_i ? CacheNoAlloc : CacheAllocate;
      axi_ar_o.prot  <= ProtWalk;
      axi_ar_o.qos   <= '0;
      axi_ar_o.user  <= AxiUserWidth'(rd_req_spec_i);
    end
  end

  // atomic state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      at_busy_q   <= 1'b0;
      at_r_done_q <= 1'b0;
      at_b_done_q <= 1'b0;
    end else if (at_issue) begin
      // The speculative mark carries the port squash of the requester's
      // core, which arrives late, so it reaches only these flags and the AW
      // and W valids. A withdrawn AtomicCompare counts as answered and
      // completes in the next cycle with nothing sent. Its context is
      // abandoned by then, and the data of its answer means nothing.
      at_busy_q   <= 1'b1;
      at_r_done_q <= at_req_spec_i;
      at_b_done_q <= at_req_spec_i;
    end else begin
      if (at_complete) at_busy_q <= 1'b0;
      if (r_atomic) at_r_done_q <= 1'b1;
      if (b_atomic) at_b_done_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (at_issue) begin
      at_id_q    <= high_id;
      at_ctx_q   <= at_req_ctx_i;
      at_swap_q  <= at_req_swap_i;
      at_error_q <= 1'b0;
    end else begin
      if ((r_atomic && axi_r_i.resp[1]) || (b_atomic && axi_b_i.resp[1])) at_error_q <= 1'b1;
    end
    if (r_atomic) at_data_q <= axi_r_i.data;
  end

  // AW register
  assign aw_fire = axi_aw_valid_o && axi_aw_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_aw_valid_o <= 1'b0;
    end else if (at_issue) begin
      axi_aw_valid_o <= !at_req_spec_i;
    end else if (aw_fire) begin
      axi_aw_valid_o <= 1'b0;
    end
  end

  // The compare value goes at the PTE address, so an address in the upper
  // half of the 16-byte block needs a wrapping burst.
  always_ff @(posedge clk_i) begin
    if (at_issue) begin
      axi_aw_o.id    <= high_id;
      axi_aw_o.addr  <= at_req_addr_i;
      axi_aw_o.len   <= AtomicLen;
      axi_aw_o.size  <= SizeDword;
      axi_aw_o.burst <= at_req_addr_i[3] ? AxiBurstWrap : AxiBurstIncr;
      axi_aw_o.lock  <= 1'b0;
      axi_aw_o.cache <= CacheAllocate;
      axi_aw_o.prot  <= ProtWalk;
      axi_aw_o.qos   <= '0;
      axi_aw_o.atop  <= AxiAtopCompare;
      axi_aw_o.user  <= '0;
    end
  end

  // W register, compare beat then swap beat
  assign w_fire = axi_w_valid_o && axi_w_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      axi_w_valid_o <= 1'b0;
    end else if (at_issue) begin
      axi_w_valid_o <= !at_req_spec_i;
    end else if (w_fire && axi_w_o.last) begin
      axi_w_valid_o <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (at_issue) begin
      axi_w_o.data <= at_req_compare_i;
      axi_w_o.strb <= '1;
      axi_w_o.last <= 1'b0;
      axi_w_o.user <= '0;
    end else if (w_fire && !axi_w_o.last) begin
      axi_w_o.data <= at_swap_q;
      axi_w_o.last <= 1'b1;
    end
  end

  // responses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_rsp_valid_o      <= 1'b0;
      at_rsp_valid_o      <= 1'b0;
      err_unexpected_id_o <= 1'b0;
      err_response_o      <= 1'b0;
    end else begin
      rd_rsp_valid_o      <= r_read;
      at_rsp_valid_o      <= at_complete;
      err_unexpected_id_o <= (r_fire && !r_read && !r_atomic) || (b_fire && !b_atomic);
      err_response_o      <= ((r_read || r_atomic) && axi_r_i.resp[1]) ||
                             (b_atomic && axi_b_i.resp[1]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_read) begin
      rd_rsp_ctx_o   <= id_ctx_q[axi_r_i.id];
      rd_rsp_data_o  <= axi_r_i.data;
      rd_rsp_error_o <= axi_r_i.resp[1];
    end
  end

  // The atomic registers are stable from completion until the next
  // AtomicCompare is taken, which is no earlier than the answer cycle.
  assign at_rsp_ctx_o   = at_ctx_q;
  assign at_rsp_error_o = at_error_q;
  assign at_rsp_data_o  = at_data_q;

  logic unused_inputs;
  assign unused_inputs = ^{axi_r_i.user, axi_r_i.last, axi_b_i.user};

`ifndef SYNTHESIS
  logic [1:0] w_beats_q;

  // W beats sent since the atomic was taken
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) w_beats_q <= '0;
    else if (at_issue) w_beats_q <= '0;
    else if (w_fire) w_beats_q <= w_beats_q + 2'd1;
  end

  // reads
  a_ar_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o && !axi_ar_ready_i |=> axi_ar_valid_o && $stable(
    axi_ar_o
  ));
  a_ar_single_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o |-> axi_ar_o.len == '0 && axi_ar_o.size == SizeDword &&
                       axi_ar_o.burst == AxiBurstIncr);
  a_ar_id_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_ar_valid_o |-> id_busy_q[axi_ar_o.id] && !(at_busy_q && axi_ar_o.id == at_id_q));
  a_no_id_reuse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> !id_busy_q[low_id]);
  a_r_last :
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_read || r_atomic |-> axi_r_i.last);
  a_ctx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    issue |-> int'(rd_req_ctx_i) < Cfg.WalkContexts);

  // atomic admission
  a_at_one_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_issue |-> !at_busy_q);
  a_at_id_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_issue |-> !id_busy_q[high_id]);
  a_ids_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue && at_issue |-> low_id != high_id);
  a_at_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_issue |-> at_req_addr_i[2:0] == '0);
  a_at_ctx_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_issue |-> int'(at_req_ctx_i) < Cfg.WalkContexts);
  a_at_id_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_busy_q |-> id_busy_q[at_id_q]);

  // AW
  a_aw_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_aw_valid_o && !axi_aw_ready_i |=> axi_aw_valid_o && $stable(
    axi_aw_o
  ));
  a_aw_compare :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_aw_valid_o |-> axi_aw_o.atop == AxiAtopCompare && axi_aw_o.len == AtomicLen &&
                       axi_aw_o.size == SizeDword && axi_aw_o.addr[2:0] == '0 &&
                       axi_aw_o.burst == (axi_aw_o.addr[3] ? AxiBurstWrap : AxiBurstIncr) &&
                       axi_aw_o.cache == CacheAllocate && axi_aw_o.prot == ProtWalk &&
                       !axi_aw_o.lock && axi_aw_o.qos == '0 && axi_aw_o.user == '0);
  a_aw_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_aw_valid_o |-> at_busy_q && axi_aw_o.id == at_id_q);
  a_aw_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aw_fire |=> !axi_aw_valid_o);

  // W
  a_w_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_valid_o && !axi_w_ready_i |=> axi_w_valid_o && $stable(
    axi_w_o
  ));
  a_w_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_w_valid_o |-> at_busy_q);
  a_w_fields :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_valid_o |-> axi_w_o.strb == '1 && axi_w_o.user == '0);
  a_w_two_beats :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    axi_w_valid_o |-> w_beats_q < 2'd2 && axi_w_o.last == (w_beats_q == 2'd1));
  a_w_first_with_aw :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_issue && !at_req_spec_i |=> axi_aw_valid_o && axi_w_valid_o);
  a_withdrawn_silent :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_issue && at_req_spec_i |=> !axi_aw_valid_o && !axi_w_valid_o && at_complete);
  a_w_swap_beat :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    w_fire && !axi_w_o.last |=> axi_w_valid_o && axi_w_o.last && axi_w_o.data == at_swap_q);

  // response steering
  a_r_one_way :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(r_read && r_atomic));
  a_at_rsp_after_both :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_rsp_valid_o |-> !at_busy_q && at_r_done_q && at_b_done_q);
  a_at_rsp_pulse :
  assert property (@(posedge clk_i) disable iff (!rst_ni) at_rsp_valid_o |=> !at_rsp_valid_o);

  a_quiet_in_reset :
  assert property (@(posedge clk_i)
    !rst_ni |-> !axi_ar_valid_o && !axi_aw_valid_o && !axi_w_valid_o && !axi_r_ready_o &&
                !axi_b_ready_o && !rd_req_ready_o && !at_req_ready_o && !rd_rsp_valid_o &&
                !at_rsp_valid_o);
`endif

endmodule
