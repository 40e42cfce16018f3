// Slot and row search for one placement unit, in two stages. Stage 1 marks
// every row where a run of free rows starts, and the same for granules. Stage
// 2 priority-encodes the runs and the free slots and picks the unit's slices.
module gsc_cta_search
  import gsc_pkg::*;
  import gsc_cta_pkg::*;
(
    input  logic                                 clk,
    input  logic                                 sample_i,
    input  logic                                 pick_i,
    input  logic   [          2:0]               unit_i,
    input  logic   [          4:0]               row_count_i,
    input  logic   [          6:0]               granules_i,
    input  logic   [MaxSlices-1:0][       255:0] row_avail_i,
    input  logic   [MaxSlices-1:0][MaxSlots-1:0] slot_avail_i,
    input  logic   [MaxSlices-1:0][         5:0] slot_load_i,
    input  logic   [         63:0]               granule_avail_i,
    output logic   [          2:0]               unit_o,
    output logic                                 ok_o,
    output smask_t                               slices_o,
    output slot_t                                slot_o,
    output slot_t  [MaxSlices-1:0]               lone_slot_o,
    output row_t   [MaxSlices-1:0]               row_o,
    output logic                                 granule_ok_o,
    output logic   [          6:0]               granule_base_o
);

  localparam int unsigned NumRows = 256;
  localparam int unsigned MaxRun = 16;

  // Run detection
  logic [MaxRun-1:0] run_len_mask;
  logic [63:0] granule_len_mask;
  logic [MaxSlices-1:0][NumRows-1:0] run_now;
  logic [63:0] granule_run_now;

  assign run_len_mask = MaxRun'((17'(1) << row_count_i) - 17'(1));
  assign granule_len_mask = granules_i[6] ? '1 : (64'(1) << granules_i) - 64'(1);

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      logic [NumRows+MaxRun-1:0] avail;
      avail = {{MaxRun{1'b0}}, row_avail_i[s]};
      for (int i = 0; i < NumRows; i++) begin
        run_now[s][i] = &(avail[i+:MaxRun] | ~run_len_mask);
      end
    end
  end

  always_comb begin
    logic [127:0] avail;
    avail = {64'b0, granule_avail_i};
    for (int i = 0; i < 64; i++) begin
      granule_run_now[i] = &(avail[i+:64] | ~granule_len_mask);
    end
  end

  logic [MaxSlices-1:0][NumRows-1:0] run_q;
  logic [MaxSlices-1:0][MaxSlots-1:0] slot_free_q;
  logic [MaxSlices-1:0][5:0] load_q;
  logic [63:0] granule_run_q;
  logic [2:0] unit_q;

  always_ff @(posedge clk) begin
    if (sample_i) begin
      run_q <= run_now;
      granule_run_q <= granule_run_now;
      unit_q <= unit_i;
      slot_free_q <= slot_avail_i;
      load_q <= slot_load_i;
    end
  end

  // Encode and slice choice
  logic [MaxSlices-1:0] rows_ok;
  row_t [MaxSlices-1:0] row_pick;
  logic [MaxSlices-1:0] lone_fit;
  slot_t [MaxSlices-1:0] lone_slot;
  logic [MaxSlots-1:0] quad_common;
  logic [1:0][MaxSlots-1:0] pair_common;
  logic [1:0] pair_ok;
  logic [1:0][6:0] pair_load;

  always_comb begin
    for (int s = 0; s < MaxSlices; s++) begin
      rows_ok[s]   = |run_q[s];
      row_pick[s]  = first256(run_q[s]);
      lone_slot[s] = first32(slot_free_q[s]);
      lone_fit[s]  = rows_ok[s] && (|slot_free_q[s]);
    end
    quad_common = slot_free_q[0] & slot_free_q[1] & slot_free_q[2] & slot_free_q[3];
    for (int p = 0; p < 2; p++) begin
      pair_common[p] = slot_free_q[2*p] & slot_free_q[2*p+1];
      pair_ok[p] = (|pair_common[p]) && rows_ok[2*p] && rows_ok[2*p+1];
      pair_load[p] = 7'(load_q[2*p]) + 7'(load_q[2*p+1]);
    end
  end

  // Least loaded slice with room
  logic [1:0] lone_best;
  logic lone_any;

  always_comb begin
    lone_best = '0;
    lone_any  = 1'b0;
    for (int s = 0; s < MaxSlices; s++) begin
      if (lone_fit[s] && (!lone_any || load_q[s] < load_q[lone_best])) begin
        lone_best = 2'(s);
        lone_any  = 1'b1;
      end
    end
  end

  logic   pick_ok;
  smask_t pick_slices;
  slot_t  pick_slot;

  always_comb begin
    pick_ok = 1'b0;
    pick_slices = '0;
    pick_slot = '0;
    case (unit_q)
      3'd4: begin
        pick_ok = (|quad_common) && (&rows_ok);
        pick_slices = 4'b1111;
        pick_slot = first32(quad_common);
      end
      3'd2: begin
        if (pair_ok[1] && (!pair_ok[0] || pair_load[1] < pair_load[0])) begin
          pick_ok = 1'b1;
          pick_slices = 4'b1100;
          pick_slot = first32(pair_common[1]);
        end else begin
          pick_ok = pair_ok[0];
          pick_slices = 4'b0011;
          pick_slot = first32(pair_common[0]);
        end
      end
      default: begin
        pick_ok = lone_any;
        pick_slices = smask_t'(1) << lone_best;
        pick_slot = lone_slot[lone_best];
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (pick_i) begin
      unit_o <= unit_q;
      ok_o <= pick_ok;
      slices_o <= pick_slices;
      slot_o <= pick_slot;
      lone_slot_o <= lone_slot;
      row_o <= row_pick;
      granule_ok_o <= |granule_run_q;
      granule_base_o <= 7'(first64(granule_run_q));
    end
  end

endmodule
