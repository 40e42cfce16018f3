// Flop FIFO with flush
module gsc_fifo #(
    parameter type T = logic,
    parameter int unsigned Depth = 2,
    localparam int unsigned CountBits = $clog2(Depth + 1)
) (
    input  logic                 clk,
    input  logic                 rst_ni,
    input  logic                 flush_i,
    input  logic                 push_valid_i,
    output logic                 push_ready_o,
    input  T                     push_data_i,
    output logic                 pop_valid_o,
    input  logic                 pop_ready_i,
    output T                     pop_data_o,
    output logic [CountBits-1:0] count_o
);

  localparam int unsigned PtrBits = (Depth > 1) ? $clog2(Depth) : 1;

  T entries[Depth];
  logic [PtrBits-1:0] read_ptr;
  logic [PtrBits-1:0] write_ptr;
  logic [CountBits-1:0] count;
  logic push;
  logic pop;

  // Handshake
  assign push_ready_o = (count != CountBits'(Depth));
  assign pop_valid_o = (count != '0);
  assign pop_data_o = entries[read_ptr];
  assign push = push_valid_i & push_ready_o;
  assign pop = pop_valid_o & pop_ready_i;
  assign count_o = count;

  // Pointer wrap
  function automatic logic [PtrBits-1:0] next_ptr(logic [PtrBits-1:0] ptr);
    return (ptr == PtrBits'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Pointers and count
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else if (flush_i) begin
      read_ptr <= '0;
      write_ptr <= '0;
      count <= '0;
    end else begin
      if (push) write_ptr <= next_ptr(write_ptr);
      if (pop) read_ptr <= next_ptr(read_ptr);
      count <= count + CountBits'(push) - CountBits'(pop);
    end
  end

  // Entry storage
  always_ff @(posedge clk) begin
    if (push) entries[write_ptr] <= push_data_i;
  end

`ifndef SYNTHESIS
  // Queue checks
  assert property (@(posedge clk) disable iff (!rst_ni) push_valid_i && !push_ready_o && !flush_i
                   |=> count == $past(count) - CountBits'($past(pop)) || flush_i)
  else $error("gsc_fifo: count moved on a refused push");
  assert property (@(posedge clk) disable iff (!rst_ni) pop_ready_i && !pop_valid_o && !flush_i
                   && !push_valid_i |=> count == '0)
  else $error("gsc_fifo: pop from an empty queue changed the count");
  assert property (@(posedge clk) disable iff (!rst_ni) pop_valid_o |-> !$isunknown(pop_data_o))
  else $error("gsc_fifo: unknown data at the head");
`endif

endmodule
