// Oldest waiter slot in a mask, from the waiters' age matrix
module gdt_miss_oldest #(
  parameter int unsigned Width      = 16,
  parameter int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic                          rst_ni,    // for the check only
  input  logic [Width-1:0]              mask_i,
  input  logic [Width-1:0][Width-1:0]   older_i,   // [i][j]: slot i is older than slot j
  output logic                          found_o,
  output logic [IndexWidth-1:0]         index_o
);

  logic [Width-1:0] oldest;

  always_comb begin
    index_o = '0;
    for (int unsigned w = 0; w < Width; w++) begin
      logic beaten;
      beaten = 1'b0;
      for (int unsigned j = 0; j < Width; j++) begin
        if (j != w && mask_i[j] && older_i[j][w]) beaten = 1'b1;
      end
      oldest[w] = mask_i[w] && !beaten;
    end
    for (int unsigned w = 0; w < Width; w++) begin
      if (oldest[w]) index_o = index_o | IndexWidth'(w);
    end
  end

  assign found_o = |mask_i;

`ifndef SYNTHESIS
  // Inputs hold any value until the first reset, so the check waits for it.
  a_one_oldest : assert final (!rst_ni || $isunknown({rst_ni, mask_i, older_i}) ||
                               ($onehot0(oldest) && ((mask_i == '0) || $onehot(oldest))));
`endif

endmodule
