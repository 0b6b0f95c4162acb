// Routing between the cores and the L2 slices, with no state
module gdt_slice_xbar
  import gdt_pkg::*;
#(
  parameter gdt_cfg_t Cfg = ReleaseCfg
) (
  // core side
  input  logic       [ Cfg.NumCores-1:0]                   core_req_valid_i,
  output logic       [ Cfg.NumCores-1:0]                   core_req_ready_o,
  input  slice_req_t [ Cfg.NumCores-1:0]                   core_req_i,
  output logic       [ Cfg.NumCores-1:0]                   core_rsp_valid_o,
  output slice_rsp_t [ Cfg.NumCores-1:0]                   core_rsp_o,
  input  logic       [ Cfg.NumCores-1:0]                   core_prm_valid_i,
  output logic       [ Cfg.NumCores-1:0]                   core_prm_ready_o,
  input  promo_t     [ Cfg.NumCores-1:0]                   core_prm_i,
  // slice side: lookups and promotions arrive per core at each slice
  output logic       [Cfg.NumSlices-1:0][Cfg.NumCores-1:0] slc_req_valid_o,
  input  logic       [Cfg.NumSlices-1:0][Cfg.NumCores-1:0] slc_req_ready_i,
  output slice_req_t [ Cfg.NumCores-1:0]                   slc_req_o,         // same to every slice
  input  logic       [Cfg.NumSlices-1:0]                   slc_rsp_valid_i,
  input  slice_rsp_t [Cfg.NumSlices-1:0]                   slc_rsp_i,
  output logic       [Cfg.NumSlices-1:0][Cfg.NumCores-1:0] slc_prm_valid_o,
  input  logic       [Cfg.NumSlices-1:0][Cfg.NumCores-1:0] slc_prm_ready_i,
  output promo_t     [ Cfg.NumCores-1:0]                   slc_prm_o
);

  localparam int unsigned NumCores = Cfg.NumCores;
  localparam int unsigned NumSlices = Cfg.NumSlices;

  logic [NumCores-1:0][NumSlices-1:0] rsp_hits;

  assign slc_req_o = core_req_i;
  assign slc_prm_o = core_prm_i;

  // lookups and promotions by slice number
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      for (int s = 0; s < NumSlices; s++) begin
        slc_req_valid_o[s][c] = core_req_valid_i[c] && (core_req_i[c].slice == slice_id_t'(s));
        slc_prm_valid_o[s][c] = core_prm_valid_i[c] && (core_prm_i[c].slice == slice_id_t'(s));
      end
    end
  end

  // Readies stay out of the block above, because each slice derives its
  // readies from those valids and a shared block would form a loop for
  // simulators that schedule by block.
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      core_req_ready_o[c] = 1'b0;
      core_prm_ready_o[c] = 1'b0;
      for (int s = 0; s < NumSlices; s++) begin
        if (core_req_i[c].slice == slice_id_t'(s)) begin
          core_req_ready_o[c] = slc_req_ready_i[s][c];
        end
        if (core_prm_i[c].slice == slice_id_t'(s)) begin
          core_prm_ready_o[c] = slc_prm_ready_i[s][c];
        end
      end
    end
  end

  // answers by core number
  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      core_rsp_valid_o[c] = 1'b0;
      core_rsp_o[c]       = '0;
      for (int s = 0; s < NumSlices; s++) begin
        rsp_hits[c][s] = slc_rsp_valid_i[s] && (slc_rsp_i[s].core == core_id_t'(c));
        if (rsp_hits[c][s]) begin
          core_rsp_valid_o[c] = 1'b1;
          core_rsp_o[c]       = slc_rsp_i[s];
        end
      end
    end
  end

`ifndef SYNTHESIS
  logic [NumCores-1:0][NumSlices-1:0] req_routes;
  logic [NumCores-1:0][NumSlices-1:0] req_moves;
  logic [NumCores-1:0][NumSlices-1:0] prm_routes;
  logic [NumCores-1:0][NumSlices-1:0] prm_moves;
  logic [NumSlices-1:0][NumCores-1:0] rsp_routes;

  always_comb begin
    for (int c = 0; c < NumCores; c++) begin
      for (int s = 0; s < NumSlices; s++) begin
        req_routes[c][s] = slc_req_valid_o[s][c];
        req_moves[c][s]  = slc_req_valid_o[s][c] && slc_req_ready_i[s][c];
        prm_routes[c][s] = slc_prm_valid_o[s][c];
        prm_moves[c][s]  = slc_prm_valid_o[s][c] && slc_prm_ready_i[s][c];
        rsp_routes[s][c] = rsp_hits[c][s];
      end
    end
  end

  // Every slice number is in range, so a valid lookup or promotion reaches
  // exactly one slice and moves exactly when that slice takes it.
  for (genvar c = 0; c < NumCores; c++) begin : g_check
    always_comb begin
      a_lookup_routed :
      assert final ($onehot0(req_routes[c]) && ((|req_routes[c]) == core_req_valid_i[c]));
      a_lookup_moved :
      assert final ($onehot0(
        req_moves[c]
      ) && ((|req_moves[c]) == (core_req_valid_i[c] && core_req_ready_o[c])));
      a_promotion_routed :
      assert final ($onehot0(prm_routes[c]) && ((|prm_routes[c]) == core_prm_valid_i[c]));
      a_promotion_moved :
      assert final ($onehot0(
        prm_moves[c]
      ) && ((|prm_moves[c]) == (core_prm_valid_i[c] && core_prm_ready_o[c])));
      // A core is admitted at most once per cycle and every slice answers
      // after the same five cycles, so two answers for one core never meet.
      a_one_answer_per_core : assert final ($onehot0(rsp_hits[c]));
    end
  end

  for (genvar s = 0; s < NumSlices; s++) begin : g_check_answer
    always_comb begin
      a_answer_routed :
      assert final ($onehot0(rsp_routes[s]) && ((|rsp_routes[s]) == slc_rsp_valid_i[s]));
    end
  end

  always_comb begin
    a_answers_kept : assert final ($countones(core_rsp_valid_o) == $countones(slc_rsp_valid_i));
  end
`endif

endmodule
