// Oldest waiter slot in a mask, from the waiters' age matrix
module gdt_miss_oldest #(
  parameter int unsigned Width      = 16,
  parameter int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic                             rst_ni,    // for the check only
  input  logic [     Width-1:0]            mask_i,
  input  logic [     Width-1:0][Width-1:0] older_i,   // [i][j]: slot i is older than slot j
  output logic                             found_o,
  output logic [     Width-1:0]            oldest_o,
  output logic [IndexWidth-1:0]            index_o
);

  logic [Width-1:0] oldest;

  always_comb begin
    for (int unsigned w = 0; w < Width; w++) begin
      logic [Width-1:0] beats;
      for (int unsigned j = 0; j < Width; j++) begin
        beats[j] = (j != w) && mask_i[j] && older_i[j][w];
      end
      oldest[w] = mask_i[w] && !(|beats);
    end
  end

  gdt_onehot_index #(
    .Width     (Width),
    .IndexWidth(IndexWidth)
  ) u_index (
    .onehot_i(oldest),
    .index_o (index_o)
  );

  assign found_o  = |mask_i;
  assign oldest_o = oldest;

`ifndef SYNTHESIS
  logic checked;
  logic pick_masked;
  logic pick_beaten;

  // Inputs hold any value until the first reset, so the checks wait for it.
  assign checked = rst_ni && !$isunknown({rst_ni, mask_i, older_i});

  always_comb begin
    pick_masked = mask_i[index_o];
    pick_beaten = 1'b0;
    for (int unsigned j = 0; j < Width; j++) begin
      if (IndexWidth'(j) != index_o && mask_i[j] && older_i[j][index_o]) pick_beaten = 1'b1;
    end
  end

  a_one_oldest :
  assert final (!checked || ($onehot0(oldest) && ((mask_i == '0) || $onehot(oldest))));
  a_pick_in_mask :
  assert final (!checked || !found_o || pick_masked);
  a_none_older :
  assert final (!checked || !found_o || !pick_beaten);
`endif

endmodule
