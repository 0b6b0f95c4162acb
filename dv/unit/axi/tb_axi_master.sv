// AXI master against a random slave, checked against the AXI5 master rules
// of the interface specification
module tb_axi_master;
  import gdt_pkg::*;

  localparam gdt_cfg_t Cfg = ReleaseCfg;
  localparam int unsigned NumIds = 2 ** AxiIdWidth;
  localparam int unsigned NumCtx = Cfg.WalkContexts;
  // cycles from the last response beat to the answer on the scheduler side
  localparam int unsigned AnswerWithin = 4;
  localparam int unsigned StarveLimit = 4000;

  // AtomicCompare fields as the specification gives them
  localparam logic [5:0] SpecAtop = 6'b110001;
  localparam logic [1:0] SpecIncr = 2'b01;
  localparam logic [1:0] SpecWrap = 2'b10;
  localparam logic [3:0] SpecCacheAlloc = 4'b1111;
  localparam logic [3:0] SpecCacheNoAlloc = 4'b1011;
  localparam logic [2:0] SpecProt = 3'b001;
  localparam logic [2:0] SpecSize = 3'd3;

  typedef struct {
    ctx_id_t ctx;
    pa_t     addr;
    bit      spec;
  } read_t;

  typedef struct {
    ctx_id_t         ctx;
    logic [XLEN-1:0] data;
    bit              error;
    longint          due;
  } answer_t;

  // a response beat waiting for its slot on R or B
  typedef struct {
    logic [AxiIdWidth-1:0]   id;
    logic [AxiDataWidth-1:0] data;
    logic [1:0]              resp;
    longint                  due;
  } beat_t;

  // the AtomicCompare in flight, from its transfer to its answer
  typedef struct {
    bit                    open;
    ctx_id_t               ctx;
    pa_t                   addr;
    logic [XLEN-1:0]       compare;
    logic [XLEN-1:0]       swap;
    bit                    id_known;
    logic [AxiIdWidth-1:0] id;
    bit                    aw_done;
    int                    w_beats;
    bit                    scheduled;
    bit                    r_done;
    bit                    b_done;
    longint                r_cycle;
    longint                b_cycle;
    logic [XLEN-1:0]       r_data;
    bit                    error;
    bit                    answer_due;
    longint                due;
    bit                    withdrawn;  // handed over as speculative
  } atomic_t;

  logic                          clk;
  logic                          rst_n;

  logic                          rd_req_valid;
  logic                          rd_req_ready;
  ctx_id_t                       rd_req_ctx;
  pa_t                           rd_req_addr;
  logic                          rd_req_spec;
  logic                          rd_rsp_valid;
  ctx_id_t                       rd_rsp_ctx;
  logic         [AxiDataWidth-1:0] rd_rsp_data;
  logic                          rd_rsp_error;
  logic                          at_req_valid;
  logic                          at_req_ready;
  logic                          at_req_spec;
  ctx_id_t                       at_req_ctx;
  pa_t                           at_req_addr;
  logic         [XLEN-1:0]       at_req_compare;
  logic         [XLEN-1:0]       at_req_swap;
  logic                          at_rsp_valid;
  ctx_id_t                       at_rsp_ctx;
  logic                          at_rsp_error;
  logic         [XLEN-1:0]       at_rsp_data;
  logic                          aw_valid;
  logic                          aw_ready;
  axi_aw_t                       aw;
  logic                          w_valid;
  logic                          w_ready;
  axi_w_t                        w;
  logic                          b_valid;
  logic                          b_ready;
  axi_b_t                        b;
  logic                          ar_valid;
  logic                          ar_ready;
  axi_ar_t                       ar;
  logic                          r_valid;
  logic                          r_ready;
  axi_r_t                        r;
  logic                          err_unexpected_id;
  logic                          err_response;

  gdt_axi_master #(
      .Cfg(Cfg)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .rd_req_valid_i     (rd_req_valid),
      .rd_req_ready_o     (rd_req_ready),
      .rd_req_ctx_i       (rd_req_ctx),
      .rd_req_addr_i      (rd_req_addr),
      .rd_req_spec_i      (rd_req_spec),
      .rd_rsp_valid_o     (rd_rsp_valid),
      .rd_rsp_ctx_o       (rd_rsp_ctx),
      .rd_rsp_data_o      (rd_rsp_data),
      .rd_rsp_error_o     (rd_rsp_error),
      .at_req_valid_i     (at_req_valid),
      .at_req_ready_o     (at_req_ready),
      .at_req_spec_i      (at_req_spec),
      .at_req_ctx_i       (at_req_ctx),
      .at_req_addr_i      (at_req_addr),
      .at_req_compare_i   (at_req_compare),
      .at_req_swap_i      (at_req_swap),
      .at_rsp_valid_o     (at_rsp_valid),
      .at_rsp_ctx_o       (at_rsp_ctx),
      .at_rsp_error_o     (at_rsp_error),
      .at_rsp_data_o      (at_rsp_data),
      .axi_aw_valid_o     (aw_valid),
      .axi_aw_ready_i     (aw_ready),
      .axi_aw_o           (aw),
      .axi_w_valid_o      (w_valid),
      .axi_w_ready_i      (w_ready),
      .axi_w_o            (w),
      .axi_b_valid_i      (b_valid),
      .axi_b_ready_o      (b_ready),
      .axi_b_i            (b),
      .axi_ar_valid_o     (ar_valid),
      .axi_ar_ready_i     (ar_ready),
      .axi_ar_o           (ar),
      .axi_r_valid_i      (r_valid),
      .axi_r_ready_o      (r_ready),
      .axi_r_i            (r),
      .err_unexpected_id_o(err_unexpected_id),
      .err_response_o     (err_response)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int cycles_limit;
  int lat_min;
  int lat_max;
  int ar_stall;  // percent of cycles with AR ready low
  int aw_stall;
  int w_stall;
  int error_rate;  // percent of response beats with SLVERR or DECERR
  int stray_rate;  // per 1000 idle cycles of R or B, a beat nobody asked for
  int read_rate;  // percent of cycles a new read is presented
  int atomic_rate;
  int drop_rate;  // percent of refused cycles in which valid drops
  int withdraw_rate;  // percent of cycles an offered AtomicCompare is marked speculative
  int reset_every;  // cycles between resets of master and slave, 0 for none

  initial begin
    if (!$value$plusargs("CYCLES=%d", cycles_limit)) cycles_limit = 30000;
    if (!$value$plusargs("LAT_MIN=%d", lat_min)) lat_min = 1;
    if (!$value$plusargs("LAT_MAX=%d", lat_max)) lat_max = 40;
    if (!$value$plusargs("AR_STALL=%d", ar_stall)) ar_stall = 20;
    if (!$value$plusargs("AW_STALL=%d", aw_stall)) aw_stall = 30;
    if (!$value$plusargs("W_STALL=%d", w_stall)) w_stall = 30;
    if (!$value$plusargs("ERRORS=%d", error_rate)) error_rate = 0;
    if (!$value$plusargs("STRAY=%d", stray_rate)) stray_rate = 0;
    if (!$value$plusargs("READS=%d", read_rate)) read_rate = 60;
    if (!$value$plusargs("ATOMICS=%d", atomic_rate)) atomic_rate = 30;
    if (!$value$plusargs("DROP=%d", drop_rate)) drop_rate = 10;
    if (!$value$plusargs("WITHDRAW=%d", withdraw_rate)) withdraw_rate = 0;
    if (!$value$plusargs("RESET_EVERY=%d", reset_every)) reset_every = 0;
  end

  // ---------------------------------------------------------------------------
  // Bench state
  // ---------------------------------------------------------------------------
  longint  cycle;
  bit      traffic_on;
  bit      strays_on;

  read_t   reads_issued[$];
  bit      id_read[NumIds];
  read_t   id_info[NumIds];
  beat_t   r_due[$];
  beat_t   b_due[$];
  answer_t rd_expect[$];
  atomic_t at;

  // what the bench drives on R and B in the current cycle
  bit      r_kind_read;
  bit      r_kind_atomic;
  bit      b_kind_atomic;

  // pulses owed for the beats taken at the previous edge
  bit      unexpected_owed;
  bit      response_error_owed;

  // previous cycle, for the held-while-waiting rules
  bit      ar_waiting;
  axi_ar_t ar_held;
  bit      aw_waiting;
  axi_aw_t aw_held;
  bit      w_waiting;
  axi_w_t  w_held;

  int      atomic_wait;
  int      reset_hold;
  int      errors_seen;

  // coverage
  int      reads_done;
  int      atomics_done;
  int      r_first;
  int      b_first;
  int      r_b_together;
  int      w_before_aw;
  int      w_with_aw;
  int      w_after_aw;
  int      reads_under_atomic;
  int      answers_together;
  int      read_errors;
  int      atomic_r_errors;
  int      atomic_b_errors;
  int      stray_r;
  int      stray_b;
  int      second_r;
  int      wrap_bursts;
  int      incr_bursts;
  int      ids_full;
  int      atomic_drops;
  int      withdrawals;
  int      resets;
  int      atomic_id_waits;
  int      resets_under_atomic;

  function automatic logic [1:0] random_resp();
    if ($urandom_range(0, 99) < error_rate) return $urandom_range(0, 1) ? 2'b10 : 2'b11;
    return 2'b00;
  endfunction

  function automatic bit is_error(logic [1:0] resp);
    return resp == 2'b10 || resp == 2'b11;
  endfunction

  function automatic longint latency();
    return longint'($urandom_range(lat_min, lat_max));
  endfunction

  function automatic pa_t random_pte_addr();
    pa_t addr;
    addr = pa_t'({$urandom(), $urandom()});
    addr[2:0] = '0;
    return addr;
  endfunction

  // IDs a stray beat must not use: outstanding, or on AR or AW now
  function automatic bit id_reserved(int id);
    if (id_read[id]) return 1;
    if (ar_valid && int'(ar.id) == id) return 1;
    if (aw_valid && int'(aw.id) == id) return 1;
    if (at.open && at.id_known && int'(at.id) == id) return 1;
    return 0;
  endfunction

  // ---------------------------------------------------------------------------
  // Answers on the scheduler side
  // ---------------------------------------------------------------------------
  task automatic check_answers();
    if (err_unexpected_id !== unexpected_owed) begin
      $error("cycle %0d: err_unexpected_id %b, expected %b", cycle, err_unexpected_id,
             unexpected_owed);
    end
    if (err_response !== response_error_owed) begin
      $error("cycle %0d: err_response %b, expected %b", cycle, err_response, response_error_owed);
    end
    if (r_ready !== 1'b1 || b_ready !== 1'b1) begin
      $error("cycle %0d: rready %b bready %b out of reset", cycle, r_ready, b_ready);
    end

    if (rd_rsp_valid) begin
      if (rd_expect.size() == 0) begin
        $error("cycle %0d: read answer for ctx %0d with no R beat taken", cycle, rd_rsp_ctx);
      end else begin
        answer_t e;
        e = rd_expect.pop_front();
        if (rd_rsp_ctx !== e.ctx || rd_rsp_data !== e.data || rd_rsp_error !== e.error) begin
          $error("cycle %0d: read answer ctx %0d data %h error %b, expected ctx %0d data %h error %b",
                 cycle, rd_rsp_ctx, rd_rsp_data, rd_rsp_error, e.ctx, e.data, e.error);
        end
        reads_done++;
      end
    end
    if (rd_expect.size() != 0 && rd_expect[0].due < cycle) begin
      $error("cycle %0d: read answer for ctx %0d is late", cycle, rd_expect[0].ctx);
      void'(rd_expect.pop_front());
    end

    if (at_rsp_valid) begin
      if (!at.answer_due) begin
        $error("cycle %0d: atomic answer before its R and B were both taken", cycle);
      end else if (at.withdrawn) begin
        // nothing was sent, so the answer carries no data
        if (at_rsp_ctx !== at.ctx || at_rsp_error !== 1'b0) begin
          $error("cycle %0d: withdrawn atomic answered for ctx %0d error %b, expected ctx %0d",
                 cycle, at_rsp_ctx, at_rsp_error, at.ctx);
        end
        at = '{default: '0};
      end else begin
        if (at_rsp_ctx !== at.ctx || at_rsp_data !== at.r_data || at_rsp_error !== at.error) begin
          $error("cycle %0d: atomic answer ctx %0d data %h error %b, expected ctx %0d data %h error %b",
                 cycle, at_rsp_ctx, at_rsp_data, at_rsp_error, at.ctx, at.r_data, at.error);
        end
        if (rd_rsp_valid) answers_together++;
        atomics_done++;
        at = '{default: '0};
      end
    end
    if (at.answer_due && at.due < cycle) begin
      $error("cycle %0d: atomic answer for ctx %0d is late", cycle, at.ctx);
      at = '{default: '0};
    end
  endtask

  // ---------------------------------------------------------------------------
  // Scheduler-side transfers
  // ---------------------------------------------------------------------------
  task automatic take_requests();
    if (rd_req_valid && rd_req_ready) begin
      reads_issued.push_back('{ctx: rd_req_ctx, addr: rd_req_addr, spec: rd_req_spec});
      if (at.open) reads_under_atomic++;
    end
    if (at_req_valid && at_req_ready) begin
      if (at.open) $error("cycle %0d: second AtomicCompare taken while one is outstanding", cycle);
      at         = '{default: '0};
      at.open    = 1;
      at.ctx     = at_req_ctx;
      at.addr    = at_req_addr;
      at.compare = at_req_compare;
      at.swap    = at_req_swap;
      if (at_req_spec) begin
        at.withdrawn  = 1;
        at.answer_due = 1;
        at.due        = cycle + AnswerWithin;
        withdrawals++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Slave: AR, AW and W
  // ---------------------------------------------------------------------------
  task automatic check_ar();
    if (ar_waiting && !(ar_valid && ar === ar_held)) begin
      $error("cycle %0d: AR dropped or changed while waiting", cycle);
    end
    if (ar_valid && ar_ready) begin
      read_t req;
      if (reads_issued.size() == 0) begin
        $error("cycle %0d: AR with no read handed over", cycle);
        return;
      end
      req = reads_issued.pop_front();
      if (ar.addr !== req.addr || ar.len !== 8'd0 || ar.size !== SpecSize || ar.burst !== SpecIncr ||
          ar.lock !== 1'b0 || ar.prot !== SpecProt || ar.qos !== 4'd0 ||
          ar.cache !== (req.spec ? SpecCacheNoAlloc : SpecCacheAlloc) || ar.user[0] !== req.spec) begin
        $error("cycle %0d: AR %p for addr %h spec %b", cycle, ar, req.addr, req.spec);
      end
      if (id_read[ar.id] || (at.open && at.id_known && at.id == ar.id)) begin
        $error("cycle %0d: AR ID %0d is outstanding", cycle, ar.id);
      end
      id_read[ar.id] = 1;
      id_info[ar.id] = req;
      r_due.push_back('{id: ar.id, data: {$urandom(), $urandom()}, resp: random_resp(),
                        due: cycle + latency()});
    end
  endtask

  task automatic check_aw();
    if (aw_waiting && !(aw_valid && aw === aw_held)) begin
      $error("cycle %0d: AW dropped or changed while waiting", cycle);
    end
    if (!aw_valid) return;
    if (at.withdrawn) begin
      $error("cycle %0d: AW of a withdrawn AtomicCompare", cycle);
      return;
    end
    if (!at.open || at.aw_done) begin
      $error("cycle %0d: AW with no AtomicCompare handed over", cycle);
      return;
    end
    if (!at.id_known) begin
      if (id_read[aw.id]) $error("cycle %0d: AWID %0d has a read outstanding", cycle, aw.id);
      at.id_known = 1;
      at.id       = aw.id;
    end
    if (aw.id !== at.id || aw.addr !== at.addr || aw.atop !== SpecAtop || aw.len !== 8'd1 ||
        aw.size !== SpecSize || aw.burst !== (at.addr[3] ? SpecWrap : SpecIncr) ||
        aw.lock !== 1'b0 || aw.qos !== 4'd0 || aw.user !== '0 || aw.cache !== SpecCacheAlloc ||
        aw.prot !== SpecProt) begin
      $error("cycle %0d: AW %p for addr %h", cycle, aw, at.addr);
    end
    if (aw_ready) begin
      at.aw_done = 1;
      if (at.w_beats > 0) w_before_aw++;
      else if (w_valid && w_ready) w_with_aw++;
      else w_after_aw++;
      if (at.addr[3]) wrap_bursts++;
      else incr_bursts++;
    end
  endtask

  task automatic check_w();
    if (w_waiting && !(w_valid && w === w_held)) begin
      $error("cycle %0d: W dropped or changed while waiting", cycle);
    end
    if (w_valid && at.withdrawn) $error("cycle %0d: W of a withdrawn AtomicCompare", cycle);
    if (!(w_valid && w_ready)) return;
    if (!at.open || at.w_beats >= 2) begin
      $error("cycle %0d: W beat with no AtomicCompare beat owed", cycle);
      return;
    end
    if (w.data !== (at.w_beats == 0 ? at.compare : at.swap) || w.strb !== 8'hff ||
        w.last !== (at.w_beats == 1) || w.user !== '0) begin
      $error("cycle %0d: W beat %0d %p, compare %h swap %h", cycle, at.w_beats, w, at.compare,
             at.swap);
    end
    at.w_beats++;
  endtask

  // The memory answers once it has AW and both W beats
  task automatic schedule_atomic();
    if (!at.open || at.scheduled || !at.aw_done || at.w_beats < 2) return;
    at.scheduled = 1;
    r_due.push_back('{id: at.id, data: {$urandom(), $urandom()}, resp: random_resp(),
                      due: cycle + latency()});
    b_due.push_back('{id: at.id, data: '0, resp: random_resp(), due: cycle + latency()});
  endtask

  // ---------------------------------------------------------------------------
  // Slave: R and B beats taken at this edge
  // ---------------------------------------------------------------------------
  bit unexpected_now;
  bit response_error_now;

  task automatic take_r();
    if (!r_valid) return;
    if (r_kind_read) begin
      rd_expect.push_back('{ctx: id_info[r.id].ctx, data: r.data, error: is_error(r.resp),
                            due: cycle + AnswerWithin});
      id_read[r.id] = 0;
      if (is_error(r.resp)) begin
        response_error_now = 1;
        read_errors++;
      end
    end else if (r_kind_atomic) begin
      at.r_done  = 1;
      at.r_cycle = cycle;
      at.r_data  = r.data;
      if (is_error(r.resp)) begin
        at.error           = 1;
        response_error_now = 1;
        atomic_r_errors++;
      end
    end else begin
      unexpected_now = 1;
    end
  endtask

  task automatic take_b();
    if (!b_valid) return;
    if (b_kind_atomic) begin
      at.b_done  = 1;
      at.b_cycle = cycle;
      if (is_error(b.resp)) begin
        at.error           = 1;
        response_error_now = 1;
        atomic_b_errors++;
      end
    end else begin
      unexpected_now = 1;
    end
  endtask

  task automatic note_atomic_done();
    if (!at.open || at.answer_due || !at.r_done || !at.b_done) return;
    at.answer_due = 1;
    at.due        = cycle + AnswerWithin;
    if (at.r_cycle < at.b_cycle) r_first++;
    else if (at.b_cycle < at.r_cycle) b_first++;
    else r_b_together++;
  endtask

  // ---------------------------------------------------------------------------
  // Drive the next cycle
  // ---------------------------------------------------------------------------
  task automatic drive_r(bit no_stray);
    int due_at[$];
    r_valid       <= 1'b0;
    r_kind_read   = 0;
    r_kind_atomic = 0;
    foreach (r_due[i]) if (r_due[i].due <= cycle) due_at.push_back(i);
    if (due_at.size() != 0) begin
      int    pick;
      beat_t beat;
      pick = due_at[$urandom_range(0, due_at.size() - 1)];
      beat = r_due[pick];
      r_due.delete(pick);
      r_valid <= 1'b1;
      r       <= '{id: beat.id, data: beat.data, resp: beat.resp, last: 1'b1, user: '0};
      if (at.open && at.scheduled && beat.id == at.id && !at.r_done) r_kind_atomic = 1;
      else r_kind_read = 1;
    end else if (strays_on && !no_stray && $urandom_range(0, 999) < stray_rate) begin
      int id;
      // a second R for an AtomicCompare whose R is in is dropped like any stray
      if (at.open && at.r_done && !at.b_done && $urandom_range(0, 3) == 0) begin
        id = at.id;
        second_r++;
      end else begin
        id = $urandom_range(0, NumIds - 1);
        if (id_reserved(id)) return;
      end
      r_valid <= 1'b1;
      r       <= '{id: AxiIdWidth'(id), data: {$urandom(), $urandom()}, resp: random_resp(),
                   last: 1'($urandom_range(0, 1)), user: 1'($urandom_range(0, 1))};
      stray_r++;
    end
  endtask

  task automatic drive_b(bit no_stray);
    int due_at[$];
    b_valid       <= 1'b0;
    b_kind_atomic = 0;
    foreach (b_due[i]) if (b_due[i].due <= cycle) due_at.push_back(i);
    if (due_at.size() != 0) begin
      int pick;
      pick = due_at[$urandom_range(0, due_at.size() - 1)];
      b_valid <= 1'b1;
      b       <= '{id: b_due[pick].id, resp: b_due[pick].resp, user: '0};
      b_due.delete(pick);
      b_kind_atomic = 1;
    end else if (strays_on && !no_stray && $urandom_range(0, 999) < stray_rate) begin
      int id;
      // a B on a read's ID is a stray too
      id = $urandom_range(0, NumIds - 1);
      if (at.open && (!at.id_known || int'(at.id) == id)) return;
      if (aw_valid && int'(aw.id) == id) return;
      b_valid <= 1'b1;
      b       <= '{id: AxiIdWidth'(id), resp: random_resp(), user: 1'($urandom_range(0, 1))};
      stray_b++;
    end
  endtask

  task automatic drive_requests();
    bit rd_taken;
    bit at_taken;
    rd_taken = rd_req_valid && rd_req_ready;
    at_taken = at_req_valid && at_req_ready;

    if (rd_req_valid && !rd_taken && $urandom_range(0, 99) < drop_rate) begin
      rd_req_valid <= 1'b0;
    end else if ((!rd_req_valid || rd_taken) && traffic_on) begin
      rd_req_valid <= $urandom_range(0, 99) < read_rate;
      rd_req_ctx   <= ctx_id_t'($urandom_range(0, NumCtx - 1));
      rd_req_addr  <= random_pte_addr();
      rd_req_spec  <= 1'($urandom_range(0, 1));
    end else if (rd_taken) begin
      rd_req_valid <= 1'b0;
    end

    if (at_req_valid && !at_taken && $urandom_range(0, 99) < drop_rate) begin
      at_req_valid <= 1'b0;
      atomic_drops++;
    end else if ((!at_req_valid || at_taken) && traffic_on) begin
      at_req_valid   <= $urandom_range(0, 99) < atomic_rate;
      at_req_ctx     <= ctx_id_t'($urandom_range(0, NumCtx - 1));
      at_req_addr    <= random_pte_addr();
      at_req_compare <= {$urandom(), $urandom()};
      at_req_swap    <= {$urandom(), $urandom()};
    end else if (at_taken) begin
      at_req_valid <= 1'b0;
    end

    if (at_req_valid && !at_taken && !at.open) atomic_id_waits++;
    if (withdraw_rate != 0) at_req_spec <= $urandom_range(0, 99) < withdraw_rate;

    // an AtomicCompare held without a pause is never refused for long
    if (at_req_valid && !at_taken) atomic_wait++;
    else atomic_wait = 0;
    if (atomic_wait > StarveLimit) begin
      $error("cycle %0d: AtomicCompare refused for %0d cycles", cycle, atomic_wait);
      atomic_wait = 0;
    end
  endtask

  // The memory side is reset with the master, so nothing owed survives
  task automatic reset_models();
    reads_issued.delete();
    r_due.delete();
    b_due.delete();
    rd_expect.delete();
    foreach (id_read[i]) id_read[i] = 0;
    at                  = '{default: '0};
    r_kind_read         = 0;
    r_kind_atomic       = 0;
    b_kind_atomic       = 0;
    unexpected_owed     = 0;
    response_error_owed = 0;
    ar_waiting          = 0;
    aw_waiting          = 0;
    w_waiting           = 0;
    atomic_wait         = 0;
    r_valid      <= 1'b0;
    b_valid      <= 1'b0;
    ar_ready     <= 1'b0;
    aw_ready     <= 1'b0;
    w_ready      <= 1'b0;
    rd_req_valid <= 1'b0;
    at_req_valid <= 1'b0;
    at_req_spec  <= 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // One edge
  // ---------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      if (ar_valid !== 1'b0 || aw_valid !== 1'b0 || w_valid !== 1'b0 || r_ready !== 1'b0 ||
          b_ready !== 1'b0 || rd_req_ready !== 1'b0 || at_req_ready !== 1'b0) begin
        $error("outputs not quiet in reset");
      end
      if (reset_hold > 0) begin
        reset_hold--;
        if (reset_hold == 0) rst_n <= 1'b1;
      end
    end else if (reset_every > 0 && traffic_on && cycle % reset_every == reset_every - 1) begin
      cycle++;
      resets++;
      if (at.open) resets_under_atomic++;
      rst_n <= 1'b0;
      reset_hold = 3;
      reset_models();
    end else begin
      bit issued;
      cycle++;
      check_answers();

      issued = (rd_req_valid && rd_req_ready) || (at_req_valid && at_req_ready);
      unexpected_now     = 0;
      response_error_now = 0;
      take_r();
      take_b();
      note_atomic_done();
      check_ar();
      check_aw();
      check_w();
      take_requests();
      schedule_atomic();
      if (id_read.sum() with (int'(item)) == NumIds) ids_full++;

      unexpected_owed     = unexpected_now;
      response_error_owed = response_error_now;
      ar_waiting = ar_valid && !ar_ready;
      ar_held    = ar;
      aw_waiting = aw_valid && !aw_ready;
      aw_held    = aw;
      w_waiting  = w_valid && !w_ready;
      w_held     = w;

      // an ID handed over at this edge shows only on AR or AW next cycle
      drive_r(issued);
      drive_b(issued);
      ar_ready <= $urandom_range(0, 99) >= ar_stall;
      aw_ready <= $urandom_range(0, 99) >= aw_stall;
      w_ready  <= $urandom_range(0, 99) >= w_stall;
      drive_requests();
    end
  end

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  function automatic bit drained();
    return reads_issued.size() == 0 && r_due.size() == 0 && b_due.size() == 0 &&
           rd_expect.size() == 0 && !at.open && id_read.sum() with (int'(item)) == 0 &&
           !rd_req_valid && !at_req_valid;
  endfunction

  task automatic need(bit seen, string what);
    if (!seen) $error("never seen: %s", what);
  endtask

  initial begin
    // an edge on the reset, so flops that start random are cleared too
    rst_n = 1'b1;
    #0;
    rst_n        = 1'b0;
    rd_req_valid = 1'b0;
    at_req_valid = 1'b0;
    at_req_spec  = 1'b0;
    ar_ready     = 1'b0;
    aw_ready     = 1'b0;
    w_ready      = 1'b0;
    r_valid      = 1'b0;
    b_valid      = 1'b0;
    r            = '0;
    b            = '0;
    cycle        = 0;
    at           = '{default: '0};
    traffic_on   = 1'b1;
    strays_on    = 1'b1;
    foreach (id_read[i]) id_read[i] = 0;
    reset_hold   = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    wait (cycle >= cycles_limit);
    traffic_on = 1'b0;
    strays_on  = 1'b0;
    while (!drained() && cycle < cycles_limit + 20 * lat_max + 2000) @(posedge clk);
    repeat (AnswerWithin + 2) @(posedge clk);
    if (!drained() || at.open) begin
      $error("not drained: %0d reads handed over, %0d R and %0d B owed, %0d answers owed, atomic %0d",
             reads_issued.size(), r_due.size(), b_due.size(), rd_expect.size(), at.open);
    end

    $display("reads %0d (%0d under an atomic, %0d with errors), atomics %0d, dropped offers %0d",
             reads_done, reads_under_atomic, read_errors, atomics_done, atomic_drops);
    $display("R first %0d, B first %0d, together %0d; W before AW %0d, with %0d, after %0d",
             r_first, b_first, r_b_together, w_before_aw, w_with_aw, w_after_aw);
    $display("INCR %0d WRAP %0d; atomic R errors %0d, B errors %0d; stray R %0d (%0d second R), stray B %0d",
             incr_bursts, wrap_bursts, atomic_r_errors, atomic_b_errors, stray_r, second_r, stray_b);
    $display("both answers in one cycle %0d, cycles with every ID reading %0d, AtomicCompare refused with none outstanding %0d",
             answers_together, ids_full, atomic_id_waits);
    $display("resets %0d (%0d under an atomic), withdrawn atomics %0d", resets, resets_under_atomic,
             withdrawals);

    need(atomics_done >= 20, "twenty AtomicCompares");
    need(reads_done >= 100, "a hundred reads");
    need(reads_under_atomic > 0, "a read taken while an AtomicCompare is outstanding");
    need(r_first > 0, "atomic R before B");
    need(b_first > 0, "atomic B before R");
    need(incr_bursts > 0 && wrap_bursts > 0, "INCR and WRAP bursts");
    if (aw_stall > 0 && w_stall > 0) begin
      need(w_before_aw > 0, "W before AW");
      need(w_after_aw > 0, "W after AW");
    end
    need(w_with_aw > 0, "W with AW");
    need(answers_together > 0, "read and atomic answers in one cycle");
    if (reset_every > 0) need(resets_under_atomic > 0, "a reset with an AtomicCompare open");
    if (withdraw_rate > 0) need(withdrawals >= 20, "twenty withdrawn AtomicCompares");
    if (error_rate > 0) begin
      need(read_errors > 0, "a read error");
      need(atomic_r_errors > 0, "an atomic R error");
      need(atomic_b_errors > 0, "an atomic B error");
    end
    if (stray_rate > 0) begin
      need(stray_r > 0 && stray_b > 0, "stray R and B beats");
      need(second_r > 0, "a second R for an AtomicCompare");
    end
    $display("TEST PASSED");
    $finish;
  end

endmodule
