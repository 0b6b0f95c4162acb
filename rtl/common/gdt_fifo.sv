// Synchronous FIFO with registered storage, first-word fall-through
module gdt_fifo #(
  parameter type         data_t = logic,
  parameter int unsigned Depth  = 4
) (
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        flush_i,
  input  logic                        push_valid_i,
  output logic                        push_ready_o,
  input  data_t                       push_data_i,
  output logic                        pop_valid_o,
  input  logic                        pop_ready_i,
  output data_t                       pop_data_o,
  output logic  [$clog2(Depth+1)-1:0] count_o
);

  localparam int unsigned PtrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned CountWidth = $clog2(Depth + 1);

  data_t                 storage_q [Depth];
  logic [PtrWidth-1:0]   read_ptr_q;
  logic [PtrWidth-1:0]   write_ptr_q;
  logic [CountWidth-1:0] count_q;
  logic                  push;
  logic                  pop;

  assign push_ready_o = (count_q != CountWidth'(Depth)) && !flush_i;
  assign pop_valid_o  = (count_q != '0);
  assign pop_data_o   = storage_q[read_ptr_q];
  assign count_o      = count_q;
  assign push         = push_valid_i && push_ready_o;
  assign pop          = pop_valid_o && pop_ready_i;

  function automatic logic [PtrWidth-1:0] next_ptr(logic [PtrWidth-1:0] ptr);
    return (ptr == PtrWidth'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else if (flush_i) begin
      read_ptr_q  <= '0;
      write_ptr_q <= '0;
      count_q     <= '0;
    end else begin
      if (push) write_ptr_q <= next_ptr(write_ptr_q);
      if (pop) read_ptr_q <= next_ptr(read_ptr_q);
      case ({
        push, pop
      })
        2'b10:   count_q <= count_q + 1'b1;
        2'b01:   count_q <= count_q - 1'b1;
        default: ;
      endcase
    end
  end

  // storage
  always_ff @(posedge clk_i) begin
    if (push) storage_q[write_ptr_q] <= push_data_i;
  end

`ifndef SYNTHESIS
  a_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= CountWidth'(Depth));
  a_pop_when_valid :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    pop_ready_i && !pop_valid_o |-> count_q == '0);
  a_push_held :
  assert property (@(posedge clk_i) disable iff (!rst_ni || flush_i)
    push_valid_i && !push_ready_o |=> push_valid_i);
`endif

endmodule
