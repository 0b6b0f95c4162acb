// Fabric port. In this release it is only a tree leaf that acknowledges each
// group after its last scope, and the fabric side stays idle.
module gdt_fabric_port
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  input  logic                      clk_i,
  input  logic                      rst_ni,
  /* verilator lint_off UNUSEDSIGNAL */
  // The fabric protocol arrives with release 3, and these inputs are not
  // read before then.
  input  logic [ClusterIdWidth-1:0] cluster_id_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                      inv_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // The scope itself has nothing to clean in this release.
  input  inv_flit_t                 inv_flit_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                      ack_valid_o,
  input  logic                      ack_ready_i,
  output inv_flit_t                 ack_flit_o,
  output logic                      tx_valid_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                      tx_ready_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic [FabricWidth-1:0]    tx_data_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic                      rx_valid_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                      rx_ready_o,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic [FabricWidth-1:0]    rx_data_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                      err_malformed_o
);

  logic   ack_pending_q;
  epoch_t epoch_q;
  logic   scope_in;
  logic   group_end;

  assign scope_in  = inv_valid_i && (inv_flit_i.kind == FlitScope);
  assign group_end = scope_in && inv_flit_i.last;

  // Leaf epoch and acknowledgment
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_pending_q <= 1'b0;
      epoch_q       <= '0;
    end else begin
      if (scope_in) epoch_q <= inv_flit_i.epoch;
      if (group_end) begin
        ack_pending_q <= 1'b1;
      end else if (ack_ready_i) begin
        ack_pending_q <= 1'b0;
      end
    end
  end

  always_comb begin
    ack_flit_o       = '0;
    ack_flit_o.kind  = FlitAck;
    ack_flit_o.leaf  = leaf_id_t'(leaf_fabric(Cfg));
    ack_flit_o.epoch = epoch_q;
  end

  assign ack_valid_o = ack_pending_q;

  // Fabric side, idle
  assign tx_valid_o      = 1'b0;
  assign tx_data_o       = '0;
  assign rx_ready_o      = 1'b0;
  assign err_malformed_o = 1'b0;

`ifndef SYNTHESIS
  // The engine keeps one group in the tree, so an ack is always taken
  // before the next group can end here
  a_one_group : assert property (@(posedge clk_i) disable iff (!rst_ni)
    group_end |-> !ack_pending_q);
  a_no_frame : assert property (@(posedge clk_i) disable iff (!rst_ni)
    inv_valid_i |-> inv_flit_i.kind == FlitScope);
  a_ack_held : assert property (@(posedge clk_i) disable iff (!rst_ni)
    ack_valid_o && !ack_ready_i |=> ack_valid_o && $stable(ack_flit_o));
  a_reset_quiet : assert property (@(posedge clk_i)
    !rst_ni |-> !ack_valid_o && !tx_valid_o && !rx_ready_o);
`endif

endmodule
