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
  input  logic     [Cfg.NumCores-1:0] prm_valid_i,
  output logic     [Cfg.NumCores-1:0] prm_ready_o,
  input  promo_t   [Cfg.NumCores-1:0] prm_i,
  // touch applied in this cycle
  output logic                        touch_valid_o,
  output set_idx_t                    touch_set_o,
  output way_t                        touch_way_o,
  // head of the fill queue
  output logic                        fill_valid_o,
  input  logic                        fill_pop_i,
  output promo_t                      fill_o,
  output logic     [    SetWidth-1:0] fill_set_o,
  input  logic                        fill_busy_i
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned IdxWidth = $clog2(NumCores > 1 ? NumCores : 2);

  typedef struct packed {
    promo_t                record;
    logic [SetWidth-1:0]   set;
  } queued_t;

  logic [NumCores-1:0] grant;
  logic [IdxWidth-1:0] grant_idx;
  logic                take;
  logic                held_q;
  promo_t              held_rec_q;
  logic                held_stale;
  logic                held_touch;
  logic                touch_ready;
  logic                held_leaves;
  logic                queue_ready;
  queued_t             queue_in;
  queued_t             queue_out;
  // the queue depth is not needed, only its ready
  /* verilator lint_off UNUSEDSIGNAL */
  logic [$clog2(QueueDepth+1)-1:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  gdt_rr_arb #(
    .N(NumCores)
  ) u_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (prm_valid_i),
    .advance_i  (take),
    .grant_o    (grant),
    .grant_idx_o(grant_idx)
  );

  // The record is judged a cycle after it is taken, so the path from the
  // core ports ends at the holding register.
  assign held_stale  = epoch_stale(held_rec_q.epoch, epoch_i);
  assign held_touch  = (held_rec_q.kind == PromoTouch);
  assign touch_ready = !fill_valid_o && !fill_busy_i;
  assign held_leaves = held_q && (held_stale || (held_touch ? touch_ready : queue_ready));
  assign take        = rst_ni && (|grant) && (!held_q || held_leaves);
  assign prm_ready_o = take ? grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q <= 1'b0;
    end else if (take) begin
      held_q <= 1'b1;
    end else if (held_leaves) begin
      held_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) held_rec_q <= prm_i[grant_idx];
  end

  assign touch_valid_o = held_q && held_touch && !held_stale && touch_ready;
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

  gdt_fifo #(
    .data_t(queued_t),
    .Depth (QueueDepth)
  ) u_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .flush_i     (1'b0),
    .push_valid_i(held_q && !held_touch && !held_stale && queue_ready),
    .push_ready_o(queue_ready),
    .push_data_i (queue_in),
    .pop_valid_o (fill_valid_o),
    .pop_ready_i (fill_pop_i),
    .pop_data_o  (queue_out),
    .count_o     (queue_count)
  );

  assign fill_o     = queue_out.record;
  assign fill_set_o = queue_out.set;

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
`endif

endmodule
