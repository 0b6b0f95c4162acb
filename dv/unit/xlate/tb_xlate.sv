// Fence scopes and entry overlap of the function package against cases
// worked by hand from the interface specification
module tb_xlate;
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;

  int unsigned errors;
  int unsigned checks;

  function automatic void expect_bit(bit got, bit want, string what);
    checks++;
    if (got !== want) begin
      errors++;
      $error("%s: got %0d, expected %0d", what, got, want);
    end
  endfunction

  function automatic tlb_entry_t make_entry(vpn_t vpn, level_e level, bit virt, asid_t asid,
                                            vmid_t vmid, bit is_global);
    tlb_entry_t entry;
    entry       = '0;
    entry.vpn   = vpn & level_mask(level);
    entry.level = level;
    entry.virt  = virt;
    entry.asid  = asid;
    entry.vmid  = vmid;
    entry.g     = is_global;
    entry.perm  = '{r: 1, w: 1, x: 0, u: 0, a: 1, d: 1};
    entry.gperm = '1;
    return entry;
  endfunction

  function automatic scope_t make_scope(scope_kind_e kind, bit virt, vpn_t vpn, asid_t asid,
                                        vmid_t vmid);
    scope_t scope;
    scope      = '0;
    scope.kind = kind;
    scope.virt = virt;
    scope.vpn  = vpn;
    scope.asid = asid;
    scope.vmid = vmid;
    return scope;
  endfunction

  // ---------------------------------------------------------------------------
  // Scopes
  // ---------------------------------------------------------------------------
  // Page 0x12345 of ASID 7 and guest pages of VMID 3. Each scope must take
  // the entries in its scope and leave every other entry alone.
  task automatic check_scopes();
    vpn_t       page;
    vpn_t       other;
    tlb_entry_t host;
    tlb_entry_t host_other_asid;
    tlb_entry_t host_global;
    tlb_entry_t host_other_page;
    tlb_entry_t host_2m;
    tlb_entry_t guest;
    tlb_entry_t guest_other_vmid;
    tlb_entry_t guest_other_asid;
    tlb_entry_t guest_global;
    scope_t     scope;
    page             = vpn_t'(38'h12345);
    other            = vpn_t'(38'h54321);
    host             = make_entry(page, Level4K, 0, 7, 0, 0);
    host_other_asid  = make_entry(page, Level4K, 0, 8, 0, 0);
    host_global      = make_entry(page, Level4K, 0, 7, 0, 1);
    host_other_page  = make_entry(other, Level4K, 0, 7, 0, 0);
    host_2m          = make_entry(page, Level2M, 0, 7, 0, 0);
    guest            = make_entry(page, Level4K, 1, 7, 3, 0);
    guest_other_vmid = make_entry(page, Level4K, 1, 7, 4, 0);
    guest_other_asid = make_entry(page, Level4K, 1, 8, 3, 0);
    guest_global     = make_entry(page, Level4K, 1, 7, 3, 1);

    // SFENCE.VMA x0, x0
    scope = make_scope(ScopeAll, 0, '0, 0, 0);
    expect_bit(scope_match(scope, host), 1, "all: host entry");
    expect_bit(scope_match(scope, host_global), 1, "all: global host entry");
    expect_bit(scope_match(scope, guest), 1, "all: guest entry");

    // HFENCE.VVMA x0, x0 takes guest entries only
    scope = make_scope(ScopeAll, 1, '0, 0, 3);
    expect_bit(scope_match(scope, guest), 1, "guest all: guest entry");
    expect_bit(scope_match(scope, host), 0, "guest all: host entry");

    // SFENCE.VMA x0, ASID
    scope = make_scope(ScopeAsid, 0, '0, 7, 0);
    expect_bit(scope_match(scope, host), 1, "ASID: entry of the ASID");
    expect_bit(scope_match(scope, host_2m), 1, "ASID: 2 MiB entry of the ASID");
    expect_bit(scope_match(scope, host_other_asid), 0, "ASID: entry of another ASID");
    expect_bit(scope_match(scope, host_global), 0, "ASID: global entry");
    expect_bit(scope_match(scope, guest), 0, "ASID: guest entry");

    // HFENCE.VVMA x0, ASID in VMID 3
    scope = make_scope(ScopeAsid, 1, '0, 7, 3);
    expect_bit(scope_match(scope, guest), 1, "guest ASID: entry of the ASID");
    expect_bit(scope_match(scope, guest_other_vmid), 0, "guest ASID: entry of another VMID");
    expect_bit(scope_match(scope, guest_other_asid), 0, "guest ASID: entry of another ASID");
    expect_bit(scope_match(scope, guest_global), 0, "guest ASID: global entry");
    expect_bit(scope_match(scope, host), 0, "guest ASID: host entry");

    // SFENCE.VMA page, x0
    scope = make_scope(ScopeAddr, 0, page, 0, 0);
    expect_bit(scope_match(scope, host), 1, "page: entry of the page");
    expect_bit(scope_match(scope, host_other_asid), 1, "page: entry of another ASID");
    expect_bit(scope_match(scope, host_global), 1, "page: global entry");
    expect_bit(scope_match(scope, host_2m), 1, "page: 2 MiB entry holding the page");
    expect_bit(scope_match(scope, host_other_page), 0, "page: entry of another page");
    expect_bit(scope_match(scope, guest), 0, "page: guest entry");

    // SFENCE.VMA page, ASID
    scope = make_scope(ScopeAddrAsid, 0, page, 7, 0);
    expect_bit(scope_match(scope, host), 1, "page and ASID: entry of both");
    expect_bit(scope_match(scope, host_2m), 1, "page and ASID: 2 MiB entry holding the page");
    expect_bit(scope_match(scope, host_other_asid), 0, "page and ASID: entry of another ASID");
    expect_bit(scope_match(scope, host_global), 0, "page and ASID: global entry");
    expect_bit(scope_match(scope, host_other_page), 0, "page and ASID: entry of another page");

    // HFENCE.GVMA x0, VMID
    scope = make_scope(ScopeVmid, 1, '0, 0, 3);
    expect_bit(scope_match(scope, guest), 1, "VMID: guest entry of the VMID");
    expect_bit(scope_match(scope, guest_global), 1, "VMID: global guest entry of the VMID");
    expect_bit(scope_match(scope, guest_other_vmid), 0, "VMID: guest entry of another VMID");
    expect_bit(scope_match(scope, host), 0, "VMID: host entry");
  endtask

  // ---------------------------------------------------------------------------
  // Overlap
  // ---------------------------------------------------------------------------
  // Two entries overlap when one context can look up a page through both
  task automatic check_overlap();
    vpn_t       page;
    tlb_entry_t page_4k;
    tlb_entry_t page_2m;
    tlb_entry_t page_1g;
    tlb_entry_t apart;
    tlb_entry_t other_asid;
    page       = vpn_t'(38'h2_0040_0123);
    page_4k    = make_entry(page, Level4K, 0, 7, 0, 0);
    page_2m    = make_entry(page, Level2M, 0, 7, 0, 0);
    page_1g    = make_entry(page, Level1G, 0, 7, 0, 0);
    apart      = make_entry(page ^ vpn_t'(38'h200), Level4K, 0, 7, 0, 0);
    other_asid = make_entry(page, Level4K, 0, 8, 0, 0);
    expect_bit(entry_overlap(page_4k, page_4k), 1, "overlap: the same entry");
    expect_bit(entry_overlap(page_4k, page_2m), 1, "overlap: 4 KiB page in a 2 MiB page");
    expect_bit(entry_overlap(page_2m, page_4k), 1, "overlap: 2 MiB page over a 4 KiB page");
    expect_bit(entry_overlap(page_4k, page_1g), 1, "overlap: 4 KiB page in a 1 GiB page");
    expect_bit(entry_overlap(page_2m, page_1g), 1, "overlap: 2 MiB page in a 1 GiB page");
    expect_bit(entry_overlap(apart, page_2m), 0, "overlap: 4 KiB page outside the 2 MiB page");
    expect_bit(entry_overlap(page_4k, apart), 0, "overlap: two 4 KiB pages");
    expect_bit(entry_overlap(page_4k, other_asid), 0, "overlap: another ASID");
  endtask

  initial begin
    errors = 0;
    checks = 0;
    check_scopes();
    check_overlap();
    $display("%0d checks", checks);
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
