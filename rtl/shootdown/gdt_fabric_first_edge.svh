// A reset net that starts low at power-up gives the simulator no edge, so the
// flops behind it clear only at the first clock edge: the checks of reset
// start at the second.
bit first_edge_seen;

initial first_edge_seen = 1'b0;

always @(posedge clk_i) first_edge_seen <= 1'b1;
