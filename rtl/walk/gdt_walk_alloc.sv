// Merge table and context allocation of the walk scheduler. A request whose
// key matches a walk in flight joins that walk, and otherwise the oldest
// presenting request takes the lowest free context, with ties going
// round-robin. The age order is taken over every presenting request, so an
// oldest request that merges holds the allocation back for that cycle and
// the merge compare stays off the age order. A walk that no live miss entry
// waits for is abandoned, and it leaves the merge table in that same cycle.
module gdt_walk_alloc
  import gdt_pkg::*;
#(
  parameter int unsigned NumCores = 4,
  parameter int unsigned NumCtx   = 8
) (
  input  logic                                                             clk_i,
  input  logic                                                             rst_ni,
  input  logic      [NumCores-1:0]                                         walk_req_valid_i,
  output logic      [NumCores-1:0]                                         walk_req_ready_o,
  input  walk_req_t [NumCores-1:0]                                         walk_req_i,
  input  logic      [NumCores-1:0][MaxMissEntries-1:0]                     miss_live_i,
  input  logic      [  NumCtx-1:0]                                         ctx_free_i,
  input  logic      [  NumCtx-1:0]                                         ctx_in_table_i,
  input  logic      [  NumCtx-1:0][      MaxCores-1:0][MaxMissEntries-1:0] ctx_targets_i,
  // Each context's key in request form. Only the key fields are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  input  walk_req_t [  NumCtx-1:0]                                         ctx_key_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic      [  NumCtx-1:0]                                         abandon_o,
  output logic      [NumCores-1:0][        NumCtx-1:0]                     merge_o,
  output logic                                                             alloc_o,
  output ctx_id_t                                                          alloc_ctx_o,
  output logic      [NumCores-1:0]                                         alloc_grant_o
);

  typedef logic [MaxCores-1:0][MaxMissEntries-1:0] targets_t;

  logic running_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) running_q <= 1'b0;
    else running_q <= 1'b1;
  end

  // mstatus.MXR decides G-stage reads of VS-stage tables, so guest walks
  // merge only under the same MXR. A commit walk serves its requester alone.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic key_match(walk_req_t a, walk_req_t b);
    logic core_ok;
    logic vmid_ok;
    core_ok = a.shared_ids || (a.ctx.core == b.ctx.core);
    vmid_ok = !a.ctx.virt || ((a.ctx.vmid == b.ctx.vmid) && (a.g_mxr == b.g_mxr));
    return !a.commit && !b.commit && (a.vpn == b.vpn) && (a.ctx.virt == b.ctx.virt) &&
           (a.ctx.asid == b.ctx.asid) && vmid_ok && core_ok &&
           (a.shared_ids == b.shared_ids) && (a.needs_d == b.needs_d);
  endfunction

  // The same compare with the masks taken from the context's key, whose virt
  // and shared_ids every matching request shares. The context side is
  // registered, so the masks are ready before the request arrives.
  function automatic logic key_differs(walk_req_t request, walk_req_t key);
    return request.commit || (request.vpn != key.vpn) || (request.ctx.virt != key.ctx.virt) ||
           (request.ctx.asid != key.ctx.asid) || (request.shared_ids != key.shared_ids) ||
           (request.needs_d != key.needs_d) ||
           (key.ctx.virt && ((request.ctx.vmid != key.ctx.vmid) || (request.g_mxr != key.g_mxr))) ||
           (!key.shared_ids && (request.ctx.core != key.ctx.core));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ---------------------------------------------------------------------------
  // Abandon and merge
  // ---------------------------------------------------------------------------
  // The live vectors arrive late from the miss handlers, so they meet each
  // context's targets alone and join the key compare only at its last gate.
  targets_t                             live;
  logic     [  NumCtx-1:0]              ctx_live;
  logic     [  NumCtx-1:0]              ctx_open;
  logic     [NumCores-1:0][NumCtx-1:0] key_equal;
  logic     [NumCores-1:0]              merge_hit;

  always_comb begin
    live = '0;
    for (int k = 0; k < NumCores; k++) begin
      live[k] = miss_live_i[k];
    end
  end

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      ctx_live[c]  = (ctx_targets_i[c] & live) != '0;
      abandon_o[c] = ctx_in_table_i[c] && !ctx_live[c];
      ctx_open[c]  = ctx_in_table_i[c] && !ctx_key_i[c].commit;
    end
  end

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      for (int c = 0; c < NumCtx; c++) begin
        key_equal[k][c] = walk_req_valid_i[k] && ctx_open[c] &&
                          !key_differs(walk_req_i[k], ctx_key_i[c]);
        merge_o[k][c] = key_equal[k][c] && ctx_live[c];
      end
      merge_hit[k] = merge_o[k] != '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Allocation by age
  // ---------------------------------------------------------------------------
  // The oldest presenting request takes the lowest free context, and equal
  // ages go round-robin. We compare every pair of requests, with the
  // round-robin order of the pair taken from a register, so the grant is one
  // compare and one AND deep. first_q marks the cores above the last one
  // granted, which go first. A granted request that merges is accepted by
  // its merge either way, so its ready needs neither the other merges nor
  // the allocation itself.
  logic [NumCores-1:0]               first_q;
  logic [NumCores-1:0][NumCores-1:0] ahead;
  logic [NumCores-1:0]               grant;
  logic                              free_found;
  logic                              alloc;

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      for (int j = 0; j < NumCores; j++) begin
        logic order;
        order = (k < j) ? (first_q[k] || !first_q[j]) : (first_q[k] && !first_q[j]);
        ahead[k][j] = (walk_req_i[k].age < walk_req_i[j].age) ||
                       ((walk_req_i[k].age == walk_req_i[j].age) && order);
      end
    end
    for (int k = 0; k < NumCores; k++) begin
      grant[k] = walk_req_valid_i[k];
      for (int j = 0; j < NumCores; j++) begin
        if ((j != k) && walk_req_valid_i[j] && !ahead[k][j]) grant[k] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_q <= '1;
    end else if (alloc) begin
      for (int k = 0; k < NumCores; k++) begin
        first_q[k] <= 1'b0;
        for (int j = 0; j < k; j++) begin
          if (grant[j]) first_q[k] <= 1'b1;
        end
      end
    end
  end

  always_comb begin
    free_found  = 1'b0;
    alloc_ctx_o = '0;
    for (int c = NumCtx - 1; c >= 0; c--) begin
      if (ctx_free_i[c]) begin
        free_found  = 1'b1;
        alloc_ctx_o = ctx_id_t'(c);
      end
    end
  end

  assign alloc = running_q && free_found && ((grant & ~merge_hit) != '0);

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      walk_req_ready_o[k] = running_q && (merge_hit[k] || (free_found && grant[k]));
    end
  end

  assign alloc_o       = alloc;
  assign alloc_grant_o = grant;

`ifndef SYNTHESIS
  logic dup_key;
  always_comb begin
    dup_key = 1'b0;
    for (int c = 0; c < NumCtx; c++) begin
      for (int d = c + 1; d < NumCtx; d++) begin
        if (ctx_in_table_i[c] && ctx_in_table_i[d] && key_match(ctx_key_i[c], ctx_key_i[d])) begin
          dup_key = 1'b1;
        end
      end
    end
  end

  a_one_ctx_per_key :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !dup_key);
  a_one_alloc_target :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc |-> $onehot(grant));

  // a held request's age may change as its core retires
  walk_req_t [NumCores-1:0] req_fixed;

  always_comb begin
    for (int k = 0; k < NumCores; k++) begin
      req_fixed[k]     = walk_req_i[k];
      req_fixed[k].age = '0;
    end
  end

  for (genvar k = 0; k < NumCores; k++) begin : g_req_check
    a_merge_once :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(merge_o[k]));
    // a refused request stays unchanged or is withdrawn, which the miss
    // handler does once its waiters are squashed
    a_req_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      walk_req_valid_i[k] && !walk_req_ready_o[k] |=>
      !walk_req_valid_i[k] || $stable(
      req_fixed[k]
    ));
  end
`endif

endmodule
