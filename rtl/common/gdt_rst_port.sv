// Port reset: asserted at a clock edge, released together with the reset
module gdt_rst_port (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic live_q;

  // Set while rst_ni is high and cleared only by a clock edge that finds it
  // low, so the logic behind it leaves reset with the cluster but enters it
  // only at an edge. An edge close to the fall of rst_ni may miss it, and the
  // next one catches it.
  always_ff @(posedge clk_i or posedge rst_ni) begin
    if (rst_ni) live_q <= 1'b1;
    else live_q <= 1'b0;
  end

  assign rst_no = live_q;

endmodule
