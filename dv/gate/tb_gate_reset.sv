// Reset from an unknown state: every valid and ready of the cluster's ports
// must be known early in reset and stay known after it. Inputs are idle.
module tb_gate_reset;
  import gdt_pkg::*;

  localparam int unsigned Cores       = ReleaseCfg.NumCores;
  localparam int unsigned ResetCycles = 8;
  localparam int unsigned RunCycles   = 40;
  // Edges in reset before the check. The core and AXI ports are quiet as
  // soon as rst_ni is low, which a register that starts at x has seen by
  // the first edge. The APB and fabric ports are defined from the second
  // edge with rst_ni low (interface specification, Reset).
  localparam int unsigned CoreSettleEdges = 1;
  localparam int unsigned PortSettleEdges = 2;

  logic clk;
  logic rst_ni;

  logic      [Cores-1:0] core_req_ready;
  logic      [Cores-1:0] core_hit_valid;
  core_rsp_t [Cores-1:0] core_hit;
  logic      [Cores-1:0] core_refill_valid;
  core_rsp_t [Cores-1:0] core_refill;
  logic                  axi_aw_valid;
  axi_aw_t               axi_aw;
  logic                  axi_w_valid;
  axi_w_t                axi_w;
  logic                  axi_b_ready;
  logic                  axi_ar_valid;
  axi_ar_t               axi_ar;
  logic                  axi_r_ready;
  logic                  fabric_tx_valid;
  logic [FabricWidth-1:0] fabric_tx_data;
  logic                  fabric_rx_ready;
  logic                  apb_pready;
  logic [ApbDataWidth-1:0] apb_prdata;
  logic                  apb_pslverr;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  gdt_cluster u_dut (
    .clk_i              (clk),
    .rst_ni             (rst_ni),
    .cluster_id_i       (ClusterIdWidth'(3)),
    .core_req_valid_i   ('0),
    .core_req_ready_o   (core_req_ready),
    .core_req_i         ('0),
    .core_hit_valid_o   (core_hit_valid),
    .core_hit_o         (core_hit),
    .core_refill_valid_o(core_refill_valid),
    .core_refill_o      (core_refill),
    .core_retire_ptr_i  ('0),
    .core_squash_valid_i('0),
    .core_squash_idx_i  ('0),
    .core_csr_i         ('0),
    .axi_aw_valid_o     (axi_aw_valid),
    .axi_aw_ready_i     (1'b0),
    .axi_aw_o           (axi_aw),
    .axi_w_valid_o      (axi_w_valid),
    .axi_w_ready_i      (1'b0),
    .axi_w_o            (axi_w),
    .axi_b_valid_i      (1'b0),
    .axi_b_ready_o      (axi_b_ready),
    .axi_b_i            ('0),
    .axi_ar_valid_o     (axi_ar_valid),
    .axi_ar_ready_i     (1'b0),
    .axi_ar_o           (axi_ar),
    .axi_r_valid_i      (1'b0),
    .axi_r_ready_o      (axi_r_ready),
    .axi_r_i            ('0),
    .fabric_tx_valid_o  (fabric_tx_valid),
    .fabric_tx_ready_i  (1'b0),
    .fabric_tx_data_o   (fabric_tx_data),
    .fabric_rx_valid_i  (1'b0),
    .fabric_rx_ready_o  (fabric_rx_ready),
    .fabric_rx_data_i   ('0),
    .apb_psel_i         (1'b0),
    .apb_penable_i      (1'b0),
    .apb_pwrite_i       (1'b0),
    .apb_paddr_i        ('0),
    .apb_pwdata_i       ('0),
    .apb_pstrb_i        ('0),
    .apb_pprot_i        ('0),
    .apb_pready_o       (apb_pready),
    .apb_prdata_o       (apb_prdata),
    .apb_pslverr_o      (apb_pslverr)
  );

  // control outputs, one bit each
  logic [3*Cores+4:0] core_control;
  logic [2:0]         port_control;
  assign core_control = {core_req_ready, core_hit_valid, core_refill_valid,
                         axi_aw_valid, axi_w_valid, axi_b_ready, axi_ar_valid, axi_r_ready};
  assign port_control = {fabric_tx_valid, fabric_rx_ready, apb_pready};

  int errors;
  int checked;

  task automatic check_known(string phase, int cycle, bit ports);
    checked++;
    if ($isunknown(core_control) || (ports && $isunknown(port_control))) begin
      errors++;
      if (errors <= 10) begin
        $display("%s cycle %0d: unknown control output", phase, cycle);
        $display("  core ready %b hit valid %b refill valid %b", core_req_ready, core_hit_valid,
                 core_refill_valid);
        $display("  AXI aw %b w %b b_ready %b ar %b r_ready %b", axi_aw_valid, axi_w_valid,
                 axi_b_ready, axi_ar_valid, axi_r_ready);
        $display("  fabric tx %b rx_ready %b APB pready %b", fabric_tx_valid, fabric_rx_ready,
                 apb_pready);
      end
    end
  endtask

  initial begin
    errors  = 0;
    checked = 0;
    rst_ni  = 1'b0;
    for (int cycle = 0; cycle < ResetCycles; cycle++) begin
      @(posedge clk);
      #1;
      if (cycle + 1 >= CoreSettleEdges) check_known("reset", cycle, cycle + 1 >= PortSettleEdges);
    end
    rst_ni = 1'b1;
    for (int cycle = 0; cycle < RunCycles; cycle++) begin
      @(posedge clk);
      #1;
      check_known("run", cycle, 1);
    end
    // out of reset the read and write response channels are always ready
    if (axi_r_ready !== 1'b1 || axi_b_ready !== 1'b1) begin
      errors++;
      $display("AXI rready %b bready %b out of reset", axi_r_ready, axi_b_ready);
    end
    if (errors != 0 || checked != ResetCycles - CoreSettleEdges + 1 + RunCycles) begin
      $error("%0d of %0d checks found an unknown control output", errors, checked);
      $display("TEST FAILED");
    end else begin
      $display("%0d cycles checked, every control output known", checked);
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
