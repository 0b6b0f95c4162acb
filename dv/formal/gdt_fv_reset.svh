// Harness reset: one cycle in the proof, two in the simulator
logic rst_ni;

`ifdef FORMAL
initial rst_ni = 1'b0;
always @(posedge clk_i) rst_ni <= 1'b1;
`else
initial begin
  rst_ni = 1'b0;
  repeat (2) @(posedge clk_i);
  rst_ni <= 1'b1;
end
`endif
