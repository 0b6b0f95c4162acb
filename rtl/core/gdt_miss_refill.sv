// Refill lane register of the miss handler: one answer or fence acknowledgment per cycle
module gdt_miss_refill
  import gdt_pkg::*;
#(
  parameter type rsp_t = core_rsp_t
) (
  input  logic            clk_i,
  input  logic            rst_ni,
  input  rob_idx_t        retire_ptr_i,
  input  logic            squash_valid_i,
  input  rob_idx_t        squash_idx_i,

  input  logic            load_i,
  input  logic            fence_ack_i,
  input  rob_idx_t        fence_ack_rob_i,

  // waiter and the result it gets
  input  rob_idx_t        rob_i,
  input  access_e         access_i,
  input  priv_e           priv_i,
  input  logic            sum_i,
  input  logic            mxr_i,
  input  logic            gmxr_i,
  input  logic [XLEN-1:0] va_i,
  input  tlb_entry_t      trans_i,
  input  logic            fault_i,
  input  cause_e          fault_kind_i,
  input  pa_t             gpa_i,
  input  logic            implicit_i,

  output logic            refill_valid_o,
  output rsp_t            refill_o
);

  logic refill_valid_q;
  rsp_t refill_q;
  rsp_t refill_d;

  // Guest physical address of this waiter's access. A walk names the page
  // only, because its waiters differ in their offsets, except for an
  // implicit access, where it names the page-table entry itself.
  logic [XLEN-1:0] access_gpa;

  assign access_gpa = {{(XLEN - PaWidth){1'b0}}, gpa_i[PaWidth-1:PageOffWidth],
                       va_i[PageOffWidth-1:0]};

  // answer for one waiter
  always_comb begin
    refill_d           = '0;
    refill_d.rob       = rob_i;
    refill_d.fence_ack = 1'b0;
    refill_d.cause     = CauseNone;
    if (fence_ack_i) begin
      refill_d.rob       = fence_ack_rob_i;
      refill_d.fence_ack = 1'b1;
    end else if (fault_i) begin
      // A fault on the final GPA comes after the VS-stage leaf, so when the
      // walk returns that leaf (A set) a waiter it refuses takes a page fault.
      case (fault_kind_i)
        CauseLoadAccess: begin
          if (trans_i.perm.a && !entry_perm_ok(trans_i, access_i, priv_i, sum_i, mxr_i)) begin
            refill_d.cause = page_fault_cause(access_i);
          end else begin
            refill_d.cause = access_fault_cause(access_i);
          end
        end
        CauseLoadGuestPage: begin
          if (!implicit_i && trans_i.perm.a &&
              !entry_perm_ok(trans_i, access_i, priv_i, sum_i, mxr_i)) begin
            refill_d.cause = page_fault_cause(access_i);
          end else begin
            refill_d.cause    = guest_page_fault_cause(access_i);
            refill_d.gpa      = implicit_i ? XLEN'(gpa_i) : access_gpa;
            refill_d.implicit = implicit_i;
          end
        end
        default:            refill_d.cause = page_fault_cause(access_i);
      endcase
    end else if (!entry_perm_ok(trans_i, access_i, priv_i, sum_i, mxr_i) ||
                 !ad_ok(trans_i.perm, access_i)) begin
      refill_d.cause = page_fault_cause(access_i);
    end else if (trans_i.virt && !gperm_ok(trans_i.gperm, access_i, gmxr_i)) begin
      refill_d.cause = guest_page_fault_cause(access_i);
      refill_d.gpa   = access_gpa;
    end else begin
      refill_d.pa = make_pa(trans_i, va_i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refill_valid_q <= 1'b0;
    end else begin
      refill_valid_q <= load_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load_i) refill_q <= refill_d;
  end

  // An answer, fence acknowledgments included, leaves in no cycle in which a
  // squash covering it is presented, including the cycle it was scheduled
  // for. Its waiter is already free.
  assign refill_valid_o = refill_valid_q &&
                          !(squash_valid_i &&
                            rob_squashed(refill_q.rob, squash_idx_i, retire_ptr_i));
  assign refill_o = refill_q;

`ifndef SYNTHESIS
  a_no_squashed_answer : assert property (@(posedge clk_i) disable iff (!rst_ni)
    refill_valid_o && squash_valid_i |->
      !rob_squashed(refill_o.rob, squash_idx_i, retire_ptr_i));
  a_gpa_only_guest_fault : assert property (@(posedge clk_i) disable iff (!rst_ni)
    refill_valid_q && !(refill_q.cause inside {CauseFetchGuestPage, CauseLoadGuestPage,
                                               CauseStoreGuestPage}) |->
      refill_q.gpa == '0 && !refill_q.implicit);
  a_fence_ack_plain : assert property (@(posedge clk_i) disable iff (!rst_ni)
    refill_valid_q && refill_q.fence_ack |-> refill_q.cause == CauseNone);
`endif

endmodule
