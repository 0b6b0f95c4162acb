// Set, row and entry helpers of the slice parts, after their geometry localparams
typedef logic [SetWidth-1:0] set_t;
typedef logic [BankWidth-1:0] bank_t;
typedef logic [RowWidth-1:0] row_t;
typedef logic [RowBits-1:0] row_data_t;
typedef logic [Ways-1:0] way_mask_t;
typedef logic [Banks-1:0] bank_mask_t;

typedef struct packed {
  logic       valid;
  slice_req_t req;
  logic       shared_ids;
  set_t       set_4k;
  set_t       set_2m;
  set_t       set_1g;
} lookup_t;

// The helpers take whole sets, requests and rows and read only some bits.
/* verilator lint_off UNUSEDSIGNAL */
function automatic set_t set_for_level(vpn_t vpn, level_e level);
  set_t set;
  case (level)
    Level2M: set = set_t'(set_hash_2m(vpn));
    Level1G: set = set_t'(set_hash_1g(vpn));
    default: set = set_t'(set_hash_4k(vpn));
  endcase
  return set;
endfunction

function automatic bank_t bank_of(set_t set);
  return bank_t'(set);
endfunction

function automatic row_t row_of(set_t set);
  row_t row;
  if (Depth == 1) row = '0;
  else row = set[SetWidth-1-:RowWidth];
  return row;
endfunction

function automatic set_t set_of(int unsigned bank, row_t row);
  set_t set;
  if (Depth == 1) set = set_t'(bank);
  else set = set_t'(int'(row) * Banks + bank);
  return set;
endfunction

function automatic bank_mask_t bank_bit(set_t set);
  return bank_mask_t'(1) << bank_of(set);
endfunction

function automatic tlb_entry_t way_entry(row_data_t row, int unsigned way);
  return slice_unpack(slice_entry_t'(row[way*SliceEntryWidth+:SliceEntryWidth]));
endfunction

function automatic logic filtered(tlb_entry_t entry, logic [Slots-1:0] slot_valid,
                                  scope_t [Slots-1:0] slot_scope);
  logic hit;
  hit = 1'b0;
  for (int s = 0; s < Slots; s++) begin
    if (slot_valid[s] && scope_match(slot_scope[s], entry)) hit = 1'b1;
  end
  return hit;
endfunction
/* verilator lint_on UNUSEDSIGNAL */
