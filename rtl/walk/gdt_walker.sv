// PTE step unit shared by every walk context. It takes one PTE per cycle,
// together with the level it was read at and the walk's VPN, and one cycle
// later returns the next PTE address, the leaf, or a fault. An AXI error on
// the read becomes an access fault here, so the scheduler sees one kind of
// outcome per step. Per-access permission checks are left to the miss
// handler, because merged waiters differ in access type and privilege.
module gdt_walker
  import gdt_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // PTE just read
    input logic                     step_valid_i,
    input ctx_id_t                  step_ctx_i,
    // RSW bits 9:8 are for software and take no part in the walk
    /* verilator lint_off UNUSEDSIGNAL */
    input logic    [      XLEN-1:0] step_pte_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                     step_error_i,
    input logic    [LevelWidth-1:0] step_level_i,
    input vpn_t                     step_vpn_i,
    input logic                     step_needs_d_i,

    // outcome, one cycle later
    output logic                     done_valid_o,
    output ctx_id_t                  done_ctx_o,
    output logic                     done_leaf_o,
    output logic                     done_fault_o,
    output cause_e                   done_cause_o,
    output logic    [LevelWidth-1:0] done_level_o,
    output pa_t                      done_next_addr_o,
    output ppn_t                     done_ppn_o,
    output perm_t                    done_perm_o,
    output logic                     done_global_o
);

  localparam int unsigned VpnIndexWidth = 9;
  localparam int unsigned PteAddrLsbs = 3;

  // PTE fields
  logic             pte_v;
  logic             pte_r;
  logic             pte_w;
  logic             pte_x;
  logic             pte_u;
  logic             pte_g;
  logic             pte_a;
  logic             pte_d;
  ppn_t             pte_ppn;
  logic [XLEN-1:54] pte_reserved;

  assign pte_v        = step_pte_i[0];
  assign pte_r        = step_pte_i[1];
  assign pte_w        = step_pte_i[2];
  assign pte_x        = step_pte_i[3];
  assign pte_u        = step_pte_i[4];
  assign pte_g        = step_pte_i[5];
  assign pte_a        = step_pte_i[6];
  assign pte_d        = step_pte_i[7];
  assign pte_ppn      = step_pte_i[53:10];
  assign pte_reserved = step_pte_i[XLEN-1:54];

  // checks
  logic                     is_leaf;
  logic                     misaligned;
  logic                     bad_leaf;
  logic                     bad_pointer;
  logic                     page_fault;
  logic [   LevelWidth-1:0] next_level;
  logic [VpnIndexWidth-1:0] next_index;
  ppn_t                     leaf_ppn;

  assign is_leaf = pte_r || pte_x;

  always_comb begin
    case (step_level_i)
      2'd1:    misaligned = pte_ppn[8:0] != '0;
      2'd2:    misaligned = pte_ppn[17:0] != '0;
      2'd3:    misaligned = pte_ppn[26:0] != '0;
      default: misaligned = 1'b0;
    endcase
  end

  // A clear is a fault because hardware A/D update is not built yet
  assign bad_leaf = misaligned || !pte_a || (step_needs_d_i && !pte_d);
  assign bad_pointer = pte_d || pte_a || pte_u || (step_level_i == '0);
  assign page_fault  = !pte_v || (pte_w && !pte_r) || (pte_reserved != '0) ||
                       (is_leaf ? bad_leaf : bad_pointer);

  assign next_level = step_level_i - 1'b1;
  assign next_index = step_vpn_i[VpnIndexWidth*next_level+:VpnIndexWidth];

  // A 512 GiB leaf is splintered to the 1 GiB page holding the VPN
  always_comb begin
    leaf_ppn = pte_ppn;
    if (step_level_i == 2'd3) leaf_ppn[26:18] = step_vpn_i[26:18];
  end

  // outcome register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
    end else begin
      done_valid_o <= step_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (step_valid_i) begin
      done_ctx_o       <= step_ctx_i;
      done_leaf_o      <= is_leaf;
      done_fault_o     <= step_error_i || page_fault;
      done_cause_o     <= step_error_i ? CauseLoadAccess : CauseLoadPage;
      done_level_o     <= is_leaf ? step_level_i : next_level;
      done_next_addr_o <= {pte_ppn, next_index, {PteAddrLsbs{1'b0}}};
      done_ppn_o       <= leaf_ppn;
      done_perm_o      <= '{r: pte_r, w: pte_w, x: pte_x, u: pte_u, a: pte_a, d: pte_d};
      done_global_o    <= pte_g;
    end
  end

`ifndef SYNTHESIS
  a_one_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) step_valid_i |=> done_valid_o);
  a_leaf_aligned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_leaf_o && !done_fault_o && (done_level_o != '0) |->
    done_ppn_o[8:0] == '0 && (done_level_o == 2'd1 || done_ppn_o[17:0] == '0));
  a_leaf_accessed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_o && done_leaf_o && !done_fault_o |-> done_perm_o.a && (done_perm_o.r || done_perm_o.x));
`endif

endmodule
