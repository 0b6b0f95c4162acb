// Random driver clock and draw
initial clk = 1'b0;
always #5 clk = ~clk;

function automatic logic chance(int unsigned pct);
  return ($urandom_range(99) < pct);
endfunction
