// AXI memory model: page-table reads and AtomicCompare for A/D update

typedef struct {
  bit [AxiIdWidth-1:0] id;
  paddr_t              addr;
  bit                  user;
  longint              due;
} axi_read_t;

typedef struct {
  longint              cycle;
  bit [AxiIdWidth-1:0] id;
  paddr_t              addr;
  bit [63:0]           compare;
  bit [63:0]           swap;
  bit [63:0]           old;
  bit                  success;
  bit                  error;
  int                  core;
  int                  rob;
  longint              done_cycle;  // both R and B taken, -1 before
} tb_atomic_t;

typedef struct {
  longint    cycle;
  bit [63:0] data;
} tb_read_value_t;

class tb_axi_memory;
  virtual gdt_tb_axi_if vif;
  tb_memory    mem;
  tb_env       env;
  int          spurious_pct = 0;
  bit          spurious_active;
  int unsigned spurious_sent;
  longint      stray_taken = -1;   // cycle the last stray R or B beat was taken

  // knobs
  int          latency_min = 40;
  int          latency_max = 40;
  int          ar_ready_pct = 100;
  int          r_gap_pct = 0;
  bit          in_order;             // R beats in AR order, so runs repeat exactly
  int          extra_delay [paddr_t];  // cycles added to every read of a PTE address

  // AtomicCompare knobs
  int          aw_ready_pct = 70;
  int          w_ready_pct = 70;
  int          atomic_latency_min = 10;
  int          atomic_latency_max = 60;
  // error responses by gdt_pkg label (AxiRespSlvErr, AxiRespDecErr)
  bit [1:0]    atomic_r_error [paddr_t];
  bit [1:0]    atomic_b_error [paddr_t];
  bit [63:0]   interfere [paddr_t];  // written on the AW to that address, once
  bit          hold_aw;
  bit          hold_rsp;
  bit          hold_second;
  int          atomic_order;         // 0 random, 1 R first, 2 B first
  int          spurious_b_pct = 0;   // per mille

  axi_read_t   pending [$];
  bit          id_busy [8];
  bit          r_active;
  bit          r_atomic;
  axi_read_t   r_beat;
  bit [63:0]   r_data;

  // per PTE address: last AR issue and last R beat, reads outstanding, and
  // the values returned
  longint         last_ar [paddr_t];
  // AR addresses in issue order, while a test asks for them
  bit             keep_ar_log;
  paddr_t         ar_log [$];
  longint         last_r [paddr_t];
  int             in_flight [paddr_t];
  tb_read_value_t read_values [paddr_t][$];

  // the AtomicCompare in progress
  bit                  aw_taken;
  axi_aw_t             aw_req;
  bit [63:0]           w_beats [$];
  bit                  atomic_complete;
  bit                  atomic_written;
  longint              atomic_due;
  bit [63:0]           atomic_old;
  bit                  r_done;
  bit                  b_done;
  bit                  b_active;
  bit                  spurious_b_active;
  axi_b_t              b_beat;
  int                  log_index;

  int unsigned atomics;
  int unsigned atomic_ok;
  int unsigned atomic_fail;
  int unsigned atomic_errors;
  int unsigned spurious_b_sent;
  tb_atomic_t  atomic_log [$];

  int unsigned reads;
  int unsigned reads_spec;
  int unsigned max_outstanding;
  bit          prev_ar_wait;
  axi_ar_t     prev_ar;
  bit          prev_aw_wait;
  axi_aw_t     prev_aw;
  bit          prev_w_wait;
  axi_w_t      prev_w;
  bit          in_reset;

  function new(virtual gdt_tb_axi_if vif, tb_memory mem);
    this.vif = vif;
    this.mem = mem;
    reset();
  endfunction

  // A write already made stays in memory; whatever was in flight is gone
  function void reset();
    pending.delete();
    foreach (id_busy[i]) id_busy[i] = 0;
    r_active     = 0;
    r_atomic     = 0;
    spurious_active = 0;
    prev_ar_wait = 0;
    prev_aw_wait = 0;
    prev_w_wait  = 0;
    in_flight.delete();
    clear_atomic();
    b_active          = 0;
    spurious_b_active = 0;
  endfunction

  function void clear_atomic();
    aw_taken        = 0;
    w_beats.delete();
    atomic_complete = 0;
    atomic_written  = 0;
    r_done          = 0;
    b_done          = 0;
    log_index       = -1;
  endfunction

  function int outstanding();
    return pending.size() + (r_active && !r_atomic ? 1 : 0);
  endfunction

  // 0 none, 1 AW presented but not taken, 2 taken and not yet written,
  // 3 written with both responses due, 4 one of R and B sent
  function int atomic_phase();
    if (!aw_taken) return vif.aw_valid === 1'b1 ? 1 : 0;
    if (!atomic_written) return 2;
    if (!r_done && !b_done) return 3;
    return 4;
  endfunction

  // Was a PTE address read, or in flight, from since until now
  function bit walked(paddr_t addr, longint since);
    if (in_flight.exists(addr) && in_flight[addr] > 0) return 1;
    if (last_ar.exists(addr) && last_ar[addr] >= since) return 1;
    if (last_r.exists(addr) && last_r[addr] >= since) return 1;
    return 0;
  endfunction

  // Did an R beat of a read return this value for the address since a cycle
  function bit returned(paddr_t addr, bit [63:0] value, longint since);
    if (!read_values.exists(addr)) return 0;
    for (int i = read_values[addr].size() - 1; i >= 0; i--) begin
      if (read_values[addr][i].cycle < since) break;
      if (read_values[addr][i].data == value) return 1;
    end
    return 0;
  endfunction

  function void sample(bit rst_active);
    in_reset = rst_active;
    if (rst_active) begin
      reset();
      return;
    end

    // AR stability
    if (prev_ar_wait) begin
      if (!vif.ar_valid) fail("AXI AR valid dropped before ready");
      else if (vif.ar != prev_ar) fail("AXI AR payload changed while waiting for ready");
    end
    prev_ar_wait = vif.ar_valid && !vif.ar_ready;
    prev_ar      = vif.ar;

    // AR transfer
    if (vif.ar_valid && vif.ar_ready) begin
      axi_read_t rd;
      paddr_t    addr = vif.ar.addr;
      if (id_busy[vif.ar.id]) fail($sformatf("AXI ARID %0d reused while outstanding", vif.ar.id));
      if (vif.ar.len != 0 || vif.ar.size != 3 || vif.ar.burst != BurstIncr)
        fail($sformatf("AXI AR len %0d size %0d burst %0d, expected a single 8-byte INCR beat",
                       vif.ar.len, vif.ar.size, vif.ar.burst));
      if (addr[2:0] != 0) fail($sformatf("AXI AR address %h not 8-byte aligned", addr));
      if (!mem.is_table(addr))
        fail($sformatf("AXI AR address %h is outside every page level_table", addr));
      rd.id   = vif.ar.id;
      rd.addr = {addr[55:3], 3'b0};
      rd.user = vif.ar.user[0];
      rd.due  = cycle + $urandom_range(latency_max, latency_min);
      if (extra_delay.exists(rd.addr)) rd.due += extra_delay[rd.addr];
      pending.push_back(rd);
      id_busy[rd.id] = 1;
      last_ar[rd.addr] = cycle;
      if (keep_ar_log) ar_log.push_back(rd.addr);
      in_flight[rd.addr] = in_flight.exists(rd.addr) ? in_flight[rd.addr] + 1 : 1;
      reads++;
      if (env != null && env.trace)
        $display("%0d axi AR id %0d addr %h user %0d", cycle, rd.id, rd.addr, rd.user);
      if (rd.user) reads_spec++;
      else if (env != null) env.check_aruser(rd.addr);
      if (outstanding() > max_outstanding) max_outstanding = outstanding();
    end

    // R transfer
    if (spurious_active && vif.r_valid && vif.r_ready) begin
      spurious_active = 0;
      spurious_sent++;
      stray_taken = cycle;
    end else if (r_active && r_atomic && vif.r_valid && vif.r_ready) begin
      if (env != null && env.trace)
        $display("%0d axi R id %0d atomic addr %h data %h", cycle, r_beat.id, r_beat.addr, r_data);
      r_active = 0;
      r_atomic = 0;
      r_done   = 1;
      release_atomic();
    end else if (r_active && vif.r_valid && vif.r_ready) begin
      if (env != null && env.trace)
        $display("%0d axi R id %0d addr %h data %h", cycle, r_beat.id, r_beat.addr, r_data);
      id_busy[r_beat.id] = 0;
      last_r[r_beat.addr] = cycle;
      in_flight[r_beat.addr]--;
      read_values[r_beat.addr].push_back('{cycle, r_data});
      if (read_values[r_beat.addr].size() > 64) void'(read_values[r_beat.addr].pop_front());
      r_active = 0;
    end

    sample_write_channels();
  endfunction

  function void sample_write_channels();
    // AW and W stability
    if (prev_aw_wait) begin
      if (!vif.aw_valid) fail("AXI AW valid dropped before ready");
      else if (vif.aw != prev_aw) fail("AXI AW payload changed while waiting for ready");
    end
    prev_aw_wait = vif.aw_valid && !vif.aw_ready;
    prev_aw      = vif.aw;
    if (prev_w_wait) begin
      if (!vif.w_valid) fail("AXI W valid dropped before ready");
      else if (vif.w != prev_w) fail("AXI W payload changed while waiting for ready");
    end
    prev_w_wait = vif.w_valid && !vif.w_ready;
    prev_w      = vif.w;

    // AW transfer
    if (vif.aw_valid && vif.aw_ready) begin
      axi_aw_t aw   = vif.aw;
      paddr_t  addr = aw.addr;
      if (aw_taken)
        fail($sformatf("AXI AW id %0d addr %h while an AtomicCompare (id %0d addr %h) is outstanding",
                       aw.id, addr, aw_req.id, aw_req.addr));
      if (id_busy[aw.id])
        fail($sformatf("AXI AWID %0d in use by an outstanding read or AtomicCompare", aw.id));
      if (aw.atop != AtopCompare)
        fail($sformatf("AXI AWATOP %b, expected AtomicCompare %b", aw.atop, AtopCompare));
      if (aw.len != 1 || aw.size != 3)
        fail($sformatf("AXI AW len %0d size %0d, expected 1 and 3", aw.len, aw.size));
      if (aw.burst != (addr[3] ? BurstWrap : BurstIncr))
        fail($sformatf("AXI AW burst %b for address %h", aw.burst, addr));
      if (aw.cache != 4'b1111 || aw.prot != 3'b001)
        fail($sformatf("AXI AW cache %b prot %b, expected 1111 and 001", aw.cache, aw.prot));
      if (aw.lock != 0 || aw.qos != 0 || aw.user != 0)
        fail($sformatf("AXI AW lock %0d qos %0d user %0d, expected 0", aw.lock, aw.qos, aw.user));
      if (addr[2:0] != 0) fail($sformatf("AXI AW address %h not 8-byte aligned", addr));
      if (!mem.is_table(addr))
        fail($sformatf("AXI AW address %h is outside every page-table page", addr));
      if (env != null && env.trace)
        $display("%0d axi AW id %0d addr %h", cycle, aw.id, addr);
      aw_taken = 1;
      aw_req   = aw;
      aw_req.addr = {addr[55:3], 3'b0};
      id_busy[aw.id] = 1;
      // another agent writes the PTE between the read and the compare
      if (interfere.exists(aw_req.addr)) begin
        if (env != null && env.trace)
          $display("%0d axi interference at %h: %h", cycle, aw_req.addr, interfere[aw_req.addr]);
        mem.write(aw_req.addr, interfere[aw_req.addr]);
        interfere.delete(aw_req.addr);
      end
    end

    // W transfer
    if (vif.w_valid && vif.w_ready) begin
      if (w_beats.size() >= 2) begin
        fail("AXI W beat of a second AtomicCompare while one is outstanding");
      end else begin
        if (vif.w.strb != '1) fail($sformatf("AXI W strobe %h, expected all ones", vif.w.strb));
        if (vif.w.last != (w_beats.size() == 1))
          fail($sformatf("AXI W beat %0d with WLAST %0d", w_beats.size(), vif.w.last));
        if (vif.w.user != 0) fail("AXI WUSER not zero");
        if (env != null && env.trace)
          $display("%0d axi W beat %0d data %h", cycle, w_beats.size(), vif.w.data);
        w_beats.push_back(vif.w.data);
      end
    end

    // the operation is known once AW and both W beats are in
    if (aw_taken && w_beats.size() == 2 && !atomic_complete) begin
      tb_atomic_t entry;
      atomic_complete = 1;
      atomic_due      = cycle + $urandom_range(atomic_latency_max, atomic_latency_min);
      atomics++;
      entry.cycle   = cycle;
      entry.id      = aw_req.id;
      entry.addr    = aw_req.addr;
      entry.compare = w_beats[0];
      entry.swap    = w_beats[1];
      entry.core    = -1;
      entry.rob     = -1;
      entry.done_cycle = -1;
      if (env != null) env.check_atomic(entry);
      atomic_log.push_back(entry);
      log_index = atomic_log.size() - 1;
    end

    // B transfer
    if (vif.b_valid && vif.b_ready) begin
      if (spurious_b_active) begin
        spurious_b_active = 0;
        spurious_b_sent++;
        stray_taken = cycle;
      end else if (b_active) begin
        if (env != null && env.trace) $display("%0d axi B id %0d", cycle, b_beat.id);
        b_active = 0;
        b_done   = 1;
        release_atomic();
      end
    end
  endfunction

  function void release_atomic();
    if (!(r_done && b_done)) return;
    atomic_log[log_index].done_cycle = cycle;
    id_busy[aw_req.id] = 0;
    clear_atomic();
  endfunction

  // An R or B beat with an ID that is not outstanding, held from the next
  // drive until taken. A reset clears it at its next edge, so a test calls
  // this after rst_ni rises to present the beat in the first cycle.
  function void stray_response(bit on_b, bit [AxiIdWidth-1:0] id, bit [63:0] data);
    if (on_b) begin
      spurious_b_active = 1;
      b_beat.id         = id;
      b_beat.resp       = RespOkay;
      b_beat.user       = '0;
    end else begin
      spurious_active = 1;
      r_beat.id       = id;
      r_beat.addr     = '0;
      r_data          = data;
    end
  endfunction

  function bit atomic_error();
    return atomic_r_error.exists(aw_req.addr) || atomic_b_error.exists(aw_req.addr);
  endfunction

  // The compare and swap, through the memory's log
  function void apply_atomic();
    bit error = atomic_error();
    atomic_written = 1;
    atomic_old     = mem.read_now(aw_req.addr);
    atomic_log[log_index].old     = atomic_old;
    atomic_log[log_index].error   = error;
    atomic_log[log_index].success = !error && atomic_old == atomic_log[log_index].compare;
    if (error) atomic_errors++;
    else if (atomic_log[log_index].success) begin
      mem.write(aw_req.addr, atomic_log[log_index].swap);
      atomic_ok++;
    end else begin
      atomic_fail++;
    end
    if (env != null && env.trace)
      $display("%0d axi atomic at %h compare %h swap %h old %h: %s", cycle, aw_req.addr,
               atomic_log[log_index].compare, atomic_log[log_index].swap, atomic_old,
               error ? "error" : (atomic_log[log_index].success ? "written" : "compare failed"));
  endfunction

  function bit atomic_r_ready();
    if (!atomic_written || r_done || r_active || hold_rsp) return 0;
    if (hold_second && b_done) return 0;
    if (atomic_order == 2 && !b_done) return 0;
    return 1;
  endfunction

  function void drive();
    if (!in_reset && atomic_complete && !atomic_written && cycle >= atomic_due) apply_atomic();

    vif.aw_ready = !in_reset && !hold_aw && ($urandom_range(99) < aw_ready_pct);
    vif.w_ready  = !in_reset && ($urandom_range(99) < w_ready_pct);
    vif.ar_ready = !in_reset && ($urandom_range(99) < ar_ready_pct);
    if (!r_active && !spurious_active && !in_reset && $urandom_range(999) < spurious_pct) begin
      // an R beat with an ID that is not outstanding, which must be dropped
      bit [AxiIdWidth-1:0] id = $urandom;
      if (!id_busy[id] && !(vif.ar_valid && vif.ar.id == id) && !(vif.aw_valid && vif.aw.id == id)) begin
        spurious_active = 1;
        r_beat.id       = id;
        r_beat.addr     = '0;
        r_data          = {$urandom, $urandom};
      end
    end
    if (!r_active && !spurious_active && !in_reset && $urandom_range(99) >= r_gap_pct) begin
      int ready_idx [$];
      foreach (pending[i]) if (pending[i].due <= cycle) ready_idx.push_back(i);
      if (atomic_r_ready() && (ready_idx.size() == 0 || $urandom_range(ready_idx.size()) == 0)) begin
        r_beat.id   = aw_req.id;
        r_beat.addr = aw_req.addr;
        r_active    = 1;
        r_atomic    = 1;
        r_data      = atomic_old;
      end else if (ready_idx.size() > 0) begin
        int pick = in_order ? ready_idx[0] : ready_idx[$urandom_range(ready_idx.size() - 1)];
        r_beat = pending[pick];
        pending.delete(pick);
        r_active = 1;
        r_data   = mem.read_now(r_beat.addr);
      end
    end
    vif.r_valid = r_active || spurious_active;
    if (r_active || spurious_active) begin
      vif.r.id   = r_beat.id;
      vif.r.data = r_data;
      if (spurious_active) vif.r.resp = RespOkay;
      else if (r_atomic) vif.r.resp = atomic_r_error.exists(r_beat.addr) ?
                                      resp_code(atomic_r_error[r_beat.addr]) : RespOkay;
      else vif.r.resp = mem.error_at.exists(r_beat.addr) ?
                        (r_beat.addr[3] ? RespDecErr : RespSlvErr) : RespOkay;
      vif.r.last = 1'b1;
      vif.r.user = '0;
    end else begin
      vif.r = '0;
    end

    // B
    if (!b_active && !spurious_b_active && !in_reset) begin
      if (atomic_written && !b_done && !hold_rsp && !(hold_second && r_done) &&
          !(atomic_order == 1 && !r_done) && $urandom_range(3) != 0) begin
        b_active     = 1;
        b_beat.id    = aw_req.id;
        b_beat.resp  = atomic_b_error.exists(aw_req.addr) ? resp_code(atomic_b_error[aw_req.addr]) :
                                                            RespOkay;
        b_beat.user  = '0;
      end else if ($urandom_range(999) < spurious_b_pct) begin
        bit [AxiIdWidth-1:0] id = $urandom;
        if (!id_busy[id] && !(vif.aw_valid && vif.aw.id == id) && !(vif.ar_valid && vif.ar.id == id)) begin
          spurious_b_active = 1;
          b_beat.id   = id;
          b_beat.resp = RespOkay;
          b_beat.user = '0;
        end
      end
    end
    vif.b_valid = spurious_b_active || (!in_reset && b_active);
    vif.b       = vif.b_valid ? b_beat : axi_b_t'('0);
  endfunction
endclass
