// Cross-check of cluster translations against the emulator's results
//
// We load the cases' page tables into an AXI read memory, send the accesses
// one at a time and compare each answer with the line the emulator printed
// for the same access. The list is sent three times, so later passes also
// check answers from the L1 TLBs and the slices after earlier ones retired.

module tb_xcheck;
  import gdt_pkg::*;

  localparam gdt_cfg_t Cfg = ReleaseCfg;
  localparam int unsigned Cores = Cfg.NumCores;
  localparam int unsigned MemLatency = 20;
  localparam int unsigned AnswerTimeout = 5000;
  localparam int unsigned ReadyTimeout = 1000;
  localparam int unsigned Passes = 3;
  localparam int unsigned MaxLatency = 200;
  localparam logic [PaWidth-1:0] RamBase = 56'h0000_0080_000000;
  localparam logic [PaWidth-1:0] RamEnd = 56'h0000_0088_000000;
  localparam logic [ApbAddrWidth-1:0] RegCtrl = 12'h008;
  localparam logic [ApbAddrWidth-1:0] RegErrStatus = 12'h010;
  localparam logic [ApbAddrWidth-1:0] RegFabricStatus = 12'h018;
  localparam logic [ApbDataWidth-1:0] CtrlSharedIds = 32'h1;
  localparam logic [ApbDataWidth-1:0] ErrAxiResponse = 32'h2;

  typedef enum int {
    KindLoad  = 0,
    KindStore = 1,
    KindFetch = 2
  } kind_e;

  typedef struct {
    logic [3:0] mode;
    ppn_t       root_ppn;
    asid_t      asid;
  } space_t;

  typedef struct {
    int unsigned     space;
    logic [XLEN-1:0] va;
    kind_e           kind;
    bit              user;
    bit              sum;
    bit              mxr;
  } access_t;

  typedef struct {
    bit              fault;
    int unsigned     cause;
    logic [XLEN-1:0] pa;
  } result_t;

  typedef struct {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiAddrWidth-1:0] addr;
    longint unsigned         due;
  } read_t;

  logic clk;
  logic rst_ni;
  longint unsigned cycle;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  int unsigned error_count;

  function automatic void report_error(string message);
    error_count++;
    $error("%s", message);
  endfunction

  // ---------------------------------------------------------------------------
  // Design
  // ---------------------------------------------------------------------------
  logic      [       Cores-1:0] core_req_valid;
  logic      [       Cores-1:0] core_req_ready;
  core_req_t [       Cores-1:0] core_req;
  logic      [       Cores-1:0] core_hit_valid;
  core_rsp_t [       Cores-1:0] core_hit;
  logic      [       Cores-1:0] core_refill_valid;
  core_rsp_t [       Cores-1:0] core_refill;
  rob_idx_t  [       Cores-1:0] core_retire_ptr;
  logic      [       Cores-1:0] core_squash_valid;
  rob_idx_t  [       Cores-1:0] core_squash_idx;
  csr_t      [       Cores-1:0] core_csr;

  logic                         axi_aw_valid;
  axi_aw_t                      axi_aw;
  logic                         axi_w_valid;
  axi_w_t                       axi_w;
  logic                         axi_b_ready;
  logic                         axi_ar_valid;
  logic                         axi_ar_ready;
  axi_ar_t                      axi_ar;
  logic                         axi_r_valid;
  logic                         axi_r_ready;
  axi_r_t                       axi_r;

  logic                         fabric_tx_valid;
  logic      [ FabricWidth-1:0] fabric_tx_data;
  logic                         fabric_rx_ready;
  logic                         apb_psel;
  logic                         apb_penable;
  logic                         apb_pwrite;
  logic      [ApbAddrWidth-1:0] apb_paddr;
  logic      [ApbDataWidth-1:0] apb_pwdata;
  logic                         apb_pready;
  logic      [ApbDataWidth-1:0] apb_prdata;
  logic                         apb_pslverr;

  gdt_cluster #(
      .Cfg  (Cfg),
      .req_t(core_req_t),
      .rsp_t(core_rsp_t)
  ) u_cluster (
      .clk_i              (clk),
      .rst_ni             (rst_ni),
      .cluster_id_i       (4'd0),
      .core_req_valid_i   (core_req_valid),
      .core_req_ready_o   (core_req_ready),
      .core_req_i         (core_req),
      .core_hit_valid_o   (core_hit_valid),
      .core_hit_o         (core_hit),
      .core_refill_valid_o(core_refill_valid),
      .core_refill_o      (core_refill),
      .core_retire_ptr_i  (core_retire_ptr),
      .core_squash_valid_i(core_squash_valid),
      .core_squash_idx_i  (core_squash_idx),
      .core_csr_i         (core_csr),
      .axi_aw_valid_o     (axi_aw_valid),
      .axi_aw_ready_i     (1'b1),
      .axi_aw_o           (axi_aw),
      .axi_w_valid_o      (axi_w_valid),
      .axi_w_ready_i      (1'b1),
      .axi_w_o            (axi_w),
      .axi_b_valid_i      (1'b0),
      .axi_b_ready_o      (axi_b_ready),
      .axi_b_i            ('0),
      .axi_ar_valid_o     (axi_ar_valid),
      .axi_ar_ready_i     (axi_ar_ready),
      .axi_ar_o           (axi_ar),
      .axi_r_valid_i      (axi_r_valid),
      .axi_r_ready_o      (axi_r_ready),
      .axi_r_i            (axi_r),
      .fabric_tx_valid_o  (fabric_tx_valid),
      .fabric_tx_ready_i  (1'b1),
      .fabric_tx_data_o   (fabric_tx_data),
      .fabric_rx_valid_i  (1'b0),
      .fabric_rx_ready_o  (fabric_rx_ready),
      .fabric_rx_data_i   ('0),
      .apb_psel_i         (apb_psel),
      .apb_penable_i      (apb_penable),
      .apb_pwrite_i       (apb_pwrite),
      .apb_paddr_i        (apb_paddr),
      .apb_pwdata_i       (apb_pwdata),
      .apb_pstrb_i        ('1),
      .apb_pprot_i        ('0),
      .apb_pready_o       (apb_pready),
      .apb_prdata_o       (apb_prdata),
      .apb_pslverr_o      (apb_pslverr)
  );

  // ---------------------------------------------------------------------------
  // Page-table memory
  // ---------------------------------------------------------------------------
  // Words not in the image read as zero, as the program clears every table
  // page before it writes the PTEs. Addresses outside RAM answer DECERR.
  logic [63:0] memory[logic [AxiAddrWidth-1:0]];
  read_t reads[$];
  bit [(1 << AxiIdWidth)-1:0] id_busy;
  int unsigned read_count;
  int unsigned error_response_count;

  assign axi_ar_ready = rst_ni;

  always @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      reads.delete();
      id_busy     <= '0;
      axi_r_valid <= 1'b0;
      axi_r       <= '0;
    end else begin
      bit [(1 << AxiIdWidth)-1:0] busy;
      busy = id_busy;

      // Beat taken
      if (axi_r_valid && axi_r_ready) begin
        busy[reads[0].id] = 1'b0;
        void'(reads.pop_front());
      end

      // New read
      if (axi_ar_valid && axi_ar_ready) begin
        if (axi_ar.len != 8'd0 || axi_ar.size != 3'd3 || axi_ar.addr[2:0] != 3'd0) begin
          report_error($sformatf(
                       "xcheck: AR len %0d size %0d addr 0x%0h is not one aligned 8-byte beat",
                       axi_ar.len,
                       axi_ar.size,
                       axi_ar.addr
                       ));
        end
        if (busy[axi_ar.id])
          report_error($sformatf("xcheck: AR ID %0d already outstanding", axi_ar.id));
        busy[axi_ar.id] = 1'b1;
        reads.push_back('{id: axi_ar.id, addr: axi_ar.addr, due: cycle + longint'(MemLatency)});
        read_count++;
      end
      id_busy <= busy;

      // Head of the queue once its latency has passed
      if (reads.size() != 0 && reads[0].due <= cycle + 1) begin
        axi_r_valid <= 1'b1;
        axi_r.id    <= reads[0].id;
        axi_r.last  <= 1'b1;
        axi_r.user  <= '0;
        if (reads[0].addr < RamBase || reads[0].addr >= RamEnd) begin
          axi_r.resp <= AxiRespDecErr;
          axi_r.data <= '0;
          error_response_count++;
        end else begin
          axi_r.resp <= AxiRespOkay;
          axi_r.data <= memory.exists(reads[0].addr) ? memory[reads[0].addr] : 64'd0;
        end
      end else begin
        axi_r_valid <= 1'b0;
      end
    end
  end

  // CTRL.AD_HARDWARE, CTRL.BROADCAST and CLUSTER_MASK stay clear and no
  // flit arrives, so no AtomicCompare and no flit may ever leave. The
  // receive side is defined from the second edge of the power-up reset, so
  // it is checked from the third, and it is ready from the third edge after
  // reset rises, as every port is, and stays ready because only an address
  // flit can be refused. Each fabric rule is reported once, so a stuck
  // signal cannot flood the log.
  int unsigned edges_in_reset;
  int unsigned edges_since_reset;
  bit          tx_reported;
  bit          rx_reported;

  always @(posedge clk) begin
    if (fabric_tx_valid === 1'b1 && !tx_reported) begin
      tx_reported = 1'b1;
      report_error($sformatf("xcheck: fabric flit 0x%016h sent with broadcast off", fabric_tx_data));
    end
    if (!rst_ni) begin
      edges_in_reset++;
      edges_since_reset = 0;
    end else begin
      edges_since_reset++;
      if (axi_aw_valid || axi_w_valid) report_error("xcheck: write channel used");
    end
    if ((rst_ni || edges_in_reset > 2) && fabric_rx_ready !== (edges_since_reset > 2) &&
        !rx_reported) begin
      rx_reported = 1'b1;
      report_error($sformatf("xcheck: fabric rx ready %b at edge %0d after reset", fabric_rx_ready,
                             edges_since_reset));
    end
  end

  // ---------------------------------------------------------------------------
  // Case inputs
  // ---------------------------------------------------------------------------
  space_t  spaces[$];
  access_t accesses[$];
  result_t expected[$];

  function automatic void load_inputs(string dir);
    int fd;
    int space_count;
    int count;
    logic [AxiAddrWidth-1:0] address;
    logic [63:0] data;
    logic [63:0] value;
    string kind;
    int index;

    fd = $fopen({dir, "/xcheck_mem.hex"}, "r");
    if (fd == 0) $fatal(1, "xcheck: cannot open %s/xcheck_mem.hex", dir);
    while ($fscanf(fd, "%h %h", address, data) == 2) memory[address] = data;
    $fclose(fd);

    fd = $fopen({dir, "/xcheck_access.txt"}, "r");
    if (fd == 0) $fatal(1, "xcheck: cannot open %s/xcheck_access.txt", dir);
    if ($fscanf(fd, "%d %d", space_count, count) != 2) $fatal(1, "xcheck: bad access header");
    for (int i = 0; i < space_count; i++) begin
      space_t space;
      if ($fscanf(fd, "%h %h %h", space.mode, space.root_ppn, space.asid) != 3) begin
        $fatal(1, "xcheck: address space %0d is malformed", i);
      end
      spaces.push_back(space);
    end
    for (int i = 0; i < count; i++) begin
      access_t access;
      int kind_code;
      int user;
      int sum;
      int mxr;
      if ($fscanf(fd, "%d %h %d %d %d %d", access.space, access.va, kind_code, user, sum, mxr) != 6 ||
          access.space >= space_count || kind_code > KindFetch) begin
        $fatal(1, "xcheck: access %0d is malformed", i);
      end
      access.kind  = kind_e'(kind_code);
      access.user  = bit'(user);
      access.sum   = bit'(sum);
      access.mxr   = bit'(mxr);
      accesses.push_back(access);
    end
    $fclose(fd);

    fd = $fopen({dir, "/expected.txt"}, "r");
    if (fd == 0) $fatal(1, "xcheck: cannot open %s/expected.txt", dir);
    for (int i = 0; i < count; i++) begin
      result_t result;
      if ($fscanf(fd, "X %d %s", index, kind) != 2 || index != i) begin
        $fatal(1, "xcheck: emulator result %0d is missing", i);
      end
      if (kind == "PA") begin
        void'($fscanf(fd, " %h\n", value));
        result = '{fault: 1'b0, cause: 0, pa: value};
      end else if (kind == "CAUSE") begin
        void'($fscanf(fd, " %d\n", value));
        result = '{fault: 1'b1, cause: int'(value), pa: '0};
      end else begin
        $fatal(1, "xcheck: emulator could not place the word of access %0d", i);
      end
      expected.push_back(result);
    end
    $fclose(fd);
  endfunction

  // ---------------------------------------------------------------------------
  // Cores
  // ---------------------------------------------------------------------------
  rob_idx_t        [Cores-1:0] retire_ptr;
  bit                          waiting;
  int unsigned                 active_core;
  rob_idx_t                    waiting_rob;
  longint unsigned             accepted_at;
  int unsigned                 pass_number;
  int unsigned                 latency_count[Passes][2][MaxLatency+1];
  int unsigned                 mismatches;
  int unsigned                 compared[string];
  int unsigned                 matched[string];
  bit                          verbose;

  always_comb begin
    core_retire_ptr   = retire_ptr;
    core_squash_valid = '0;
    core_squash_idx   = '0;
  end

  function automatic string group_name(access_t access);
    return $sformatf("%s %s", spaces[access.space].mode == SatpSv39 ? "Sv39" : "Sv48",
                     access.kind == KindFetch ? "fetch" : access.kind == KindStore ? "store" : "load");
  endfunction

  function automatic string describe(access_t access);
    return $sformatf(
        "%s va 0x%016h %s SUM %0d MXR %0d",
        group_name(access),
        access.va,
        access.user ? "U" : "S",
        access.sum,
        access.mxr
    );
  endfunction

  function automatic string describe_result(result_t result);
    if (result.fault) return $sformatf("cause %0d", result.cause);
    return $sformatf("PA 0x%0h", result.pa);
  endfunction

  // Answers with nothing outstanding, on the wrong core or for another ROB index
  always @(posedge clk) begin
    if (rst_ni) begin
      for (int c = 0; c < Cores; c++) begin
        if ((core_hit_valid[c] || core_refill_valid[c]) && !(waiting && c == active_core)) begin
          report_error($sformatf("xcheck: answer on core %0d with nothing outstanding", c));
        end
        if (core_hit_valid[c] && core_refill_valid[c]) begin
          report_error($sformatf("xcheck: two answers in one cycle on core %0d", c));
        end
        if (core_hit_valid[c] && waiting && core_hit[c].rob != waiting_rob) begin
          report_error($sformatf(
                       "xcheck: hit answer for ROB %0d, expected %0d", core_hit[c].rob, waiting_rob
                       ));
        end
        if (core_refill_valid[c] && waiting && core_refill[c].rob != waiting_rob) begin
          report_error(
              $sformatf(
              "xcheck: refill answer for ROB %0d, expected %0d", core_refill[c].rob, waiting_rob));
        end
      end
    end
  end

  task automatic run_access(int unsigned core, int unsigned index, access_t access, result_t want);
    int unsigned wait_cycles;
    result_t got;
    int unsigned hit_lane;
    longint unsigned latency;
    rob_idx_t rob;
    core_rsp_t answer;
    space_t space;

    // Sideband, one cycle ahead of the request
    rob = retire_ptr[core];
    space = spaces[access.space];
    core_csr[core].satp_mode   <= space.mode;
    core_csr[core].satp_asid   <= space.asid;
    core_csr[core].satp_ppn    <= space.root_ppn;
    core_csr[core].mstatus_sum <= access.sum;
    core_csr[core].mstatus_mxr <= access.mxr;
    @(posedge clk);

    core_req[core]        <= '0;
    core_req[core].va     <= access.va;
    core_req[core].access <= access.kind == KindFetch ? AccFetch :
                             access.kind == KindStore ? AccStore : AccLoad;
    core_req[core].priv   <= access.user ? PrivU : PrivS;
    core_req[core].rob    <= rob;
    core_req[core].spec   <= 1'b0;
    core_req_valid[core]  <= 1'b1;

    // Acceptance
    wait_cycles = 0;
    do begin
      @(posedge clk);
      if (++wait_cycles > ReadyTimeout) $fatal(1, "xcheck: access %0d never accepted", index);
    end while (!core_req_ready[core]);
    core_req_valid[core] <= 1'b0;
    accepted_at = cycle;
    active_core <= core;
    waiting     <= 1'b1;
    waiting_rob <= rob;

    // Answer
    wait_cycles = 0;
    forever begin
      @(posedge clk);
      if (core_hit_valid[core] && core_hit[core].rob == rob) begin
        hit_lane = 1;
        answer   = core_hit[core];
        break;
      end
      if (core_refill_valid[core] && core_refill[core].rob == rob) begin
        hit_lane = 0;
        answer   = core_refill[core];
        break;
      end
      if (++wait_cycles > AnswerTimeout) $fatal(1, "xcheck: access %0d never answered", index);
    end

    got = '{fault: answer.cause != CauseNone, cause: answer.cause, pa: XLEN'(answer.pa)};
    if (answer.fence_ack) report_error($sformatf("xcheck: access %0d answered as a fence", index));

    // Single-stage answers carry no guest physical address
    if (answer.gpa != '0 || answer.implicit) begin
      report_error($sformatf("xcheck: access %0d answered with gpa 0x%0h implicit %0d", index,
                             answer.gpa, answer.implicit));
    end

    // The monitor sees this answer at the same edge, so clear after it
    waiting <= 1'b0;
    latency = cycle - accepted_at;
    latency_count[pass_number][hit_lane][latency>MaxLatency?MaxLatency : int'(latency)]++;
    if (hit_lane != 0 && latency != 2) begin
      report_error($sformatf("xcheck: hit answer for access %0d at T+%0d", index, latency));
    end

    if (verbose) begin
      $display("xcheck: core %0d access %3d %s lane T+%0d %s", core, index,
               hit_lane != 0 ? "hit   " : "refill", latency, describe_result(got));
    end

    // Compare
    compared[group_name(access)]++;
    if (got.fault != want.fault || (got.fault ? got.cause != want.cause : got.pa != want.pa)) begin
      mismatches++;
      report_error($sformatf(
                   "xcheck: MISMATCH core %0d access %0d (%s): emulator %s, cluster %s",
                   core,
                   index,
                   describe(
                       access
                   ),
                   describe_result(
                       want
                   ),
                   describe_result(
                       got
                   )
                   ));
    end else begin
      matched[group_name(access)]++;
    end

    // Retire
    retire_ptr[core] <= rob + 1'b1;
    @(posedge clk);
  endtask

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  task automatic apb_access(bit write, logic [ApbAddrWidth-1:0] address,
                            logic [ApbDataWidth-1:0] wdata, output logic [ApbDataWidth-1:0] rdata);
    int unsigned wait_cycles;
    apb_psel    <= 1'b1;
    apb_penable <= 1'b0;
    apb_pwrite  <= write;
    apb_paddr   <= address;
    apb_pwdata  <= wdata;
    @(posedge clk);
    apb_penable <= 1'b1;
    wait_cycles = 0;
    do begin
      @(posedge clk);
      if (++wait_cycles > ReadyTimeout) $fatal(1, "xcheck: APB access never completed");
    end while (!apb_pready);
    rdata = apb_prdata;
    if (apb_pslverr) report_error($sformatf("xcheck: PSLVERR at 0x%03h", address));
    apb_psel    <= 1'b0;
    apb_penable <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  // Passes one and two run on core 0, the second one mostly from its L1.
  // With ASIDs declared cluster-wide, pass three on core 1 then finds core
  // 0's promoted translations in the slices.
  initial begin
    string dir;
    logic [ApbDataWidth-1:0] rdata;

    if (!$value$plusargs("XCHECK_DIR=%s", dir)) dir = "build/xcheck";
    verbose = $test$plusargs("XCHECK_VERBOSE");
    load_inputs(dir);
    $display("xcheck: %0d accesses, %0d PTEs, %0d address spaces", accesses.size(), memory.size(),
             spaces.size());

    rst_ni         = 1'b0;
    retire_ptr     = '0;
    waiting        = 1'b0;
    active_core    = 0;
    mismatches     = 0;
    error_count    = 0;
    read_count     = 0;
    error_response_count = 0;
    core_req_valid = '0;
    core_req       = '0;
    core_csr       = '0;
    apb_psel       = 1'b0;
    apb_penable    = 1'b0;
    apb_pwrite     = 1'b0;
    apb_paddr      = '0;
    apb_pwdata     = '0;
    repeat (5) @(posedge clk);
    rst_ni <= 1'b1;
    repeat (3) @(posedge clk);
    apb_access(1'b1, RegCtrl, CtrlSharedIds, rdata);

    for (int pass = 0; pass < Passes; pass++) begin
      int unsigned core;
      core = pass < Passes - 1 ? 0 : 1;
      pass_number = pass;
      for (int i = 0; i < accesses.size(); i++) run_access(core, i, accesses[i], expected[i]);
    end
    repeat (20) @(posedge clk);

    // Only the AXI error bit, and only after an error response
    apb_access(1'b0, RegErrStatus, '0, rdata);
    if (rdata != (error_response_count != 0 ? ErrAxiResponse : '0)) begin
      report_error($sformatf("xcheck: error status 0x%0h after %0d error responses", rdata,
                             error_response_count));
    end

    // No cluster present and no broadcast outstanding
    apb_access(1'b0, RegFabricStatus, '0, rdata);
    if (rdata != '0) report_error($sformatf("xcheck: fabric status 0x%0h", rdata));

    // Latency per pass and lane
    for (int pass = 0; pass < Passes; pass++) begin
      for (int lane = 1; lane >= 0; lane--) begin
        for (int l = 0; l <= MaxLatency; l++) begin
          if (latency_count[pass][lane][l] != 0) begin
            $display("xcheck: pass %0d %s lane T+%0d%s: %0d", pass + 1,
                     lane != 0 ? "hit" : "refill", l, l == MaxLatency ? " or more" : "",
                     latency_count[pass][lane][l]);
          end
        end
      end
    end
    foreach (compared[group]) begin
      $display("xcheck: %s %0d answers compared, %0d matched", group, compared[group],
               matched.exists(group) ? matched[group] : 0);
    end
    $display("xcheck: %0d page-table reads, %0d of them answered with DECERR", read_count,
             error_response_count);
    $display("xcheck: %0d mismatches in %0d answers", mismatches, Passes * accesses.size());
    if (error_count == 0) $display("TEST PASSED");
    else $fatal(1, "xcheck: %0d errors, %0d of them mismatches", error_count, mismatches);
    $finish;
  end

  initial begin
    #(10 * 2_000_000);
    $fatal(1, "xcheck: watchdog expired");
  end

endmodule
