// Age matrix that keeps a set of slots in the order they became pending
module gdt_order_matrix #(
  parameter int unsigned Entries = 16
) (
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic [Entries-1:0]              pending_i,
  input  logic [Entries-1:0]              push_i,
  // order_i[i][j]: slot i goes before slot j when both are pushed together
  input  logic [Entries-1:0][Entries-1:0] order_i,
  output logic [Entries-1:0]              head_o
);

  // The pushes of a cycle are registered and folded into the matrix in the
  // next cycle, before the head is picked. A push arrives late in the cycle,
  // and the update and its enable would otherwise sit behind it. Slots
  // pushed in a cycle are pending from the next cycle on, so the head sees
  // the same order as with an update at the edge.
  logic [Entries-1:0]              push_q;
  logic [Entries-1:0]              pushed_pending_q;
  logic [Entries-1:0][Entries-1:0] order_q;

  // older_q[i][j]: slot i became pending before slot j, pushes of the last
  // cycle not yet counted
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Entries-1:0] older;

  // matrix update
  always_comb begin
    older = older_q;
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        if (i != j) begin
          if (push_q[j]) begin
            older[i][j] = push_q[i] ? order_q[i][j] : pushed_pending_q[i];
          end else if (push_q[i]) begin
            older[i][j] = !pushed_pending_q[j];
          end
        end else begin
          older[i][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q          <= '0;
      push_q           <= '0;
      pushed_pending_q <= '0;
    end else begin
      older_q          <= older;
      push_q           <= push_i;
      pushed_pending_q <= pending_i;
    end
  end

  // only read under push_q, so it needs no reset
  always_ff @(posedge clk_i) begin
    order_q <= order_i;
  end

  // oldest pending slot
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      head_o[i] = pending_i[i];
      for (int j = 0; j < Entries; j++) begin
        if (pending_i[j] && older[j][i]) head_o[i] = 1'b0;
      end
    end
  end

`ifndef SYNTHESIS
  logic [Entries-1:0] push_order_conflict;

  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      push_order_conflict[i] = 1'b0;
      for (int j = 0; j < Entries; j++) begin
        if ((i != j) && push_i[i] && push_i[j] && (order_i[i][j] == order_i[j][i])) begin
          push_order_conflict[i] = 1'b1;
        end
      end
    end
  end

  a_head_onehot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(head_o));
  a_head_when_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) |pending_i |-> |head_o);
  a_order_antisymmetric :
  assert property (@(posedge clk_i) disable iff (!rst_ni) push_order_conflict == '0);
  a_push_not_pending :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (push_i & pending_i) == '0);
`endif

endmodule
