// Write queue of one bank, with up to four pushes and one pop per cycle
module gsc_rf_wqueue
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_ni,
    input  logic      [    WqPorts-1:0] push_i,
    input  wq_entry_t [    WqPorts-1:0] push_data_i,
    input  logic                        pop_i,
    output wq_entry_t                   head_o,
    output logic      [WqCountBits-1:0] count_o,
    output slot_vec_t                   slots_o
);

  localparam int unsigned PtrBits = $clog2(WqDepth);

  wq_entry_t entries[WqDepth];
  logic [PtrBits-1:0] read_ptr;
  logic [PtrBits-1:0] write_ptr;
  logic [WqCountBits-1:0] count;
  logic [WqPorts-1:0][PtrBits-1:0] push_ptr;
  logic [WqCountBits-1:0] push_count;

  // Push slots in port order
  always_comb begin
    push_count = '0;
    for (int port = 0; port < WqPorts; port++) begin
      push_ptr[port] = write_ptr + PtrBits'(push_count);
      push_count += WqCountBits'(push_i[port]);
    end
  end

  // Pointers and count
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      read_ptr  <= '0;
      write_ptr <= '0;
      count     <= '0;
    end else begin
      write_ptr <= write_ptr + PtrBits'(push_count);
      if (pop_i) read_ptr <= read_ptr + 1'b1;
      count <= count + push_count - WqCountBits'(pop_i);
    end
  end

  // Entry writes
  always_ff @(posedge clk) begin
    for (int port = 0; port < WqPorts; port++) begin
      if (push_i[port]) entries[push_ptr[port]] <= push_data_i[port];
    end
  end

  assign head_o  = entries[read_ptr];
  assign count_o = count;

  // Slot presence
  logic [WqDepth-1:0][PtrBits-1:0] offset;

  always_comb begin
    slots_o = '0;
    for (int entry = 0; entry < WqDepth; entry++) begin
      offset[entry] = PtrBits'(entry) - read_ptr;
      if ({1'b0, offset[entry]} < count) slots_o[entries[entry].slot] = 1'b1;
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Assertions sample the reset synchronously on purpose
  assert property (@(posedge clk) disable iff (!rst_ni) count + push_count - WqCountBits'(pop_i)
                   <= WqCountBits'(WqDepth))
  else $error("gsc_rf_wqueue: overflow");
  assert property (@(posedge clk) disable iff (!rst_ni) pop_i |-> count != '0)
  else $error("gsc_rf_wqueue: pop of an empty queue");
  assert property (@(posedge clk) disable iff (!rst_ni) count != '0 |-> !$isunknown(head_o))
  else $error("gsc_rf_wqueue: unknown head");
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
