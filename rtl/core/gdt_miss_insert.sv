// Shadow buffer inserts of the miss handler. An L2 hit and a walk result can
// arrive in one cycle, so the L2 hit goes out first and the walk insert waits
// in a spare register. Owners are searched among the registered waiters and
// this cycle's squash is applied afterwards, which is exact because a squash
// that covers the oldest waiter covers every younger one.
module gdt_miss_insert
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned Waiters = 16
) (
  input logic     clk_i,
  input logic     rst_ni,
  input rob_idx_t retire_ptr_i,
  input logic     squash_valid_i,
  input rob_idx_t squash_idx_i,
  input logic     inv_apply_i,
  input scope_t   inv_scope_i,

  input logic     [Waiters-1:0]              waiter_fetch_i,
  input logic     [Waiters-1:0]              waiter_squash_i,  // covered by this cycle's squash
  input rob_idx_t [Waiters-1:0]              waiter_rob_i,
  input logic     [Waiters-1:0][Waiters-1:0] waiter_older_i,   // [i][j]: waiter i is older

  input logic                     slice_valid_i,
  input logic       [Waiters-1:0] slice_waiters_i,
  input tlb_entry_t               slice_entry_i,
  input slice_id_t                slice_id_i,
  input set_idx_t                 slice_set_i,
  input way_t                     slice_way_i,
  input epoch_t                   slice_epoch_i,

  input logic                     walk_valid_i,
  input logic       [Waiters-1:0] walk_waiters_i,
  input tlb_entry_t               walk_entry_i,
  input wc_fills_t                walk_fills_i,
  input slice_id_t                walk_slice_i,
  input epoch_t                   walk_epoch_i,

  output logic        shadow_ins_valid_o,
  output shadow_ins_t shadow_ins_o
);

  localparam int unsigned WaiterIdWidth = (Waiters > 1) ? $clog2(Waiters) : 1;

  typedef logic [WaiterIdWidth-1:0] waiter_id_t;

  // owners per L1
  logic       slice_fetch_found;
  logic       slice_data_found;
  logic       walk_fetch_found;
  logic       walk_data_found;
  waiter_id_t slice_fetch_index;
  waiter_id_t slice_data_index;
  waiter_id_t walk_fetch_index;
  waiter_id_t walk_data_index;
  logic [Waiters-1:0] slice_fetch_pick;
  logic [Waiters-1:0] slice_data_pick;
  logic [Waiters-1:0] walk_fetch_pick;
  logic [Waiters-1:0] walk_data_pick;

  // ROB index of a one-hot pick
  function automatic rob_idx_t rob_of(logic [Waiters-1:0] pick, rob_idx_t [Waiters-1:0] rob);
    rob_idx_t result;
    result = '0;
    for (int unsigned w = 0; w < Waiters; w++) result = result | (pick[w] ? rob[w] : '0);
    return result;
  endfunction

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_slice_fetch (
    .rst_ni  (rst_ni),
    .mask_i  (slice_waiters_i & waiter_fetch_i),
    .older_i (waiter_older_i),
    .found_o (slice_fetch_found),
    .oldest_o(slice_fetch_pick),
    .index_o (slice_fetch_index)
  );

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_slice_data (
    .rst_ni  (rst_ni),
    .mask_i  (slice_waiters_i & ~waiter_fetch_i),
    .older_i (waiter_older_i),
    .found_o (slice_data_found),
    .oldest_o(slice_data_pick),
    .index_o (slice_data_index)
  );

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_walk_fetch (
    .rst_ni  (rst_ni),
    .mask_i  (walk_waiters_i & waiter_fetch_i),
    .older_i (waiter_older_i),
    .found_o (walk_fetch_found),
    .oldest_o(walk_fetch_pick),
    .index_o (walk_fetch_index)
  );

  gdt_miss_oldest #(
    .Width     (Waiters),
    .IndexWidth(WaiterIdWidth)
  ) u_walk_data (
    .rst_ni  (rst_ni),
    .mask_i  (walk_waiters_i & ~waiter_fetch_i),
    .older_i (waiter_older_i),
    .found_o (walk_data_found),
    .oldest_o(walk_data_pick),
    .index_o (walk_data_index)
  );

  // Held owners follow squashes, and a held translation follows the leaf.
  function automatic shadow_ins_t shadow_filter(shadow_ins_t ins, logic squash_valid,
                                                rob_idx_t squash_idx, rob_idx_t retire_ptr,
                                                logic inv_apply, scope_t inv_scope);
    shadow_ins_t result;
    result = ins;
    if (squash_valid && rob_squashed(ins.itlb_owner, squash_idx, retire_ptr)) begin
      result.itlb_owner_valid = 1'b0;
    end
    if (squash_valid && rob_squashed(ins.dtlb_owner, squash_idx, retire_ptr)) begin
      result.dtlb_owner_valid = 1'b0;
    end
    if (inv_apply && scope_match(inv_scope, ins.entry)) begin
      result.itlb_owner_valid = 1'b0;
      result.dtlb_owner_valid = 1'b0;
    end
    return result;
  endfunction

  // new inserts
  shadow_ins_t slice_ins;
  shadow_ins_t walk_ins;
  logic        slice_ins_valid;
  logic        walk_ins_valid;

  always_comb begin
    slice_ins                  = '0;
    slice_ins.entry            = slice_entry_i;
    slice_ins.itlb_owner_valid = slice_fetch_found;
    slice_ins.itlb_owner       = rob_of(slice_fetch_pick, waiter_rob_i);
    slice_ins.dtlb_owner_valid = slice_data_found;
    slice_ins.dtlb_owner       = rob_of(slice_data_pick, waiter_rob_i);
    slice_ins.from_walk        = 1'b0;
    slice_ins.slice            = slice_id_i;
    slice_ins.set              = slice_set_i;
    slice_ins.way              = slice_way_i;
    slice_ins.epoch            = slice_epoch_i;

    walk_ins                  = '0;
    walk_ins.entry            = walk_entry_i;
    walk_ins.itlb_owner_valid = walk_fetch_found;
    walk_ins.itlb_owner       = rob_of(walk_fetch_pick, waiter_rob_i);
    walk_ins.dtlb_owner_valid = walk_data_found;
    walk_ins.dtlb_owner       = rob_of(walk_data_pick, waiter_rob_i);
    walk_ins.from_walk        = 1'b1;
    walk_ins.slice            = walk_slice_i;
    walk_ins.epoch            = walk_epoch_i;
    walk_ins.fills            = walk_fills_i;
  end

  // owners left by this cycle's squash
  shadow_ins_t slice_ins_live;
  shadow_ins_t walk_ins_live;

  always_comb begin
    slice_ins_live = slice_ins;
    walk_ins_live  = walk_ins;
    slice_ins_live.itlb_owner_valid = slice_fetch_found && !(|(slice_fetch_pick & waiter_squash_i));
    slice_ins_live.dtlb_owner_valid = slice_data_found && !(|(slice_data_pick & waiter_squash_i));
    walk_ins_live.itlb_owner_valid  = walk_fetch_found && !(|(walk_fetch_pick & waiter_squash_i));
    walk_ins_live.dtlb_owner_valid  = walk_data_found && !(|(walk_data_pick & waiter_squash_i));
  end

  assign slice_ins_valid = slice_valid_i &&
                           (slice_ins_live.itlb_owner_valid || slice_ins_live.dtlb_owner_valid);
  assign walk_ins_valid  = walk_valid_i &&
                           (walk_ins_live.itlb_owner_valid || walk_ins_live.dtlb_owner_valid);


  // spare and output registers
  logic        spare_valid_q;
  shadow_ins_t spare_q;
  shadow_ins_t spare_filtered;
  logic        spare_live;
  logic        spare_out;
  logic        spare_load;
  logic        walk_direct;
  logic        shadow_valid_q;
  shadow_ins_t shadow_q;
  shadow_ins_t shadow_filtered;

  assign spare_filtered  = shadow_filter(spare_q, squash_valid_i, squash_idx_i, retire_ptr_i,
                                         inv_apply_i, inv_scope_i);
  assign shadow_filtered = shadow_filter(shadow_q, squash_valid_i, squash_idx_i, retire_ptr_i,
                                         inv_apply_i, inv_scope_i);
  assign spare_live      = spare_filtered.itlb_owner_valid || spare_filtered.dtlb_owner_valid;

  // A walk insert that finds the spare taken is dropped, because the shadow
  // buffer is only a cache. That needs three inserts within two cycles.
  assign spare_out   = spare_valid_q && !slice_ins_valid;
  assign walk_direct = walk_ins_valid && !slice_ins_valid && !spare_valid_q;
  assign spare_load  = walk_ins_valid && !walk_direct && (!spare_valid_q || spare_out);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= 1'b0;
      spare_valid_q  <= 1'b0;
    end else begin
      shadow_valid_q <= slice_ins_valid || (spare_out && spare_live) || walk_direct;
      if (spare_load) begin
        spare_valid_q <= 1'b1;
      end else if (spare_out) begin
        spare_valid_q <= 1'b0;
      end else if (spare_valid_q) begin
        spare_valid_q <= spare_live;
      end
    end
  end

  // Both registers load in every cycle, because their contents count only
  // while their valid bits are set. That keeps the late walk result off
  // their enables, and only the L2 hit, whose slot is fixed, steers them.
  always_ff @(posedge clk_i) begin
    if (slice_ins_valid) begin
      shadow_q <= slice_ins_live;
    end else if (spare_valid_q) begin
      shadow_q <= spare_filtered;
    end else begin
      shadow_q <= walk_ins_live;
    end
    if (spare_valid_q && slice_ins_valid) begin
      spare_q <= spare_filtered;
    end else begin
      spare_q <= walk_ins_live;
    end
  end

  assign shadow_ins_o       = shadow_filtered;
  assign shadow_ins_valid_o = shadow_valid_q &&
                              (shadow_filtered.itlb_owner_valid ||
                               shadow_filtered.dtlb_owner_valid);

