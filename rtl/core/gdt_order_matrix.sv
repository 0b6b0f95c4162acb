// Age matrix that keeps a set of slots in the order they became pending
module gdt_order_matrix #(
  parameter int unsigned Entries = 16
) (
  input  logic                             clk_i,
  input  logic                             rst_ni,
  input  logic [Entries-1:0]               pending_i,
  input  logic [Entries-1:0]               push_i,
  // order_i[i][j]: slot i goes before slot j when both are pushed together
  input  logic [Entries-1:0][Entries-1:0]  order_i,
  output logic [Entries-1:0]               head_o
);

  // older_q[i][j]: slot i became pending before slot j
  logic [Entries-1:0][Entries-1:0] older_q;
  logic [Entries-1:0][Entries-1:0] older_d;

  // matrix update
  always_comb begin
    older_d = older_q;
    for (int i = 0; i < Entries; i++) begin
      for (int j = 0; j < Entries; j++) begin
        if (i != j) begin
          if (push_i[j]) begin
            older_d[i][j] = push_i[i] ? order_i[i][j] : pending_i[i];
          end else if (push_i[i]) begin
            older_d[i][j] = !pending_i[j];
          end
        end else begin
          older_d[i][j] = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else if (|push_i) begin
      older_q <= older_d;
    end
  end

  // oldest pending slot
  always_comb begin
    for (int i = 0; i < Entries; i++) begin
      head_o[i] = pending_i[i];
      for (int j = 0; j < Entries; j++) begin
        if (pending_i[j] && older_q[j][i]) head_o[i] = 1'b0;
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

  a_head_onehot : assert property (@(posedge clk_i) disable iff (!rst_ni)
    $onehot0(head_o));
  a_head_when_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    |pending_i |-> |head_o);
  a_order_antisymmetric : assert property (@(posedge clk_i) disable iff (!rst_ni)
    push_order_conflict == '0);
  a_push_not_pending : assert property (@(posedge clk_i) disable iff (!rst_ni)
    (push_i & pending_i) == '0);
`endif

endmodule
