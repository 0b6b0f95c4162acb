// Index of the set bit of a one-hot vector, zero when no bit is set
module gdt_onehot_index #(
  parameter int unsigned Width      = 8,
  parameter int unsigned IndexWidth = (Width > 1) ? $clog2(Width) : 1
) (
  input  logic [     Width-1:0] onehot_i,
  output logic [IndexWidth-1:0] index_o
);

  // Each index bit ORs the input bits whose position has that bit set, so a
  // one-hot input takes one OR tree per index bit and no priority chain.
  always_comb begin
    for (int unsigned b = 0; b < IndexWidth; b++) begin
      logic [Width-1:0] has_bit;
      for (int unsigned w = 0; w < Width; w++) has_bit[w] = onehot_i[w] && ((w >> b) & 1) != 0;
      index_o[b] = |has_bit;
    end
  end

endmodule