`ifndef SYNTHESIS
  a_owner_picks :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    (!slice_fetch_found || slice_fetch_pick == (Waiters'(1) << slice_fetch_index)) &&
    (!slice_data_found || slice_data_pick == (Waiters'(1) << slice_data_index)) &&
    (!walk_fetch_found || walk_fetch_pick == (Waiters'(1) << walk_fetch_index)) &&
    (!walk_data_found || walk_data_pick == (Waiters'(1) << walk_data_index)));
  a_shadow_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    slice_ins_valid || spare_out || walk_direct |=> shadow_q === $past(
    slice_ins_valid ? slice_ins_live : spare_out ? spare_filtered : walk_ins_live
  ));
  a_spare_loaded :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    spare_load || (spare_valid_q && !spare_out) |=> spare_q === $past(
    spare_load ? walk_ins_live : spare_filtered
  ));
  a_insert_owned :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_ins_valid_o |-> shadow_ins_o.itlb_owner_valid || shadow_ins_o.dtlb_owner_valid);
  a_insert_owner_live :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_ins_valid_o && squash_valid_i |->
      !(shadow_ins_o.itlb_owner_valid &&
        rob_squashed(
    shadow_ins_o.itlb_owner, squash_idx_i, retire_ptr_i
  )) && !(shadow_ins_o.dtlb_owner_valid && rob_squashed(
    shadow_ins_o.dtlb_owner, squash_idx_i, retire_ptr_i
  )));
  a_fills_of_walks_only :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    shadow_ins_valid_o && !shadow_ins_o.from_walk |-> shadow_ins_o.fills.valid == '0);
`endif

endmodule
