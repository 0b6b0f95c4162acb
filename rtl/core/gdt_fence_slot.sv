// Fence slot of one core. It holds one fence from acceptance until its
// answer, sends it to the shootdown engine once its ROB index reaches the
// retire pointer and hands the engine's completion to the refill lane.
module gdt_fence_slot
  import gdt_pkg::*;
#(
  parameter int unsigned CoreId = 0
) (
  input  logic       clk_i,
  input  logic       rst_ni,

  // accepted fence (T)
  input  logic       accept_i,
  input  logic [PageOffWidth+VpnWidth-1:PageOffWidth-2] rs1_i,  // page of a VA or GPA/4
  input  asid_t      rs2_i,
  input  logic       rs1_zero_i,
  input  logic       rs2_zero_i,
  input  access_e    access_i,
  input  logic       virt_i,
  input  rob_idx_t   rob_i,
  input  vmid_t      vmid_i,
  output logic       busy_o,

  input  rob_idx_t   retire_ptr_i,
  input  logic       squash_valid_i,
  input  rob_idx_t   squash_idx_i,

  // shootdown engine
  output logic       fence_valid_o,
  input  logic       fence_ready_i,
  output fence_req_t fence_o,
  input  logic       fence_done_i,

  // answer through the refill lane
  output logic       ack_valid_o,
  output rob_idx_t   ack_rob_o,
  input  logic       ack_taken_i
);

  typedef logic [PageOffWidth+VpnWidth-1:PageOffWidth-2] fence_addr_t;

  typedef enum logic [2:0] {
    SlotIdle,
    SlotWait,
    SlotSend,
    SlotRun,
    SlotAck
  } slot_state_e;

  // Scope of a fence. The VVMA forms use the VMID of hgatp, and the
  // HFENCE.GVMA address (rs1 holds the guest physical address shifted right
  // by two) only reaches the slices, which clean the whole VMID.
  function automatic scope_t fence_scope(access_e access, fence_addr_t rs1, asid_t rs2,
                                         logic rs1_zero, logic rs2_zero, logic virt,
                                         vmid_t vmid);
    scope_t scope;
    scope      = '0;
    scope.vpn  = rs1[PageOffWidth+VpnWidth-1:PageOffWidth];
    scope.asid = rs2;
    scope.vmid = vmid;
    case (access)
      AccHfenceVvma, AccHinvalVvma: begin
        scope.virt = 1'b1;
        if (rs1_zero && rs2_zero) scope.kind = ScopeVmid;
        else if (rs1_zero)        scope.kind = ScopeAsid;
        else if (rs2_zero)        scope.kind = ScopeAddr;
        else                      scope.kind = ScopeAddrAsid;
      end
      AccHfenceGvma, AccHinvalGvma: begin
        scope.virt = 1'b1;
        scope.vpn  = rs1[PageOffWidth+VpnWidth-3:PageOffWidth-2];
        scope.vmid = vmid_t'(rs2);
        if (rs2_zero)       scope.kind = ScopeAll;
        else if (rs1_zero)  scope.kind = ScopeVmid;
        else                scope.kind = ScopeGpa;
      end
      default: begin
        scope.virt = virt;
        if (rs1_zero && rs2_zero) scope.kind = virt ? ScopeVmid : ScopeAll;
        else if (rs1_zero)        scope.kind = ScopeAsid;
        else if (rs2_zero)        scope.kind = ScopeAddr;
        else                      scope.kind = ScopeAddrAsid;
      end
    endcase
    return scope;
  endfunction

  slot_state_e state_q;
  slot_state_e state_d;
  fence_req_t  fence_q;
  logic        squashed_q;
  logic        squashed_d;
  logic        squash_now;
  logic        answer_at_once;

  assign squash_now     = squash_valid_i && rob_squashed(fence_q.rob, squash_idx_i, retire_ptr_i);
  assign answer_at_once = (access_i == AccSfenceWInval) || (access_i == AccSfenceInvalIr);

  // A fence squashed before it is presented is dropped. Once presented it
  // is held until the engine takes it and runs to completion, and the
  // answer is left out.
  always_comb begin
    state_d       = state_q;
    squashed_d    = squashed_q || (squash_now && (state_q != SlotIdle));
    fence_valid_o = 1'b0;
    ack_valid_o   = 1'b0;
    case (state_q)
      SlotIdle: begin
        squashed_d = 1'b0;
        if (accept_i) state_d = answer_at_once ? SlotAck : SlotWait;
      end
      SlotWait: begin
        if (squash_now) begin
          state_d = SlotIdle;
        end else if (fence_q.rob == retire_ptr_i) begin
          fence_valid_o = 1'b1;
          state_d       = fence_ready_i ? SlotRun : SlotSend;
        end
      end
      SlotSend: begin
        fence_valid_o = 1'b1;
        if (fence_ready_i) state_d = SlotRun;
      end
      SlotRun: begin
        if (fence_done_i) begin
          ack_valid_o = !squashed_d;
          if (squashed_d || ack_taken_i) state_d = SlotIdle;
          else                           state_d = SlotAck;
        end
      end
      SlotAck: begin
        ack_valid_o = !squashed_d;
        if (squashed_d || ack_taken_i) state_d = SlotIdle;
      end
      default: state_d = SlotIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q    <= SlotIdle;
      squashed_q <= 1'b0;
    end else begin
      state_q    <= state_d;
      squashed_q <= squashed_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_i && state_q == SlotIdle) begin
      fence_q.core   <= core_id_t'(CoreId);
      fence_q.rob    <= rob_i;
      fence_q.access <= access_i;
      fence_q.scope  <= fence_scope(access_i, rs1_i, rs2_i, rs1_zero_i, rs2_zero_i, virt_i,
                                    vmid_i);
    end
  end

  assign busy_o    = (state_q != SlotIdle);
  assign fence_o   = fence_q;
  assign ack_rob_o = fence_q.rob;

`ifndef SYNTHESIS
  a_accept_when_idle : assert property (@(posedge clk_i) disable iff (!rst_ni)
    accept_i |-> state_q == SlotIdle);
  a_fence_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_valid_o && !fence_ready_i |=> fence_valid_o && $stable(fence_o));
  a_done_when_running : assert property (@(posedge clk_i) disable iff (!rst_ni)
    fence_done_i |-> state_q == SlotRun);
  a_taken_when_offered : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_taken_i |-> ack_valid_o);
`endif

endmodule
