// Slice crossbar testbench: random traffic against the routing rule
module tb_slice_xbar;
  import gdt_pkg::*;

  localparam gdt_cfg_t    Cfg       = ReleaseCfg;
  localparam int unsigned NumCores  = Cfg.NumCores;
  localparam int unsigned NumSlices = Cfg.NumSlices;

  logic       [NumCores-1:0]                 core_req_valid;
  logic       [NumCores-1:0]                 core_req_ready;
  slice_req_t [NumCores-1:0]                 core_req;
  logic       [NumCores-1:0]                 core_rsp_valid;
  slice_rsp_t [NumCores-1:0]                 core_rsp;
  logic       [NumCores-1:0]                 core_prm_valid;
  logic       [NumCores-1:0]                 core_prm_ready;
  promo_t     [NumCores-1:0]                 core_prm;
  logic       [NumSlices-1:0][NumCores-1:0]  slc_req_valid;
  logic       [NumSlices-1:0][NumCores-1:0]  slc_req_ready;
  slice_req_t [NumCores-1:0]                 slc_req;
  logic       [NumSlices-1:0]                slc_rsp_valid;
  slice_rsp_t [NumSlices-1:0]                slc_rsp;
  logic       [NumSlices-1:0][NumCores-1:0]  slc_prm_valid;
  logic       [NumSlices-1:0][NumCores-1:0]  slc_prm_ready;
  promo_t     [NumCores-1:0]                 slc_prm;

  gdt_slice_xbar #(
    .Cfg(Cfg)
  ) dut (
    .core_req_valid_i(core_req_valid),
    .core_req_ready_o(core_req_ready),
    .core_req_i      (core_req),
    .core_rsp_valid_o(core_rsp_valid),
    .core_rsp_o      (core_rsp),
    .core_prm_valid_i(core_prm_valid),
    .core_prm_ready_o(core_prm_ready),
    .core_prm_i      (core_prm),
    .slc_req_valid_o (slc_req_valid),
    .slc_req_ready_i (slc_req_ready),
    .slc_req_o       (slc_req),
    .slc_rsp_valid_i (slc_rsp_valid),
    .slc_rsp_i       (slc_rsp),
    .slc_prm_valid_o (slc_prm_valid),
    .slc_prm_ready_i (slc_prm_ready),
    .slc_prm_o       (slc_prm)
  );

  int errors;
  int routed;

  task automatic check(bit ok, string msg);
    if (!ok) begin
      errors++;
      $error("%s", msg);
    end
  endtask

  initial begin
    int owner[NumCores];
    errors = 0;
    routed = 0;
    repeat (20000) begin
      core_req_valid = NumCores'($urandom());
      core_prm_valid = NumCores'($urandom());
      slc_req_ready  = (NumSlices * NumCores)'($urandom());
      slc_prm_ready  = (NumSlices * NumCores)'($urandom());
      for (int c = 0; c < NumCores; c++) begin
        core_req[c] = slice_req_t'({$urandom(), $urandom(), $urandom()});
        core_prm[c] = promo_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
        owner[c]    = -1;
      end
      // every slice answers a different core, as the fixed answer delay ensures
      for (int s = 0; s < NumSlices; s++) begin
        slc_rsp[s]       = slice_rsp_t'({$urandom(), $urandom(), $urandom(), $urandom(),
                                         $urandom()});
        slc_rsp_valid[s] = $urandom_range(1) && owner[slc_rsp[s].core] < 0;
        if (slc_rsp_valid[s]) owner[slc_rsp[s].core] = s;
      end
      #1;
      for (int c = 0; c < NumCores; c++) begin
        int s_req;
        int s_prm;
        s_req = int'(core_req[c].slice);
        s_prm = int'(core_prm[c].slice);
        check(slc_req[c] === core_req[c], "lookup request not passed on");
        check(slc_prm[c] === core_prm[c], "promotion not passed on");
        check(core_req_ready[c] === (s_req < NumSlices && slc_req_ready[s_req][c]),
              $sformatf("core %0d lookup ready wrong", c));
        check(core_prm_ready[c] === (s_prm < NumSlices && slc_prm_ready[s_prm][c]),
              $sformatf("core %0d promotion ready wrong", c));
        for (int s = 0; s < NumSlices; s++) begin
          check(slc_req_valid[s][c] === (core_req_valid[c] && s_req == s),
                $sformatf("lookup valid of core %0d at slice %0d wrong", c, s));
          check(slc_prm_valid[s][c] === (core_prm_valid[c] && s_prm == s),
                $sformatf("promotion valid of core %0d at slice %0d wrong", c, s));
        end
        check(core_rsp_valid[c] === (owner[c] >= 0), $sformatf("core %0d answer valid wrong", c));
        if (owner[c] >= 0) begin
          check(core_rsp[c] === slc_rsp[owner[c]], $sformatf("core %0d answer wrong", c));
          routed++;
        end
      end
      if (errors > 20) $fatal(1, "too many errors");
      #9;
    end
    $display("%0d answers routed", routed);
    if (routed == 0) $fatal(1, "nothing routed");
    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
