// Fence harness of the L2 slice: lookups and promotion records from two
// free cores and free scopes. One symbolic scope S with epoch E is
// followed. A fill that S covers and that carries an epoch older than E is
// marked in the top PPN bit, and from the cycle after the slice applies S
// every hit answer with a marked entry must carry an epoch older than E, so
// the core drops it.
module gdt_fence_slice_fv
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t    Cfg        = FormalCfg,
  parameter int unsigned EpochStart = 0      // leaf epoch after reset
) (
  input  logic                        clk_i,
  input  logic [Cfg.NumCores-1:0]     lk_valid_i,
  input  logic [Cfg.NumCores-1:0][2:0] lk_page_i,
  input  logic [Cfg.NumCores-1:0][1:0] lk_ctx_i,        // virt, asid[0] and vmid[0]
  input  miss_id_t [Cfg.NumCores-1:0] lk_miss_i,
  input  logic [Cfg.NumCores-1:0]     prm_valid_i,
  input  logic [Cfg.NumCores-1:0]     prm_touch_i,
  input  logic [Cfg.NumCores-1:0][2:0] prm_page_i,
  input  level_e [Cfg.NumCores-1:0]   prm_level_i,
  input  logic [Cfg.NumCores-1:0][2:0] prm_tags_i,      // virt, asid[0] or vmid[0], g
  input  level_e [Cfg.NumCores-1:0]   prm_vs_level_i,   // VS-stage leaf of a guest entry
  input  logic [Cfg.NumCores-1:0]     prm_vs_bare_i,
  input  logic [Cfg.NumCores-1:0][1:0] prm_ppn_i,
  input  logic [Cfg.NumCores-1:0]     prm_set_i,
  input  way_t [Cfg.NumCores-1:0]     prm_way_i,
  input  logic [Cfg.NumCores-1:0][4:0] prm_epoch_offset_i,  // epoch minus (slice epoch - 16)
  input  logic                        inv_valid_i,
  input  logic                        inv_last_i,
  input  scope_kind_e                 inv_kind_i,
  input  logic [2:0]                  inv_page_i,
  input  logic [2:0]                  inv_tags_i,       // virt, asid[0], vmid[0]
  input  logic                        ack_ready_i,
  input  scope_kind_e                 fence_kind_i,     // symbolic scope S, constant after reset
  input  logic [2:0]                  fence_page_i,
  input  logic [2:0]                  fence_tags_i,
  input  epoch_t                      fence_epoch_i     // symbolic epoch E, constant after reset
);

  localparam int unsigned NumCores    = Cfg.NumCores;
  localparam int unsigned EpochSpread = 16;
  localparam int unsigned Mark        = PpnWidth - 1;

  `include "gdt_fv_reset.svh"

  // Slice epoch and the symbolic fence
  `include "gdt_fv_fence.svh"
  `include "gdt_fv_entry.svh"

  inv_flit_t inv_flit;

  function automatic logic marked(tlb_entry_t entry);
    return entry.ppn[Mark];
  endfunction

  always_comb begin
    inv_flit       = '0;
    inv_flit.kind  = FlitScope;
    inv_flit.last  = inv_last_i;
    inv_flit.epoch = flit_epoch;
    inv_flit.scope = (flit_epoch == fence_epoch_i) ? fence_scope :
                     make_scope(inv_kind_i, inv_page_i, inv_tags_i);
  end

  // Narrowed lookups and records. A record the slice has not taken is held
  // by the harness, with the epoch it was offered with.
  slice_req_t [NumCores-1:0] lk_req;
  promo_t     [NumCores-1:0] prm_new;
  promo_t     [NumCores-1:0] prm;
  promo_t     [NumCores-1:0] prm_held_q;
  logic       [NumCores-1:0] prm_wait_q;
  logic       [NumCores-1:0] prm_valid;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      tlb_entry_t entry;
      epoch_t     epoch;

      lk_req[c]          = '0;
      lk_req[c].core     = core_id_t'(c);
      lk_req[c].miss     = lk_miss_i[c];
      lk_req[c].vpn      = vpn_t'(lk_page_i[c]);
      lk_req[c].ctx.virt = lk_ctx_i[c][1];
      lk_req[c].ctx.asid = asid_t'(lk_ctx_i[c][0]);
      lk_req[c].ctx.vmid = vmid_t'(lk_ctx_i[c][0]);
      lk_req[c].ctx.core = core_id_t'(c);

      epoch       = epoch_t'(epoch_q - EpochSpread + prm_epoch_offset_i[c]);
      entry       = '0;
      entry.level = prm_level_i[c];
      entry.vpn   = vpn_t'(prm_page_i[c]) & level_mask(prm_level_i[c]);
      entry.virt  = prm_tags_i[c][2];
      entry.asid  = asid_t'(prm_tags_i[c][1]);
      entry.vmid  = vmid_t'(prm_tags_i[c][1]);
      entry.g     = prm_tags_i[c][0];
      entry.core  = core_id_t'(c);
      entry.ppn   = ppn_t'(prm_ppn_i[c]);
      entry.perm  = '{r: 1'b1, w: 1'b1, x: 1'b1, u: 1'b0, a: 1'b1, d: 1'b1};
      entry.gperm = '1;
      entry.vs_bare  = prm_tags_i[c][2] && prm_vs_bare_i[c];
      entry.vs_level = vs_leaf_level(prm_level_i[c], prm_vs_level_i[c], entry.virt,
                                     entry.vs_bare);
      entry.ppn[Mark] = scope_match(fence_scope, entry) && epoch_stale(epoch, fence_epoch_i);

      prm_new[c]       = '0;
      prm_new[c].core  = core_id_t'(c);
      prm_new[c].kind  = prm_touch_i[c] ? PromoTouch : PromoFill;
      prm_new[c].entry = entry;
      prm_new[c].set   = set_idx_t'(prm_set_i[c]);
      prm_new[c].way   = prm_way_i[c];
      prm_new[c].epoch = epoch;

      prm[c]       = prm_wait_q[c] ? prm_held_q[c] : prm_new[c];
      prm_valid[c] = prm_wait_q[c] || prm_valid_i[c];
    end
  end

  // ---------------------------------------------------------------------------
  // Slice
  // ---------------------------------------------------------------------------
  logic [NumCores-1:0] lk_ready;
  logic                rsp_valid;
  slice_rsp_t          rsp;
  logic [NumCores-1:0] prm_ready;
  logic                ack_valid;
  inv_flit_t           ack_flit;
  logic                sweep_busy;

  gdt_l2_slice #(
    .Cfg    (Cfg),
    .SliceId(0)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .ctrl_i      ('0),
    .lk_valid_i  (lk_valid_i),
    .lk_ready_o  (lk_ready),
    .lk_req_i    (lk_req),
    .rsp_valid_o (rsp_valid),
    .rsp_o       (rsp),
    .prm_valid_i (prm_valid),
    .prm_ready_o (prm_ready),
    .prm_i       (prm),
    .inv_valid_i (inv_valid_i),
    .inv_flit_i  (inv_flit),
    .ack_valid_o (ack_valid),
    .ack_ready_i (ack_ready_i),
    .ack_flit_o  (ack_flit),
    .sweep_busy_o(sweep_busy)
  );

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // A group's last scope comes only once the previous acknowledgment has
  // gone, as the engine keeps one group in the tree.
  logic        ack_open_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni)                        ack_open_q <= 1'b0;
    else if (inv_valid_i && inv_last_i) ack_open_q <= 1'b1;
    else if (ack_valid && ack_ready_i)  ack_open_q <= 1'b0;
  end

  f_one_group : assume property (@(posedge clk_i)
    !rst_ni || !inv_valid_i || !inv_last_i || !ack_open_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prm_wait_q <= '0;
    end else begin
      prm_wait_q <= prm_valid & ~prm_ready;
    end
  end

  always_ff @(posedge clk_i) begin
    prm_held_q <= prm;
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  logic answer_marked;
  logic answer_current;

  assign answer_marked  = rsp_valid && rsp.hit && marked(rsp.entry);
  assign answer_current = answer_marked && !epoch_stale(rsp.epoch, fence_epoch_i);

  // From the cycle after S is applied, a marked hit carries an older epoch
  f_answer_stale : assert property (@(posedge clk_i)
    !rst_ni || !applied_q || !answer_current);

  // Every answer carries the slice epoch, never a newer one
  f_answer_epoch : assert property (@(posedge clk_i)
    !rst_ni || !rsp_valid || !epoch_stale(epoch_q, rsp.epoch));

`ifndef FORMAL
  a_answer_stale : assert property (@(posedge clk_i) disable iff (!rst_ni)
    applied_q && rsp_valid && rsp.hit && marked(rsp.entry) |->
    epoch_stale(rsp.epoch, fence_epoch_i));
  a_answer_epoch : assert property (@(posedge clk_i) disable iff (!rst_ni)
    rsp_valid |-> !epoch_stale(epoch_q, rsp.epoch));
