// Fill pipeline of an L2 slice. A fill reads the row of its set one cycle
// after issue, checks it for overlapping entries of the same context in the
// next, and writes the whole row back in the third with the new entry in
// its victim way: the overlapping way, else the first free way, else PLRU.
// A fill that finds its own entry therefore writes it in place, and the
// slice touches that way's PLRU as a lookup hit's touch would. The slice may
// still drop the fill in its write cycle.
module gdt_slice_fill
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter gdt_cfg_t    Cfg      = ReleaseCfg,
  parameter int unsigned SetWidth = 8,
  parameter int unsigned RowBits  = 512
) (
  input  logic                                         clk_i,
  input  logic                                         rst_ni,
  // queue head and issue
  input  logic                                         issue_i,
  input  tlb_entry_t                                   entry_i,
  input  epoch_t                                       epoch_i,
  input  logic       [      SetWidth-1:0]              set_i,
  output logic                                         blocked_o,
  // row read, one cycle after issue
  output logic                                         read_o,
  output logic       [      SetWidth-1:0]              read_set_o,
  // duplicate check, two cycles after issue, on the set's state of that cycle
  output logic       [      SetWidth-1:0]              check_set_o,
  input  logic       [Cfg.SliceBanks-1:0][RowBits-1:0] bank_rdata_i,
  input  logic       [ Cfg.SliceWays-1:0]              check_valid_i,
  input  logic       [               2:0]              check_plru_i,
  // row write, three cycles after issue, unless dropped
  output logic                                         write_valid_o,
  output tlb_entry_t                                   write_entry_o,
  output epoch_t                                       write_epoch_o,
  output logic       [      SetWidth-1:0]              write_set_o,
  output logic       [       RowBits-1:0]              write_row_o,
  output way_t                                         write_way_o,
  output logic       [ Cfg.SliceWays-1:0]              write_clear_o,
  output logic                                         busy_o
);

  localparam int unsigned Banks = Cfg.SliceBanks;
  localparam int unsigned Ways = Cfg.SliceWays;
  localparam int unsigned BankWidth = (Banks > 1) ? $clog2(Banks) : 1;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [Ways-1:0] way_mask_t;
  typedef logic [RowBits-1:0] row_data_t;

  typedef struct packed {
    logic       valid;
    tlb_entry_t entry;
    epoch_t     epoch;
    set_t       set;
  } stage_t;

  typedef struct packed {
    tlb_entry_t entry;
    epoch_t     epoch;
    set_t       set;
    way_mask_t  duplicates;
    way_mask_t  valid;
    logic [2:0] plru;
    row_data_t  row;
  } write_t;

  function automatic tlb_entry_t way_entry(row_data_t row, int unsigned way);
    return slice_unpack(slice_entry_t'(row[way*SliceEntryWidth+:SliceEntryWidth]));
  endfunction

  stage_t                  read_q;
  stage_t                  check_q;
  logic       [Banks-1:0]  check_bank_q;
  logic                    write_q;
  write_t                  write_d;
  write_t                  write_data_q;
  way_t                    victim;
  row_data_t               row;

  // A second fill to a set waits until the first has written its row, so it
  // reads the row with the first fill in it.
  assign blocked_o = (read_q.valid && read_q.set == set_i) ||
                     (check_q.valid && check_q.set == set_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q  <= '0;
      check_q <= '0;
      write_q <= 1'b0;
    end else begin
      read_q  <= issue_i ? '{1'b1, entry_i, epoch_i, set_i} : '0;
      check_q <= read_q;
      write_q <= check_q.valid;
    end
  end

  always_ff @(posedge clk_i) begin
    check_bank_q <= Banks'(1) << read_q.set[BankWidth-1:0];
  end

  assign read_o      = read_q.valid;
  assign read_set_o  = read_q.set;
  assign check_set_o = check_q.set;

  // duplicate check
  always_comb begin
    write_d       = '0;
    write_d.entry = check_q.entry;
    write_d.epoch = check_q.epoch;
    write_d.set   = check_q.set;
    write_d.valid = check_valid_i;
    write_d.plru  = check_plru_i;
    for (int b = 0; b < Banks; b++) begin
      if (check_bank_q[b]) write_d.row = write_d.row | bank_rdata_i[b];
    end
    for (int w = 0; w < Ways; w++) begin
      write_d.duplicates[w] = check_valid_i[w] &&
        entry_overlap(way_entry(write_d.row, w), check_q.entry);
    end
  end

  always_ff @(posedge clk_i) begin
    write_data_q <= write_d;
  end

  // victim and row, with the PLRU bits of the slice (bit 0 picks the half)
  always_comb begin
    victim = write_data_q.plru[0] ? {1'b1, write_data_q.plru[2]} : {1'b0, write_data_q.plru[1]};
    for (int w = Ways - 1; w >= 0; w--) begin
      if (!write_data_q.valid[w]) victim = way_t'(w);
    end
    for (int w = Ways - 1; w >= 0; w--) begin
      if (write_data_q.duplicates[w]) victim = way_t'(w);
    end
    row = write_data_q.row;
    for (int w = 0; w < Ways; w++) begin
      if (way_t'(w) == victim) begin
        row[w*SliceEntryWidth+:SliceEntryWidth] = slice_pack(write_data_q.entry);
      end
    end
  end

  assign write_valid_o = write_q;
  assign write_entry_o = write_data_q.entry;
  assign write_epoch_o = write_data_q.epoch;
  assign write_set_o   = write_data_q.set;
  assign write_row_o   = row;
  assign write_way_o   = victim;
  assign write_clear_o = write_data_q.duplicates & ~(way_mask_t'(1) << victim);
  assign busy_o        = read_q.valid || check_q.valid || write_q;

`ifndef SYNTHESIS
  a_not_blocked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue_i |-> !blocked_o);
  a_read_after_write :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q.valid && check_q.valid |-> read_q.set != check_q.set);
  a_read_after_write_2 :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    read_q.valid && write_q |-> read_q.set != write_data_q.set);
`endif

endmodule
