// RAM wrapper for the proofs. The wrapper's synthesis branch maps to PDK
// macros, which the proof tools cannot read, so the slice proof reads this
// behavioural model of the same ports and read timing instead.
module gdt_ram_1p #(
  parameter int unsigned Depth     = 64,
  parameter int unsigned Width     = 512,
  parameter int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 ce_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [Width-1:0]     wdata_i,
  output logic [Width-1:0]     rdata_o
);

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // a read in the cycle of a write keeps the previous output
  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end else if (ce_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

endmodule
