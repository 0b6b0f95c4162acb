// Round-robin arbiter, fair among requesters, grant in the request cycle
module gdt_rr_arb #(
  parameter int unsigned N = 4
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic [                    N-1:0] req_i,
  input  logic                             advance_i,   // the grant was taken this cycle
  output logic [                    N-1:0] grant_o,
  output logic [$clog2(N > 1 ? N : 2)-1:0] grant_idx_o
);

  localparam int unsigned IdxWidth = $clog2(N > 1 ? N : 2);

  logic [N-1:0] mask_q;
  logic [N-1:0] masked;
  logic [N-1:0] pick_masked;
  logic [N-1:0] pick_all;

  assign masked = req_i & mask_q;

  // lowest set bit, above the last grant first
  assign pick_masked = masked & ~(masked - 1'b1);
  assign pick_all    = req_i & ~(req_i - 1'b1);
  assign grant_o     = (masked != '0) ? pick_masked : pick_all;

  always_comb begin
    grant_idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (grant_o[i]) grant_idx_o = IdxWidth'(i);
    end
  end

  // bits above the granted one stay eligible first next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '1;
    end else if (advance_i && (grant_o != '0)) begin
      mask_q <= ~((grant_o << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  a_onehot_grant :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  a_grant_requested :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~req_i) == '0);
`endif

endmodule
