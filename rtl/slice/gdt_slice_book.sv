// Bank reservation of an L2 slice. Every bank cycle is booked ahead in one
// table: a lookup books its three probe reads when it is admitted at P1, an
// address probe its three reads and a fill its read and write, and the
// sweep reads every bank left free. While a sweep runs, lookups keep to one
// window in every twenty cycles and maintenance to the sweep phases.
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

  // sweep and address probes of the filter
  input  logic                    sweep_run_i,
  input  logic   [PhaseWidth-1:0] phase_i,
  input  scope_t [     Slots-1:0] slot_scope_i,
  input  logic   [     Slots-1:0] probe_pick_i,
  output logic                    probe_go_o,
  output logic   [  SetWidth-1:0] probe_set_4k_o,
  output logic   [  SetWidth-1:0] probe_set_2m_o,
  output logic   [  SetWidth-1:0] probe_set_1g_o,

  // head of the fill queue
  input  logic                fill_valid_i,
  input  logic                fill_blocked_i,
  input  logic [SetWidth-1:0] fill_set_i,
  output logic                fill_go_o,

  // bank use in this cycle
  output logic [Banks-1:0] booked_o,
  output logic [Banks-1:0] sweep_read_o
);

  localparam int unsigned SweepActive = 16;

  `include "gdt_slice_functions.svh"

  logic                                 sweep_run;
  logic      [PhaseWidth-1:0]           phase;
  bank_mask_t [2:0]                     maint_book_q;
  bank_mask_t [1:0]                     p3_book_q;
  bank_mask_t                           p4_book_q;
  bank_mask_t [2:0]                     book;
  logic      [NumCores-1:0][NumCores-1:0] prio_q;
  logic      [NumCores-1:0]             refused_q;
  logic                                 admitted_q;
  lookup_t   [NumCores-1:0]             presented_q;
  logic      [NumCores-1:0]             grant_q;
  lookup_t                              p2;

  assign sweep_run = sweep_run_i;
  assign phase     = phase_i;

  // ---------------------------------------------------------------------------
  // Sweep windows
  // ---------------------------------------------------------------------------
  // The phase repeats every twenty cycles. While a sweep runs, the sweep and
  // maintenance own phases 0 to 15, and lookups own phases 16 to 19.
  logic [3:0] sweep_phase_active;

  always_comb begin
    for (int k = 0; k <= 3; k++) begin
      int unsigned ahead;
      ahead = int'(phase) + k;
      if (ahead >= 20) ahead = ahead - 20;
      sweep_phase_active[k] = sweep_run && (ahead < SweepActive);
    end
  end

  logic [3:1] maint_window;
  assign maint_window = sweep_run ? sweep_phase_active[3:1] : 3'b111;

  // ---------------------------------------------------------------------------
  // Maintenance booking: address probe first, then the head fill
  // ---------------------------------------------------------------------------
  set_t       probe_set_4k;
  set_t       probe_set_2m;
  set_t       probe_set_1g;
  logic       probe_go;
  logic       fill_go;
  bank_mask_t [3:1] maint_book;

  // The sets of both slots are hashed into flops, and a probe starts only
  // once they hold its scope.
  set_t [Slots-1:0] slot_set_4k_q;
  set_t [Slots-1:0] slot_set_2m_q;
  set_t [Slots-1:0] slot_set_1g_q;
  logic [Slots-1:0] probe_fits;

  always_ff @(posedge clk_i) begin
    for (int k = 0; k < Slots; k++) begin
      slot_set_4k_q[k] <= set_for_level(slot_scope_i[k].vpn, Level4K);
      slot_set_2m_q[k] <= set_for_level(slot_scope_i[k].vpn, Level2M);
      slot_set_1g_q[k] <= set_for_level(slot_scope_i[k].vpn, Level1G);
    end
  end

  always_comb begin
    probe_set_4k = '0;
    probe_set_2m = '0;
    probe_set_1g = '0;
    for (int k = 0; k < Slots; k++) begin
      probe_fits[k] = !book[1][bank_of(slot_set_4k_q[k])] && !book[2][bank_of(slot_set_2m_q[k])];
      if (probe_pick_i[k]) begin
        probe_set_4k = probe_set_4k | slot_set_4k_q[k];
        probe_set_2m = probe_set_2m | slot_set_2m_q[k];
        probe_set_1g = probe_set_1g | slot_set_1g_q[k];
      end
    end
  end

  assign probe_go = (|(probe_pick_i & probe_fits)) && &maint_window[3:1];

  assign fill_go = !probe_go && fill_valid_i && !fill_blocked_i &&
                   maint_window[1] && maint_window[3] && !book[1][bank_of(fill_set_i)];

  always_comb begin
    maint_book = '0;
    if (probe_go) begin
      maint_book[1] = bank_bit(probe_set_4k);
      maint_book[2] = bank_bit(probe_set_2m);
      maint_book[3] = bank_bit(probe_set_1g);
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
  logic [NumCores-1:0] candidate;
  logic [NumCores-1:0] grant;
  logic                admit;
  logic                window_open;
  logic                window_first;

  // During a sweep a window admits one lookup, at phase 15 or 16 by the
  // core's parity. At phase 15 a core refused last cycle (due back at 16)
  // and ahead in order keeps the window for itself.
  assign window_first = (phase == PhaseWidth'(SweepActive - 1));
  assign window_open  = !sweep_run || window_first ||
                        (phase == PhaseWidth'(SweepActive) && !admitted_q);

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      req_set_4k[c] = set_for_level(lk_req_i[c].vpn, Level4K);
      req_set_2m[c] = set_for_level(lk_req_i[c].vpn, Level2M);
      req_set_1g[c] = set_for_level(lk_req_i[c].vpn, Level1G);
      fits[c] = !(book[1][bank_of(req_set_4k[c])] || maint_book[1][bank_of(req_set_4k[c])]) &&
                !(book[2][bank_of(req_set_2m[c])] || maint_book[2][bank_of(req_set_2m[c])]) &&
                !maint_book[3][bank_of(req_set_1g[c])];
      candidate[c] = lk_valid_i[c] && fits[c] && window_open;
      if (sweep_run && window_first) begin
        for (int j = 0; j < NumCores; j++) begin
          if (j != c && refused_q[j] && prio_q[j][c]) candidate[c] = 1'b0;
        end
      end
    end
  end

  // least recently admitted core first
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      grant[c] = candidate[c];
      for (int j = 0; j < NumCores; j++) begin
        if (j != c && candidate[j] && prio_q[j][c]) grant[c] = 1'b0;
      end
    end
  end

  assign admit      = rst_ni && (|grant);
  assign lk_ready_o = rst_ni ? grant : '0;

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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < NumCores; i++) begin
        for (int j = 0; j < NumCores; j++) prio_q[i][j] <= (i < j);
      end
      refused_q  <= '0;
      admitted_q <= 1'b0;
      grant_q    <= '0;
      maint_book_q <= '0;
      p3_book_q    <= '0;
      p4_book_q    <= '0;
    end else begin
      for (int c = 0; c < NumCores; c++) begin
        if (grant[c]) begin
          for (int j = 0; j < NumCores; j++) begin
            if (j != c) begin
              prio_q[c][j] <= 1'b0;
              prio_q[j][c] <= 1'b1;
            end
          end
        end
      end
      refused_q  <= lk_valid_i & ~grant;
      admitted_q <= admit;
      grant_q    <= grant;
      maint_book_q[0] <= maint_book_q[1] | maint_book[1];
      maint_book_q[1] <= maint_book_q[2] | maint_book[2];
      maint_book_q[2] <= maint_book[3];
      p3_book_q[0]    <= p2.valid ? bank_bit(p2.set_2m) : '0;
      p3_book_q[1]    <= p2.valid ? bank_bit(p2.set_1g) : '0;
      p4_book_q       <= p3_book_q[1];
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
  assign probe_set_4k_o = probe_set_4k;
  assign probe_set_2m_o = probe_set_2m;
  assign probe_set_1g_o = probe_set_1g;
  assign fill_go_o      = fill_go;

`ifndef SYNTHESIS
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
    probe_set_4k
  )] && !book[2][bank_of(
    probe_set_2m
  )]);
  a_fill_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_go |-> !probe_go && !book[1][bank_of(
    fill_set_i
  )]);
  a_sweep_unbooked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (sweep_read_o & book[0]) == '0);
`endif

endmodule
