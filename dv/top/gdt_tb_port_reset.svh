// Reset window of the APB and fabric ports of one cluster, in bench cycles

// The ports take the fall of rst_ni through two flops, so pready, tx valid
// and rx ready go low at the second edge after the fall, or at the third
// when the fall comes too close to the first. The specification gives no
// width for "too close", so we take the half period before an edge. A bench
// samples each edge before it acts, so the outputs it samples at edge
// fall + 3 are the first that must be low (fall + 4 after a close fall).
class tb_port_reset;
  longint fall_cycle;       // last edge before rst_ni fell, 0 at power-up
  bit     fall_close;
  longint rise_cycle = -1;  // last edge before rst_ni rose
  bit     low = 1;

  // since: time from the last rising edge to the fall
  function void fall(longint since, longint half_period);
    fall_cycle = cycle;
    fall_close = since == 0 || since >= half_period;
    low        = 1;
  endfunction

  function void rise();
    rise_cycle = cycle;
    low        = 0;
  endfunction

  // The edge from which the cluster counts the two cycles to its start: the
  // rise, or the edge at which the APB and fabric outputs go low when the
  // pulse ended before it (the cluster stretches such a pulse). After a
  // close fall that edge may be either of two, so the latest start bounds
  // what a transfer can lose and the earliest bounds the quiet checks.
  function longint start_base(bit latest);
    longint low_edge = fall_cycle + (fall_close && latest ? 3 : 2);
    return rise_cycle > low_edge ? rise_cycle : low_edge;
  endfunction

  // From the first edge after the fall until the ports start. A transfer
  // that completes at such an edge is lost in the reset.
  function bit held(longint at);
    return at > fall_cycle && (low || at <= start_base(1) + 2);
  endfunction

  function bit quiet(longint at);
    return at > fall_cycle && (low || at <= start_base(0) + 2) &&
           at >= fall_cycle + (fall_close ? 4 : 3);
  endfunction
endclass
