// Guest physical pages used by each walk context. Every G-stage leaf that
// a nested walk accepts, and every GPA walk-cache entry it takes, adds its
// page and level, so a context holds its VS-stage table pages and its final
// page. An HFENCE.GVMA scope by guest
// physical address hits a context when one of its pages, widened to the
// size of its G-stage leaf, holds the scope's page.
module gdt_walk_gpa_record
  import gdt_pkg::*;
#(
  parameter int unsigned NumCtx = 8,
  parameter int unsigned Slots  = 5
) (
  input  logic                     clk_i,
  input  logic                     rst_ni,
  input  logic    [    NumCtx-1:0] clear_i,
  input  logic                     add_valid_i,
  input  ctx_id_t                  add_ctx_i,
  input  vpn_t                     add_page_i,
  input  logic    [LevelWidth-1:0] add_level_i,
  input  logic                     cached_valid_i,
  input  ctx_id_t                  cached_ctx_i,
  input  vpn_t                     cached_page_i,
  input  logic    [LevelWidth-1:0] cached_level_i,
  input  vpn_t                     scope_page_i,
  output logic    [    NumCtx-1:0] hit_o,
  output logic    [    NumCtx-1:0] used_o
);

  localparam int unsigned SlotIdxWidth = $clog2(Slots + 1);

  logic [SlotIdxWidth-1:0]  count_q [NumCtx];
  vpn_t                     page_q  [NumCtx][Slots];
  logic [LevelWidth-1:0]    level_q [NumCtx][Slots];

  // The two adds never name one context in one cycle, because a context
  // waits either for a step or for a walk-cache answer.
  logic  [    NumCtx-1:0] add;
  vpn_t  [    NumCtx-1:0] add_page;
  logic  [    NumCtx-1:0][LevelWidth-1:0] add_level;

  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      add[c]       = 1'b0;
      add_page[c]  = add_page_i;
      add_level[c] = add_level_i;
      if (add_valid_i && (add_ctx_i == ctx_id_t'(c))) begin
        add[c] = 1'b1;
      end else if (cached_valid_i && (cached_ctx_i == ctx_id_t'(c))) begin
        add[c]       = 1'b1;
        add_page[c]  = cached_page_i;
        add_level[c] = cached_level_i;
      end
    end
  end

  // fill
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int c = 0; c < NumCtx; c++) count_q[c] <= '0;
    end else begin
      for (int c = 0; c < NumCtx; c++) begin
        if (clear_i[c]) begin
          count_q[c] <= '0;
        end else if (add[c] && (count_q[c] < SlotIdxWidth'(Slots))) begin
          count_q[c] <= count_q[c] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int c = 0; c < NumCtx; c++) begin
      for (int s = 0; s < Slots; s++) begin
        if (add[c] && (count_q[c] == SlotIdxWidth'(s))) begin
          page_q[c][s]  <= add_page[c];
          level_q[c][s] <= add_level[c];
        end
      end
    end
  end

  // scope match
  always_comb begin
    for (int c = 0; c < NumCtx; c++) begin
      hit_o[c]  = 1'b0;
      used_o[c] = count_q[c] != '0;
      for (int s = 0; s < Slots; s++) begin
        if ((count_q[c] > SlotIdxWidth'(s)) &&
            (((page_q[c][s] ^ scope_page_i) &
              ({VpnWidth{1'b1}} << (WalkIndexWidth * level_q[c][s]))) == '0)) begin
          hit_o[c] = 1'b1;
        end
      end
    end
  end

`ifndef SYNTHESIS
  // one VS-stage table page per level and the final page, at most
  for (genvar c = 0; c < NumCtx; c++) begin : g_check
    a_room :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      add[c] && !clear_i[c] |-> count_q[c] < SlotIdxWidth'(Slots));
    a_one_add :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !(add_valid_i && cached_valid_i && (add_ctx_i == ctx_id_t'(c)) &&
        (cached_ctx_i == ctx_id_t'(c))));
  end
`endif

endmodule