`endif

  // A way written with an entry that S reaches only through another page of
  // its VS-stage leaf is still valid when S is applied, and is cleared before
  // any later scope comes and with no fill written over it in between, so S
  // cleared it.
  localparam int unsigned SetWidth = (Cfg.SliceSets > 1) ? $clog2(Cfg.SliceSets) : 1;

  logic                wide_q;
  logic                wide_at_fence_q;
  logic                scope_after_q;
  logic [SetWidth-1:0] wide_set_q;
  way_t                wide_way_q;
  logic                wide_valid;
  logic                wide_overwritten;

  assign wide_valid       = u_dut.valid_q[wide_set_q][wide_way_q];
  assign wide_overwritten = u_dut.fill_write && u_dut.fill_write_set == wide_set_q &&
                            (u_dut.fill_way == wide_way_q || u_dut.fill_clear[wide_way_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni)                       scope_after_q <= 1'b0;
    else if (applied_q && inv_valid_i) scope_after_q <= 1'b1;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wide_q          <= 1'b0;
      wide_at_fence_q <= 1'b0;
    end else if (!applied_q && u_dut.fill_write && marked(u_dut.fill_write_entry) &&
                 beyond_own_page(fence_scope, u_dut.fill_write_entry)) begin
      wide_q          <= 1'b1;
      wide_at_fence_q <= 1'b0;
      wide_set_q      <= u_dut.fill_write_set;
      wide_way_q      <= u_dut.fill_way;
    end else if (wide_overwritten) begin
      wide_q <= 1'b0;
    end else if (inv_valid_i && flit_epoch == fence_epoch_i) begin
      wide_at_fence_q <= wide_q && wide_valid;
    end
  end

  c_wide_way_cleared : cover property (@(posedge clk_i)
    rst_ni && applied_q && !scope_after_q && wide_q && wide_at_fence_q && !wide_valid);

  c_marked_hit_before : cover property (@(posedge clk_i)
    rst_ni && !applied_q && answer_marked);
  c_marked_hit_after : cover property (@(posedge clk_i)
    rst_ni && applied_q && answer_marked);
  c_hit_after : cover property (@(posedge clk_i)
    rst_ni && applied_q && rsp_valid && rsp.hit && scope_match(fence_scope, rsp.entry));

endmodule

`ifndef FORMAL
// Random driver for the slice harness in the simulator
module tb_fence_slice_fv;
  import gdt_pkg::*;

  localparam gdt_cfg_t    Cfg       = FormalCfg;
  localparam int unsigned NumCores  = Cfg.NumCores;
  localparam int unsigned SimCycles = 20000;

  logic                         clk;
  logic [NumCores-1:0]          lk_valid;
  logic [NumCores-1:0][2:0]     lk_page;
  logic [NumCores-1:0][1:0]     lk_ctx;
  miss_id_t [NumCores-1:0]      lk_miss;
  logic [NumCores-1:0]          prm_valid;
  logic [NumCores-1:0]          prm_touch;
  logic [NumCores-1:0][2:0]     prm_page;
  level_e [NumCores-1:0]        prm_level;
  logic [NumCores-1:0][2:0]     prm_tags;
  level_e [NumCores-1:0]        prm_vs_level;
  logic [NumCores-1:0]          prm_vs_bare;
  logic [NumCores-1:0][1:0]     prm_ppn;
  logic [NumCores-1:0]          prm_set;
  way_t [NumCores-1:0]          prm_way;
  logic [NumCores-1:0][4:0]     prm_epoch_offset;
  logic                         inv_valid;
  logic                         inv_last;
  scope_kind_e                  inv_kind;
  logic [2:0]                   inv_page;
  logic [2:0]                   inv_tags;
  logic                         ack_ready;
  scope_kind_e                  fence_kind;
  logic [2:0]                   fence_page;
  logic [2:0]                   fence_tags;
  epoch_t                       fence_epoch;

  gdt_fence_slice_fv u_harness (
    .clk_i             (clk),
    .lk_valid_i        (lk_valid),
    .lk_page_i         (lk_page),
    .lk_ctx_i          (lk_ctx),
    .lk_miss_i         (lk_miss),
    .prm_valid_i       (prm_valid),
    .prm_touch_i       (prm_touch),
    .prm_page_i        (prm_page),
    .prm_level_i       (prm_level),
    .prm_tags_i        (prm_tags),
    .prm_vs_level_i    (prm_vs_level),
    .prm_vs_bare_i     (prm_vs_bare),
    .prm_ppn_i         (prm_ppn),
    .prm_set_i         (prm_set),
    .prm_way_i         (prm_way),
    .prm_epoch_offset_i(prm_epoch_offset),
    .inv_valid_i       (inv_valid),
    .inv_last_i        (inv_last),
    .inv_kind_i        (inv_kind),
    .inv_page_i        (inv_page),
    .inv_tags_i        (inv_tags),
    .ack_ready_i       (ack_ready),
    .fence_kind_i      (fence_kind),
    .fence_page_i      (fence_page),
    .fence_tags_i      (fence_tags),
    .fence_epoch_i     (fence_epoch)
  );

  `include "gdt_fv_driver.svh"

  int unsigned cycle;
  int unsigned marked_before;
  int unsigned hits_after;
  int unsigned marked_after;
  int unsigned meet;
  logic [NumCores-1:0]      marked_filled;
  logic [NumCores-1:0][2:0] marked_page;
  logic [NumCores-1:0][1:0] marked_ctx;
  logic                     marked_answer;

  // The last scope of a group waits for the previous acknowledgment
  always @(negedge clk) begin
    for (int c = 0; c < NumCores; c++) begin
      lk_valid[c] = chance(40);
      lk_page[c]  = chance(50) ? fence_page : 3'($urandom);
      lk_ctx[c]   = 2'($urandom);
      lk_miss[c]  = miss_id_t'($urandom);
      begin
        prm_valid[c]        = chance(30);
        prm_touch[c]        = chance(30);
        prm_page[c]         = chance(50) ? fence_page : 3'($urandom);
        prm_level[c]        = chance(70) ? Level4K : (chance(50) ? Level2M : Level1G);
        prm_tags[c]         = 3'($urandom);
        prm_vs_level[c]     = chance(50) ? Level2M : (chance(50) ? Level1G : prm_level[c]);
        prm_vs_bare[c]      = chance(10);
        prm_ppn[c]          = 2'($urandom);
        prm_set[c]          = 1'($urandom);
        prm_way[c]          = way_t'($urandom);
        prm_epoch_offset[c] = chance(50) ? 5'd16 : 5'($urandom_range(31));
      end
    end
    inv_valid = chance(1) && int'(u_harness.flit_epoch) <= int'(fence_epoch) + 100;
    // S goes down while lookups are in the pipeline, now and then
    if (u_harness.flit_epoch == fence_epoch) inv_valid = (lk_valid != '0) && chance(20);
    inv_last  = chance(50) && !u_harness.ack_open_q;
    inv_kind  = scope_kind_e'($urandom_range(int'(ScopeGpa)));
    inv_page  = 3'($urandom);
    inv_tags  = 3'($urandom);
    ack_ready = chance(60);
  end

  // With +MEET, a core that has recorded a marked fill while E waits stops
  // filling, so the few ways keep the entry, and looks it up. E goes down
  // right after a marked hit when a lookup of a marked entry was admitted
  // four cycles before, so that lookup has passed the filter check and
  // answers once S is applied. It waits while a sweep runs, because a sweep
  // holds lookups back, and guest address scopes sweep too. A core whose
  // entry brings no hit within 64 cycles fills again.
  int unsigned meet_wait [NumCores];
  logic [3:0]  marked_admits;  // newest in bit 0

  always @(negedge clk) begin
    #1;
    if (meet != 0 && u_harness.rst_ni && !u_harness.applied_q &&
        u_harness.flit_epoch == fence_epoch) begin
      for (int c = 0; c < NumCores; c++) begin
        if (marked_filled[c]) begin
          prm_valid[c] = 1'b0;
          lk_valid[c]  = 1'b1;
          lk_page[c]   = marked_page[c];
          lk_ctx[c]    = marked_ctx[c];
        end
      end
      inv_valid = marked_answer && marked_admits[3] && !u_harness.sweep_busy;
    end
  end

  always @(posedge clk) begin
    for (int c = 0; c < NumCores; c++) begin
      if (u_harness.prm_valid[c] && u_harness.prm_ready[c] &&
          u_harness.prm[c].kind == PromoFill && u_harness.marked(u_harness.prm[c].entry)) begin
        marked_filled[c] <= 1'b1;
        marked_page[c]   <= u_harness.prm[c].entry.vpn[2:0];
        marked_ctx[c]    <= {u_harness.prm[c].entry.virt, u_harness.prm[c].entry.asid[0]};
        meet_wait[c]     <= 0;
      end else if (marked_filled[c] && u_harness.flit_epoch == fence_epoch) begin
        meet_wait[c] <= meet_wait[c] + 1;
        if (meet_wait[c] >= 64) marked_filled[c] <= 1'b0;
      end
    end
    marked_answer <= u_harness.answer_marked;
    marked_admits <= {marked_admits[2:0], u_harness.flit_epoch == fence_epoch &&
                      (marked_filled & lk_valid & u_harness.lk_ready) != '0};
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (u_harness.rst_ni && !u_harness.applied_q && u_harness.answer_marked) begin
      marked_before <= marked_before + 1;
    end
    if (u_harness.rst_ni && u_harness.applied_q && u_harness.rsp_valid && u_harness.rsp.hit) begin
      hits_after <= hits_after + 1;
    end
  end

  // counted mid-cycle, where the values match what the cover samples at the
  // next edge
  always @(negedge clk) begin
    if (u_harness.rst_ni && u_harness.applied_q && u_harness.answer_marked) marked_after++;
  end

  initial begin
    cycle         = 0;
    marked_before = 0;
    hits_after    = 0;
    marked_after  = 0;
    marked_filled = '0;
    marked_answer = 1'b0;
    marked_admits = '0;
    meet_wait     = '{default: 0};
    prm_valid     = '0;
    if (!$value$plusargs("MEET=%d", meet)) meet = 0;
    fence_kind    = scope_kind_e'($urandom_range(int'(ScopeAddrAsid)));
    fence_page    = 3'($urandom);
    fence_tags    = 3'($urandom);
    fence_epoch   = epoch_t'($urandom_range(40, 20));
    wait (cycle == SimCycles);
    $display("fence epoch %0d: %0d marked hits before it, %0d hits after it",
             fence_epoch, marked_before, hits_after);
    if (!u_harness.applied_q) $error("the fence was never applied");
    if (hits_after == 0) $error("no hit was answered after the fence");
    if (meet != 0 && marked_after == 0) $error("no marked hit was answered after the fence");
    $display("TEST PASSED");
    $finish;
  end

endmodule
`endif
