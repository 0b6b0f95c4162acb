// APB4 configuration, status and event counter registers of the cluster.
// A transfer completes without wait states. The read data and the error
// response are decoded in the setup phase and registered, so the access phase
// drives them straight from flops. Switch counter loads are clamped as they
// are written, so the tree only ever sees loads from 1 to twice the table
// value. The block runs on a port reset that starts at a clock edge, because
// the requester keeps running through a reset of the cluster.
module gdt_apb_regs
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  input  logic                              clk_i,
  input  logic                              rst_ni,
  input  logic         [ClusterIdWidth-1:0] cluster_id_i,
  input  logic                              psel_i,
  input  logic                              penable_i,
  input  logic                              pwrite_i,
  input  logic         [  ApbAddrWidth-1:0] paddr_i,
  input  logic         [  ApbDataWidth-1:0] pwdata_i,
  input  logic         [ApbDataWidth/8-1:0] pstrb_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Every access is served whatever its protection attributes.
  input  logic         [               2:0] pprot_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                              pready_o,
  output logic         [  ApbDataWidth-1:0] prdata_o,
  output logic                              pslverr_o,
  output ctrl_t                             ctrl_o,
  input  core_events_t [  Cfg.NumCores-1:0] core_events_i,
  input  logic                              fence_event_i,
  input  logic                              err_axi_unexpected_id_i,
  input  logic                              err_axi_response_i,
  input  logic                              err_fabric_malformed_i,
  input  logic         [   NumClusters-1:0] fabric_synced_i,
  input  logic         [        TagWidth:0] fabric_outstanding_i
);

  // Register map, in words
  localparam int unsigned WordWidth = ApbAddrWidth - 2;
  localparam int unsigned NumEvents = 6;

  // event numbers, as in the counter map
  localparam int unsigned EventL1Hits = 0;
  localparam int unsigned EventShadowHits = 1;
  localparam int unsigned EventL2Hits = 2;
  localparam int unsigned EventBankConflicts = 3;
  localparam int unsigned EventWalks = 4;
  localparam int unsigned EventFences = 5;
  localparam int unsigned NumErrors = 3;
  localparam int unsigned NumOutputs = 3;
  localparam int unsigned MaskWidth = 1 << ClusterIdWidth;

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [ApbDataWidth-1:0] data_t;

  localparam word_t WordId = word_t'('h000 >> 2);
  localparam word_t WordConfig = word_t'('h004 >> 2);
  localparam word_t WordCtrl = word_t'('h008 >> 2);
  localparam word_t WordClusterMask = word_t'('h00c >> 2);
  localparam word_t WordErrStatus = word_t'('h010 >> 2);
  localparam word_t WordFenceCount = word_t'('h014 >> 2);
  localparam word_t WordFabricStatus = word_t'('h018 >> 2);
  localparam word_t WordLoadBase = word_t'('h040 >> 2);
  localparam word_t WordEventBase = word_t'('h100 >> 2);
  localparam int unsigned EventStride = 8;  // words per core

  localparam data_t IdValue = 32'h4754_0101;

  // CTRL fields
  localparam int unsigned CtrlSharedIds = 0;
  localparam int unsigned CtrlAdHardware = 1;
  localparam int unsigned CtrlBroadcast = 2;
  localparam int unsigned CtrlClearEvents = 8;

  // Reset loads come from the tree table, and an override is clamped to
  // 1 .. twice the reset load
  function automatic logic [CountWidth-1:0] table_load(int unsigned s, int unsigned o);
    case (o)
      0:       return Cfg.Tree.load_parent_out[s];
      1:       return Cfg.Tree.load_left_out[s];
      default: return Cfg.Tree.load_right_out[s];
    endcase
  endfunction

  function automatic int unsigned clamp_limit(int unsigned s, int unsigned o);
    int unsigned limit;
    limit = 2 * int'(table_load(s, o));
    if (limit > (1 << CountWidth) - 1) limit = (1 << CountWidth) - 1;
    if (limit < 1) limit = 1;
    return limit;
  endfunction

  // APB phases
  logic  setup;
  logic  access;
  logic  write;
  word_t word;

  logic  decode;
  logic  decoded_q;

  assign setup  = psel_i && !penable_i;
  assign access = psel_i && penable_i;
  assign word   = paddr_i[ApbAddrWidth-1:2];

  // A setup phase can fall inside the reset synchronizer's delay, where the
  // block misses it. Its access phase then decodes the address itself and
  // completes one cycle later, so every other transfer has no wait state.
  assign decode   = setup || (access && !decoded_q);
  assign pready_o = rst_ni && (decoded_q || !access);
  assign write    = access && pwrite_i && decoded_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decoded_q <= 1'b0;
    end else if (decode) begin
      decoded_q <= 1'b1;
    end else if (access) begin
      decoded_q <= 1'b0;
    end
  end

  // Register state
  logic shared_ids_q;
  logic ad_hardware_q;
  logic broadcast_q;
  logic [MaskWidth-1:0] cluster_mask_q;
  logic [NumErrors-1:0] err_q;
  data_t fence_count_q;
  data_t event_count[Cfg.NumCores][NumEvents];
  logic [ConflictCountWidth-1:0] event_held[Cfg.NumCores][NumEvents];
  logic  fence_pulse_q;
  logic [MaxSwitches-1:0][NumOutputs-1:0][CountWidth-1:0] load;
  data_t rdata_q;
  logic [ConflictCountWidth-1:0] rdata_held_q;
  logic slverr_q;

  // Write strobes
  logic write_ctrl;
  logic write_mask;
  logic write_err;
  logic clear_events;
  logic [Cfg.NumSwitches-1:0] write_load;

  assign write_ctrl   = write && word == WordCtrl;
  assign write_mask   = write && word == WordClusterMask;
  assign write_err    = write && word == WordErrStatus;
  assign clear_events = write_ctrl && pstrb_i[CtrlClearEvents / 8] && pwdata_i[CtrlClearEvents];

  for (genvar s = 0; s < Cfg.NumSwitches; s++) begin : g_write_load
    assign write_load[s] = write && word == WordLoadBase + word_t'(s);
  end

  // Control and cluster mask
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_ids_q   <= 1'b0;
      ad_hardware_q  <= 1'b0;
      broadcast_q    <= 1'b0;
      cluster_mask_q <= '0;
    end else begin
      if (write_ctrl && pstrb_i[0]) begin
        shared_ids_q  <= pwdata_i[CtrlSharedIds];
        ad_hardware_q <= pwdata_i[CtrlAdHardware];
        broadcast_q   <= pwdata_i[CtrlBroadcast];
      end
      for (int b = 0; b < MaskWidth / 8; b++) begin
        if (write_mask && pstrb_i[b]) begin
          cluster_mask_q[b*8+:8] <= pwdata_i[b*8+:8];
        end
      end
    end
  end

  // Sticky errors. A new error in the cycle of its clear stays set, so no
  // event is lost.
  logic [NumErrors-1:0] err_set;
  logic [NumErrors-1:0] err_clear;

  assign err_set   = {err_fabric_malformed_i, err_axi_response_i, err_axi_unexpected_id_i};
  assign err_clear = (write_err && pstrb_i[0]) ? pwdata_i[NumErrors-1:0] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_q <= '0;
    end else begin
      err_q <= (err_q & ~err_clear) | err_set;
    end
  end

  // Switch counter loads, one byte lane per output
  for (genvar s = 0; s < MaxSwitches; s++) begin : g_load
    for (genvar o = 0; o < NumOutputs; o++) begin : g_output
      localparam logic [CountWidth-1:0] ResetLoad = table_load(s, o);

      if (s < Cfg.NumSwitches) begin : g_used
        localparam int unsigned Limit = clamp_limit(s, o);
        logic [           7:0] written;
        logic [CountWidth-1:0] load_q;

        assign written = pwdata_i[o*8+:8];

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            load_q <= ResetLoad;
          end else if (write_load[s] && pstrb_i[o]) begin
            if (written == '0) begin
              load_q <= CountWidth'(1);
            end else if (written > 8'(Limit)) begin
              load_q <= CountWidth'(Limit);
            end else begin
              load_q <= written[CountWidth-1:0];
            end
          end
        end

        assign load[s][o] = load_q;
      end else begin : g_unused
        assign load[s][o] = ResetLoad;
      end
    end
  end

  // Event counters, 32-bit and wrapping. A clear wins over an event in the
  // same cycle. Every event is registered before it counts, which keeps the
  // event logic of the other units off the counter carry chain. A clear also
  // drops the event it meets in the register, and a read adds the registered
  // event, so software sees exactly the count of an unregistered event. The
  // bank-conflict event is a count per cycle and adds that many.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fence_pulse_q <= 1'b0;
      fence_count_q <= '0;
    end else begin
      fence_pulse_q <= fence_event_i && !clear_events;
      if (clear_events) begin
        fence_count_q <= '0;
      end else if (fence_pulse_q) begin
        fence_count_q <= fence_count_q + 1'b1;
      end
    end
  end

  for (genvar c = 0; c < Cfg.NumCores; c++) begin : g_core
    logic [NumEvents-1:0][ConflictCountWidth-1:0] amount;

    always_comb begin
      amount    = '0;
      amount[EventL1Hits]        = ConflictCountWidth'(core_events_i[c].l1_hit);
      amount[EventShadowHits]    = ConflictCountWidth'(core_events_i[c].shadow_hit);
      amount[EventL2Hits]        = ConflictCountWidth'(core_events_i[c].l2_hit);
      amount[EventBankConflicts] = core_events_i[c].bank_conflicts;
      amount[EventWalks]         = ConflictCountWidth'(core_events_i[c].walk);
      amount[EventFences]        = ConflictCountWidth'(core_events_i[c].fence);
    end

    for (genvar e = 0; e < NumEvents; e++) begin : g_event
      logic [ConflictCountWidth-1:0] amount_q;
      data_t                         count_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          amount_q <= '0;
          count_q  <= '0;
        end else begin
          amount_q <= clear_events ? '0 : amount[e];
          if (clear_events) begin
            count_q <= '0;
          end else begin
            count_q <= count_q + data_t'(amount_q);
          end
        end
      end

      assign event_count[c][e] = count_q;
      assign event_held[c][e]  = amount_q;
    end
  end

  // Read decode
  data_t rdata;
  logic [ConflictCountWidth-1:0] rdata_held;
  logic  mapped;

  always_comb begin
    rdata      = '0;
    rdata_held = '0;
    mapped     = 1'b1;
    case (word)
      WordId: rdata = IdValue;
      WordConfig: begin
        rdata[ClusterIdWidth-1:0] = cluster_id_i;
        rdata[11:8] = 4'(Cfg.NumCores);
        rdata[15:12] = 4'(Cfg.NumSlices);
        rdata[19:16] = 4'(Cfg.NumSwitches);
      end
      WordCtrl: begin
        rdata[CtrlSharedIds]  = shared_ids_q;
        rdata[CtrlAdHardware] = ad_hardware_q;
        rdata[CtrlBroadcast]  = broadcast_q;
      end
      WordClusterMask: rdata[MaskWidth-1:0] = cluster_mask_q;
      WordErrStatus: rdata[NumErrors-1:0] = err_q;
      WordFabricStatus: begin
        rdata[NumClusters-1:0] = fabric_synced_i;
        rdata[16+:TagWidth+1]  = fabric_outstanding_i;
      end
      WordFenceCount: begin
        rdata      = fence_count_q;
        rdata_held = ConflictCountWidth'(fence_pulse_q);
      end
      default: begin
        mapped = 1'b0;
        for (int s = 0; s < Cfg.NumSwitches; s++) begin
          if (word == WordLoadBase + word_t'(s)) begin
            mapped = 1'b1;
            for (int o = 0; o < NumOutputs; o++) begin
              rdata[o*8+:CountWidth] = load[s][o];
            end
          end
        end
        for (int c = 0; c < Cfg.NumCores; c++) begin
          for (int e = 0; e < NumEvents; e++) begin
            if (word == WordEventBase + word_t'(c * EventStride + e)) begin
              mapped     = 1'b1;
              rdata      = event_count[c][e];
              rdata_held = event_held[c][e];
            end
          end
        end
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_q  <= '0;
      slverr_q <= 1'b0;
    end else if (decode) begin
      rdata_q  <= rdata;
      slverr_q <= !mapped;
    end
  end

  // The held event is added after the register, off the address decode path
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_held_q <= '0;
    end else if (decode) begin
      rdata_held_q <= rdata_held;
    end
  end

  assign prdata_o  = rdata_q + data_t'(rdata_held_q);
  assign pslverr_o = access && decoded_q && slverr_q;

  // Control outputs
  always_comb begin
    ctrl_o              = '0;
    ctrl_o.shared_ids   = shared_ids_q;
    ctrl_o.ad_hardware  = ad_hardware_q;
    ctrl_o.broadcast    = broadcast_q;
    ctrl_o.cluster_mask = cluster_mask_q;
    ctrl_o.count_load   = load;
  end

  // Assertions
`ifndef SYNTHESIS
  `include "gdt_reset_seen.svh"

  logic checks_on;

  assign checks_on = rst_ni && reset_seen;

  // Protocol of the requester
  assert property (@(posedge clk_i) disable iff (!checks_on) setup |=> access)
  else $error("APB setup phase not followed by an access phase");

  logic [ApbAddrWidth+ApbDataWidth:0] request;

  assign request = {paddr_i, pwrite_i, pwdata_i};

  assert property (@(posedge clk_i) disable iff (!checks_on) setup |=> $stable(request))
  else $error("APB address or data changed in the access phase");

  assert property (@(posedge clk_i) disable iff (!checks_on) access && !pready_o |=> access && $stable(
    request
  ))
  else $error("APB transfer dropped or changed in a wait state");

  assert property (@(posedge clk_i) disable iff (!checks_on) access |-> $past(psel_i))
  else $error("APB access phase without a setup phase");

  // Wait states only for a setup phase missed in reset
  assert property (@(posedge clk_i) disable iff (!checks_on) access && $past(
    setup && rst_ni
  ) |-> pready_o)
  else $error("APB wait state");

  assert property (@(posedge clk_i) disable iff (!checks_on) rst_ni && access && !pready_o |=> pready_o)
  else $error("APB transfer with more than one wait state");

  assert property (@(posedge clk_i) disable iff (!checks_on) pslverr_o |-> access)
  else $error("PSLVERR outside an access phase");

  // Only the bank-conflict event counts more than one per cycle
  for (genvar c = 0; c < Cfg.NumCores; c++) begin : g_assert_event
    for (genvar e = 0; e < NumEvents; e++) begin : g_event
      if (e != EventBankConflicts) begin : g_single
        assert property (@(posedge clk_i) disable iff (!checks_on)
            g_core[c].g_event[e].amount_q <= ConflictCountWidth'(1))
        else $error("core %0d event %0d counts more than one per cycle", c, e);
      end
    end
  end

  // Loads stay within the clamp
  for (genvar s = 0; s < MaxSwitches; s++) begin : g_assert_load
    for (genvar o = 0; o < NumOutputs; o++) begin : g_output
      if (s < Cfg.NumSwitches) begin : g_used
        localparam logic [CountWidth-1:0] Limit = CountWidth'(clamp_limit(s, o));

        assert property (@(posedge clk_i) disable iff (!checks_on)
            load[s][o] != '0 && load[s][o] <= Limit)
        else $error("switch %0d output %0d load out of range", s, o);
      end
    end
  end
`endif

endmodule
