// Port reset: asserted at a clock edge, released together with the reset
module gdt_rst_port (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic [1:0] live_q;

  // Both flops are set while rst_ni is high, and every edge that finds it low
  // shifts in a zero. rst_ni falls at any time, so the first flop can go
  // metastable at the edge after the fall. The second takes its value a cycle
  // later, and its own set is removed while its input is still high, so only
  // a settled value reaches the ports' outputs and clears.
  always_ff @(posedge clk_i or posedge rst_ni) begin
    if (rst_ni) live_q <= 2'b11;
    else live_q <= {live_q[0], 1'b0};
  end

  assign rst_no = live_q[1];

`ifndef SYNTHESIS
  a_released_with_reset :
  assert property (@(posedge clk_i) rst_ni |-> rst_no);
`endif

endmodule
