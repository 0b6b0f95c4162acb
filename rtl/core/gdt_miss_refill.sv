// Refill lane register of the miss handler: one answer or fence acknowledgment per cycle
module gdt_miss_refill
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter type rsp_t = core_rsp_t
) (
  input logic     clk_i,
  input logic     rst_ni,
  input rob_idx_t retire_ptr_i,
  input logic     squash_valid_i,
  input rob_idx_t squash_idx_i,

  input logic     load_i,
  input logic     fence_ack_i,
  input rob_idx_t fence_ack_rob_i,

  // an L2 hit and its waiter, which take the cycle when slice_i is set
  input logic                  slice_i,
  input rob_idx_t              slice_rob_i,
  input access_e               slice_access_i,
  input priv_e                 slice_priv_i,
  input logic                  slice_sum_i,
  input logic                  slice_mxr_i,
  input logic                  slice_gmxr_i,
  input logic       [XLEN-1:0] slice_va_i,
  input tlb_entry_t            slice_trans_i,

  // a held result and its waiter
  input rob_idx_t               rob_i,
  input access_e                access_i,
  input priv_e                  priv_i,
  input logic                   sum_i,
  input logic                   mxr_i,
  input logic                   gmxr_i,
  input logic        [XLEN-1:0] va_i,
  input tlb_entry_t             trans_i,
  input logic                   fault_i,
  input cause_e                 fault_kind_i,
  input pa_t                    gpa_i,
  input logic                   implicit_i,
  input logic                   update_i,      // refused by an update outcome
  input ad_verdict_e            verdict_i,     // and the waiter's verdict from it

  output logic refill_valid_o,
  output rsp_t refill_o
);

  logic refill_valid_q;
  rsp_t refill_q;
  rsp_t refill_d;

  // Answer for one waiter. A walk names the guest physical page only,
  // because its waiters differ in their offsets, except for an implicit
  // access, where it names the page-table entry itself.
  function automatic rsp_t answer_for(rob_idx_t rob, access_e access, priv_e priv, logic sum,
                                      logic mxr, logic gmxr, logic [XLEN-1:0] va, tlb_entry_t trans,
                                      logic fault, cause_e fault_kind, pa_t gpa, logic implicit,
                                      logic update, ad_verdict_e verdict);
    rsp_t            answer;
    logic [XLEN-1:0] access_gpa;
    access_gpa       = {{(XLEN - PaWidth){1'b0}}, gpa[PaWidth-1:PageOffWidth],
                        va[PageOffWidth-1:0]};
    answer           = '0;
    answer.rob       = rob;
    answer.fence_ack = 1'b0;
    answer.cause     = CauseNone;
    if (update) begin
      if (verdict == AdGuestFault) begin
        answer.cause = guest_page_fault_cause(access);
        answer.gpa   = access_gpa;
      end else begin
        answer.cause = page_fault_cause(access);
      end
    end else if (fault) begin
      // A fault on the final GPA comes after the VS-stage leaf, so when the
      // walk returns that leaf (A set) a waiter it refuses takes a page fault.
      case (fault_kind)
        CauseLoadAccess: begin
          if (trans.perm.a && !entry_perm_ok(trans, access, priv, sum, mxr)) begin
            answer.cause = page_fault_cause(access);
          end else begin
            answer.cause = access_fault_cause(access);
          end
        end
        CauseLoadGuestPage: begin
          if (!implicit && trans.perm.a && !entry_perm_ok(trans, access, priv, sum, mxr)) begin
            answer.cause = page_fault_cause(access);
          end else begin
            answer.cause    = guest_page_fault_cause(access);
            answer.gpa      = implicit ? XLEN'(gpa) : access_gpa;
            answer.implicit = implicit;
          end
        end
        default: answer.cause = page_fault_cause(access);
      endcase
    end else if (!entry_perm_ok(trans, access, priv, sum, mxr) || !ad_ok(trans.perm, access)) begin
      answer.cause = page_fault_cause(access);
    end else if (trans.virt && !gperm_ok(trans.gperm, access, gmxr)) begin
      answer.cause = guest_page_fault_cause(access);
      answer.gpa   = access_gpa;
    end else begin
      answer.pa = make_pa(trans, va);
    end
    return answer;
  endfunction

  // Both answers are formed side by side, because which one takes the cycle
  // depends on this cycle's squash and is known late.
  rsp_t slice_answer;
  rsp_t held_answer;

  assign slice_answer = answer_for(slice_rob_i, slice_access_i, slice_priv_i, slice_sum_i,
                                   slice_mxr_i, slice_gmxr_i, slice_va_i, slice_trans_i,
                                   1'b0, CauseNone, '0, 1'b0, 1'b0, AdNeeded);
  assign held_answer  = answer_for(rob_i, access_i, priv_i, sum_i, mxr_i, gmxr_i, va_i,
                                   trans_i, fault_i, fault_kind_i, gpa_i, implicit_i, update_i,
                                   verdict_i);

  // The L2 hit is known last and takes the lane from the other two.
  always_comb begin
    if (slice_i) begin
      refill_d = slice_answer;
    end else if (fence_ack_i) begin
      refill_d           = '0;
      refill_d.rob       = fence_ack_rob_i;
      refill_d.fence_ack = 1'b1;
      refill_d.cause     = CauseNone;
    end else begin
      refill_d = held_answer;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_valid_q <= 1'b0;
    end else begin
      refill_valid_q <= load_i;
    end
  end

  // Loaded in every cycle and read only under refill_valid_q, so the late
  // load decision drives no enable.
  always_ff @(posedge clk_i) begin
    refill_q <= refill_d;
  end

  // An answer, fence acknowledgments included, leaves in no cycle in which a
  // squash covering it is presented, including the cycle it was scheduled
  // for. Its waiter is already free.
  assign refill_valid_o = refill_valid_q &&
                          !(squash_valid_i &&
                            rob_squashed(refill_q.rob, squash_idx_i, retire_ptr_i));
  assign refill_o = refill_q;

`ifndef SYNTHESIS
  a_no_squashed_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refill_valid_o && squash_valid_i |->
      !rob_squashed(
    refill_o.rob, squash_idx_i, retire_ptr_i
  ));
  a_gpa_only_guest_fault :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refill_valid_q && !(refill_q.cause inside {CauseFetchGuestPage, CauseLoadGuestPage,
                                               CauseStoreGuestPage}) |->
      refill_q.gpa == '0 && !refill_q.implicit);
  a_update_refused :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    load_i && !fence_ack_i && !slice_i && update_i |-> verdict_i != AdNeeded);
  a_fence_ack_plain :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    refill_valid_q && refill_q.fence_ack |-> refill_q.cause == CauseNone);
`endif

endmodule
