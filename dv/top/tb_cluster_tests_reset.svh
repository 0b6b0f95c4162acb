// Reset tests: transfers in the first cycles after rst_ni rises

  // ---------------------------------------------------------------------------
  // Register map with its reset values
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [ApbAddrWidth-1:0] addr;
    logic [31:0]             value;
    string                   name;
  } reg_word_t;

  typedef struct {
    logic [ApbAddrWidth-1:0] addr;
    logic [31:0]             data;
    logic [3:0]              strobe;
    logic [31:0]             after;
    bit                      error;
    string                   name;
  } reg_write_t;

  localparam logic [ApbAddrWidth-1:0] ResetUnmapped [8] = '{
    12'h01c, 12'h020, 12'h03c, 12'h064, 12'h0fc, 12'h118, 12'h15c, 12'h180
  };

  function automatic reg_word_t reg_word(logic [ApbAddrWidth-1:0] addr, logic [31:0] value,
                                         string name);
    reg_word_t word;
    word.addr  = addr;
    word.value = value;
    word.name  = name;
    return word;
  endfunction

  function automatic logic [31:0] load_reset_word(int s);
    return s inside {0, 1, 2, 4} ? 32'h0003_0202 : 32'h0002_0201;
  endfunction

  function automatic void reset_words(ref reg_word_t words [$]);
    words.delete();
    words.push_back(reg_word(RegId, 32'h4754_0101, "ID"));
    words.push_back(reg_word(RegConfig, {12'h0, 4'd9, 4'd4, 4'd4, 4'h0, 4'(ClusterId)}, "CONFIG"));
    words.push_back(reg_word(RegCtrl, 32'h0, "CTRL"));
    words.push_back(reg_word(RegClusterMask, 32'h0, "CLUSTER_MASK"));
    words.push_back(reg_word(RegErrStatus, 32'h0, "ERR_STATUS"));
    words.push_back(reg_word(RegFenceCount, 32'h0, "FENCE_COUNT"));
    words.push_back(reg_word(RegFabricStatus, 32'h0, "FABRIC_STATUS"));
    for (int s = 0; s < 9; s++)
      words.push_back(reg_word(reg_load(s), load_reset_word(s), $sformatf("LOAD_%0d", s)));
    for (int c = 0; c < Cores; c++)
      for (int e = 0; e < 6; e++)
        words.push_back(reg_word(reg_event(c, e), 32'h0, $sformatf("EVENT_%0d_%0d", c, e)));
  endfunction

  function automatic reg_write_t reg_write(logic [ApbAddrWidth-1:0] addr, logic [31:0] data,
                                           logic [3:0] strobe, logic [31:0] after, bit error,
                                           string name);
    reg_write_t write;
    write.addr   = addr;
    write.data   = data;
    write.strobe = strobe;
    write.after  = after;
    write.error  = error;
    write.name   = name;
    return write;
  endfunction

  // Writes and what a read then returns
  function automatic void first_writes(ref reg_write_t writes [$]);
    writes.delete();
    writes.push_back(reg_write(RegCtrl, 32'h0000_0107, 4'hf, 32'h0000_0007, 0, "CTRL"));
    writes.push_back(reg_write(RegClusterMask, 32'habcd_1042, 4'h3, 32'h0000_1042, 0,
                               "CLUSTER_MASK"));
    writes.push_back(reg_write(reg_load(4), 32'hffff_ffff, 4'hf, 32'h0006_0404, 0, "LOAD_4"));
    writes.push_back(reg_write(reg_load(7), 32'h0000_0000, 4'h4, 32'h0001_0201, 0,
                               "LOAD_7 by lane 2"));
    writes.push_back(reg_write(RegErrStatus, 32'hffff_ffff, 4'hf, 32'h0, 0, "ERR_STATUS"));
    writes.push_back(reg_write(RegId, 32'hffff_ffff, 4'hf, 32'h4754_0101, 0, "ID"));
    writes.push_back(reg_write(12'h020, 32'hffff_ffff, 4'hf, 32'h0, 1, "unmapped 020"));
  endfunction

  // ---------------------------------------------------------------------------
  // APB around a reset
  // ---------------------------------------------------------------------------
  // One transfer with its setup phase in cycle `setup` after rst_ni rose,
  // started in the cycle it rose. The block misses a setup phase in the two
  // cycles of its synchronizer and completes such a transfer one cycle after
  // them, so every one of these ends in cycle 4.
  task automatic apb_after_rise(int setup, bit write, logic [ApbAddrWidth-1:0] addr,
                                logic [31:0] wdata, logic [3:0] strobe,
                                output logic [31:0] rdata, output logic err);
    int access_cycles = 0;
    if (!rst_ni || cycle != rise_cycle)
      $fatal(1, "apb_after_rise starts %0d cycles after reset rose", cycle - rise_cycle);
    tick(setup - 1);
    apb_if.psel    = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = write;
    apb_if.paddr   = addr;
    apb_if.pwdata  = wdata;
    apb_if.pstrb   = write ? strobe : 4'h0;
    tick();
    apb_if.penable = 1'b1;
    do begin
      @(posedge clk);
      access_cycles++;
      if (access_cycles > 16)
        $fatal(1, "APB %s of %h from cycle %0d after reset got no pready", write ? "write" : "read",
               addr, setup);
    end while (apb_if.pready !== 1'b1);
    rdata = apb_if.prdata;
    err   = apb_if.pslverr;
    #1;
    apb_idle();
    if (cycle != rise_cycle + 4)
      fail($sformatf("APB %s of %h with its setup phase in cycle %0d after reset ended in cycle %0d, expected 4",
                     write ? "write" : "read", addr, setup, cycle - rise_cycle));
  endtask

  task automatic first_read(int setup, logic [ApbAddrWidth-1:0] addr, logic [31:0] expected,
                            bit mapped, string what);
    logic [31:0] data;
    logic        err;
    apb_after_rise(setup, 0, addr, '0, '0, data, err);
    if (err !== !mapped)
      fail($sformatf("%s (%h) read from cycle %0d after reset: PSLVERR %b, expected %b", what, addr,
                     setup, err, !mapped));
    if (data !== expected)
      fail($sformatf("%s (%h) read from cycle %0d after reset: %h, expected %h", what, addr, setup,
                     data, expected));
  endtask

  // The write, its read-back and the rest of the map. With peers on the
  // fabric, a mask write lets their answers and remote fences in at once,
  // so FABRIC_STATUS and FENCE_COUNT are not known then.
  task automatic first_write(int setup, reg_write_t write, reg_word_t words [$], bit peers);
    logic [31:0] data;
    logic        err;
    apb_after_rise(setup, 1, write.addr, write.data, write.strobe, data, err);
    if (write.addr == RegClusterMask) fabric.note_mask(ClusterId);
    if (err !== write.error)
      fail($sformatf("write of %s from cycle %0d after reset: PSLVERR %b, expected %b", write.name,
                     setup, err, write.error));
    apb_read(write.addr, data, write.error);
    if (data !== write.after)
      fail($sformatf("%s reads %h after its write from cycle %0d after reset, expected %h",
                     write.name, data, setup, write.after));
    foreach (words[i]) begin
      if (words[i].addr == write.addr) continue;
      if (peers && write.addr == RegClusterMask &&
          words[i].addr inside {RegFabricStatus, RegFenceCount}) continue;
      apb_expect(words[i].addr, words[i].value,
                 $sformatf("%s after the write of %s", words[i].name, write.name));
    end
  endtask

  // Reset asserted in the access phase of a transfer, which the master
  // drops after `held` edges in reset
  task automatic reset_in_transfer(bit write, logic [ApbAddrWidth-1:0] addr, logic [31:0] wdata,
                                   int cycles, int held);
    apb_if.psel    = 1'b1;
    apb_if.penable = 1'b0;
    apb_if.pwrite  = write;
    apb_if.paddr   = addr;
    apb_if.pwdata  = wdata;
    apb_if.pstrb   = write ? 4'hf : 4'h0;
    tick();
    apb_if.penable = 1'b1;
    rst_ni = 1'b0;
    env.reset_models();
    tick(held);
    apb_idle();
    tick(cycles - held);
    rst_ni     = 1'b1;
    rise_cycle = cycle;
    env.note_reset();
  endtask

  // ---------------------------------------------------------------------------
  // APB after quiet resets
  // ---------------------------------------------------------------------------
  // Every word of the map, some unmapped words and each kind of write, each
  // with its setup phase in cycle 1, 2 and 3 after rst_ni rises. Writable
  // words hold another value before the reset.
  task automatic test_reset_apb_first();
    reg_word_t  words [$];
    reg_write_t writes [$];
    int         transfers = 0;
    build_tables(8, 0);
    reset_cluster();
    tick(4);
    reset_words(words);
    first_writes(writes);

    for (int setup = 1; setup <= 3; setup++) begin
      foreach (words[i]) begin
        if (words[i].addr == RegCtrl) apb_write(RegCtrl, 32'h4, 4'h1);
        if (words[i].addr == RegClusterMask) apb_write(RegClusterMask, 32'h0000_8001);
        if (words[i].addr inside {[reg_load(0) : reg_load(8)]})
          apb_write(words[i].addr, 32'h0001_0101);
        reset_cluster($urandom_range(4, 1));
        first_read(setup, words[i].addr, words[i].value, 1, words[i].name);
        transfers++;
      end

      foreach (ResetUnmapped[i]) begin
        reset_cluster($urandom_range(4, 1));
        first_read(setup, ResetUnmapped[i], 32'h0, 0, $sformatf("unmapped %h", ResetUnmapped[i]));
        transfers++;
      end

      foreach (writes[i]) begin
        reset_cluster($urandom_range(4, 1));
        first_write(setup, writes[i], words, 0);
        transfers++;
      end
    end
    $display("%0d transfers started in the first three cycles after a reset", transfers);
  endtask

  // ---------------------------------------------------------------------------
  // APB after resets in mid-traffic
  // ---------------------------------------------------------------------------
  // Random traffic with fences, broadcasts to three peers, stray R beats and
  // moved switch loads, then a reset in the access phase of an APB transfer.
  // The first transfer after each reset takes the next word of a list that
  // covers every kind of register, followed by the whole map.
  task automatic test_reset_apb_mid();
    reg_word_t  words [$];
    reg_write_t writes [$];
    int         targets [$];
    int         fenced_resets = 0;
    fabric_setup(10);
    axi_latency(10, 80, 70, 20);
    reset_words(words);
    first_writes(writes);

    // word indices, then unmapped words as -1 and -2, then writes as -10 - i
    for (int i = 0; i < 16; i++) targets.push_back(i);
    for (int c = 0; c < Cores; c++) targets.push_back(16 + 7 * c);
    targets.push_back(words.size() - 1);
    targets.push_back(-1);
    targets.push_back(-2);
    targets.push_back(-10);
    targets.push_back(-11);
    targets.push_back(-12);

    foreach (targets[round]) begin
      int          target = targets[round];
      int          setup  = round % 3 + 1;
      int          cycles = $urandom_range(6, 2);
      logic [ApbAddrWidth-1:0] addr;
      logic [31:0] value;
      string       what;
      if (target >= 0) begin
        addr = words[target].addr;
        what = words[target].name;
      end else if (target > -10) begin
        addr = target == -1 ? ResetUnmapped[0] : ResetUnmapped[7];
        what = $sformatf("unmapped %h", addr);
      end else begin
        addr = writes[-10 - target].addr;
        what = {"write of ", writes[-10 - target].name};
      end

      // the last core only fences, right before the reset
      env.axi.spurious_pct = 4;
      fabric_traffic_on(6);
      env.cores[Cores - 1].random_on = 0;
      for (int s = 0; s < 9; s++) apb_write(reg_load(s), 32'h0001_0101);
      tick($urandom_range(300, 150));
      if (target >= 0) begin
        apb_read(addr, value);
        if (addr inside {RegCtrl, RegClusterMask, RegFabricStatus, [reg_load(0) : reg_load(8)]})
          require(value != words[target].value,
                  $sformatf("%s still reads its reset value %h before the reset", what, value));
      end
      void'(env.cores[Cores - 1].alloc_fence(1, 0, 1, 0));
      for (int wait_cycles = 0; wait_cycles < 100 && fences_outstanding() == 0; wait_cycles++) tick();
      tick($urandom_range(3));
      if (fences_outstanding() > 0) fenced_resets++;
      $display("%0d: reset %0d (%s from cycle %0d) with %0d AXI reads, %0d requests, %0d fences and %0d flits outstanding",
               cycle, round, what, setup, env.axi.outstanding(), env.outstanding(),
               fences_outstanding(), fabric.in_flight());
      reset_in_transfer(round % 2, round % 2 ? RegClusterMask : addr, 32'h0000_ffff, cycles,
                        $urandom_range(cycles - 1, 1));
      env.axi.spurious_pct = 0;
      foreach (env.cores[c]) env.cores[c].random_on = 0;

      if (target >= 0) begin
        first_read(setup, addr, words[target].value, 1, what);
        foreach (words[i])
          apb_expect(words[i].addr, words[i].value, {words[i].name, " after ", what});
      end else if (target > -10) begin
        first_read(setup, addr, 32'h0, 0, what);
        foreach (words[i])
          apb_expect(words[i].addr, words[i].value, {words[i].name, " after ", what});
      end else begin
        first_write(setup, writes[-10 - target], words, 1);
      end
      fabric_enable();
    end

    fabric_traffic_on(6);
    tick(400);
    drain(40000, 50);
    fabric_settle();
    require(fenced_resets == targets.size(),
            $sformatf("only %0d of %0d resets came with a fence in flight", fenced_resets, targets.size()));
  endtask

  // ---------------------------------------------------------------------------
  // Fabric port
  // ---------------------------------------------------------------------------
  // A flit from a peer is presented in the first cycle after rst_ni rises:
  // the peer's reset notice, a request or an acknowledgment. The port must
  // take it when it starts, answer the notice although the mask is clear,
  // and drop the others without an error. Half of the resets come in
  // mid-traffic. What the peer still had on its way is dropped at the
  // reset, as the cluster would discard it with its mask clear, so the
  // flit under test comes first.
  task automatic test_reset_fabric_first();
    fabric.late_ack_pct = 10;
    fabric_setup(10);
    axi_latency(10, 80, 70, 20);

    for (int round = 0; round < 9; round++) begin
      int     kind = round % 3;
      int     peer = FabricPeerIds[(round + round / 3) % 3];
      bit     mid  = round % 2;
      int     tag  = 0;
      int     queued;
      longint taken;
      string  what = kind == 0 ? "reset notice" : (kind == 1 ? "request" : "acknowledgment");
      string  article = kind == 2 ? "an" : "a";
      logic [31:0] status;

      if (mid) begin
        fabric_traffic_on(6);
        tick($urandom_range(400, 200));
        for (int i = 0; i < 3; i++) peer_fence_random();
        tick($urandom_range(8, 1));
      end
      $display("%0d: reset %0d, then %s %s of cluster %0d, with %0d requests and %0d flits outstanding",
               cycle, round, article, what, peer, env.outstanding(), fabric.in_flight());
      reset_cluster($urandom_range(6, 1));

      for (int i = 0; i < fabric.link[peer][ClusterId].size(); i++)
        if (fabric.link[peer][ClusterId][i].flit.kind == LinkNotice)
          $fatal(1, "a notice of cluster %0d is still on its way", peer);
      fabric.link[peer][ClusterId].delete();
      case (kind)
        0: fabric.peer_reset(peer);
        1: begin
          scope_t scope = '0;
          scope.kind = ScopeAsid;
          scope.asid = env.asids[round % Cores];
          if (!fabric.peer_fence_free(peer, ClusterId, tag)) $fatal(1, "cluster %0d has no free tag", peer);
          void'(fabric.peer_fence(peer, ClusterId, scope));
        end
        default: begin
          tag = $urandom_range(FabricTags - 1);
          fabric.push(peer, ClusterId, fabric_make(LinkAck, ClusterId, peer, tag));
        end
      endcase
      fabric.lead(peer, ClusterId);

      queued = fabric.link[peer][ClusterId].size();
      while (fabric.link[peer][ClusterId].size() == queued) begin
        if (cycle > rise_cycle + 12) $fatal(1, "the %s of cluster %0d was not taken", what, peer);
        tick();
      end
      taken = cycle;
      require(taken == rise_cycle + 3,
              $sformatf("%s of cluster %0d taken %0d cycles after reset rose, expected 3", what, peer,
                        taken - rise_cycle));

      if (kind == 0) begin
        while (!fabric.peer_synced[peer][ClusterId] && cycle < taken + 300) tick();
        require(fabric.peer_synced[peer][ClusterId],
                $sformatf("the notice of cluster %0d was not answered", peer));
      end else begin
        tick(60);
        if (kind == 1)
          require(fabric.peer_fences[peer][ClusterId][tag].valid,
                  $sformatf("request %0d of cluster %0d acknowledged with the mask clear", tag, peer));
      end
      apb_read(RegErrStatus, status);
      require(status == 32'h0, $sformatf("ERR_STATUS %h after %s %s of cluster %0d with the mask clear",
                                         status, article, what, peer));
      apb_expect(RegClusterMask, 32'h0, "CLUSTER_MASK before it is written");

      fabric_enable();
      if (mid) tick(300);
      drain(40000, 50);
      fabric_settle();
    end
  endtask

  // ---------------------------------------------------------------------------
  // AXI
  // ---------------------------------------------------------------------------
  // The memory is reset with the cluster, so an R or B beat in the first
  // cycle after rst_ni rises has no request and must be dropped with the
  // sticky error bit once the port takes it. Every R round uses another ID
  // and carries a valid leaf, so a walk that took it would answer wrongly.
  // B rounds without traffic are followed by an AtomicCompare.
  task automatic test_reset_axi_first();
    build_tables(24, 10);
    reset_cluster();
    tick(4);
    axi_latency(10, 60, 80, 10);

    for (int round = 0; round < 14; round++) begin
      bit                  on_b = round >= 8;
      bit                  mid  = round % 2;
      bit [AxiIdWidth-1:0] id   = on_b ? AxiIdWidth'($urandom) : AxiIdWidth'(round);
      bit [63:0]           leaf = {10'b0, 44'($urandom_range(32'h00ff_ffff, 32'h0010_0000)), 2'b0,
                                   PteLeafRwx | PteU};
      longint              taken_before;
      logic [31:0]         status;
      string               what = $sformatf("stray %s beat with ID %0d", on_b ? "B" : "R", id);

      if (mid) begin
        for (int c = 0; c < Cores; c++) begin
          env.cores[c].random_on   = 1;
          env.cores[c].page_window = 16;
          env.cores[c].fence_pct   = 4;
        end
        tick($urandom_range(350, 150));
      end else begin
        drain(20000, 20);
      end
      $display("%0d: reset %0d, then a %s, with %0d AXI reads and %0d requests outstanding", cycle,
               round, what, env.axi.outstanding(), env.outstanding());
      reset_cluster($urandom_range(6, 1));
      taken_before = env.axi.stray_taken;
      env.axi.stray_response(on_b, id, leaf);

      while (env.axi.stray_taken == taken_before) begin
        if (cycle > rise_cycle + 12) $fatal(1, "the %s was not taken", what);
        tick();
      end
      require(env.axi.stray_taken == rise_cycle + 3,
              $sformatf("%s taken %0d cycles after reset rose, expected 3", what,
                        env.axi.stray_taken - rise_cycle));

      // The Registers document gives no delay from a beat to its sticky
      // bit, so we read it a few cycles later
      tick(4);
      apb_read(RegErrStatus, status);
      require(status == 32'h1, $sformatf("ERR_STATUS %h after a %s", status, what));
      apb_write(RegErrStatus, 32'h1);
      apb_expect(RegErrStatus, 32'h0, {"ERR_STATUS cleared after a ", what});

      if (!mid) begin
        for (int c = 0; c < Cores; c++)
          for (int i = 0; i < 2; i++)
            void'(env.cores[c].alloc_mem(env.cores[c].pages[$urandom_range(23)].va + 64'(8 * i),
                                         i ? AccStore : AccLoad));
        drain(20000, 20);
      end

      if (on_b && !mid) begin
        vaddr_t    va   = 64'h0000_3600_0000_0000 + 64'(round) * 64'h3000;
        paddr_t    addr = atomic_page(0, va, 0, PteV | PteR | PteW, 0);
        bit [63:0] old  = pte_of(addr);
        int        atomics = env.axi.atomic_log.size();
        write_ctrl(0, 1);
        atomic_access(env.cores[0], va, AccStore, CauseNone, {"store after a ", what});
        drain(20000, 20);
        require(pte_of(addr) == with_flags(old, PteA | PteD),
                $sformatf("PTE %h after the update that followed a %s", pte_of(addr), what));
        require(env.axi.atomic_log.size() - atomics == 1,
                $sformatf("%0d AtomicCompares after a %s", env.axi.atomic_log.size() - atomics, what));
        write_ctrl(0, 0);
      end
    end
    drain(20000, 20);
    require(env.axi.spurious_sent == 8 && env.axi.spurious_b_sent == 6,
            $sformatf("%0d stray R and %0d stray B beats taken", env.axi.spurious_sent,
                      env.axi.spurious_b_sent));
  endtask

  task automatic run_reset_test(string name, output bit found);
    found = name inside {"reset_apb_first", "reset_apb_mid", "reset_fabric_first",
                         "reset_axi_first"};
    if (!found) return;
    port_start = 2;
    case (name)
      "reset_apb_first":    test_reset_apb_first();
      "reset_apb_mid":      test_reset_apb_mid();
      "reset_fabric_first": test_reset_fabric_first();
      "reset_axi_first":    test_reset_axi_first();
      default: ;
    endcase
  endtask
