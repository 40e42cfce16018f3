// Read return path of one slice's collectors. A granted read's tag follows
// the access through the bank and the SECDED decoders, and the returning
// words fill every operand slot that names the register.
module gsc_coll_read
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    parameter int unsigned Slice = 0,
    localparam int unsigned Colls = Cfg.num_collectors,
    localparam int unsigned CollBits = $clog2(Colls),
    localparam int unsigned NumSrcs = 3
) (
    input  logic                                                     clk,
    input  logic                                                     rst_ni,
    input  logic           [NumBanks-1:0]                            gnt_valid_i,
    input  logic           [NumBanks-1:0][CollBits-1:0]              gnt_coll_i,
    input  logic           [NumBanks-1:0][         1:0]              gnt_src_i,
    input  row_t           [   Colls-1:0][ NumSrcs-1:0]              src_row_i,
    input  logic           [   Colls-1:0][ NumSrcs-1:0][NumSrcs-1:0] src_dest_i,
    input  lmask_t         [   Colls-1:0]                            mask_i,
    input  slot_t          [   Colls-1:0]                            slot_i,
    input  cta_t           [   Colls-1:0]                            cta_i,
    input  pc_t            [   Colls-1:0]                            pc_i,
    input  smask_t         [   Colls-1:0]                            group_i,
    input  code_row_t      [NumBanks-1:0]                            rd_data_i,
    output logic           [NumBanks-1:0]                            result_valid_o,
    output logic           [NumBanks-1:0][CollBits-1:0]              result_coll_o,
    output logic           [NumBanks-1:0][         1:0]              result_src_o,
    output logic           [NumBanks-1:0]                            result_fatal_o,
    output logic           [   Colls-1:0][ NumSrcs-1:0]              arrived_o,
    output lanes_t         [   Colls-1:0][ NumSrcs-1:0]              returned_o,
    output logic           [   Colls-1:0]                            fatal_now_o,
    output logic           [NumBanks-1:0]                            scrub_push_o,
    output row_t           [NumBanks-1:0]                            scrub_row_o,
    output collector_err_t                                           err_o,
    output logic           [ MaxCtas-1:0]                            kill_req_o,
    output logic                                                     busy_o
);

  typedef logic [CollBits-1:0] coll_idx_t;

  typedef struct packed {
    logic valid;
    coll_idx_t coll;
    logic [1:0] src;
    row_t row;
  } read_tag_t;

  typedef struct packed {
    lanes_t data;
    lmask_t single_err;
    lmask_t double_err;
    logic [Lanes-1:0][6:0] syndrome;
  } read_data_t;

  read_tag_t [NumBanks-1:0] tag_access_q;
  read_tag_t [NumBanks-1:0] tag_data_q;
  read_tag_t [NumBanks-1:0] result_tag_q;
  read_data_t [NumBanks-1:0] result_q;
  logic [NumBanks-1:0][Colls-1:0] result_coll_q;
  logic [NumBanks-1:0][NumSrcs-1:0] result_dest_q;
  lmask_t [NumBanks-1:0] result_mask_q;

  // Source codes run from 0 to 2, and 3 never occurs.
  function automatic row_t source_row(row_t [NumSrcs-1:0] rows, logic [1:0] src);
    case (src)
      2'd1: return rows[1];
      2'd2: return rows[2];
      default: return rows[0];
    endcase
  endfunction

  // We look up the returning read's collector, slots and lane mask one stage
  // early, which is safe because a collector with a read in flight keeps its
  // instruction.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_read
    lanes_t decode_data;
    lmask_t decode_single;
    lmask_t decode_double;
    logic [Lanes-1:0][6:0] decode_syndrome;

    for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
      gsc_secded_dec u_dec (
          .code_i    (rd_data_i[bank][lane]),
          .data_o    (decode_data[lane]),
          .single_o  (decode_single[lane]),
          .double_o  (decode_double[lane]),
          .syndrome_o(decode_syndrome[lane])
      );
    end

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        tag_access_q[bank] <= '0;
        tag_data_q[bank] <= '0;
        result_tag_q[bank] <= '0;
        result_coll_q[bank] <= '0;
      end else begin
        tag_access_q[bank].valid <= gnt_valid_i[bank];
        tag_access_q[bank].coll <= gnt_coll_i[bank];
        tag_access_q[bank].src <= gnt_src_i[bank];
        tag_access_q[bank].row <= source_row(src_row_i[gnt_coll_i[bank]], gnt_src_i[bank]);
        tag_data_q[bank] <= tag_access_q[bank];
        result_tag_q[bank] <= tag_data_q[bank];
        result_coll_q[bank] <= '0;
        result_coll_q[bank][tag_data_q[bank].coll] <= tag_data_q[bank].valid;
      end
    end

    always_ff @(posedge clk) begin
      result_mask_q[bank] <= mask_i[tag_data_q[bank].coll];
      case (tag_data_q[bank].src)
        2'd1: result_dest_q[bank] <= src_dest_i[tag_data_q[bank].coll][1];
        2'd2: result_dest_q[bank] <= src_dest_i[tag_data_q[bank].coll][2];
        default: result_dest_q[bank] <= src_dest_i[tag_data_q[bank].coll][0];
      endcase
    end

    always_ff @(posedge clk) begin
      if (tag_data_q[bank].valid) begin
        result_q[bank].data <= decode_data;
        result_q[bank].single_err <= decode_single;
        result_q[bank].double_err <= decode_double;
        result_q[bank].syndrome <= decode_syndrome;
      end
    end
  end

  // ECC events
  lmask_t [NumBanks-1:0] result_consumed;
  slot_t [NumBanks-1:0] result_slot;
  cta_t [NumBanks-1:0] result_cta;
  pc_t [NumBanks-1:0] result_pc;
  smask_t [NumBanks-1:0] result_group;
  logic [NumBanks-1:0] result_valid;
  row_t [NumBanks-1:0] result_row;
  lmask_t [NumBanks-1:0] result_single;
  lmask_t [NumBanks-1:0] result_double;
  logic [NumBanks-1:0][Lanes-1:0][6:0] result_syndrome;
  logic err_busy;

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      result_valid[bank] = result_tag_q[bank].valid;
      result_row[bank] = result_tag_q[bank].row;
      result_single[bank] = result_q[bank].single_err;
      result_double[bank] = result_q[bank].double_err;
      result_syndrome[bank] = result_q[bank].syndrome;
      result_consumed[bank] = result_mask_q[bank];
      result_slot[bank] = slot_i[result_tag_q[bank].coll];
      result_cta[bank] = cta_i[result_tag_q[bank].coll];
      result_pc[bank] = pc_i[result_tag_q[bank].coll];
      result_group[bank] = group_i[result_tag_q[bank].coll];

      scrub_push_o[bank] = result_tag_q[bank].valid & (|result_q[bank].single_err);
      scrub_row_o[bank] = result_tag_q[bank].row;
    end
  end

  gsc_coll_err #(
      .Slice(Slice)
  ) u_err (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .read_valid_i(result_valid),
      .read_row_i  (result_row),
      .single_i    (result_single),
      .double_i    (result_double),
      .syndrome_i  (result_syndrome),
      .consumed_i  (result_consumed),
      .slot_i      (result_slot),
      .cta_i       (result_cta),
      .pc_i        (result_pc),
      .group_i     (result_group),
      .fatal_o     (result_fatal_o),
      .err_o       (err_o),
      .kill_req_o  (kill_req_o),
      .busy_o      (err_busy)
  );

  // Operand return as bank AND-OR
  logic [Colls-1:0][NumSrcs-1:0][NumBanks-1:0] hit;

  always_comb begin
    fatal_now_o = '0;
    returned_o  = '0;
    for (int coll = 0; coll < Colls; coll++) begin
      for (int src = 0; src < NumSrcs; src++) begin
        for (int bank = 0; bank < NumBanks; bank++) begin
          hit[coll][src][bank] = result_coll_q[bank][coll] && result_dest_q[bank][src];
          if (hit[coll][src][bank]) returned_o[coll][src] |= result_q[bank].data;
        end
        arrived_o[coll][src] = hit[coll][src] != '0;
      end
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (result_coll_q[bank][coll] && result_fatal_o[bank]) fatal_now_o[coll] = 1'b1;
      end
    end
  end

  // Result and busy outputs
  always_comb begin
    busy_o = err_busy;
    for (int bank = 0; bank < NumBanks; bank++) begin
      result_valid_o[bank] = result_tag_q[bank].valid;
      result_coll_o[bank]  = result_tag_q[bank].coll;
      result_src_o[bank]   = result_tag_q[bank].src;
      if (tag_access_q[bank].valid || tag_data_q[bank].valid || result_tag_q[bank].valid) begin
        busy_o = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Assertions sample the reset synchronously on purpose
  for (genvar coll = 0; coll < Colls; coll++) begin : g_hit_check
    for (genvar src = 0; src < NumSrcs; src++) begin : g_src
      assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(hit[coll][src]))
      else $error("gsc_coll_read: two reads return for one operand slot");
    end
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
