// Narrowed translation entries of the fence harnesses

// Size of the VS-stage leaf behind a narrowed entry. A guest leaf is never
// smaller than the entry, and every other choice stands for the entry's own
// size, as for host entries and vsatp Bare.
function automatic level_e vs_leaf_level(level_e level, level_e vs_level, logic virt,
                                         logic vs_bare);
  if (virt && !vs_bare && vs_level >= level && vs_level <= Level1G) return vs_level;
  return level;
endfunction

// The scope reaches the entry only through a page of its VS-stage leaf
// outside the entry's own page
function automatic logic beyond_own_page(scope_t scope, tlb_entry_t entry);
  logic by_address;
  by_address = (scope.kind == ScopeAddr) || (scope.kind == ScopeAddrAsid) ||
               (scope.kind == ScopeVmidAddr);
  return by_address && scope_match(scope, entry) &&
         (((entry.vpn ^ scope.vpn) & level_mask(entry.level)) != '0);
endfunction
