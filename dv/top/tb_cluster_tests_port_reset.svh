// Reset asserted again in the first cycle the ports run

  // The bench clock is ten whole units long, so a fall 100 ps before an
  // edge, about a twentieth of a 533 MHz cycle, is placed one unit before
  // it, the closest the bench can get. Only there may the fall count as too
  // close to the edge, and the outputs go low one edge later.
  localparam int unsigned PortResetLate = ClockPeriod - 1;

  bit     port_reset_watch;
  longint port_reset_fall_time;
  longint port_reset_moves [$];  // changes of the APB and fabric outputs
  longint port_reset_loud [$];   // a core or AXI valid or ready not low

  function automatic bit port_reset_quiet();
    return core_req_ready === '0 && core_hit_valid === '0 && core_refill_valid === '0 &&
           axi_if.aw_valid === 1'b0 && axi_if.w_valid === 1'b0 && axi_if.ar_valid === 1'b0 &&
           axi_if.r_ready === 1'b0 && axi_if.b_ready === 1'b0;
  endfunction

  // apb_pready_o, fabric_tx_valid_o, fabric_rx_ready_o
  function automatic logic [0:2] port_reset_levels();
    return {apb_if.pready, fabric_tx_valid, fabric_rx_ready};
  endfunction

  function automatic string port_reset_name(int i);
    return i == 0 ? "apb_pready_o" : (i == 1 ? "fabric_tx_valid_o" : "fabric_rx_ready_o");
  endfunction

  function automatic string port_reset_state();
    return $sformatf("pready %b tx_valid %b rx_ready %b, core ready %b hit %b refill %b, AXI aw %b w %b ar %b rready %b bready %b",
                     apb_if.pready, fabric_tx_valid, fabric_rx_ready, core_req_ready, core_hit_valid,
                     core_refill_valid, axi_if.aw_valid, axi_if.w_valid, axi_if.ar_valid,
                     axi_if.r_ready, axi_if.b_ready);
  endfunction

  always @(apb_if.pready or apb_if.prdata or apb_if.pslverr or fabric_tx_valid or fabric_tx_data or
           fabric_rx_ready)
    if (port_reset_watch) port_reset_moves.push_back(longint'($time));

  always @(core_req_ready or core_hit_valid or core_refill_valid or axi_if.aw_valid or
           axi_if.w_valid or axi_if.ar_valid or axi_if.r_ready or axi_if.b_ready)
    if (port_reset_watch && !port_reset_quiet()) port_reset_loud.push_back(longint'($time));

  task automatic port_reset_until(longint moment);
    if (moment < $time) $fatal(1, "port_reset_until: time %0d has passed", moment);
    #(moment - $time);
  endtask

  // Called one unit after an edge with rst_ni low. rst_ni rises one unit
  // before the next edge, E0, so E0 is the first edge that sees it high, and
  // every port must start at E1. Returns at E1 plus one unit.
  task automatic port_reset_rise(string what, output longint first_edge);
    longint edge0 = $time - 1 + ClockPeriod;
    if (($time - 1) % ClockPeriod != ClockRise || rst_ni !== 1'b0)
      $fatal(1, "%s: port_reset_rise called at time %0d", what, $time);

    port_reset_until(edge0 - 1);
    rst_ni     = 1'b1;
    rise_cycle = cycle;
    env.note_reset();

    // still in reset after E0
    port_reset_until(edge0 + 1);
    if (port_reset_levels() !== 3'b000 || !port_reset_quiet())
      fail($sformatf("%s: ports started at E0, the first edge after rst_ni rose: %s", what,
                     port_reset_state()));

    // started after E1
    first_edge = edge0 + ClockPeriod;
    port_reset_until(first_edge + 1);
    if (core_req_ready !== '1 || fabric_rx_ready !== 1'b1 || axi_if.r_ready !== 1'b1 ||
        axi_if.b_ready !== 1'b1)
      fail($sformatf("%s: ports not started at E1, the second edge after rst_ni rose: %s", what,
                     port_reset_state()));
  endtask

  // rst_ni falls `delay` units after E1 and stays low for `held` edges. The
  // outputs that were high after E1 must still be high after E2, and all
  // must be low after E3, or after E4 for a fall one unit before E2. Returns
  // one unit after the last edge in reset.
  task automatic port_reset_fall(int round, longint first_edge, int delay, int held,
                                 ref int late_rounds);
    logic [0:2] started  = port_reset_levels();
    int         low_at [3] = '{-1, -1, -1};
    int         deadline = delay == PortResetLate ? 4 : 3;
    string      what = $sformatf("round %0d, rst_ni falling %0d/%0d after E1", round, delay,
                                 ClockPeriod);

    port_reset_until(first_edge + delay);
    port_reset_moves.delete();
    port_reset_loud.delete();
    port_reset_watch     = 1;
    port_reset_fall_time = $time;
    rst_ni               = 1'b0;
    env.reset_models();

    // core and AXI ports at once
    #1;
    if (!port_reset_quiet())
      fail($sformatf("%s: core or AXI port not quiet one unit after the fall: %s", what,
                     port_reset_state()));

    // edges E2 to E(held + 1) see rst_ni low
    for (int k = 2; k <= held + 1; k++) begin
      logic [0:2] levels;
      port_reset_until(first_edge + (k - 1) * ClockPeriod + 1);
      levels = port_reset_levels();
      if (!port_reset_quiet())
        fail($sformatf("%s: core or AXI port not quiet after E%0d: %s", what, k, port_reset_state()));
      for (int i = 0; i < 3; i++) begin
        if (k == 2 && started[i] === 1'b1 && levels[i] !== 1'b1)
          fail($sformatf("%s: %s went low at E2, the first edge after the fall (%s)", what,
                         port_reset_name(i), port_reset_state()));
        if ((k >= deadline || low_at[i] >= 0) && levels[i] !== 1'b0)
          fail($sformatf("%s: %s is %b after E%0d, expected low from E%0d (%s)", what,
                         port_reset_name(i), levels[i], k, low_at[i] >= 0 ? low_at[i] : deadline,
                         port_reset_state()));
        if (levels[i] === 1'b0 && low_at[i] < 0 && started[i] === 1'b1) low_at[i] = k;
      end
    end

    if (low_at[0] == 4 || low_at[1] == 4 || low_at[2] == 4) late_rounds++;
    begin
      string line = "";
      for (int i = 0; i < 3; i++)
        line = {line, $sformatf(", %s %s", port_reset_name(i),
                                started[i] === 1'b1 ? $sformatf("low from E%0d", low_at[i]) :
                                                      "low before the fall")};
      $display("%0d: %s, %0d edges in reset%s", cycle, what, held, line);
    end
  endtask

  // After the ports start again: the APB and fabric outputs changed only at
  // rising edges, and the core and AXI ports stayed quiet
  task automatic port_reset_settle(string what, longint first_edge);
    port_reset_watch = 0;
    foreach (port_reset_moves[i])
      if (port_reset_moves[i] % ClockPeriod != ClockRise) begin
        fail($sformatf("%s: APB or fabric output changed %0d units after rst_ni fell, between edges",
                       what, port_reset_moves[i] - port_reset_fall_time));
        break;
      end
    foreach (port_reset_loud[i])
      if (port_reset_loud[i] > port_reset_fall_time && port_reset_loud[i] < first_edge) begin
        fail($sformatf("%s: core or AXI valid or ready high %0d units after rst_ni fell, before the ports started",
                       what, port_reset_loud[i] - port_reset_fall_time));
        break;
      end
  endtask

  task automatic test_reset_after_start();
    int          delays [$];
    int          late_rounds = 0;
    longint      first_edge;
    tb_instr     first [Cores];
    tb_instr     later [$];
    logic [31:0] data;
    logic        error;
    int          access_cycles = 0;

    if ($time != ClockRise + 1 || rst_ni !== 1'b0)
      $fatal(1, "reset_after_start must begin one unit after the first edge, in reset");
    build_tables(8, 0);
    env.reset_models();

    // power-up, with rst_ni low from time zero for six edges
    for (int k = 1; k <= 6; k++) begin
      if (!port_reset_quiet())
        fail($sformatf("power-up: core or AXI port not quiet after edge %0d: %s", k,
                       port_reset_state()));
      if (k >= 2 && port_reset_levels() !== 3'b000)
        fail($sformatf("power-up: APB or fabric output not low after edge %0d: %s", k,
                       port_reset_state()));
      if (k < 6) tick();
    end
    port_reset_rise("power-up", first_edge);

    // the fall one unit before E2 first, then at every unit of the cycle, twice
    delays.push_back(PortResetLate);
    for (int pass = 0; pass < 2; pass++)
      for (int delay = 1; delay < ClockPeriod; delay++) delays.push_back(delay);

    foreach (delays[round]) begin
      string what = $sformatf("round %0d", round);
      port_reset_fall(round, first_edge, delays[round], $urandom_range(6, 2), late_rounds);
      if (round == delays.size() - 1)
        for (int c = 0; c < Cores; c++)
          first[c] = env.cores[c].alloc_mem(env.cores[c].pages[c].va, AccLoad);
      port_reset_rise(what, first_edge);
      port_reset_settle(what, first_edge);
    end

    // ID read with its setup phase in the cycle after E1
    apb_if.psel    = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = 1'b0;
    apb_if.paddr   = RegId;
    apb_if.pstrb   = 4'h0;
    tick();
    apb_if.penable = 1'b1;
    do begin
      @(posedge clk);
      access_cycles++;
      if (access_cycles > 16) $fatal(1, "ID read after the last reset got no pready");
    end while (apb_if.pready !== 1'b1);
    data  = apb_if.prdata;
    error = apb_if.pslverr;
    #1;
    apb_idle();
    require(cycle == rise_cycle + 4,
            $sformatf("ID read after the last reset completed in cycle %0d after rst_ni rose, expected 4",
                      cycle - rise_cycle));
    require(data === 32'h4754_0101 && error === 1'b0,
            $sformatf("ID read after the last reset returned %h with PSLVERR %b", data, error));

    // loads presented in reset, then more traffic
    for (int c = 0; c < Cores; c++) begin
      wait_accepted(first[c], 20);
      require(first[c].accept_cycle == rise_cycle + 3,
              $sformatf("core %0d: first load accepted %0d cycles after rst_ni rose, expected 3", c,
                        first[c].accept_cycle - rise_cycle));
    end
    for (int c = 0; c < Cores; c++) begin
      later.push_back(env.cores[c].alloc_mem(env.cores[c].pages[c + 1].va + 64'h40, AccStore));
      later.push_back(env.cores[c].alloc_mem(env.cores[c].pages[c + 2].va + 64'h80, AccLoad));
      later.push_back(env.cores[c].alloc_mem(env.cores[c].pages[c].va + 64'h10, AccLoad));
    end
    for (int c = 0; c < Cores; c++) wait_done(first[c]);
    foreach (later[i]) wait_done(later[i]);
    drain(5000, 20);
    apb_expect(RegErrStatus, 32'h0, "ERR_STATUS after the resets");
    apb_expect(RegClusterMask, 32'h0, "CLUSTER_MASK after the resets");
    $display("%0d resets in the first cycle after the ports started, %0d with an output low only from E4",
             delays.size(), late_rounds);
  endtask

  task automatic run_port_reset_test(string name, output bit found);
    found = name == "reset_after_start";
    if (!found) return;
    port_start = 2;
    test_reset_after_start();
  endtask
