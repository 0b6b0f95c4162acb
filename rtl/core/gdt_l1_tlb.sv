// First-level TLB, a fully associative array of flops with 4 KiB, 2 MiB and
// 1 GiB entries. A lookup compares every entry and registers the lowest
// usable hit with its entry in T+1, which is the answer in T+2. Whether any
// entry was usable also leaves in T+1, for the shadow buffer. Fences clear
// entries through their own compare port, and only promotion writes entries,
// replacing every entry that overlaps the new page.
module gdt_l1_tlb
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned Entries = 64
) (
  input logic clk_i,
  input logic rst_ni,

  // lookup, compared in T+1
  input logic     lookup_valid_i,
  input vpn_t     lookup_vpn_i,
  input tlb_ctx_t lookup_ctx_i,
  input logic     lookup_shared_i,
  input access_e  lookup_access_i,
  input priv_e    lookup_priv_i,
  input logic     lookup_sum_i,
  input logic     lookup_mxr_i,
  input logic     lookup_gmxr_i,

  // any usable match in T+1, and the selected hit in T+2
  output logic       match_o,
  output logic       hit_o,
  output logic       hit_perm_ok_o,
  output tlb_entry_t hit_entry_o,

  // invalidation compare
  input logic   inv_valid_i,
  input scope_t inv_scope_i,

  // promotion
  input logic       insert_valid_i,
  input tlb_entry_t insert_entry_i
);

  localparam int unsigned IdxWidth = (Entries > 1) ? $clog2(Entries) : 1;
  typedef logic [IdxWidth-1:0] idx_t;

  logic [Entries-1:0] valid_q;
  tlb_entry_t         entry_q [Entries];
  idx_t               rr_ptr_q;

  // T+1 compare
  logic [Entries-1:0] inv_hit;
  logic [Entries-1:0] usable;
  logic [Entries-1:0] perm_good;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      inv_hit[i]   = inv_valid_i && scope_match(inv_scope_i, entry_q[i]);
      usable[i]    = lookup_valid_i && valid_q[i] && !inv_hit[i] &&
                     entry_match(entry_q[i], lookup_vpn_i, lookup_ctx_i, lookup_shared_i) &&
                     entry_usable(entry_q[i], lookup_access_i, lookup_gmxr_i);
      perm_good[i] = entry_perm_ok(entry_q[i], lookup_access_i, lookup_priv_i,
                                   lookup_sum_i, lookup_mxr_i);
    end
  end

  assign match_o = |usable;

  // Insert target, one-hot: the lowest overlapping entry, else the lowest
  // free entry, else the round-robin pointer
  logic [Entries-1:0] overlap;
  logic [Entries-1:0] first_overlap;
  logic [Entries-1:0] first_free;
  logic [Entries-1:0] rr_slot;
  logic [Entries-1:0] target;
  logic               any_overlap;
  logic               any_free;
  logic               insert_ok;
  logic               use_rr;

  always_comb begin
    any_overlap = 1'b0;
    any_free    = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      overlap[i]       = valid_q[i] && entry_overlap(entry_q[i], insert_entry_i);
      first_overlap[i] = overlap[i] && !any_overlap;
      first_free[i]    = !valid_q[i] && !any_free;
      rr_slot[i]       = rr_ptr_q == idx_t'(i);
      any_overlap      = any_overlap || overlap[i];
      any_free         = any_free || !valid_q[i];
    end
  end

  // An insert that a same-cycle fence covers is dropped, so the fence is
  // applied after the promotion.
  assign insert_ok = insert_valid_i &&
                     !(inv_valid_i && scope_match(inv_scope_i, insert_entry_i));
  assign use_rr    = !any_overlap && !any_free;
  assign target    = any_overlap ? first_overlap : (any_free ? first_free : rr_slot);

  // entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      rr_ptr_q <= '0;
    end else begin
      if (insert_ok) begin
        valid_q <= (valid_q & ~inv_hit & ~overlap) | target;
      end else begin
        valid_q <= valid_q & ~inv_hit;
      end
      if (insert_ok && use_rr) begin
        rr_ptr_q <= (rr_ptr_q == idx_t'(Entries - 1)) ? '0 : rr_ptr_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Entries; i++) begin
      if (insert_ok && target[i]) entry_q[i] <= insert_entry_i;
    end
  end

  // T+1 select of the lowest usable hit
  gdt_hit_pick #(
    .Entries(Entries)
  ) u_hit_pick (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .usable_i     (usable),
    .perm_good_i  (perm_good),
    .entry_i      (entry_q),
    .hit_o        (hit_o),
    .hit_perm_ok_o(hit_perm_ok_o),
    .hit_entry_o  (hit_entry_o)
  );

`ifndef SYNTHESIS
  // no entry overlaps the one promoted in the previous cycle
  logic               saved_q;
  idx_t               saved_idx_q;
  idx_t               target_idx;
  logic [Entries-1:0] duplicate;

  always_comb begin
    target_idx = '0;
    for (int i = 0; i < Entries; i++) begin
      if (target[i]) target_idx = idx_t'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      saved_q     <= 1'b0;
      saved_idx_q <= '0;
    end else begin
      saved_q     <= insert_ok;
      saved_idx_q <= target_idx;
    end
  end

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      duplicate[i] = saved_q && valid_q[saved_idx_q] && valid_q[i] &&
                     (idx_t'(i) != saved_idx_q) &&
                     entry_overlap(entry_q[i], entry_q[saved_idx_q]);
    end
  end

  a_target_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_ok |-> $onehot(target));
  a_no_duplicate :
  assert property (@(posedge clk_i) disable iff (!rst_ni) duplicate == '0);
  a_rr_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(rr_ptr_q) < Entries);
`endif

endmodule
