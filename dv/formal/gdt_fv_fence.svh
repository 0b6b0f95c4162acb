// Symbolic fence of the fence harnesses: scope S and epoch E, constant after
// reset, and the leaf epoch, which every flit of the tree steps by one from
// EpochStart. Limits are taken as distances from EpochStart, so they hold
// when the epoch wraps.
localparam int unsigned EpochLimit = 100;

function automatic scope_t make_scope(scope_kind_e kind, logic [2:0] page, logic [2:0] tags);
  scope_t scope;
  scope      = '0;
  scope.kind = kind;
  scope.vpn  = vpn_t'(page);
  scope.virt = tags[2];
  scope.asid = asid_t'(tags[1]);
  scope.vmid = vmid_t'(tags[0]);
  return scope;
endfunction

function automatic int unsigned epoch_offset(epoch_t epoch);
  return int'(epoch_t'(epoch - epoch_t'(EpochStart)));
endfunction

epoch_t epoch_q;
epoch_t flit_epoch;
logic   applied_q;
scope_t fence_scope;

assign flit_epoch  = epoch_t'(epoch_q + 1);
assign fence_scope = make_scope(fence_kind_i, fence_page_i, fence_tags_i);

always_ff @(posedge clk_i or negedge rst_ni) begin
  if (!rst_ni) begin
    epoch_q   <= epoch_t'(EpochStart);
    applied_q <= 1'b0;
  end else if (inv_valid_i) begin
    epoch_q <= flit_epoch;
    if (flit_epoch == fence_epoch_i) applied_q <= 1'b1;
  end
end

scope_kind_e fence_kind_q;
logic [2:0]  fence_page_q;
logic [2:0]  fence_tags_q;
epoch_t      fence_epoch_q;

always_ff @(posedge clk_i) begin
  fence_kind_q  <= fence_kind_i;
  fence_page_q  <= fence_page_i;
  fence_tags_q  <= fence_tags_i;
  fence_epoch_q <= fence_epoch_i;
end

f_fence_constant : assume property (@(posedge clk_i)
  !rst_ni || (fence_kind_i == fence_kind_q && fence_page_i == fence_page_q &&
              fence_tags_i == fence_tags_q && fence_epoch_i == fence_epoch_q));
f_fence_epoch : assume property (@(posedge clk_i)
  epoch_offset(fence_epoch_i) != 0 && epoch_offset(fence_epoch_i) <= EpochLimit);
f_epoch_limit : assume property (@(posedge clk_i)
  !rst_ni || !inv_valid_i || epoch_offset(flit_epoch) <= epoch_offset(fence_epoch_i) + EpochLimit);
f_scope_kind : assume property (@(posedge clk_i)
  int'(inv_kind_i) <= int'(ScopeGpa) && int'(fence_kind_i) <= int'(ScopeGpa));

// With a start near the top, S is applied after the epoch wrapped
`ifdef FORMAL
if (EpochStart != 0) begin : g_wrap
  c_epoch_wrap : cover property (@(posedge clk_i)
    rst_ni && applied_q && fence_epoch_i < epoch_t'(EpochStart));
end
`endif
