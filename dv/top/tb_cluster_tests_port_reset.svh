// Resets at the port start, and short pulses on rst_ni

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

  // A read with its setup phase in the current cycle, which returns at the
  // edge that completes it
  task automatic port_reset_read(logic [ApbAddrWidth-1:0] addr, string what,
                                 output logic [31:0] data, output logic error);
    int access_cycles = 0;
    apb_if.psel    = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = 1'b0;
    apb_if.paddr   = addr;
    apb_if.pstrb   = 4'h0;
    tick();
    apb_if.penable = 1'b1;
    do begin
      @(posedge clk);
      access_cycles++;
      if (access_cycles > 16) $fatal(1, "%s: the read got no pready", what);
    end while (apb_if.pready !== 1'b1);
    data  = apb_if.prdata;
    error = apb_if.pslverr;
    #1;
    apb_idle();
  endtask

  task automatic test_reset_after_start();
    int          delays [$];
    int          late_rounds = 0;
    longint      first_edge;
    tb_instr     first [Cores];
    tb_instr     later [$];
    logic [31:0] data;
    logic        error;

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
    port_reset_read(RegId, "ID read after the last reset", data, error);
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

  // ---------------------------------------------------------------------------
  // Short pulses on rst_ni in mid-traffic
  // ---------------------------------------------------------------------------
  // Edges are counted from B, the last one before the fall. The cycle loop
  // samples rst_ni at the edges and would miss a pulse between two of them,
  // so the models sit out every pulse. They are reset at the fall and run
  // again two cycles before the ports start, as after any rise.
  typedef struct {
    int    fall;   // units after B
    int    width;  // units low
    string kind;
  } short_pulse_t;

  // The first pulse comes with core 0's epoch past 128. An epoch-order
  // assertion whose $past reached across it would compare the walker's epoch
  // from before the pulse with the core's cleared one and find it stale.
  localparam int unsigned ShortPulseEpoch = 130;

  localparam longint ShortPulseNever = 64'h7fff_ffff_ffff_ffff;

  function automatic short_pulse_t short_pulse(int fall, int width, string kind);
    short_pulse_t pulse;
    pulse.fall  = fall;
    pulse.width = width;
    pulse.kind  = kind;
    return pulse;
  endfunction

  // rst_ni rises on the way to `moment`, and the models run again at
  // `resume`, which never comes before the rise
  task automatic short_pulse_until(longint moment, longint rise_time, longint resume_time,
                                   ref bit risen, ref bit resumed);
    if (!risen && rise_time <= moment) begin
      port_reset_until(rise_time);
      rst_ni = 1'b1;
      risen  = 1;
    end
    if (!resumed && resume_time <= moment) begin
      port_reset_until(resume_time);
      rise_cycle = cycle;
      env.note_reset();
      loop_on = 1;
      resumed = 1;
    end
    port_reset_until(moment);
  endtask

  // What the cycle loop does in reset, done at the fall itself, because a
  // fall close to an edge leaves no time before it. The fabric inputs must
  // not change on an edge, as the port still takes flits up to the second.
  task automatic short_pulse_fall();
    loop_on = 0;
    rst_ni  = 1'b0;
    env.reset_models();
    env.axi.sample(1);
    env.ad_wait_sample(1);
    env.drive(1);
    probe_slices();
    fabric.drive_port(ClusterId, 1, fabric_tx_ready, fabric_rx_valid, fabric_rx_data);
    foreach (env.cores[c]) env.cores[c].random_on = 0;
  endtask

  // One pulse from `pulse.fall` units after B, with the outputs checked one
  // unit after every edge up to the start, then an APB read of a LOAD word
  // in the first cycle the port allows and a load on every core. The
  // outputs go low at B+2, or at B+3 after a fall that the bench's port
  // window takes as too close to B+1, and the ports start two cycles after
  // the later of that edge and the last edge before the rise. Returns the
  // start edge, as a cycle.
  task automatic short_pulse_round(int round, short_pulse_t pulse, int load_word,
                                   output tb_instr first [Cores], output longint start_cycle);
    longint      base = $time - 1;
    longint      base_cycle = cycle;
    longint      fall_time = base + pulse.fall;
    longint      rise_time = fall_time + pulse.width;
    longint      first_edge = base + ClockPeriod;
    longint      rise_edge = base + ClockPeriod * ((pulse.fall + pulse.width) / ClockPeriod);
    longint      low_edge = -1;
    longint      start_edge = ShortPulseNever;
    longint      resume_time = ShortPulseNever;
    bit          close;
    logic [0:2]  at_fall;
    logic [0:2]  after_first;
    bit          risen = 0;
    bit          resumed = 0;
    logic [31:0] data;
    logic        error;
    string       what = $sformatf("round %0d (%s, low from %0d to %0d units after B)", round,
                                  pulse.kind, pulse.fall, pulse.fall + pulse.width);

    if (base % ClockPeriod != ClockRise || pulse.fall < 1 || pulse.fall >= ClockPeriod ||
        (pulse.fall + pulse.width) % ClockPeriod == 0)
      $fatal(1, "%s: a pulse must start and end between edges", what);

    // fall
    port_reset_until(fall_time);
    port_reset_moves.delete();
    port_reset_loud.delete();
    port_reset_watch     = 1;
    port_reset_fall_time = $time;
    at_fall              = port_reset_levels();
    short_pulse_fall();
    for (int c = 0; c < Cores; c++)
      first[c] = env.cores[c].alloc_mem(env.cores[c].pages[24 + round % 8].va + 64'(8 * c), AccLoad);

    short_pulse_until(fall_time + 1, rise_time, resume_time, risen, resumed);
    close = port_window.fall_close;
    if (!port_reset_quiet())
      fail($sformatf("%s: core or AXI port not quiet one unit after the fall: %s", what,
                     port_reset_state()));

    // every edge from B+1 to the start
    for (longint clock_edge = first_edge; clock_edge <= start_edge; clock_edge += ClockPeriod) begin
      logic [0:2] levels;
      longint     k = (clock_edge - base) / ClockPeriod;
      short_pulse_until(clock_edge + 1, rise_time, resume_time, risen, resumed);
      levels = port_reset_levels();

      // The fabric receiver may refuse an address flit at any edge, so only
      // PREADY and the transmit valid must hold at B+1
      if (clock_edge == first_edge) begin
        after_first = levels;
        for (int i = 0; i < 2; i++)
          if (at_fall[i] === 1'b1 && levels[i] !== 1'b1)
            fail($sformatf("%s: %s went low at B+1, the first edge after the fall (%s)", what,
                           port_reset_name(i), port_reset_state()));
      end

      // the edge at which the outputs go low, and with it the start
      if (low_edge < 0 && clock_edge > first_edge) begin
        if (levels === 3'b000) begin
          if (clock_edge == first_edge + ClockPeriod && after_first === 3'b000)
            fail($sformatf("%s: the APB and fabric outputs were all low after B+1, so the edge at which they go low cannot be seen",
                           what));
          low_edge = clock_edge;
        end else if (!close || clock_edge > first_edge + ClockPeriod) begin
          fail($sformatf("%s: APB and fabric outputs not low after B+%0d: %s", what, k,
                         port_reset_state()));
          low_edge = clock_edge;
        end
        if (low_edge >= 0) begin
          start_edge  = (low_edge > rise_edge ? low_edge : rise_edge) + 2 * ClockPeriod;
          resume_time = start_edge - 2 * ClockPeriod + 1;
          if (resume_time < rise_time) resume_time = rise_time;
          // the bench's window assumed B+3 for a close fall
          if (low_edge == first_edge + ClockPeriod) port_window.fall_close = 0;
          short_pulse_until(clock_edge + 1, rise_time, resume_time, risen, resumed);
        end
      end

      if (clock_edge < start_edge && !port_reset_quiet())
        fail($sformatf("%s: core or AXI port not quiet after B+%0d, before the start: %s", what, k,
                       port_reset_state()));
      if (low_edge >= 0 && clock_edge > low_edge && clock_edge < start_edge && levels !== 3'b000)
        fail($sformatf("%s: APB and fabric outputs not low after B+%0d, before the start at B+%0d: %s",
                       what, k, (start_edge - base) / ClockPeriod, port_reset_state()));
      if (clock_edge == start_edge &&
          (core_req_ready !== '1 || fabric_rx_ready !== 1'b1 || axi_if.r_ready !== 1'b1 ||
           axi_if.b_ready !== 1'b1))
        fail($sformatf("%s: ports not started at B+%0d: %s", what, k, port_reset_state()));
    end
    start_cycle = base_cycle + (start_edge - base) / ClockPeriod;
    if (rise_cycle + 2 != start_cycle)
      $fatal(1, "%s: the models ran again in cycle %0d, two before the start is %0d", what,
             rise_cycle, start_cycle - 2);
    port_reset_settle(what, start_edge);
    $display("%0d: %s, %0d edges low, outputs low from B+%0d, ports start at B+%0d", cycle, what,
             (pulse.fall + pulse.width) / ClockPeriod, (low_edge - base) / ClockPeriod,
             (start_edge - base) / ClockPeriod);

    // LOAD word with its setup phase in the cycle after the start
    port_reset_read(reg_load(load_word), $sformatf("%s: first APB read", what), data, error);
    require(cycle == start_cycle + 2,
            $sformatf("%s: first APB read completed %0d cycles after the start, expected 2", what,
                      cycle - start_cycle));
    require(data === load_reset_word(load_word) && error === 1'b0,
            $sformatf("%s: LOAD_%0d read %h with PSLVERR %b after the pulse, expected its reset value %h",
                      what, load_word, data, error, load_reset_word(load_word)));
  endtask

  // Remote address fences for pages that no core maps, which restart no walk
  function automatic void short_pulse_remote(int count);
    repeat (count) begin
      scope_t scope = '0;
      scope.kind = ScopeAddr;
      scope.vpn  = vpn_t'((64'h0000_5000_0000_0000 + 64'($urandom_range(4095)) * 64'h1000) >> 12);
      void'(fabric.peer_fence(FabricPeerIds[$urandom_range(2)], ClusterId, scope));
    end
  endfunction

  // Address fences from every core, not broadcast, so that each takes one
  // trip of the tree, and a remote one every 16 cycles, until core 0's epoch
  // has passed ShortPulseEpoch. A core gets its fences once its ROB is
  // empty, because a trap still due from its traffic would squash them.
  task automatic short_pulse_epochs();
    longint start = cycle;
    bit     loaded [Cores];
    apb_write(RegCtrl, 32'h0, 4'h1);
    foreach (env.cores[c]) env.cores[c].random_on = 0;
    while (core_epoch(0) < ShortPulseEpoch) begin
      if (cycle - start > 2000)
        $fatal(1, "core 0's epoch is %0d after %0d cycles of fences", core_epoch(0), cycle - start);
      foreach (env.cores[c])
        if (!loaded[c] && env.cores[c].rob_q.size() == 0) begin
          for (int i = 0; i < 40; i++)
            void'(env.cores[c].alloc_fence(0, env.cores[c].pages[i % 24].va, 0, env.asids[c]));
          loaded[c] = 1;
        end
      if ((cycle - start) % 16 == 0) short_pulse_remote(1);
      tick();
    end
    $display("%0d: core 0's epoch is %0d after %0d cycles of fences", cycle, core_epoch(0),
             cycle - start);
  endtask

  // Each pulse comes a few cycles after a fence of the last core was
  // accepted, with remote fences queued at the fabric port. Afterwards the
  // cluster must answer loads, stores and a fence, and the fabric is enabled
  // again for the next round.
  task automatic test_reset_short_pulse();
    short_pulse_t pulses [$];
    int           fenced = 0;
    int           held = 0;
    int           old_epoch = 0;
    fabric.late_ack_pct = 10;
    fabric_setup(0);
    axi_latency(5, 20, 90, 5);

    pulses.push_back(short_pulse(1, 2, "between edges"));
    pulses.push_back(short_pulse(4, 3, "between edges"));
    pulses.push_back(short_pulse(6, 1, "between edges"));
    pulses.push_back(short_pulse(8, 1, "between edges"));
    pulses.push_back(short_pulse(2, 7, "between edges"));
    pulses.push_back(short_pulse(9, 2, "one edge"));
    pulses.push_back(short_pulse(5, 10, "one edge"));
    pulses.push_back(short_pulse(2, 16, "one edge"));
    pulses.push_back(short_pulse(9, 12, "two edges"));
    pulses.push_back(short_pulse(4, 20, "two edges"));
    pulses.push_back(short_pulse(3, 60, "six edges"));

    foreach (pulses[round]) begin
      int      load_word = round % 9;
      int      epoch;
      longint  start_cycle;
      tb_instr first [Cores];
      tb_instr later [$];
      tb_instr fence;

      // traffic both ways and a LOAD word away from its reset value, with
      // the last core left idle for its fence
      fabric_traffic_on(20);
      env.cores[Cores - 1].random_on = 0;
      apb_write(reg_load(load_word), 32'h0001_0101);
      tick($urandom_range(40, 20));
      if (round == 0) short_pulse_epochs();
      apb_expect(reg_load(load_word), 32'h0001_0101,
                 $sformatf("LOAD_%0d before round %0d", load_word, round));

      // Enough remote fences to keep requests queued in the port, then the
      // pulse in the trip of the last core's fence, with the transmitter
      // held in every other round
      for (int i = 0; i < 3; i++) peer_fence_random();
      short_pulse_remote(6);
      void'(env.cores[Cores - 1].alloc_fence(0, env.cores[Cores - 1].pages[$urandom_range(23)].va,
                                             0, env.asids[Cores - 1]));
      for (int wait_cycles = 0; wait_cycles < 300 && fences_outstanding() == 0; wait_cycles++) tick();
      if (round % 2) fabric.tx_ready_pct = 0;
      tick($urandom_range(12));
      if (fences_outstanding() > 0) fenced++;
      if (fabric_tx_valid === 1'b1 && fabric.tx_ready_pct == 0) held++;
      epoch = core_epoch(0);
      if (pulses[round].fall + pulses[round].width < ClockPeriod && epoch > 128) old_epoch++;
      $display("%0d: round %0d with %0d requests, %0d fences and %0d flits outstanding, core 0 epoch %0d",
               cycle, round, env.outstanding(), fences_outstanding(), fabric.in_flight(), epoch);
      short_pulse_round(round, pulses[round], load_word, first, start_cycle);
      fabric.tx_ready_pct = 80;

      // loads in the first cycle, then a store on every core and a fence
      for (int c = 0; c < Cores; c++) begin
        wait_accepted(first[c], 20);
        require(first[c].accept_cycle == start_cycle + 1,
                $sformatf("round %0d: core %0d load accepted %0d cycles after the start, expected 1",
                          round, c, first[c].accept_cycle - start_cycle));
      end
      for (int c = 0; c < Cores; c++)
        later.push_back(env.cores[c].alloc_mem(env.cores[c].pages[32 + (round + c) % 8].va + 64'h40,
                                               AccStore));
      fence = env.cores[round % Cores].alloc_fence(0, env.cores[round % Cores].pages[24].va, 0,
                                                   env.asids[round % Cores]);
      apb_expect(RegClusterMask, 32'h0, $sformatf("CLUSTER_MASK after round %0d", round));
      apb_expect(RegErrStatus, 32'h0, $sformatf("ERR_STATUS after round %0d", round));
      foreach (first[c]) wait_done(first[c]);
      foreach (later[i]) wait_done(later[i]);
      wait_done(fence);
      fabric_enable();
    end

    drain(40000, 50);
    fabric_settle();
    $display("%0d pulses: %0d with a fence in flight, %0d with a flit held at fabric_tx, %0d between edges with core 0's epoch past 128",
             pulses.size(), fenced, held, old_epoch);
    require(fenced == pulses.size(), "a pulse came with no fence in flight");
    require(old_epoch > 0, "no pulse between edges came with core 0's epoch past 128");
  endtask

  task automatic run_port_reset_test(string name, output bit found);
    found = name inside {"reset_after_start", "reset_short_pulse"};
    if (!found) return;
    port_start = 2;
    if (name == "reset_after_start") test_reset_after_start();
    else test_reset_short_pulse();
  endtask
