// AXI memory model

typedef struct {
  bit [AxiIdWidth-1:0] id;
  paddr_t              addr;
  bit                  user;
  longint              due;
} axi_read_t;

class tb_axi_memory;
  virtual gdt_tb_axi_if vif;
  tb_memory    mem;
  tb_env       env;
  int          spurious_pct = 0;
  bit          spurious_active;
  int unsigned spurious_sent;

  // knobs
  int          latency_min = 40;
  int          latency_max = 40;
  int          ar_ready_pct = 100;
  int          r_gap_pct = 0;
  bit          in_order;             // R beats in AR order, so runs repeat exactly
  int          extra_delay [paddr_t];  // cycles added to every read of a PTE address

  axi_read_t   pending [$];
  bit          id_busy [8];
  bit          r_active;
  axi_read_t   r_beat;
  bit [63:0]   r_data;

  // per PTE address: last AR issue and last R beat, and reads outstanding
  longint      last_ar [paddr_t];
  longint      last_r [paddr_t];
  int          in_flight [paddr_t];

  int unsigned reads;
  int unsigned reads_spec;
  int unsigned max_outstanding;
  bit          prev_ar_wait;
  axi_ar_t     prev_ar;
  bit          in_reset;

  function new(virtual gdt_tb_axi_if vif, tb_memory mem);
    this.vif = vif;
    this.mem = mem;
    reset();
  endfunction

  function void reset();
    pending.delete();
    foreach (id_busy[i]) id_busy[i] = 0;
    r_active     = 0;
    spurious_active = 0;
    prev_ar_wait = 0;
    in_flight.delete();
  endfunction

  function int outstanding();
    return pending.size() + (r_active ? 1 : 0);
  endfunction

  // Was a PTE address read, or in flight, from since until now
  function bit walked(paddr_t addr, longint since);
    if (in_flight.exists(addr) && in_flight[addr] > 0) return 1;
    if (last_ar.exists(addr) && last_ar[addr] >= since) return 1;
    if (last_r.exists(addr) && last_r[addr] >= since) return 1;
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
      if (vif.ar.len != 0 || vif.ar.size != 3 || vif.ar.burst != 2'b01)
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
    end else if (r_active && vif.r_valid && vif.r_ready) begin
      if (env != null && env.trace)
        $display("%0d axi R id %0d addr %h data %h", cycle, r_beat.id, r_beat.addr, r_data);
      id_busy[r_beat.id] = 0;
      last_r[r_beat.addr] = cycle;
      in_flight[r_beat.addr]--;
      r_active = 0;
    end

    // write channels idle, B and R ready out of reset
    if (vif.aw_valid) fail("AXI AW valid in release 1");
    if (vif.w_valid) fail("AXI W valid in release 1");
  endfunction

  function void drive();
    vif.aw_ready = 1'b1;
    vif.w_ready  = 1'b1;
    vif.b_valid  = 1'b0;
    vif.b        = '0;
    vif.ar_ready = !in_reset && ($urandom_range(99) < ar_ready_pct);
    if (!r_active && !spurious_active && !in_reset && $urandom_range(999) < spurious_pct) begin
      // an R beat with an ID that is not outstanding, which must be dropped
      bit [AxiIdWidth-1:0] id = $urandom;
      if (!id_busy[id] && !(vif.ar_valid && vif.ar.id == id)) begin
        spurious_active = 1;
        r_beat.id       = id;
        r_beat.addr     = '0;
        r_data          = {$urandom, $urandom};
      end
    end
    if (!r_active && !spurious_active && !in_reset && $urandom_range(99) >= r_gap_pct) begin
      int ready_idx [$];
      foreach (pending[i]) if (pending[i].due <= cycle) ready_idx.push_back(i);
      if (ready_idx.size() > 0) begin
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
      vif.r.resp = !spurious_active && mem.error_at.exists(r_beat.addr) ?
                   (r_beat.addr[3] ? AxiRespDecErr : AxiRespSlvErr) : AxiRespOkay;
      vif.r.last = 1'b1;
      vif.r.user = '0;
    end else begin
      vif.r = '0;
    end
  endfunction
endclass
