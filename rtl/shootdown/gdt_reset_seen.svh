// The flops behind a reset are known only once an edge has found it low: a
// reset net that starts low at power-up gives the simulator no edge, and the
// port reset can hold a random value for its first edges. The checks of
// reset start after that edge.
bit reset_seen;

initial reset_seen = 1'b0;

always @(posedge clk_i) if (rst_ni === 1'b0) reset_seen <= 1'b1;
