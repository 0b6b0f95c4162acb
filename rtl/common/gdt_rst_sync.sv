// Reset synchronizer: asynchronous assertion, synchronous deassertion
module gdt_rst_sync #(
  parameter int unsigned Stages = 2
) (
  input  logic clk_i,
  input  logic rst_ni,
  input  logic ready_i,
  output logic rst_no
);

  logic [Stages-1:0] sync_q;

  // The first stage takes a one only once ready_i has been seen high, and
  // keeps it until the next reset. A short pulse on rst_ni is stretched
  // until the logic that enters reset at clock edges is in reset, so the
  // release never meets an assertion that is still on its way.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) sync_q <= '0;
    else sync_q <= {sync_q[Stages-2:0], sync_q[0] | ready_i};
  end

  assign rst_no = sync_q[Stages-1];

endmodule
