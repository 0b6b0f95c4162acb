// Cover points of the test plan on the cluster bench

`ifndef GDT_GATE_LEVEL
  // Events are noted one unit after the edge, once the models have sampled
  // it, and each cover point below counts the cycles in which its event
  // happened. Port outputs are taken at the edge itself. Where a point needs
  // to know where a lookup stands inside the cluster, it reads the lookup
  // state of the squash comparison (Verification hooks of the design
  // specification) and the walk requests of the slice probe, never to
  // judge an answer.

  function automatic bit cover_entry_covers(tlb_entry_t entry, core_req_t req, csr_t csr);
    vpn_t vpn  = vpn_t'(req.va >> 12);
    vpn_t mask = ~((vpn_t'(1) << (9 * int'(entry.level))) - 1);
    if ((vpn & mask) != entry.vpn || entry.virt != req.virt) return 0;
    if (entry.virt)
      return entry.vmid == csr.hgatp_vmid && (entry.g || entry.asid == csr.vsatp_asid);
    return entry.g || entry.asid == csr.satp_asid;
  endfunction

  // Fence form and operands: eight forms with rs1 and rs2 each x0 or not,
  // then SFENCE.W.INVAL and SFENCE.INVAL.IR
  function automatic int cover_fence_index(core_req_t req);
    int form;
    case (req.access)
      AccSfenceVma:     form = req.virt ? 1 : 0;
      AccHfenceVvma:    form = 2;
      AccHfenceGvma:    form = 3;
      AccSinvalVma:     form = req.virt ? 5 : 4;
      AccHinvalVvma:    form = 6;
      AccHinvalGvma:    form = 7;
      AccSfenceWInval:  return 32;
      AccSfenceInvalIr: return 33;
      default:          return -1;
    endcase
    return form * 4 + 2 * int'(!req.rs1_zero) + int'(!req.rs2_zero);
  endfunction

  function automatic bit cover_squash_covers(rob_idx_t rob, rob_idx_t squash, rob_idx_t retire);
    rob_idx_t squash_age = rob_idx_t'(squash - retire);
    return squash_age == '1 || rob_idx_t'(rob - retire) > squash_age;
  endfunction

  // Page size of an answered translation, when the tables gave the same size
  // at the acceptance and now, else -1
  function automatic int cover_answer_level(tb_instr in);
    for (int ad = 0; ad < 2; ad++) begin
      ref_result_t accepted = ref_translate(env.mem, in.req, in.csr, in.accept_version, ad);
      ref_result_t current  = ref_translate(env.mem, in.req, in.csr, env.mem.version, ad);
      if (accepted.at_port) return -1;
      if (accepted.cause == CauseNone && accepted.level >= 0 && accepted.level == current.level)
        return accepted.level;
    end
    return -1;
  endfunction

  // AtomicCompare failed because the PTE changed under it
  int unsigned cover_atomic_fail_prev;
  bit          cover_atomic_fail_seen;

  always @(posedge clk) begin
    #1;
    cover_atomic_fail_seen = 0;
    if (loop_on) begin
      cover_atomic_fail_seen = env.axi.atomic_fail > cover_atomic_fail_prev;
      cover_atomic_fail_prev = env.axi.atomic_fail;
    end
  end

  c_atomic_compare_failed : cover property (@(posedge clk) cover_atomic_fail_seen);

  for (genvar c = 0; c < Cores; c++) begin : g_cover
    localparam int unsigned Itlb   = ReleaseCfg.ItlbEntries;
    localparam int unsigned Dtlb   = ReleaseCfg.DtlbEntries;
    localparam int unsigned Shadow = ReleaseCfg.ShadowEntries;

    // A translation of the request in the core's L1 or shadow buffer
    function automatic bit resident(core_req_t req, csr_t csr);
      for (int i = 0; i < Shadow; i++)
        if (u_dut.g_core[c].u_core_tlb.u_shadow.valid_q[i] &&
            cover_entry_covers(u_dut.g_core[c].u_core_tlb.u_shadow.entry_q[i], req, csr))
          return 1;
      if (req.access == AccFetch) begin
        for (int i = 0; i < Itlb; i++)
          if (u_dut.g_core[c].u_core_tlb.u_itlb.valid_q[i] &&
              cover_entry_covers(u_dut.g_core[c].u_core_tlb.u_itlb.entry_q[i], req, csr))
            return 1;
      end else begin
        for (int i = 0; i < Dtlb; i++)
          if (u_dut.g_core[c].u_core_tlb.u_dtlb.valid_q[i] &&
              cover_entry_covers(u_dut.g_core[c].u_core_tlb.u_dtlb.entry_q[i], req, csr))
            return 1;
      end
      return 0;
    endfunction

    // Per ROB index: found in the L1 or shadow buffer at acceptance, decided
    // at the port, last PTE address of its walk, refill answer that owns a
    // shadow entry until it retires, a fence that came after its last PTE
    // read but before its shadow insert, and a lookup of a page that a
    // younger request brought in and lost to a squash
    bit         resident_at [256];
    bit         decided_at [256];
    paddr_t     last_read [256];
    tb_instr    owner [256];
    bit         fence_after [256];
    bit         claimed [256];
    int         read_back [$];
    longint     walk_taken [vpn_t];
    tb_instr    clean_wait [$];
    longint     clean_due [$];

    logic       shadow_valid_prev [Shadow];
    tlb_entry_t shadow_entry_prev [Shadow];
    epoch_t     epoch_prev;
    epoch_t     walker_prev;
    rob_idx_t   retire_prev;

    bit [33:0]  fence_seen;
    bit [8:0]   size_seen;
    bit [2:0]   squash_hit_seen;
    bit [8:0]   squash_l2_seen;
    bit         squash_walk_seen;
    bit         late_fence_seen;
    bit         older_hit_seen;
    bit         owner_clean_seen;
    bit         gstage_table_seen;

    always @(posedge clk) begin
      bit        live;
      bit        presented;
      bit        accepted;
      bit        hit_valid;
      bit        refill_valid;
      bit        squash;
      bit        r_beat;
      bit        walk_valid;
      core_req_t req;
      csr_t      csr;
      core_rsp_t hit;
      core_rsp_t refill;
      rob_idx_t  squash_idx;
      rob_idx_t  retire;
      vpn_t      walk_vpn;
      epoch_t    epoch;
      epoch_t    walker;
      bit        fence_arrived;
      bit        inserted [Shadow];
      tb_core    core;
      tb_instr   in;
      int        level;

      // port outputs as sampled at the edge
      live         = loop_on && rst_ni;
      presented    = core_if[c].req_valid;
      accepted     = core_if[c].req_valid && core_if[c].req_ready;
      req          = core_if[c].req;
      csr          = core_if[c].csr;
      hit_valid    = core_if[c].hit_valid;
      hit          = core_if[c].hit;
      refill_valid = core_if[c].refill_valid;
      refill       = core_if[c].refill;
      squash       = core_if[c].squash_valid;
      squash_idx   = core_if[c].squash_idx;
      retire       = core_if[c].retire_ptr;
      r_beat       = axi_if.r_valid && axi_if.r_ready;
      walk_valid   = u_dut.walk_req_valid[c] && u_dut.walk_req_ready[c];
      walk_vpn     = u_dut.walk_req[c].vpn;
      #1;

      fence_seen        = '0;
      size_seen         = '0;
      squash_hit_seen   = '0;
      squash_l2_seen    = '0;
      squash_walk_seen  = 0;
      late_fence_seen   = 0;
      older_hit_seen    = 0;
      owner_clean_seen  = 0;
      gstage_table_seen = 0;
      epoch             = u_dut.g_core[c].u_core_tlb.epoch_q;
      walker            = u_dut.u_walk.u_walk_scheduler.u_fence.epoch_q;
      fence_arrived     = epoch != epoch_prev || walker != walker_prev;
      for (int i = 0; i < Shadow; i++)
        inserted[i] = u_dut.g_core[c].u_core_tlb.u_shadow.valid_q[i] &&
                      (!shadow_valid_prev[i] ||
                       u_dut.g_core[c].u_core_tlb.u_shadow.entry_q[i] != shadow_entry_prev[i]);

      if (!live) begin
        for (int r = 0; r < 256; r++) begin
          owner[r]       = null;
          fence_after[r] = 0;
          claimed[r]     = 0;
        end
        read_back.delete();
        walk_taken.delete();
        clean_wait.delete();
        clean_due.delete();
      end else begin
        core = env.cores[c];
        if (walk_valid) walk_taken[walk_vpn] = cycle;

        // a request presented in the cycle of a squash that covers it
        if (presented && squash && req.access < AccSfenceVma &&
            cover_squash_covers(req.rob, squash_idx, retire)) begin
          automatic ref_result_t res = ref_translate(env.mem, req, csr, env.mem.version);
          if (!res.at_port) begin
            if (resident(req, csr)) squash_hit_seen[0] = 1;
            else squash_l2_seen[0] = 1;
          end
        end

        // acceptance
        if (accepted && core.by_rob.exists(int'(req.rob))) begin
          in = core.by_rob[int'(req.rob)];
          if (in.kind == KindMem) begin
            automatic ref_result_t res = ref_translate(env.mem, in.req, in.csr, env.mem.version);
            automatic int reads = res.naddr < RefMaxReads ? res.naddr : RefMaxReads;
            resident_at[req.rob] = resident(req, csr);
            decided_at[req.rob]  = res.at_port;
            last_read[req.rob]   = reads > 0 ? res.addrs[reads-1] : '0;
          end
          owner[req.rob]       = null;
          fence_after[req.rob] = 0;
          claimed[req.rob]     = 0;
        end

        // hit lane
        if (hit_valid && core.by_rob.exists(int'(hit.rob))) begin
          in = core.by_rob[int'(hit.rob)];
          if (in.answered && in.answer_cycle == cycle && in.path == PathHit &&
              in.rsp.cause == CauseNone && !decided_at[hit.rob]) begin
            level = cover_answer_level(in);
            if (level >= 0) size_seen[level] = 1;
            if (claimed[hit.rob]) older_hit_seen = 1;
          end
        end

        // refill lane
        if (refill_valid && core.by_rob.exists(int'(refill.rob))) begin
          in = core.by_rob[int'(refill.rob)];
          if (in.answered && in.answer_cycle == cycle) begin
            if (refill.fence_ack) begin
              automatic int index = cover_fence_index(in.req);
              if (index >= 0) fence_seen[index] = 1;
            end else begin
              if (in.rsp.implicit &&
                  in.rsp.cause inside {CauseFetchGuestPage, CauseLoadGuestPage, CauseStoreGuestPage})
                gstage_table_seen = 1;
              if (in.rsp.cause == CauseNone && in.path inside {PathL2, PathWalk}) begin
                level = cover_answer_level(in);
                if (level >= 0) size_seen[(in.path == PathL2 ? 3 : 6) + level] = 1;
                owner[refill.rob] = in;
                if (fence_after[refill.rob]) late_fence_seen = 1;
              end
              fence_after[refill.rob] = 0;
            end
          end
        end

        // squash, by where each covered lookup stands
        if (squash) begin
          foreach (core.squashed[rob]) begin
            automatic tb_instr gone = core.squashed[rob];
            if (core.squashed_at[rob] != cycle || gone.kind != KindMem || !gone.accepted) continue;
            owner[rob]       = null;
            fence_after[rob] = 0;
            if (!gone.answered) begin
              automatic longint age = cycle - gone.accept_cycle;
              automatic vpn_t vpn = vpn_t'(gone.req.va >> 12);
              if (walk_taken.exists(vpn) && walk_taken[vpn] >= gone.accept_cycle)
                squash_walk_seen = 1;
              else if (!decided_at[rob] && resident_at[rob] && age <= 2)
                squash_hit_seen[age] = 1;
              else if (!decided_at[rob] && !resident_at[rob] && age <= 8)
                squash_l2_seen[age] = 1;
            end else if (gone.rsp.cause == CauseNone && gone.path inside {PathL2, PathWalk}) begin
              // an older request that looks up the translation this one
              // brought in, and hits on the hit lane by now or at its T+2
              foreach (core.rob_q[i]) begin
                automatic tb_instr older = core.rob_q[i];
                if (older.kind == KindMem && older.accepted &&
                    older.accept_cycle > gone.answer_cycle &&
                    older.req.va[63:12] == gone.req.va[63:12] &&
                    older.req.virt == gone.req.virt &&
                    (older.req.access == AccFetch) == (gone.req.access == AccFetch)) begin
                  if (!older.answered) claimed[older.rob] = 1;
                  else if (older.path == PathHit && older.rsp.cause == CauseNone)
                    older_hit_seen = 1;
                end
              end
            end
          end
        end

        // owners that retire in a cycle in which the core applies a scope
        // and had a shadow entry the cycle before. The scope cleaned the
        // entry when no L1 holds the translation some cycles later.
        for (rob_idx_t r = retire_prev; r != retire; r++) begin
          if (owner[r] == null) continue;
          if (epoch != epoch_prev)
            for (int i = 0; i < Shadow; i++)
              if (shadow_valid_prev[i] &&
                  cover_entry_covers(shadow_entry_prev[i], owner[r].req, owner[r].csr)) begin
                clean_wait.push_back(owner[r]);
                clean_due.push_back(cycle + 8);
                break;
              end
          owner[r] = null;
        end
        while (clean_due.size() > 0 && clean_due[0] <= cycle) begin
          automatic tb_instr retired = clean_wait.pop_front();
          void'(clean_due.pop_front());
          if (!resident(retired.req, retired.csr)) owner_clean_seen = 1;
        end

        // last PTE reads, then a fence before the shadow insert
        for (int k = read_back.size() - 1; k >= 0; k--) begin
          automatic int rob = read_back[k];
          automatic bit done = !core.by_rob.exists(rob);
          if (!done) begin
            in   = core.by_rob[rob];
            done = in.answered || in.squashed;
          end
          for (int i = 0; i < Shadow && !done; i++)
            if (inserted[i] &&
                cover_entry_covers(u_dut.g_core[c].u_core_tlb.u_shadow.entry_q[i], in.req, in.csr))
              done = 1;
          if (!done && fence_arrived) begin
            fence_after[rob] = 1;
            done = 1;
          end
          if (done) read_back.delete(k);
        end
        if (r_beat)
          foreach (core.rob_q[i]) begin
            in = core.rob_q[i];
            if (in.kind == KindMem && in.accepted && !in.answered && last_read[in.rob] != '0 &&
                env.axi.last_r.exists(last_read[in.rob]) &&
                env.axi.last_r[last_read[in.rob]] == cycle) begin
              automatic bit listed = 0;
              foreach (read_back[k]) if (read_back[k] == int'(in.rob)) listed = 1;
              if (!listed) read_back.push_back(int'(in.rob));
            end
          end
      end

      for (int i = 0; i < Shadow; i++) begin
        shadow_valid_prev[i] = u_dut.g_core[c].u_core_tlb.u_shadow.valid_q[i];
        shadow_entry_prev[i] = u_dut.g_core[c].u_core_tlb.u_shadow.entry_q[i];
      end
      epoch_prev  = epoch;
      walker_prev = walker;
      retire_prev = retire;
    end

    // corner cases of the requirements
    c_fence_after_last_read : cover property (@(posedge clk) late_fence_seen);
    c_older_hit_younger_squashed : cover property (@(posedge clk) older_hit_seen);
    c_owner_retires_as_scope_cleans : cover property (@(posedge clk) owner_clean_seen);
    c_gstage_fault_guest_table : cover property (@(posedge clk) gstage_table_seen);

    // fence forms by operands
    c_fence_sfence_vma_x0_x0 : cover property (@(posedge clk) fence_seen[0]);
    c_fence_sfence_vma_x0_rs2 : cover property (@(posedge clk) fence_seen[1]);
    c_fence_sfence_vma_rs1_x0 : cover property (@(posedge clk) fence_seen[2]);
    c_fence_sfence_vma_rs1_rs2 : cover property (@(posedge clk) fence_seen[3]);
    c_fence_sfence_vma_virt_x0_x0 : cover property (@(posedge clk) fence_seen[4]);
    c_fence_sfence_vma_virt_x0_rs2 : cover property (@(posedge clk) fence_seen[5]);
    c_fence_sfence_vma_virt_rs1_x0 : cover property (@(posedge clk) fence_seen[6]);
    c_fence_sfence_vma_virt_rs1_rs2 : cover property (@(posedge clk) fence_seen[7]);
    c_fence_hfence_vvma_x0_x0 : cover property (@(posedge clk) fence_seen[8]);
    c_fence_hfence_vvma_x0_rs2 : cover property (@(posedge clk) fence_seen[9]);
    c_fence_hfence_vvma_rs1_x0 : cover property (@(posedge clk) fence_seen[10]);
    c_fence_hfence_vvma_rs1_rs2 : cover property (@(posedge clk) fence_seen[11]);
    c_fence_hfence_gvma_x0_x0 : cover property (@(posedge clk) fence_seen[12]);
    c_fence_hfence_gvma_x0_rs2 : cover property (@(posedge clk) fence_seen[13]);
    c_fence_hfence_gvma_rs1_x0 : cover property (@(posedge clk) fence_seen[14]);
    c_fence_hfence_gvma_rs1_rs2 : cover property (@(posedge clk) fence_seen[15]);
    c_fence_sinval_vma_x0_x0 : cover property (@(posedge clk) fence_seen[16]);
    c_fence_sinval_vma_x0_rs2 : cover property (@(posedge clk) fence_seen[17]);
    c_fence_sinval_vma_rs1_x0 : cover property (@(posedge clk) fence_seen[18]);
    c_fence_sinval_vma_rs1_rs2 : cover property (@(posedge clk) fence_seen[19]);
    c_fence_sinval_vma_virt_x0_x0 : cover property (@(posedge clk) fence_seen[20]);
    c_fence_sinval_vma_virt_x0_rs2 : cover property (@(posedge clk) fence_seen[21]);
    c_fence_sinval_vma_virt_rs1_x0 : cover property (@(posedge clk) fence_seen[22]);
    c_fence_sinval_vma_virt_rs1_rs2 : cover property (@(posedge clk) fence_seen[23]);
    c_fence_hinval_vvma_x0_x0 : cover property (@(posedge clk) fence_seen[24]);
    c_fence_hinval_vvma_x0_rs2 : cover property (@(posedge clk) fence_seen[25]);
    c_fence_hinval_vvma_rs1_x0 : cover property (@(posedge clk) fence_seen[26]);
    c_fence_hinval_vvma_rs1_rs2 : cover property (@(posedge clk) fence_seen[27]);
    c_fence_hinval_gvma_x0_x0 : cover property (@(posedge clk) fence_seen[28]);
    c_fence_hinval_gvma_x0_rs2 : cover property (@(posedge clk) fence_seen[29]);
    c_fence_hinval_gvma_rs1_x0 : cover property (@(posedge clk) fence_seen[30]);
    c_fence_hinval_gvma_rs1_rs2 : cover property (@(posedge clk) fence_seen[31]);
    c_fence_sfence_w_inval : cover property (@(posedge clk) fence_seen[32]);
    c_fence_sfence_inval_ir : cover property (@(posedge clk) fence_seen[33]);

    // page size on each answer path
    c_hit_answer_4k : cover property (@(posedge clk) size_seen[0]);
    c_hit_answer_2m : cover property (@(posedge clk) size_seen[1]);
    c_hit_answer_1g : cover property (@(posedge clk) size_seen[2]);
    c_l2_answer_4k : cover property (@(posedge clk) size_seen[3]);
    c_l2_answer_2m : cover property (@(posedge clk) size_seen[4]);
    c_l2_answer_1g : cover property (@(posedge clk) size_seen[5]);
    c_walk_answer_4k : cover property (@(posedge clk) size_seen[6]);
    c_walk_answer_2m : cover property (@(posedge clk) size_seen[7]);
    c_walk_answer_1g : cover property (@(posedge clk) size_seen[8]);

    // squash in each cycle of a lookup
    c_squash_hit_t0 : cover property (@(posedge clk) squash_hit_seen[0]);
    c_squash_hit_t1 : cover property (@(posedge clk) squash_hit_seen[1]);
    c_squash_hit_t2 : cover property (@(posedge clk) squash_hit_seen[2]);
    c_squash_l2_t0 : cover property (@(posedge clk) squash_l2_seen[0]);
    c_squash_l2_t1 : cover property (@(posedge clk) squash_l2_seen[1]);
    c_squash_l2_t2 : cover property (@(posedge clk) squash_l2_seen[2]);
    c_squash_l2_t3 : cover property (@(posedge clk) squash_l2_seen[3]);
    c_squash_l2_t4 : cover property (@(posedge clk) squash_l2_seen[4]);
    c_squash_l2_t5 : cover property (@(posedge clk) squash_l2_seen[5]);
    c_squash_l2_t6 : cover property (@(posedge clk) squash_l2_seen[6]);
    c_squash_l2_t7 : cover property (@(posedge clk) squash_l2_seen[7]);
    c_squash_l2_t8 : cover property (@(posedge clk) squash_l2_seen[8]);
    c_squash_walk : cover property (@(posedge clk) squash_walk_seen);
  end
`endif
