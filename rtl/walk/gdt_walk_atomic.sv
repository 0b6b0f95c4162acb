// AtomicCompare hand-over of the walk contexts. A context that stopped at a
// PTE needing A or D keeps the PTE as read here and waits for the AXI master,
// which takes one context's AtomicCompare at a time, round-robin. The swap
// value differs from the compare value only in A and D, so only those two
// bits are kept beside it.
module gdt_walk_atomic
  import gdt_pkg::*;
#(
  parameter int unsigned NumCtx = 8
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  // PTE of a step that asked for an AtomicCompare
  input  logic    [NumCtx-1:0] take_i,
  input  logic    [  XLEN-1:0] pte_i,
  // A and D of the PTE with its update
  input  logic    [       1:0] ad_new_i,
  // contexts waiting to hand over, those abandoned in this cycle, those
  // whose requesters are all speculative in this cycle, and their PTE
  // addresses
  input  logic    [NumCtx-1:0] want_i,
  input  logic    [NumCtx-1:0] abandon_i,
  input  logic    [NumCtx-1:0] spec_i,
  input  pa_t     [NumCtx-1:0] ctx_addr_i,
  output logic    [NumCtx-1:0] handed_o,
  output logic    [NumCtx-1:0] answer_o,
  output logic                 answer_error_o,
  output logic                 answer_match_o,
  // toward gdt_axi_master
  output logic                 at_req_valid_o,
  input  logic                 at_req_ready_i,
  output logic                 at_req_spec_o,
  output ctx_id_t              at_req_ctx_o,
  output pa_t                  at_req_addr_o,
  output logic    [  XLEN-1:0] at_req_compare_o,
  output logic    [  XLEN-1:0] at_req_swap_o,
  input  logic                 at_rsp_valid_i,
  input  ctx_id_t              at_rsp_ctx_i,
  input  logic                 at_rsp_error_i,
  input  logic    [  XLEN-1:0] at_rsp_data_i
);

  localparam int unsigned CtxIdxWidth = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned AdLsb = 6;

  typedef logic [CtxIdxWidth-1:0] ctx_idx_t;

  // PTE store
  logic [XLEN-1:0] compare_q[NumCtx];
  logic [     1:0] ad_q     [NumCtx];

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      if (take_i[c]) begin
        compare_q[c] <= pte_i;
        ad_q[c]      <= ad_new_i;
      end
    end
  end

  // hand-over
  logic     [NumCtx-1:0] grant;
  ctx_idx_t              grant_idx;
  logic                  hand;

  gdt_rr_arb #(
    .N(NumCtx)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (want_i),
    .advance_i  (hand),
    .grant_o    (grant),
    .grant_idx_o(grant_idx)
  );

  // The pick ignores the abandon, which arrives late, and an abandoned
  // pick hands nothing over in that cycle. A squash of the requester's ROB
  // head in this cycle only marks the hand-over speculative, and the AXI
  // master withdraws it, because the abandon sees that squash one cycle
  // later.
  assign at_req_valid_o   = (grant & ~abandon_i) != '0;
  assign at_req_spec_o    = (grant & spec_i) != '0;
  assign at_req_ctx_o     = ctx_id_t'(grant_idx);
  assign at_req_addr_o    = ctx_addr_i[grant_idx];
  assign at_req_compare_o = compare_q[grant_idx];
  always_comb begin
    at_req_swap_o              = compare_q[grant_idx];
    at_req_swap_o[AdLsb+:2]    = ad_q[grant_idx];
  end
  assign hand     = at_req_valid_o && at_req_ready_i;
  assign handed_o = hand ? grant : '0;

  // answers
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      answer_o[c] = at_rsp_valid_i && (at_rsp_ctx_i == ctx_id_t'(c));
    end
  end
  assign answer_error_o = at_rsp_error_i;

  // the memory held the compare value, so the swap value was written
  assign answer_match_o = at_rsp_data_i == compare_q[ctx_idx_t'(at_rsp_ctx_i)];

`ifndef SYNTHESIS
  logic [NumCtx-1:0] outstanding_q;
  logic [NumCtx-1:0] withdrawn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      withdrawn_q   <= '0;
    end else begin
      outstanding_q <= (outstanding_q | handed_o) & ~answer_o;
      withdrawn_q   <= at_req_spec_o ? handed_o : '0;
    end
  end

  a_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_req_valid_o |-> at_req_addr_o[PteAddrLsbs-1:0] == '0);
  a_swap_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_req_valid_o |-> at_req_swap_o[AdLsb] &&
    ((at_req_swap_o | at_req_compare_o) == at_req_swap_o) && (at_req_swap_o != at_req_compare_o));
  a_answer_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    at_rsp_valid_i |-> outstanding_q[ctx_idx_t'(at_rsp_ctx_i)]);
  a_one_per_ctx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (handed_o & outstanding_q) == '0);
  a_no_take_outstanding :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_i & outstanding_q) == '0);
  // the squash that withdrew a hand-over reaches the abandon next
  a_withdrawn_abandoned :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (withdrawn_q & ~abandon_i) == '0);
  a_quiet_in_reset :
  assert property (@(posedge clk_i) !rst_ni |-> !at_req_valid_o);
`endif

endmodule
