// Fence queue of one core. Fences are held in program order and sent to the
// shootdown engine one at a time, each once it has reached the retire
// pointer. The Svinval invalidations (SINVAL.VMA, HINVAL.VVMA, HINVAL.GVMA)
// are answered as soon as they are queued, so a run of them only holds the
// core port when the queue is full. Every other fence holds the port from
// its acceptance until its answer, which comes when the engine completes it.
module gdt_fence_slot
  import gdt_pkg::*;
  import gdt_xlate_pkg::*;
#(
  parameter int unsigned CoreId     = 0,
  parameter int unsigned QueueDepth = 4
) (
  input logic clk_i,
  input logic rst_ni,

  // accepted fence (T)
  input  logic                                              accept_i,
  input  logic     [PageOffWidth+VpnWidth-1:PageOffWidth-2] rs1_i,       // page of a VA or GPA/4
  input  asid_t                                             rs2_i,
  input  logic                                              rs1_zero_i,
  input  logic                                              rs2_zero_i,
  input  access_e                                           access_i,
  input  logic                                              virt_i,
  input  rob_idx_t                                          rob_i,
  input  vmid_t                                             vmid_i,
  output logic                                              busy_o,

  // retire pointer and squash as registered at the core port
  input rob_idx_t retire_ptr_i,
  input logic     squash_valid_i,
  input rob_idx_t squash_idx_i,
  input logic     head_squash_i,   // this cycle's port squash covers the ROB head

  // shootdown engine
  output logic       fence_valid_o,
  input  logic       fence_ready_i,
  output fence_req_t fence_o,
  input  logic       fence_done_i,

  // answer through the refill lane
  output logic     ack_valid_o,
  output rob_idx_t ack_rob_o,
  input  logic     ack_taken_i
);

  localparam int unsigned PtrWidth = (QueueDepth > 1) ? $clog2(QueueDepth) : 1;

  typedef logic [PageOffWidth+VpnWidth-1:PageOffWidth-2] fence_addr_t;
  typedef logic [PtrWidth-1:0] ptr_t;
  typedef logic [PtrWidth:0] count_t;

  // Scope of a fence. The VVMA forms (and SFENCE.VMA with V = 1) use the VMID
  // of hgatp. HFENCE.GVMA takes its VMID from rs2, and rs1 holds the guest
  // physical address shifted right by two, so its page is rs1[47:10].
  function automatic scope_t fence_scope(access_e access, fence_addr_t rs1, asid_t rs2,
                                         logic rs1_zero, logic rs2_zero, logic virt, vmid_t vmid);
    scope_t scope;
    scope      = '0;
    scope.vpn  = rs1[PageOffWidth+VpnWidth-1:PageOffWidth];
    scope.asid = rs2;
    scope.vmid = vmid;
    case (access)
      AccHfenceVvma, AccHinvalVvma: begin
        scope.virt = 1'b1;
        if (rs1_zero && rs2_zero) scope.kind = ScopeVmid;
        else if (rs1_zero) scope.kind = ScopeAsid;
        else if (rs2_zero) scope.kind = ScopeAddr;
        else scope.kind = ScopeAddrAsid;
      end
      AccHfenceGvma, AccHinvalGvma: begin
        scope.virt = 1'b1;
        scope.asid = '0;
        scope.vpn  = rs1[PageOffWidth+VpnWidth-3:PageOffWidth-2];
        scope.vmid = vmid_t'(rs2);
        if (rs2_zero) scope.kind = ScopeAll;
        else if (rs1_zero) scope.kind = ScopeVmid;
        else scope.kind = ScopeGpa;
        if (rs2_zero || rs1_zero) scope.vpn = '0;
      end
      AccSfenceWInval, AccSfenceInvalIr: begin
        scope.kind = ScopeAll;
        scope.vpn  = '0;
        scope.asid = '0;
        scope.vmid = '0;
      end
      default: begin
        scope.virt = virt;
        if (!virt) scope.vmid = '0;
        if (rs1_zero && rs2_zero) scope.kind = virt ? ScopeVmid : ScopeAll;
        else if (rs1_zero) scope.kind = ScopeAsid;
        else if (rs2_zero) scope.kind = ScopeAddr;
        else scope.kind = ScopeAddrAsid;
      end
    endcase
    if (rs1_zero && !(access inside {AccHfenceGvma, AccHinvalGvma})) scope.vpn = '0;
    if (rs2_zero && !(access inside {AccHfenceGvma, AccHinvalGvma})) scope.asid = '0;
    return scope;
  endfunction

  function automatic logic answered_at_queue(access_e access);
    return access inside {AccSinvalVma, AccHinvalVvma, AccHinvalGvma};
  endfunction

  // Queue entries
  logic       [QueueDepth-1:0] valid_q;
  fence_req_t [QueueDepth-1:0] req_q;
  logic       [QueueDepth-1:0] started_q;   // reached the retire pointer, can no longer be dropped
  logic       [QueueDepth-1:0] answer_q;    // answer still owed to the core
  logic       [QueueDepth-1:0] silent_q;    // squashed after it started: completes unanswered
  ptr_t                        head_q;
  count_t                      count_q;
  logic                        sent_q;      // the head is with the engine
  logic                        done_q;      // the engine has completed the head
  logic       [QueueDepth-1:0] holds_q;     // holds the port until its answer

  logic       [QueueDepth-1:0] squash_hit;
  logic       [QueueDepth-1:0] reach;
  logic       [QueueDepth-1:0] kept;
  ptr_t                        tail;
  logic                        full;
  logic                        push;
  logic                        pop;
  logic                        send;
  logic       [QueueDepth-1:0] ack_pick;
  ptr_t                        ack_idx;
  logic                        ack_any;
  logic                        head_complete;
  logic       [QueueDepth-1:0] answer_now;
  logic       [QueueDepth-1:0] answer_left;

  function automatic ptr_t wrap(int unsigned position);
    return ptr_t'(position % QueueDepth);
  endfunction

  assign full = count_q == count_t'(QueueDepth);
  assign push = accept_i;

  // Squash and retirement
  // An entry starts when its ROB index is at the retire pointer or behind
  // it. The flag is sticky because a queued entry can outlive a lap of the
  // ROB. No entry starts while the port squash of this cycle takes the head,
  // because the registered pointer and squash still show the head live.
  // Squashed entries form the young end of the queue, so dropping them only
  // pulls the tail back.
  always_comb begin
    for (int unsigned i = 0; i < QueueDepth; i++) begin
      reach[i]      = valid_q[i] && !head_squash_i &&
                      ((req_q[i].rob == retire_ptr_i) || rob_retired(req_q[i].rob, retire_ptr_i));
      squash_hit[i] = valid_q[i] && squash_valid_i &&
                      rob_squashed(req_q[i].rob, squash_idx_i, retire_ptr_i);
      kept[i]       = valid_q[i] && !(squash_hit[i] && !started_q[i]);
    end
  end

  // The registered squash can drop entries in the cycle a younger fence is
  // pushed, so the tail follows the entries kept.
  assign tail = wrap(int'(head_q) + $countones(kept));

  // Engine handshake
  assign send          = valid_q[head_q] && !sent_q && (started_q[head_q] || reach[head_q]) &&
                         kept[head_q];
  assign fence_valid_o = send;
  assign fence_o       = req_q[head_q];
  assign head_complete = sent_q && (done_q || fence_done_i);

  // The answer of a fence that holds the port leaves in the cycle the
  // engine completes it.
  always_comb begin
    answer_now = answer_q;
    if (fence_done_i && holds_q[head_q] && !silent_q[head_q] && !squash_hit[head_q]) begin
      answer_now[head_q] = 1'b1;
    end
  end

  assign answer_left = answer_now & ~(ack_pick & {QueueDepth{ack_taken_i}});
  assign pop         = head_complete && !answer_left[head_q];

  // Answers, oldest first
  always_comb begin
    ack_pick = '0;
    ack_idx  = head_q;
    ack_any  = 1'b0;
    for (int unsigned k = 0; k < QueueDepth; k++) begin
      if (!ack_any && answer_now[wrap(int'(head_q)+k)] && !squash_hit[wrap(int'(head_q)+k)]) begin
        ack_any  = 1'b1;
        ack_idx  = wrap(int'(head_q) + k);
      end
    end
    if (ack_any) ack_pick[ack_idx] = 1'b1;
  end

  assign ack_valid_o = ack_any;
  assign ack_rob_o   = req_q[ack_idx].rob;

  // A fence that holds the port is answered once the engine completes it,
  // so its answer flag is raised here. Svinval forms owe theirs from the
  // start.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      holds_q   <= '0;
      started_q <= '0;
      answer_q  <= '0;
      silent_q  <= '0;
      head_q    <= '0;
      count_q   <= '0;
      sent_q    <= 1'b0;
      done_q    <= 1'b0;
    end else begin
      logic [QueueDepth-1:0] valid_n;
      logic [QueueDepth-1:0] answer_n;
      logic [QueueDepth-1:0] started_n;
      logic [QueueDepth-1:0] silent_n;

      valid_n   = kept;
      answer_n  = answer_left & kept & ~squash_hit;
      started_n = started_q | reach;
      silent_n  = silent_q | (squash_hit & started_q);

      if (fence_done_i) done_q <= 1'b1;
      if (send && fence_ready_i) sent_q <= 1'b1;

      if (pop) begin
        valid_n[head_q] = 1'b0;
        head_q <= wrap(int'(head_q) + 1);
        sent_q <= 1'b0;
        done_q <= 1'b0;
      end

      if (push) begin
        valid_n[tail]   = 1'b1;
        answer_n[tail]  = answered_at_queue(access_i);
        started_n[tail] = 1'b0;
        silent_n[tail]  = 1'b0;
        holds_q[tail] <= !answered_at_queue(access_i);
      end

      valid_q   <= valid_n;
      answer_q  <= answer_n;
      started_q <= started_n & valid_n;
      silent_q  <= silent_n & valid_n;
      count_q   <= count_t'($countones(kept)) - count_t'(pop) + count_t'(push);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      req_q[tail].core   <= core_id_t'(CoreId);
      req_q[tail].rob    <= rob_i;
      req_q[tail].access <= access_i;
      req_q[tail].scope  <= fence_scope(access_i, rs1_i, rs2_i, rs1_zero_i, rs2_zero_i, virt_i,
                                        vmid_i);
    end
  end

  // Port hold
  // A fence that holds the port blocks every request. A full queue only
  // refuses further fences, and an owed answer is taken on the refill lane
  // first, so it never waits long.
  assign busy_o = ((valid_q & holds_q) != '0) || (full && is_fence(access_i));

`ifndef SYNTHESIS
  a_accept_when_room :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept_i |-> !busy_o);
  a_fence_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_valid_o && !fence_ready_i |=> fence_valid_o && $stable(
    fence_o
  ));
  a_done_when_sent :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fence_done_i |-> sent_q && !done_q);
  a_taken_when_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) ack_taken_i |-> ack_valid_o);
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    count_q <= count_t'(QueueDepth) && $countones(
    valid_q
  ) == int'(count_q));
  a_sent_is_head :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    sent_q |-> valid_q[head_q] && started_q[head_q]);
  // A squash only pulls the tail back if fences arrive in program order
  for (genvar i = 0; i < QueueDepth; i++) begin : g_assert_order
    a_push_in_order :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      push && kept[i] && !started_q[i] && !reach[i] |-> rob_older(
      req_q[i].rob, rob_i, retire_ptr_i
    ));
  end
  a_no_answer_when_squashed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o |-> !(squash_valid_i && rob_squashed(
    ack_rob_o, squash_idx_i, retire_ptr_i
  ) && !started_q[ack_idx]));
`endif

endmodule
