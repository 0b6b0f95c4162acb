// SFENCE.VMA and SINVAL.VMA with V = 1 in every operand form over guest translations

  localparam int GvCoreA = 16;  // core 0: L1 and slices
  localparam int GvCoreB = 12;  // core 1: slices only
  localparam int GvFresh = 4;   // pieces neither core loaded before

  // SINVAL.VMA goes between SFENCE.W.INVAL and SFENCE.INVAL.IR, and the last
  // answer is the acknowledgment that orders later requests
  function automatic tb_instr gv_fence(tb_core cm, access_e access, bit rs1_zero, vaddr_t rs1,
                                       bit rs2_zero, bit [15:0] asid);
    if (access == AccSinvalVma) begin
      void'(cm.alloc_fence(1, 0, 1, 0, AccSfenceWInval));
      void'(cm.alloc_fence(rs1_zero, rs1, rs2_zero, asid, access, 1));
      return cm.alloc_fence(1, 0, 1, 0, AccSfenceInvalIr);
    end
    return cm.alloc_fence(rs1_zero, rs1, rs2_zero, asid, access, 1);
  endfunction

  // A 2 MiB VS-stage leaf over 4 KiB G-stage pages moves to a second GPA
  // window before core 0 fences, so every piece changes its translation
  task automatic gv_round(access_e access, bit rs1_zero, bit rs2_zero);
    guest_space  sp      = new_guest_space(0);
    guest_pa_t   old_gpa = sp.fresh_gpa() & ~page_mask(1);
    guest_pa_t   new_gpa = sp.fresh_gpa() & ~page_mask(1);
    int          order [$];
    int          list_a [$];
    int          list_b [$];
    int          list_evict [$];
    int          list_fresh [$];
    int          used [$];
    vaddr_t      rs1;
    csr_t        csr;
    tb_instr     loads [$];
    tb_instr     fence;
    int unsigned old_version;
    string       what;

    gf_base_va     = guest_va(0) & ~vaddr_t'(page_mask(1));
    gf_piece_level = 0;
    for (int k = 1; k < 512; k++) order.push_back(k);
    order.shuffle();
    list_a.push_back(0);
    repeat (GvCoreA - 1) list_a.push_back(order.pop_front());
    repeat (GvCoreB) list_b.push_back(order.pop_front());
    repeat (ReleaseCfg.DtlbEntries) list_evict.push_back(order.pop_front());
    repeat (GvFresh) list_fresh.push_back(order.pop_front());
    rs1 = rs1_zero ? '0 : gf_piece_va(order.pop_front(), vaddr_t'($urandom_range(511)) << 3);
    what = $sformatf("%s (V = 1) rs1 %s rs2 %s", fence_name(access),
                     rs1_zero ? "x0" : $sformatf("%h", rs1), rs2_zero ? "x0" : "ASID");
    $display("%0d: round: %s", cycle, what);

    // tables: the leaf over the old window, both windows mapped piece by piece
    used = {list_a, list_b, list_evict, list_fresh};
    foreach (used[i]) begin
      guest_pa_t offset = guest_pa_t'(used[i]) << 12;
      sp.map_g(old_gpa + offset, data_hpa(0), 0, GuestLeafFlags);
      sp.map_g(new_gpa + offset, data_hpa(0), 0, GuestLeafFlags);
    end
    sp.map_vs(gf_base_va, old_gpa, 1, VsLeafFlags);
    csr = sp.csr(host_csr[0]);
    for (int c = 0; c < Cores; c++) env.cores[c].csr = csr;

    // L1 and slices on core 0, slices alone on core 1
    fork
      gf_load_all(0, list_a, 64'h40, loads);
      begin
        tb_instr first [$];
        gf_load_all(1, list_b, 64'h40, first);
        tick(40);
        gf_load_all(1, list_evict, 64'h40, first);
      end
    join
    drain(20000, 40);

`ifdef GDT_TB_STATE
    begin
      int in_l1 = 0;
      int in_slices = 0;
      int slice_only = 0;
      u_state.snapshot(0);
      foreach (list_a[i]) begin
        in_l1     += gf_in_dtlb(0, sp.vmid, gf_piece_vpn(list_a[i])) > 0;
        in_slices += gf_in_slices(sp.vmid, gf_piece_vpn(list_a[i])) > 0;
      end
      foreach (list_b[i])
        slice_only += gf_in_dtlb(1, sp.vmid, gf_piece_vpn(list_b[i])) == 0 &&
                      gf_in_slices(sp.vmid, gf_piece_vpn(list_b[i])) > 0;
      $display("  before the fence: core 0 L1 %0d and slices %0d of %0d pieces, core 1 slices alone %0d of %0d",
               in_l1, in_slices, GvCoreA, slice_only, GvCoreB);
      require(in_l1 > GvCoreA / 2, {what, ": core 0's DTLB holds too few pieces before the fence"});
      require(in_slices > GvCoreA / 2, {what, ": the slices hold too few pieces before the fence"});
      require(slice_only > 0, {what, ": no piece sits in the slices alone before the fence"});
    end
`else
    fail("the guest fence tests need the state probe");
`endif

    // the leaf moves to the new window, then core 0 fences
    old_version = env.mem.version;
    env.mem.write(sp.vs_pte(gf_base_va, 1), {10'b0, 44'(new_gpa >> 12), 2'b0, VsLeafFlags});
    fence = gv_fence(env.cores[0], access, rs1_zero, rs1, rs2_zero, sp.asid);
    wait_done(fence);

    // every piece again from both cores
    gf_load_all(0, {list_a, list_fresh}, 64'h58, loads);
    foreach (loads[i]) gf_check(loads[i], old_version, {what, ", core 0"});
    gf_load_all(1, {list_b, list_evict, list_fresh}, 64'h58, loads);
    foreach (loads[i]) gf_check(loads[i], old_version, {what, ", core 1"});
    drain(20000, 20);
  endtask

  task automatic test_guest_fence_forms();
    access_e forms [2] = '{AccSfenceVma, AccSinvalVma};
    guest_setup();
    axi_latency(10, 20);
    foreach (forms[f])
      for (int rs1_zero = 1; rs1_zero >= 0; rs1_zero--)
        for (int rs2_zero = 1; rs2_zero >= 0; rs2_zero--) gv_round(forms[f], rs1_zero, rs2_zero);
    drain();
    gf_report("SFENCE.VMA and SINVAL.VMA with V = 1");
    require(gf_after == 8 * (GvCoreA + GvCoreB + ReleaseCfg.DtlbEntries + 2 * GvFresh),
            "not every load after an acknowledgment was made");
  endtask

  task automatic run_guest_forms_test(string name, output bit found);
    found = 1;
    case (name)
      "guest_fence_forms": test_guest_fence_forms();
      default:             found = 0;
    endcase
  endtask
