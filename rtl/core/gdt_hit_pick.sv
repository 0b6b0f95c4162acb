// T+1 pick of the lowest usable hit of a fully associative array. The entry
// is read out and registered in T+1, so a write at the end of that cycle
// cannot change the answer of a lookup compared in it.
module gdt_hit_pick
  import gdt_pkg::*;
#(
  parameter int unsigned Entries = 16
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic       [Entries-1:0] usable_i,
  input  logic       [Entries-1:0] perm_good_i,
  input  tlb_entry_t               entry_i      [Entries],
  output logic                     hit_o,
  output logic                     hit_perm_ok_o,
  output tlb_entry_t               hit_entry_o
);

  logic [Entries-1:0] select;
  logic [Entries-1:0] select_q;
  logic               hit_perm_ok_q;
  tlb_entry_t         select_entry;
  tlb_entry_t         hit_entry_q;

  // lowest usable hit
  always_comb begin
    logic found;
    found = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      select[i] = usable_i[i] && !found;
      found     = found || usable_i[i];
    end
  end

  always_comb begin
    select_entry = '0;
    for (int i = 0; i < Entries; i++) begin
      select_entry = select_entry | (select[i] ? entry_i[i] : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      select_q      <= '0;
      hit_perm_ok_q <= 1'b0;
    end else begin
      select_q      <= select;
      hit_perm_ok_q <= |(select & perm_good_i);
    end
  end

  always_ff @(posedge clk_i) begin
    hit_entry_q <= select_entry;
  end

  assign hit_o         = |select_q;
  assign hit_perm_ok_o = hit_perm_ok_q;
  assign hit_entry_o   = hit_entry_q;

`ifndef SYNTHESIS
  a_one_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(select_q));
`endif

endmodule
