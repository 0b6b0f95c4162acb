// Refill lane register of the miss handler: one answer or fence acknowledgment per cycle
module gdt_miss_refill
  import gdt_pkg::*;
#(
  parameter type rsp_t = core_rsp_t
) (
  input  logic                clk_i,
  input  logic                rst_ni,
  input  rob_idx_t            retire_ptr_i,
  input  logic                squash_valid_i,
  input  rob_idx_t            squash_idx_i,

  input  logic                load_i,
  input  logic                fence_ack_i,
  input  rob_idx_t            fence_ack_rob_i,

  // waiter and the result it gets
  input  rob_idx_t            rob_i,
  input  access_e             access_i,
  input  priv_e               priv_i,
  input  logic                sum_i,
  input  logic                mxr_i,
  input  logic [XLEN-1:0]     va_i,
  input  tlb_entry_t          trans_i,
  input  logic                fault_i,
  input  cause_e              fault_kind_i,
  input  logic [GpaWidth-1:0] gpa_i,

  output logic                refill_valid_o,
  output rsp_t                refill_o
);

  function automatic cause_e guest_fault_cause(access_e access);
    if (is_fetch(access)) return CauseFetchGuestPage;
    if (is_write(access)) return CauseStoreGuestPage;
    return CauseLoadGuestPage;
  endfunction

  logic refill_valid_q;
  rsp_t refill_q;
  rsp_t refill_d;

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
      case (fault_kind_i)
        CauseLoadAccess:    refill_d.cause = access_fault_cause(access_i);
        CauseLoadGuestPage: begin
          refill_d.cause = guest_fault_cause(access_i);
          refill_d.gpa   = gpa_i;
        end
        default:            refill_d.cause = page_fault_cause(access_i);
      endcase
    end else if (perm_ok(trans_i.perm, access_i, priv_i, sum_i, mxr_i) &&
                 ad_ok(trans_i.perm, access_i)) begin
      refill_d.pa = make_pa(trans_i, va_i);
    end else begin
      refill_d.cause = page_fault_cause(access_i);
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
`endif

endmodule
