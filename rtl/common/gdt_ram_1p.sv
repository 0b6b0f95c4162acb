// One-port RAM with synchronous read, mapped to the PDK macro in synthesis
module gdt_ram_1p #(
  parameter int unsigned Depth     = 64,
  parameter int unsigned Width     = 512,
  parameter int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input  logic                 clk_i,
  input  logic                 ce_i,
  input  logic                 we_i,
  input  logic [AddrWidth-1:0] addr_i,
  input  logic [    Width-1:0] wdata_i,
  output logic [    Width-1:0] rdata_o
);

`ifdef SYNTHESIS

  localparam int unsigned MacroDepth = 64;
  localparam int unsigned MacroWidth = 256;
  localparam int unsigned Macros = Width / MacroWidth;

  if (Depth != MacroDepth || Width % MacroWidth != 0 || AddrWidth != 6) begin : g_bad_shape
    $error("gdt_ram_1p maps only to 64-deep rows of whole 256-bit macros");
  end

  for (genvar m = 0; m < Macros; m++) begin : g_macro
    fakeram7_64x256 u_macro (
      .clk    (clk_i),
      .ce_in  (ce_i),
      .we_in  (we_i),
      .addr_in(addr_i),
      .wd_in  (wdata_i[m*MacroWidth+:MacroWidth]),
      .rd_out (rdata_o[m*MacroWidth+:MacroWidth])
    );
  end

`else

  logic [Width-1:0] mem_q[Depth];
  logic [Width-1:0] rdata_q;

  // Data read in the cycle of a write is not defined by the macro, so the
  // output keeps its previous value then.
  always_ff @(posedge clk_i) begin
    if (ce_i && we_i) begin
      mem_q[addr_i] <= wdata_i;
    end else if (ce_i) begin
      rdata_q <= mem_q[addr_i];
    end
  end

  assign rdata_o = rdata_q;

  a_addr_in_range :
  assert property (@(posedge clk_i) ce_i |-> int'(addr_i) < Depth);

`endif

endmodule
