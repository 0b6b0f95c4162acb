// Promotion intake of an L2 slice: one record per cycle, round robin among
// the cores, into a holding register. From there a touch is applied, a fill
// moves to a short queue, and a record of an older epoch is dropped. A fill
// that finds its entry touches it at its write, so a touch waits until every
// earlier fill has written, and the set's PLRU sees them in record order.
module gdt_slice_promo
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t    Cfg        = ReleaseCfg,
  parameter int unsigned SetWidth   = 8,
  parameter int unsigned QueueDepth = 4
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  epoch_t                      epoch_i,
  input  epoch_t                      epoch_next_i,
  input  logic     [Cfg.NumCores-1:0] prm_valid_i,
  output logic     [Cfg.NumCores-1:0] prm_ready_o,
  input  promo_t   [Cfg.NumCores-1:0] prm_i,
  // touch applied in this cycle
  output logic                        touch_valid_o,
  output set_idx_t                    touch_set_o,
  output way_t                        touch_way_o,
  // head of the fill queue, now and in the next cycle
  output logic                        fill_valid_o,
  output logic                        fill_valid_next_o,
  input  logic                        fill_pop_i,
  output promo_t                      fill_o,
  output logic     [    SetWidth-1:0] fill_set_o,
  output logic     [    SetWidth-1:0] fill_set_next_o,
  input  logic                        fill_busy_i,
  input  logic                        fill_busy_next_i
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned IdxWidth = $clog2(NumCores > 1 ? NumCores : 2);
  localparam int unsigned QueueCountWidth = $clog2(QueueDepth + 1);

  typedef struct packed {
    promo_t                record;
    logic [SetWidth-1:0]   set;
  } queued_t;

  logic [NumCores-1:0]   grant;
  logic [IdxWidth-1:0]   grant_idx;
  logic                  take;
  logic                  take_open_q;
  logic                  held_q;
  promo_t                held_rec_q;
  logic                  held_stale_q;
  logic                  held_touch;
  logic                  touch_ready;
  logic                  held_leaves;
  logic                  queue_ready;
  logic                  push;
  logic                  pop;
  queued_t               queue_in;
  queued_t [QueueDepth-1:0] queue_q;
  queued_t [QueueDepth-1:0] queue_d;
  logic [QueueCountWidth-1:0] count_q;
  logic [QueueCountWidth-1:0] count_d;

  // Round robin, the lowest core above the last grant first. Core j goes
  // ahead of core i when only j is above the last grant, or when both or
  // neither are and j is the lower. The order comes from flops, so the valids
  // meet only the last gates of the grant.
  logic [NumCores-1:0] above_q;

  function automatic logic ahead(logic [NumCores-1:0] above, int unsigned j, int unsigned i);
    return (above[j] && !above[i]) || (above[j] == above[i] && j < i);
  endfunction

  always_comb begin
    grant_idx = '0;
    for (int unsigned i = 0; i < NumCores; i++) begin
      grant[i] = prm_valid_i[i];
      for (int unsigned j = 0; j < NumCores; j++) begin
        if (j != i && prm_valid_i[j] && ahead(above_q, j, i)) grant[i] = 1'b0;
      end
      if (grant[i]) grant_idx = IdxWidth'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      above_q <= '1;
    end else if (take) begin
      for (int unsigned i = 0; i < NumCores; i++) begin
        above_q[i] <= 1'b0;
        for (int unsigned k = 0; k < i; k++) begin
          if (grant[k]) above_q[i] <= 1'b1;
        end
      end
    end
  end

  // The record is judged a cycle after it is taken, so the path from the
  // core ports ends at the holding register. Whether the holding register
  // can take a record is known a cycle ahead, so the ready is the grant of
  // this cycle's valids and one flop.
  assign held_touch  = (held_rec_q.kind == PromoTouch);
  assign touch_ready = !fill_valid_o && !fill_busy_i;
  assign held_leaves = held_q && (held_stale_q || (held_touch ? touch_ready : queue_ready));
  assign take        = rst_ni && (|grant) && take_open_q;
  assign prm_ready_o = (rst_ni && take_open_q) ? grant : '0;

  assign touch_valid_o = held_q && held_touch && !held_stale_q && touch_ready;
  assign touch_set_o   = held_rec_q.set;
  assign touch_way_o   = held_rec_q.way;

  // The home set of a fill goes into the queue with it, so the slice books
  // the head's bank without hashing in its admission path.
  always_comb begin
    queue_in        = '0;
    queue_in.record = held_rec_q;
    case (held_rec_q.entry.level)
      Level2M: queue_in.set = SetWidth'(set_hash_2m(held_rec_q.entry.vpn));
      Level1G: queue_in.set = SetWidth'(set_hash_1g(held_rec_q.entry.vpn));
      default: queue_in.set = SetWidth'(set_hash_4k(held_rec_q.entry.vpn));
    endcase
  end

  // ---------------------------------------------------------------------------
  // Fill queue, head in entry 0
  // ---------------------------------------------------------------------------
  assign queue_ready = (count_q != QueueCountWidth'(QueueDepth));
  assign push        = held_q && !held_touch && !held_stale_q && queue_ready;
  assign pop         = fill_pop_i && fill_valid_o;

  always_comb begin
    queue_d = queue_q;
    count_d = count_q;
    if (pop) begin
      for (int i = 0; i < QueueDepth - 1; i++) queue_d[i] = queue_q[i+1];
      count_d = count_d - 1'b1;
    end
    if (push) begin
      for (int i = 0; i < QueueDepth; i++) begin
        if (QueueCountWidth'(i) == count_d) queue_d[i] = queue_in;
      end
      count_d = count_d + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  always_ff @(posedge clk_i) begin
    queue_q <= queue_d;
  end

  assign fill_valid_o      = (count_q != '0);
  assign fill_o            = queue_q[0].record;
  assign fill_set_o        = queue_q[0].set;
  assign fill_valid_next_o = (count_d != '0);
  assign fill_set_next_o   = queue_d[0].set;

  // ---------------------------------------------------------------------------
  // Holding register, and its state one cycle ahead
  // ---------------------------------------------------------------------------
  logic   held_d;
  promo_t held_rec_d;
  logic   held_stale_d;
  logic   held_leaves_d;

  // Each core's record is judged against the next epoch before the grant
  // picks one, so the valids only select the result.
  logic [NumCores-1:0] offer_stale;
  logic [NumCores-1:0] offer_touch;
  logic                next_touch;
  logic                next_touch_ready;
  logic                next_queue_ready;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      offer_stale[c] = epoch_stale(prm_i[c].epoch, epoch_next_i);
      offer_touch[c] = (prm_i[c].kind == PromoTouch);
    end
  end

  assign next_touch_ready = (count_d == '0) && !fill_busy_next_i;
  assign next_queue_ready = (count_d != QueueCountWidth'(QueueDepth));

  always_comb begin
    held_d       = held_q;
    held_rec_d   = held_rec_q;
    held_stale_d = epoch_stale(held_rec_q.epoch, epoch_next_i);
    next_touch   = held_touch;
    if (take) begin
      held_d       = 1'b1;
      held_rec_d   = prm_i[grant_idx];
      held_stale_d = |(grant & offer_stale);
      next_touch   = |(grant & offer_touch);
    end else if (held_leaves) begin
      held_d = 1'b0;
    end
    held_leaves_d = held_d && (held_stale_d || (next_touch ? next_touch_ready : next_queue_ready));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_stale_q <= 1'b0;
      take_open_q  <= 1'b1;
    end else begin
      held_q       <= held_d;
      held_stale_q <= held_stale_d;
      take_open_q  <= !held_d || held_leaves_d;
    end
  end

  always_ff @(posedge clk_i) begin
    held_rec_q <= held_rec_d;
  end

`ifndef SYNTHESIS
  a_one_taken :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(prm_ready_o));
  a_taken_was_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (prm_ready_o & ~prm_valid_i) == '0);
  a_touch_after_fills :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    touch_valid_o |-> !fill_valid_o && !fill_busy_i);
  a_pop_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_pop_i |-> fill_valid_o);
  a_record_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    held_q && !held_leaves |=> held_q && $stable(
    held_rec_q
  ));
  a_grant_one :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
    grant
  ) && (|grant) == (|prm_valid_i));
  a_queue_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= QueueCountWidth'(QueueDepth));

  // the flops judged ahead agree with this cycle's state
  a_stale_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held_q |-> held_stale_q == epoch_stale(
    held_rec_q.epoch, epoch_i
  ));
  a_take_ahead :
  assert property (@(posedge clk_i) disable iff (!rst_ni) take_open_q == (!held_q || held_leaves));
`endif

endmodule
