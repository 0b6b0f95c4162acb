// Bank reservation of an L2 slice. Every bank cycle is booked ahead in one
// table: a lookup books its three probe reads when it is admitted at P1, an
// address probe its three reads and a fill its read and write, and the
// sweep reads every bank left free. While a sweep runs, lookups keep to one
// window in every twenty cycles and maintenance to the sweep phases. We
// decide maintenance and the banks left to lookups one cycle ahead, once for
// each possible admission, so this cycle's grant only selects the result.
module gdt_slice_book
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter  gdt_cfg_t    Cfg        = ReleaseCfg,
  parameter  int unsigned Slots      = 2,
  parameter  int unsigned PhaseWidth = 5,
  localparam int unsigned NumCores   = Cfg.NumCores,
  localparam int unsigned Ways       = Cfg.SliceWays,
  localparam int unsigned Banks      = Cfg.SliceBanks,
  localparam int unsigned Depth      = Cfg.SliceSets / Banks,
  localparam int unsigned SetWidth   = (Cfg.SliceSets > 1) ? $clog2(Cfg.SliceSets) : 1,
  localparam int unsigned BankWidth  = (Banks > 1) ? $clog2(Banks) : 1,
  localparam int unsigned RowWidth   = (Depth > 1) ? $clog2(Depth) : 1,
  localparam int unsigned RowBits    = Ways * SliceEntryWidth
) (
  input logic clk_i,
  input logic rst_ni,

  // lookups at P1, and the admitted one at P2
  input  logic       [NumCores-1:0] lk_valid_i,
  output logic       [NumCores-1:0] lk_ready_o,
  input  slice_req_t [NumCores-1:0] lk_req_i,
  input  logic                      shared_ids_i,
  output logic                      admit_o,
  output logic                      lookup_valid_o,
  output slice_req_t                lookup_req_o,
  output logic                      lookup_shared_o,
  output logic       [SetWidth-1:0] lookup_set_4k_o,
  output logic       [SetWidth-1:0] lookup_set_2m_o,
  output logic       [SetWidth-1:0] lookup_set_1g_o,

  // sweep and address probes of the filter, now and in the next cycle
  input  logic                    sweep_run_i,
  input  logic                    sweep_run_next_i,
  input  logic   [PhaseWidth-1:0] phase_i,
  input  scope_t [     Slots-1:0] slot_scope_i,
  input  logic   [     Slots-1:0] probe_pick_i,
  input  logic   [     Slots-1:0] probe_pick_next_i,
  output logic                    probe_go_o,
  output logic   [  SetWidth-1:0] probe_set_4k_o,
  output logic   [  SetWidth-1:0] probe_set_2m_o,
  output logic   [  SetWidth-1:0] probe_set_1g_o,

  // head of the fill queue, now and in the next cycle
  input  logic                fill_valid_i,
  input  logic                fill_blocked_i,
  input  logic [SetWidth-1:0] fill_set_i,
  input  logic                fill_valid_next_i,
  input  logic                fill_blocked_next_i,
  input  logic [SetWidth-1:0] fill_set_next_i,
  output logic                fill_go_o,

  // bank use in this cycle
  output logic [Banks-1:0] booked_o,
  output logic [Banks-1:0] sweep_read_o
);

  localparam int unsigned SweepActive = 16;

  `include "gdt_slice_functions.svh"

  // Maintenance of one cycle, and the banks it leaves to a lookup admitted
  // in that cycle at P2, P3 and P4
  typedef struct packed {
    logic             probe_go;
    logic             fill_go;
    bank_mask_t [3:1] taken;
  } plan_t;

  logic                                 sweep_run;
  logic      [PhaseWidth-1:0]           phase;
  bank_mask_t [2:0]                     maint_book_q;
  bank_mask_t [1:0]                     p3_book_q;
  bank_mask_t                           p4_book_q;
  bank_mask_t [2:0]                     book;
  logic      [NumCores-1:0][NumCores-1:0] prio_q;
  logic      [NumCores-1:0][NumCores-1:0] prio_d;
  logic      [NumCores-1:0]             enable_q;
  lookup_t   [NumCores-1:0]             presented_q;
  logic      [NumCores-1:0]             grant_q;
  lookup_t                              p2;
  plan_t                                plan_q;
  set_t                                 probe_set_4k_q;
  set_t                                 probe_set_2m_q;
  set_t                                 probe_set_1g_q;

  assign sweep_run = sweep_run_i;
  assign phase     = phase_i;

  // ---------------------------------------------------------------------------
  // Sweep windows
  // ---------------------------------------------------------------------------
  // The phase repeats every twenty cycles. While a sweep runs, the sweep and
  // maintenance own phases 0 to 15, and lookups own phases 16 to 19.
  logic [4:0] phase_active;
  logic [3:0] sweep_phase_active;

  always_comb begin
    for (int k = 0; k <= 4; k++) begin
      int unsigned ahead;
      ahead = int'(phase) + k;
      if (ahead >= 20) ahead = ahead - 20;
      phase_active[k] = (ahead < SweepActive);
    end
  end

  assign sweep_phase_active = sweep_run ? phase_active[3:0] : '0;

  logic [3:1] maint_window_next;
  assign maint_window_next = sweep_run_next_i ? phase_active[4:2] : 3'b111;

  // ---------------------------------------------------------------------------
  // Maintenance of this cycle, decided in the cycle before
  // ---------------------------------------------------------------------------
  logic       probe_go;
  logic       fill_go;
  bank_mask_t [3:1] maint_book;

  assign probe_go = plan_q.probe_go;
  assign fill_go  = plan_q.fill_go;

  always_comb begin
    maint_book = '0;
    if (probe_go) begin
      maint_book[1] = bank_bit(probe_set_4k_q);
      maint_book[2] = bank_bit(probe_set_2m_q);
      maint_book[3] = bank_bit(probe_set_1g_q);
    end else if (fill_go) begin
      maint_book[1] = bank_bit(fill_set_i);
      maint_book[3] = bank_bit(fill_set_i);
    end
  end

  // ---------------------------------------------------------------------------
  // P1: admission
  // ---------------------------------------------------------------------------
  set_t [NumCores-1:0] req_set_4k;
  set_t [NumCores-1:0] req_set_2m;
  set_t [NumCores-1:0] req_set_1g;
  logic [NumCores-1:0] fits;
  logic [NumCores-1:0] clear;
  logic [NumCores-1:0][NumCores-1:0] ahead;
  logic [NumCores-1:0] grant;
  logic [NumCores-1:0] enable_next;
  logic [NumCores-1:0] refused;
  logic                admit;
  logic                window_first_next;
  logic                window_second_next;

  // During a sweep a window admits one lookup, at phase 15 or 16 by the
  // core's parity. At phase 15 a core refused in the cycle before (due back
  // at 16) and ahead in order keeps the window for itself. The enable of each
  // core is registered, so the valids and the set hashes of a cycle meet only
  // the banks taken and the grant.
  assign window_first_next  = sweep_run_next_i && (phase == PhaseWidth'(SweepActive - 2));
  assign window_second_next = (phase == PhaseWidth'(SweepActive - 1));
  assign refused            = lk_valid_i & ~grant;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      enable_next[c] = !sweep_run_next_i || window_first_next || (window_second_next && !admit);
      if (window_first_next) begin
        for (int j = 0; j < NumCores; j++) begin
          if (j != c && refused[j] && prio_d[j][c]) enable_next[c] = 1'b0;
        end
      end
    end
  end

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      req_set_4k[c] = set_for_level(lk_req_i[c].vpn, Level4K);
      req_set_2m[c] = set_for_level(lk_req_i[c].vpn, Level2M);
      req_set_1g[c] = set_for_level(lk_req_i[c].vpn, Level1G);
      fits[c] = !plan_q.taken[1][bank_of(req_set_4k[c])] &&
                !plan_q.taken[2][bank_of(req_set_2m[c])] &&
                !plan_q.taken[3][bank_of(req_set_1g[c])];
      clear[c] = fits[c] && enable_q[c];
    end
  end

  // Least recently admitted core first. The valids come in last, so a grant
  // is the core's valid and an AND-OR-invert of the other valids.
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      for (int j = 0; j < NumCores; j++) begin
        ahead[c][j] = (j != c) && clear[j] && prio_q[j][c];
      end
      grant[c] = lk_valid_i[c] && clear[c] && !(|(lk_valid_i & ahead[c]));
    end
  end

  assign admit      = rst_ni && (|grant);
  assign lk_ready_o = rst_ni ? grant : '0;

  // the admitted core goes behind every other
  always_comb begin
    prio_d = prio_q;
    for (int c = 0; c < NumCores; c++) begin
      if (grant[c]) begin
        for (int j = 0; j < NumCores; j++) begin
          if (j != c) begin
            prio_d[c][j] = 1'b0;
            prio_d[j][c] = 1'b1;
          end
        end
      end
    end
  end

  // Every presented lookup is registered, and the admitted one is picked at
  // P2 by the registered grant. The grant comes late in the cycle, and this
  // way it drives four flops instead of the select of a whole lookup. The
  // sharing bit of the control register is taken with the lookup, in its
  // admission cycle.
  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCores; c++) begin
      presented_q[c].valid      <= lk_valid_i[c];
      presented_q[c].req        <= lk_req_i[c];
      presented_q[c].shared_ids <= shared_ids_i;
      presented_q[c].set_4k     <= req_set_4k[c];
      presented_q[c].set_2m     <= req_set_2m[c];
      presented_q[c].set_1g     <= req_set_1g[c];
    end
  end

  always_comb begin
    p2 = '0;
    for (int c = 0; c < NumCores; c++) begin
      if (grant_q[c]) p2 = p2 | presented_q[c];
    end
  end

  assign lookup_valid_o      = p2.valid;
  assign lookup_req_o        = p2.req;
  assign lookup_shared_o     = p2.shared_ids;
  assign lookup_set_4k_o     = p2.set_4k;
  assign lookup_set_2m_o     = p2.set_2m;
  assign lookup_set_1g_o     = p2.set_1g;

  // ---------------------------------------------------------------------------
  // Plan of the next cycle
  // ---------------------------------------------------------------------------
  // A lookup admitted now reads its 2 MiB set in the next cycle's P1 + 1 and
  // its 1 GiB set in P1 + 2, which the next cycle's maintenance must avoid.
  // We plan once with no admission and once for each core's lookup.
  set_t [Slots-1:0] slot_set_4k;
  set_t [Slots-1:0] slot_set_2m;
  set_t [Slots-1:0] slot_set_1g;
  set_t             probe_set_4k_next;
  set_t             probe_set_2m_next;
  set_t             probe_set_1g_next;
  bank_mask_t       booked_next_1;
  bank_mask_t       booked_next_2;
  plan_t [NumCores:0] plans;
  plan_t            plan_next;

  // A slot is picked only once its scope has stayed one cycle, so the sets
  // of this cycle's scopes are the sets of the next cycle's pick.
  always_comb begin
    probe_set_4k_next = '0;
    probe_set_2m_next = '0;
    probe_set_1g_next = '0;
    for (int k = 0; k < Slots; k++) begin
      slot_set_4k[k] = set_for_level(slot_scope_i[k].vpn, Level4K);
      slot_set_2m[k] = set_for_level(slot_scope_i[k].vpn, Level2M);
      slot_set_1g[k] = set_for_level(slot_scope_i[k].vpn, Level1G);
      if (probe_pick_next_i[k]) begin
        probe_set_4k_next = probe_set_4k_next | slot_set_4k[k];
        probe_set_2m_next = probe_set_2m_next | slot_set_2m[k];
        probe_set_1g_next = probe_set_1g_next | slot_set_1g[k];
      end
    end
  end

  // bank use one and two cycles after the next, without this cycle's lookup
  assign booked_next_1 = maint_book_q[2] | maint_book[2] | (p2.valid ? bank_bit(p2.set_1g) : '0);
  assign booked_next_2 = maint_book[3];

  // address probe first, then the head fill
  always_comb begin
    for (int v = 0; v <= NumCores; v++) begin
      bank_mask_t booked_1;
      bank_mask_t booked_2;
      booked_1 = booked_next_1;
      booked_2 = booked_next_2;
      if (v < NumCores) begin
        booked_1 = booked_1 | bank_bit(req_set_2m[v]);
        booked_2 = booked_2 | bank_bit(req_set_1g[v]);
      end

      plans[v].probe_go = (|probe_pick_next_i) && !booked_1[bank_of(probe_set_4k_next)] &&
                          !booked_2[bank_of(probe_set_2m_next)] && &maint_window_next[3:1];
      plans[v].fill_go  = !plans[v].probe_go && fill_valid_next_i && !fill_blocked_next_i &&
                          maint_window_next[1] && maint_window_next[3] &&
                          !booked_1[bank_of(fill_set_next_i)];

      plans[v].taken[1] = booked_1;
      plans[v].taken[2] = booked_2;
      plans[v].taken[3] = '0;
      if (plans[v].probe_go) begin
        plans[v].taken[1] = booked_1 | bank_bit(probe_set_4k_next);
        plans[v].taken[2] = booked_2 | bank_bit(probe_set_2m_next);
        plans[v].taken[3] = bank_bit(probe_set_1g_next);
      end else if (plans[v].fill_go) begin
        plans[v].taken[1] = booked_1 | bank_bit(fill_set_next_i);
        plans[v].taken[3] = bank_bit(fill_set_next_i);
      end
    end
  end

  // the grant selects one plan, as an AND-OR of one-hot terms
  always_comb begin
    plan_next = (|grant) ? '0 : plans[NumCores];
    for (int c = 0; c < NumCores; c++) begin
      plan_next = plan_next | (grant[c] ? plans[c] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumCores; i++) begin
        for (int j = 0; j < NumCores; j++) prio_q[i][j] <= (i < j);
      end
      enable_q   <= '1;
      grant_q    <= '0;
      maint_book_q <= '0;
      p3_book_q    <= '0;
      p4_book_q    <= '0;
      plan_q       <= '0;
      probe_set_4k_q <= '0;
      probe_set_2m_q <= '0;
      probe_set_1g_q <= '0;
    end else begin
      prio_q     <= prio_d;
      enable_q   <= enable_next;
      grant_q    <= grant;
      maint_book_q[0] <= maint_book_q[1] | maint_book[1];
      maint_book_q[1] <= maint_book_q[2] | maint_book[2];
      maint_book_q[2] <= maint_book[3];
      p3_book_q[0]    <= p2.valid ? bank_bit(p2.set_2m) : '0;
      p3_book_q[1]    <= p2.valid ? bank_bit(p2.set_1g) : '0;
      p4_book_q       <= p3_book_q[1];
      plan_q          <= plan_next;
      probe_set_4k_q  <= probe_set_4k_next;
      probe_set_2m_q  <= probe_set_2m_next;
      probe_set_1g_q  <= probe_set_1g_next;
    end
  end

  // Bank use of this cycle and the next two. The table flops hold only
  // maintenance, and the reads of admitted lookups are added from the P2 to
  // P4 registers, so the late grant reaches no table flop.
  always_comb begin
    book[0] = maint_book_q[0] | p3_book_q[0] | p4_book_q;
    book[1] = maint_book_q[1] | p3_book_q[1];
    book[2] = maint_book_q[2];
    if (p2.valid) begin
      book[0] = book[0] | bank_bit(p2.set_4k);
      book[1] = book[1] | bank_bit(p2.set_2m);
      book[2] = book[2] | bank_bit(p2.set_1g);
    end
  end

  // ---------------------------------------------------------------------------
  // Sweep reads take every unbooked bank in their phases
  // ---------------------------------------------------------------------------
  assign sweep_read_o = sweep_phase_active[0] ? ~book[0] : '0;
  assign booked_o     = book[0];

  assign admit_o        = admit;
  assign probe_go_o     = probe_go;
  assign probe_set_4k_o = probe_set_4k_q;
  assign probe_set_2m_o = probe_set_2m_q;
  assign probe_set_1g_o = probe_set_1g_q;
  assign fill_go_o      = fill_go;

`ifndef SYNTHESIS
  logic [NumCores-1:0] refused_q;
  logic                admitted_q;
  logic                window_open;
  logic                window_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q  <= '0;
      admitted_q <= 1'b0;
    end else begin
      refused_q  <= refused;
      admitted_q <= admit;
    end
  end

  assign window_first = (phase == PhaseWidth'(SweepActive - 1));
  assign window_open  = !sweep_run || window_first ||
                        (phase == PhaseWidth'(SweepActive) && !admitted_q);

  // the registered enable is the one this cycle's window and order give
  for (genvar c = 0; c < NumCores; c++) begin : g_enable_check
    logic held_back;
    always_comb begin
      held_back = 1'b0;
      for (int j = 0; j < NumCores; j++) begin
        if (j != c && refused_q[j] && prio_q[j][c]) held_back = 1'b1;
      end
    end
    a_enable_ahead :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      enable_q[c] == (window_open && !(sweep_run && window_first && held_back)));
  end

  a_one_admit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(lk_ready_o));
  a_admit_presented :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lk_ready_o & ~lk_valid_i) == '0);
  a_one_granted :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    grant_q
  ) && (|grant_q) == admitted_q);

  // lookups keep out of sweep phases
  a_lookup_in_window :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    admit && sweep_run |-> !(|sweep_phase_active[3:1]));

  // no maintenance holds the bank of an admitted lookup's P2 read
  a_lookup_unshared :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    lookup_valid_o |-> maint_book_q[0][bank_of(
    lookup_set_4k_o
  )] == 1'b0);

  // maintenance takes only free cycles, and one kind at a time
  a_probe_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_go |-> !book[1][bank_of(
    probe_set_4k_q
  )] && !book[2][bank_of(
    probe_set_2m_q
  )]);
  a_fill_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_go |-> !probe_go && !book[1][bank_of(
    fill_set_i
  )]);
  a_sweep_unbooked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sweep_read_o & book[0]) == '0);

  // The plan made in the cycle before is the one this cycle's tables give:
  // the address probe first, then the head fill, in maintenance phases only.
  logic [3:1] maint_window;
  logic       probe_fits_now;
  logic       probe_go_now;
  logic       fill_go_now;
  set_t       probe_set_4k_now;
  set_t       probe_set_2m_now;
  set_t       probe_set_1g_now;

  always_comb begin
    probe_set_4k_now = '0;
    probe_set_2m_now = '0;
    probe_set_1g_now = '0;
    for (int k = 0; k < Slots; k++) begin
      if (probe_pick_i[k]) begin
        probe_set_4k_now = probe_set_4k_now | set_for_level(slot_scope_i[k].vpn, Level4K);
        probe_set_2m_now = probe_set_2m_now | set_for_level(slot_scope_i[k].vpn, Level2M);
        probe_set_1g_now = probe_set_1g_now | set_for_level(slot_scope_i[k].vpn, Level1G);
      end
    end
  end

  assign maint_window   = sweep_run ? sweep_phase_active[3:1] : 3'b111;
  assign probe_fits_now = !book[1][bank_of(probe_set_4k_now)] && !book[2][bank_of(probe_set_2m_now)];
  assign probe_go_now   = (|probe_pick_i) && probe_fits_now && &maint_window[3:1];
  assign fill_go_now    = !probe_go_now && fill_valid_i && !fill_blocked_i &&
                          maint_window[1] && maint_window[3] && !book[1][bank_of(fill_set_i)];

  a_plan_maintenance :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_go == probe_go_now && fill_go == fill_go_now);
  a_plan_probe_sets :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_go |-> probe_set_4k_q == probe_set_4k_now && probe_set_2m_q == probe_set_2m_now &&
    probe_set_1g_q == probe_set_1g_now);
  a_plan_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    plan_q.taken[1] == (book[1] | maint_book[1]) && plan_q.taken[2] == (book[2] | maint_book[2]) &&
    plan_q.taken[3] == maint_book[3]);
`endif

endmodule
