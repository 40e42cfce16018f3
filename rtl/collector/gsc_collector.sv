// Operand collectors of one slice. An issued instruction takes a free
// collector, which reads each distinct source register once through the bank
// arbiter and latches the checked operands. A complete collector dispatches to
// its pipe after reserving a write-queue entry, or waits for the ordered path.
// A corrected read whose scrub finds no room is held in its collector, which
// keeps the operand and waits until the arbiter has queued the scrub.
module gsc_collector
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg,
    parameter int unsigned Slice = 0
) (
    input  logic                                           clk,
    input  logic                                           rst_ni,
    input  issue_t                                         issue_i,
    output logic                                           coll_free_o,
    output coll_src_t      [         7:0]                  coll_src_o,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the slot, CTA, thread base and row base of a warp are kept here
    input  warp_init_t                                     warp_init_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  cta_info_t      [ MaxCtas-1:0]                  cta_info_i,
    input  kill_t                                          kill_i,
    input  cta_vec_t                                       cta_dead_i,
    output slot_vec_t                                      busy_slots_o,
    output logic           [         3:0]                  ord_held_o,
    output ord_req_t                                       ord_req_o,
    /* verilator lint_off UNUSEDSIGNAL */  // the grant's credit flag is for the divergence unit
    input  ord_gnt_t                                       ord_gnt_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output ord_lane_t                                      ord_lane_o,
    output ex_req_t                                        int_o,
    output ex_req_t                                        fma_o,
    output ex_req_t                                        sfu_o,
    input  logic                                           sfu_ready_i,
    output collector_err_t                                 err_o,
    output logic           [ MaxCtas-1:0]                  kill_req_o,
    output logic                                           busy_o,
    output rf_cmd_t        [NumBanks-1:0]                  rf_cmd_o,
    output row_t           [MaxSlots-1:0]                  row_base_o,
    input  code_row_t      [NumBanks-1:0]                  rd_data_i,
    input  logic           [NumBanks-1:0][WqCountBits-1:0] wq_count_i,
    input  logic           [NumBanks-1:0]                  wq_head_partial_i,
    input  logic           [NumBanks-1:0]                  wq_credit_i
);

  localparam int unsigned Colls = Cfg.num_collectors;
  localparam int unsigned CollBits = $clog2(Colls);
  localparam int unsigned CreditBits = $clog2(WqPipeCredits + 1);
  localparam int unsigned NumSrcs = 3;

  typedef logic [CollBits-1:0] coll_idx_t;

  if (Colls != 8) begin : g_bad_cfg
    $error("gsc_collector: the WAR port carries exactly eight collectors");
  end

  // Collector state
  logic [Colls-1:0] busy_q;
  logic [Colls-1:0] drop_q;
  logic [Colls-1:0] poison_q;
  slot_t [Colls-1:0] slot_q;
  split_t [Colls-1:0] split_q;
  pc_t [Colls-1:0] pc_q;
  lmask_t [Colls-1:0] mask_q;
  dec_t [Colls-1:0] dec_q;
  smask_t [Colls-1:0] group_q;
  cta_t [Colls-1:0] cta_q;
  reg_t [Colls-1:0][NumSrcs-1:0] src_q;
  bank_t [Colls-1:0][NumSrcs-1:0] src_bank_q;
  row_t [Colls-1:0][NumSrcs-1:0] src_row_q;
  logic [Colls-1:0][NumSrcs-1:0][NumSrcs-1:0] src_dest_q;
  logic [Colls-1:0][NumSrcs-1:0] pending_q;
  logic [Colls-1:0][NumSrcs-1:0] inflight_q;
  logic [Colls-1:0][NumSrcs-1:0] waiting_q;
  logic [Colls-1:0][NumSrcs-1:0] held_q;
  bank_t [Colls-1:0] wbank_q;
  logic [Colls-1:0][Colls-1:0] older_q;
  lanes_t [Colls-1:0][NumSrcs-1:0] operand_q;
  logic coll_free_q;

  // Per-slot tables
  cta_t [MaxSlots-1:0] slot_cta_q;
  tid_t [MaxSlots-1:0] slot_tid_q;
  row_t [MaxSlots-1:0] slot_row_q;

  logic [NumBanks-1:0][CreditBits-1:0] credit_q;

  // Slot tables

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_cta_q <= '0;
      slot_tid_q <= '0;
      slot_row_q <= '0;
    end else if (warp_init_i.valid && warp_init_i.warp[6:5] == slice_t'(Slice)) begin
      slot_cta_q[warp_init_i.warp[4:0]] <= warp_init_i.cta;
      slot_tid_q[warp_init_i.warp[4:0]] <= warp_init_i.tid_base;
      slot_row_q[warp_init_i.warp[4:0]] <= warp_init_i.row_base;
    end
  end

  assign row_base_o = slot_row_q;

  // Issue

  logic issue_take;
  coll_idx_t alloc;
  reg_t [NumSrcs-1:0] issue_reg;
  logic [NumSrcs-1:0] issue_use;
  logic [NumSrcs-1:0] issue_need;
  logic [NumSrcs-1:0][NumSrcs-1:0] issue_dest;
  bank_t [NumSrcs-1:0] issue_bank;
  row_t [NumSrcs-1:0] issue_row;
  cta_t issue_cta;
  lanes_t special_value;

  assign issue_take = issue_i.valid & coll_free_q;
  assign issue_cta  = slot_cta_q[issue_i.slot];

  always_comb begin
    alloc = '0;
    for (int coll = Colls - 1; coll >= 0; coll--) begin
      if (!busy_q[coll]) alloc = coll_idx_t'(coll);
    end
  end

  // Repeated sources read once
  always_comb begin
    issue_reg[0] = issue_i.dec.ra;
    issue_reg[1] = issue_i.dec.rb;
    issue_reg[2] = issue_i.dec.rc;
    issue_use[0] = issue_i.dec.use_ra & (issue_i.dec.op != OpS2r) & (issue_i.dec.op != OpMovi);
    issue_use[1] = issue_i.dec.use_rb & ~issue_i.dec.imm_b & (issue_i.dec.op != OpMovi);
    issue_use[2] = issue_i.dec.use_rc & (issue_i.dec.op != OpMovi);

    for (int src = 0; src < NumSrcs; src++) begin
      issue_need[src] = issue_use[src];
      for (int earlier = 0; earlier < src; earlier++) begin
        if (issue_use[earlier] && issue_reg[earlier] == issue_reg[src]) issue_need[src] = 1'b0;
      end
      for (int other = 0; other < NumSrcs; other++) begin
        issue_dest[src][other] = issue_need[src] & issue_use[other]
                               & (issue_reg[other] == issue_reg[src]);
      end
      issue_bank[src] = bank_of(issue_i.slot, issue_reg[src]);
      issue_row[src]  = row_of(slot_row_q[issue_i.slot], issue_reg[src]);
    end
  end

  // Special registers
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      case (sreg_e'(issue_i.dec.imm[1:0]))
        SregTid:   special_value[lane] = word_t'(tid_t'(slot_tid_q[issue_i.slot] + tid_t'(lane)));
        SregCtaid: special_value[lane] = cta_info_i[issue_cta].cta_id;
        SregNtid:  special_value[lane] = word_t'(cta_info_i[issue_cta].threads);
        default:   special_value[lane] = cta_info_i[issue_cta].param_addr;
      endcase
    end
  end

  // Bank arbiter and reads

  logic [NumBanks-1:0] gnt_valid;
  coll_idx_t [NumBanks-1:0] gnt_coll;
  logic [NumBanks-1:0][1:0] gnt_src;
  logic [NumBanks-1:0] scrub_push;
  row_t [NumBanks-1:0] scrub_row;
  logic [NumBanks-1:0] scrub_refused;
  logic [NumBanks-1:0] held_take;
  coll_idx_t [NumBanks-1:0] held_coll;
  logic [NumBanks-1:0][1:0] held_src;
  logic arb_busy;

  gsc_coll_arb #(
      .Cfg(Cfg)
  ) u_arb (
      .clk              (clk),
      .rst_ni           (rst_ni),
      .req_i            (pending_q),
      .req_bank_i       (src_bank_q),
      .req_row_i        (src_row_q),
      .older_i          (older_q),
      .wq_count_i       (wq_count_i),
      .wq_head_partial_i(wq_head_partial_i),
      .scrub_push_i     (scrub_push),
      .scrub_row_i      (scrub_row),
      .scrub_refused_o  (scrub_refused),
      .held_i           (held_q),
      .held_take_o      (held_take),
      .held_coll_o      (held_coll),
      .held_src_o       (held_src),
      .gnt_valid_o      (gnt_valid),
      .gnt_coll_o       (gnt_coll),
      .gnt_src_o        (gnt_src),
      .rf_cmd_o         (rf_cmd_o),
      .busy_o           (arb_busy)
  );

  // Returning reads and bypass
  logic [NumBanks-1:0] result_valid;
  coll_idx_t [NumBanks-1:0] result_coll;
  logic [NumBanks-1:0][1:0] result_src;
  logic [NumBanks-1:0] result_fatal;
  logic [Colls-1:0][NumSrcs-1:0] arrived;
  lanes_t [Colls-1:0][NumSrcs-1:0] returned;
  logic [Colls-1:0] fatal_now;
  lanes_t [Colls-1:0][NumSrcs-1:0] operand_now;
  logic read_busy;

  gsc_coll_read #(
      .Cfg  (Cfg),
      .Slice(Slice)
  ) u_read (
      .clk           (clk),
      .rst_ni        (rst_ni),
      .gnt_valid_i   (gnt_valid),
      .gnt_coll_i    (gnt_coll),
      .gnt_src_i     (gnt_src),
      .src_row_i     (src_row_q),
      .src_dest_i    (src_dest_q),
      .mask_i        (mask_q),
      .slot_i        (slot_q),
      .cta_i         (cta_q),
      .pc_i          (pc_q),
      .group_i       (group_q),
      .rd_data_i     (rd_data_i),
      .result_valid_o(result_valid),
      .result_coll_o (result_coll),
      .result_src_o  (result_src),
      .result_fatal_o(result_fatal),
      .arrived_o     (arrived),
      .returned_o    (returned),
      .fatal_now_o   (fatal_now),
      .scrub_push_o  (scrub_push),
      .scrub_row_o   (scrub_row),
      .err_o         (err_o),
      .kill_req_o    (kill_req_o),
      .busy_o        (read_busy)
  );

  always_comb begin
    for (int coll = 0; coll < Colls; coll++) begin
      for (int src = 0; src < NumSrcs; src++) begin
        operand_now[coll][src] = arrived[coll][src] ? returned[coll][src] : operand_q[coll][src];
      end
    end
  end

  // Dispatch

  typedef logic [NumBanks-1:0] bank_vec_t;

  logic [Colls-1:0] kill_hit;
  logic [Colls-1:0] dead_q;
  logic [Colls-1:0] refused_now;
  logic [Colls-1:0] ready;
  logic [Colls-1:0] int_cand;
  logic [Colls-1:0] fma_cand;
  logic [Colls-1:0] sfu_cand;
  logic [Colls-1:0] ord_ready;
  logic int_go;
  logic fma_go;
  logic sfu_go;
  logic [Colls-1:0] int_pick;
  logic [Colls-1:0] fma_pick;
  logic [Colls-1:0] sfu_pick;
  bank_vec_t [Colls-1:0] write_bank;
  bank_vec_t credit_one;
  bank_vec_t credit_two;
  bank_vec_t int_bank;
  bank_vec_t fma_bank;
  bank_vec_t sfu_bank;
  bank_vec_t fma_taken;
  ex_req_t [Colls-1:0] coll_request;
  ex_req_t int_request;
  ex_req_t fma_request;
  ex_req_t sfu_request;
  logic [NumBanks-1:0][CreditBits-1:0] reserve;
  logic int_valid_q;
  logic fma_valid_q;
  logic sfu_valid_q;
  ex_req_t int_q;
  ex_req_t fma_q;
  ex_req_t sfu_q;

  // Oldest candidate
  function automatic logic [Colls-1:0] oldest(logic [Colls-1:0] cand,
                                              logic [Colls-1:0][Colls-1:0] older);
    logic [Colls-1:0] winners;
    for (int coll = 0; coll < Colls; coll++) begin
      winners[coll] = cand[coll];
      for (int other = 0; other < Colls; other++) begin
        if (other != coll && cand[other] && older[other][coll]) winners[coll] = 1'b0;
      end
    end
    return winners;
  endfunction

  // One-hot to index
  function automatic coll_idx_t index_of(logic [Colls-1:0] onehot);
    coll_idx_t index;
    index = '0;
    for (int coll = 0; coll < Colls; coll++) begin
      if (onehot[coll]) index = coll_idx_t'(coll);
    end
    return index;
  endfunction

  // We look up the dead bit of each collector's CTA a cycle ahead, at the CTA
  // it will hold, and the kill covers the cycle in which the bit rises.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dead_q <= '0;
    end else begin
      for (int coll = 0; coll < Colls; coll++) begin
        if (issue_take && alloc == coll_idx_t'(coll)) dead_q[coll] <= cta_dead_i[issue_cta];
        else dead_q[coll] <= cta_dead_i[cta_q[coll]];
      end
    end
  end

  // A refused scrub holds its collector already in the cycle its read returns
  always_comb begin
    refused_now = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (scrub_refused[bank]) refused_now[result_coll[bank]] = 1'b1;
    end
  end

  always_comb begin
    for (int coll = 0; coll < Colls; coll++) begin
      kill_hit[coll] = (kill_i.valid & (cta_q[coll] == kill_i.cta)) | dead_q[coll];
      ready[coll] = busy_q[coll] & ~drop_q[coll] & ~poison_q[coll] & ~kill_hit[coll] & ~fatal_now[coll]
                  & ~refused_now[coll] & (held_q[coll] == '0)
                  & ~(|(waiting_q[coll] & ~arrived[coll]));
      int_cand[coll] = ready[coll] & (dec_q[coll].pipe == PipeInt)
                     & (~dec_q[coll].wr_rd | (credit_q[wbank_q[coll]] != '0));
      fma_cand[coll] = ready[coll] & (dec_q[coll].pipe == PipeFma)
                     & (~dec_q[coll].wr_rd | (credit_q[wbank_q[coll]] != '0));
      sfu_cand[coll] = ready[coll] & (dec_q[coll].pipe == PipeSfu)
                     & (~dec_q[coll].wr_rd | (credit_q[wbank_q[coll]] != '0))
                     & sfu_ready_i & ~sfu_valid_q;
      ord_ready[coll] = ready[coll] & (dec_q[coll].pipe == PipeMem || dec_q[coll].pipe == PipeCtrl);
    end
  end

  // The FMA and SFU credit checks compare one-hot bank vectors with credit
  // flags, which keeps the pick encoder off the dispatch path.
  always_comb begin
    for (int coll = 0; coll < Colls; coll++) begin
      write_bank[coll] = dec_q[coll].wr_rd ? bank_vec_t'(1) << wbank_q[coll] : '0;
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      credit_one[bank] = credit_q[bank] <= CreditBits'(1);
      credit_two[bank] = credit_q[bank] <= CreditBits'(2);
    end

    int_pick = oldest(int_cand, older_q);
    fma_pick = oldest(fma_cand, older_q);
    sfu_pick = oldest(sfu_cand, older_q);
    int_bank = '0;
    fma_bank = '0;
    sfu_bank = '0;
    for (int coll = 0; coll < Colls; coll++) begin
      if (int_pick[coll]) int_bank |= write_bank[coll];
      if (fma_pick[coll]) fma_bank |= write_bank[coll];
      if (sfu_pick[coll]) sfu_bank |= write_bank[coll];
    end

    int_go    = |int_cand;
    fma_go    = (|fma_cand) && (fma_bank & int_bank & credit_one) == '0;
    fma_taken = fma_go ? fma_bank : '0;
    sfu_go    = (|sfu_cand) &&
        (sfu_bank & ((int_bank & fma_taken & credit_two) | ((int_bank ^ fma_taken) & credit_one))) == '0;

    for (int bank = 0; bank < NumBanks; bank++) begin
      reserve[bank] = CreditBits'(int_bank[bank]) + CreditBits'(fma_taken[bank]) +
          CreditBits'(sfu_go && sfu_bank[bank]);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  // Pipe request fields
  function automatic ex_req_t pipe_request(slot_t slot, cta_t cta, dec_t dec, lmask_t mask,
                                           lanes_t [NumSrcs-1:0] operand);
    ex_req_t request;
    request.valid = 1'b1;
    request.slot = slot;
    request.cta = cta;
    request.op = dec.op;
    request.rd = dec.rd;
    request.wr_rd = dec.wr_rd;
    request.mask = mask;
    request.a = operand[0];
    request.b = (dec.imm_b || dec.op == OpMovi) ? {Lanes{dec.imm}} : operand[1];
    request.c = operand[2];
    return request;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      int_valid_q <= 1'b0;
      fma_valid_q <= 1'b0;
      sfu_valid_q <= 1'b0;
      credit_q <= {NumBanks{CreditBits'(WqPipeCredits)}};
    end else begin
      int_valid_q <= int_go;
      fma_valid_q <= fma_go;
      sfu_valid_q <= sfu_go;
      for (int bank = 0; bank < NumBanks; bank++) begin
        credit_q[bank] <= credit_q[bank] + CreditBits'(wq_credit_i[bank]) - reserve[bank];
      end
    end
  end

  // Pipe request select
  always_comb begin
    int_request = '0;
    fma_request = '0;
    sfu_request = '0;
    for (int coll = 0; coll < Colls; coll++) begin
      coll_request[coll] = pipe_request(slot_q[coll], cta_q[coll], dec_q[coll], mask_q[coll], operand_now[coll]);
      if (int_pick[coll]) int_request |= coll_request[coll];
      if (fma_pick[coll]) fma_request |= coll_request[coll];
      if (sfu_pick[coll]) sfu_request |= coll_request[coll];
    end
  end

  // Pipe request registers
  always_ff @(posedge clk) begin
    if (int_go) int_q <= int_request;
    if (fma_go) fma_q <= fma_request;
    if (sfu_go) sfu_q <= sfu_request;
  end

  always_comb begin
    int_o = int_q;
    fma_o = fma_q;
    sfu_o = sfu_q;
    int_o.valid = int_valid_q;
    fma_o.valid = fma_valid_q;
    sfu_o.valid = sfu_valid_q;
  end

  // Ordered path

  logic [Colls-1:0] ord_take;
  logic ord_go;
  coll_idx_t ord_coll;
  ord_req_t ord_req_q;
  logic ord_valid_q;
  ord_lane_t ord_lane_q;

  always_comb begin
    for (int coll = 0; coll < Colls; coll++) begin
      ord_take[coll] = ord_gnt_i.valid & ord_gnt_i.group[Slice] & ord_ready[coll]
                     & (slot_q[coll] == ord_gnt_i.slot);
    end
    ord_go   = |ord_take;
    ord_coll = index_of(ord_take);
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ord_req_q   <= '0;
      ord_valid_q <= 1'b0;
    end else begin
      ord_req_q <= '0;
      for (int coll = 0; coll < Colls; coll++) begin
        if (ord_ready[coll] && !ord_take[coll]) begin
          ord_req_q.ready[slot_q[coll]] <= 1'b1;
          ord_req_q.lsu[slot_q[coll]] <= dec_q[coll].op != OpBra;
          ord_req_q.credit[slot_q[coll]] <= dec_q[coll].op inside {OpBra, OpBar, OpExit};
          ord_req_q.group[slot_q[coll]] <= group_q[coll];
        end
      end
      ord_valid_q <= ord_go;
    end
  end

  // Ordered lane registers
  always_ff @(posedge clk) begin
    if (ord_go) begin
      ord_lane_q.valid <= 1'b1;
      ord_lane_q.slot <= slot_q[ord_coll];
      ord_lane_q.split <= split_q[ord_coll];
      ord_lane_q.cta <= cta_q[ord_coll];
      ord_lane_q.pc <= pc_q[ord_coll];
      ord_lane_q.mask <= mask_q[ord_coll];
      ord_lane_q.dec <= dec_q[ord_coll];
      ord_lane_q.a <= operand_q[ord_coll][0];
      ord_lane_q.b <= dec_q[ord_coll].imm_b ? {Lanes{dec_q[ord_coll].imm}} : operand_q[ord_coll][1];
    end
  end

  assign ord_req_o = ord_req_q;
  always_comb begin
    ord_lane_o = ord_lane_q;
    ord_lane_o.valid = ord_valid_q;
  end

  // Allocation and release

  logic [Colls-1:0] release_coll;
  logic [Colls-1:0] busy_next;
  logic [Colls-1:0] granted_now;

  // A collector of a dead CTA waits while a read of it is in flight or
  // granted now, because the read's return must still find it, and while it
  // holds a scrub.
  always_comb begin
    granted_now = '0;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (gnt_valid[bank]) granted_now[gnt_coll[bank]] = 1'b1;
    end
    for (int coll = 0; coll < Colls; coll++) begin
      release_coll[coll] = int_pick[coll]
                         || (fma_go && fma_pick[coll])
                         || (sfu_go && sfu_pick[coll])
                         || ord_take[coll]
                         || (busy_q[coll] && (drop_q[coll] || kill_hit[coll]) && inflight_q[coll] == '0
                             && held_q[coll] == '0 && !granted_now[coll]);
    end
    busy_next = busy_q & ~release_coll;
    if (issue_take) busy_next[alloc] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q <= '0;
      drop_q <= '0;
      poison_q <= '0;
      pending_q <= '0;
      inflight_q <= '0;
      waiting_q <= '0;
      held_q <= '0;
      older_q <= '0;
      coll_free_q <= 1'b0;
    end else begin
      busy_q <= busy_next;
      coll_free_q <= ~(&busy_next);

      // Grants and returning reads
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (gnt_valid[bank]) begin
          pending_q[gnt_coll[bank]][gnt_src[bank]]  <= 1'b0;
          inflight_q[gnt_coll[bank]][gnt_src[bank]] <= 1'b1;
        end
        if (result_valid[bank]) inflight_q[result_coll[bank]][result_src[bank]] <= 1'b0;
      end
      waiting_q <= waiting_q & ~arrived;

      // Held scrubs
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (held_take[bank]) held_q[held_coll[bank]][held_src[bank]] <= 1'b0;
        if (scrub_refused[bank]) held_q[result_coll[bank]][result_src[bank]] <= 1'b1;
      end

      // An uncorrectable error poisons the instruction, and the collector
      // keeps it until the kill frees it. Otherwise the warp could present a
      // later ordered instruction to a gang whose members still hold this one.
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (result_fatal[bank]) begin
          poison_q[result_coll[bank]]  <= 1'b1;
          pending_q[result_coll[bank]] <= '0;
        end
      end
      for (int coll = 0; coll < Colls; coll++) begin
        if (release_coll[coll]) begin
          drop_q[coll]   <= 1'b0;
          poison_q[coll] <= 1'b0;
        end
        if (busy_q[coll] && kill_hit[coll]) begin
          drop_q[coll] <= 1'b1;
          pending_q[coll] <= '0;
        end
      end

      // Allocation as the youngest
      if (issue_take) begin
        drop_q[alloc] <= 1'b0;
        poison_q[alloc] <= 1'b0;
        pending_q[alloc] <= issue_need;
        inflight_q[alloc] <= '0;
        waiting_q[alloc] <= issue_use;
        for (int coll = 0; coll < Colls; coll++) begin
          older_q[coll][alloc] <= busy_q[coll] & ~release_coll[coll];
          older_q[alloc][coll] <= 1'b0;
        end
      end
    end
  end

  // Instruction registers
  always_ff @(posedge clk) begin
    if (issue_take) begin
      slot_q[alloc] <= issue_i.slot;
      split_q[alloc] <= issue_i.split;
      pc_q[alloc] <= issue_i.pc;
      mask_q[alloc] <= issue_i.mask;
      dec_q[alloc] <= issue_i.dec;
      group_q[alloc] <= issue_i.group;
      cta_q[alloc] <= issue_cta;
      src_q[alloc] <= issue_reg;
      src_bank_q[alloc] <= issue_bank;
      src_row_q[alloc] <= issue_row;
      src_dest_q[alloc] <= issue_dest;
      wbank_q[alloc] <= bank_of(issue_i.slot, issue_i.dec.rd);
    end

    // Operand latch
    operand_q <= operand_now;
    if (issue_take) begin
      operand_q[alloc][0] <= (issue_i.dec.op == OpS2r) ? special_value : '0;
      for (int src = 1; src < NumSrcs; src++) begin
        operand_q[alloc][src] <= '0;
      end
    end
  end

  // Status outputs

  assign coll_free_o = coll_free_q;

  // The scheduler counts the registered LSU-path flags, because the next
  // state behind them is too deep for its share gate.
  logic [Colls-1:0] ord_flag_d;
  logic [Colls-1:0] ord_flag_q;

  always_comb begin
    for (int coll = 0; coll < Colls; coll++) begin
      if (issue_take && alloc == coll_idx_t'(coll)) begin
        ord_flag_d[coll] = busy_next[coll] && lsu_path(issue_i.dec.pipe, issue_i.dec.op);
      end else begin
        ord_flag_d[coll] = busy_next[coll] && lsu_path(dec_q[coll].pipe, dec_q[coll].op);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) ord_flag_q <= '0;
    else ord_flag_q <= ord_flag_d;
  end

  assign ord_held_o = 4'($countones(ord_flag_q));

  // Slot presence, dispatch included
  slot_vec_t busy_slots_d;
  slot_vec_t busy_slots_q;

  always_comb begin
    busy_slots_d = '0;
    for (int coll = 0; coll < Colls; coll++) begin
      if (busy_q[coll]) busy_slots_d[slot_q[coll]] = 1'b1;
    end
    if (int_valid_q) busy_slots_d[int_q.slot] = 1'b1;
    if (fma_valid_q) busy_slots_d[fma_q.slot] = 1'b1;
    if (sfu_valid_q) busy_slots_d[sfu_q.slot] = 1'b1;
    if (ord_valid_q) busy_slots_d[ord_lane_q.slot] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_slots_q <= '0;
    end else begin
      busy_slots_q <= busy_slots_d;
    end
  end

  assign busy_slots_o = busy_slots_q;

  always_comb begin
    for (int coll = 0; coll < 8; coll++) begin
      coll_src_o[coll].busy = busy_q[coll];
      coll_src_o[coll].slot = slot_q[coll];
      coll_src_o[coll].src = src_q[coll];
      coll_src_o[coll].pending = pending_q[coll];
    end
  end

  always_comb begin
    busy_o = (|busy_q) | arb_busy | read_busy | int_valid_q | fma_valid_q | sfu_valid_q
           | ord_valid_q;
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (credit_q[bank] != CreditBits'(WqPipeCredits)) busy_o = 1'b1;
    end
  end

  // Checks

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */
  // Assertions sample the reset synchronously on purpose
  assert property (@(posedge clk) disable iff (!rst_ni) issue_i.valid |-> !$isunknown(issue_i))
  else $error("gsc_collector: slice %0d unknown issue", Slice);
  assert property (@(posedge clk) disable iff (!rst_ni) issue_take |-> !issue_i.dec.invalid)
  else $error("gsc_collector: slice %0d issued an invalid instruction", Slice);
  assert property (@(posedge clk) disable iff (!rst_ni) issue_take |-> !busy_q[alloc])
  else $error("gsc_collector: slice %0d allocated a busy collector", Slice);
  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(ord_take))
  else $error("gsc_collector: slice %0d two ordered instructions of one warp", Slice);
  // A kill can drop a collector while its request is still visible, also in
  // the grant cycle itself.
  assert property (@(posedge clk) disable iff (!rst_ni) ord_gnt_i.valid && ord_gnt_i.group[Slice]
                   && !kill_i.valid && !$past(
      kill_i.valid
  ) && !$past(
      kill_i.valid, 2
  ) |-> ord_go)
  else $error("gsc_collector: slice %0d granted slot has no ordered instruction", Slice);
  for (genvar coll = 0; coll < Colls; coll++) begin : g_poison_check
    assert property (@(posedge clk) disable iff (!rst_ni) poison_q[coll] && release_coll[coll] |-> drop_q[coll] || kill_hit[coll])
    else $error("gsc_collector: slice %0d collector %0d left poisoned before its CTA died", Slice, coll);
  end
  assert property (@(posedge clk) disable iff (!rst_ni) sfu_valid_q |-> !$past(sfu_valid_q))
  else $error("gsc_collector: slice %0d back-to-back SFU dispatch", Slice);
  assert property (@(posedge clk) disable iff (!rst_ni)
                   $onehot0(int_pick) && $onehot0(fma_pick) && $onehot0(sfu_pick) &&
                   (int_cand == '0 || int_pick != '0) && (fma_cand == '0 || fma_pick != '0) &&
                   (sfu_cand == '0 || sfu_pick != '0))
  else $error("gsc_collector: slice %0d dispatch pick not one-hot", Slice);
  for (genvar coll = 0; coll < Colls; coll++) begin : g_dead_check
    assert property (@(posedge clk) disable iff (!rst_ni)
                     busy_q[coll] |-> dead_q[coll] == cta_dead_i[cta_q[coll]] ||
                     (kill_i.valid && cta_q[coll] == kill_i.cta))
    else $error("gsc_collector: slice %0d registered dead bit of collector %0d out of step", Slice, coll);
  end
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_check
    assert property (@(posedge clk) disable iff (!rst_ni) credit_q[bank] <= CreditBits'(WqPipeCredits))
    else $error("gsc_collector: slice %0d bank %0d credit overflow", Slice, bank);
    assert property (@(posedge clk) disable iff (!rst_ni) credit_q[bank] + CreditBits'(wq_credit_i[bank])
                     >= reserve[bank])
    else $error("gsc_collector: slice %0d bank %0d reserved without credit", Slice, bank);
    assert property (@(posedge clk) disable iff (!rst_ni) result_valid[bank]
                     |-> busy_q[result_coll[bank]])
    else $error("gsc_collector: slice %0d read returned to a free collector", Slice);
  end

  // Held scrubs
  localparam int unsigned HeldBound = NumSrcs * Colls * ScrubLeaveBound;
  localparam int unsigned HeldWaitBits = $clog2(HeldBound + 2);

  assert property (@(posedge clk) disable iff (!rst_ni) issue_take |-> held_q[alloc] == '0)
  else $error("gsc_collector: slice %0d allocated a collector that holds a scrub", Slice);
  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_held_bank_check
    logic refused_q;
    coll_idx_t refused_coll_q;
    logic [1:0] refused_src_q;

    always_ff @(posedge clk or negedge rst_ni) begin
      if (!rst_ni) begin
        refused_q <= 1'b0;
        refused_coll_q <= '0;
        refused_src_q <= '0;
      end else begin
        refused_q <= scrub_refused[bank];
        refused_coll_q <= result_coll[bank];
        refused_src_q <= result_src[bank];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_ni) refused_q |-> held_q[refused_coll_q][refused_src_q])
    else $error("gsc_collector: slice %0d bank %0d lost a refused scrub", Slice, bank);
    for (genvar src = 0; src < NumSrcs; src++) begin : g_src
      assert property (@(posedge clk) disable iff (!rst_ni) gnt_valid[bank] &&
                       held_q[gnt_coll[bank]][src] |->
                       src_q[gnt_coll[bank]][src] != src_q[gnt_coll[bank]][gnt_src[bank]])
      else $error("gsc_collector: slice %0d read a register again while holding its scrub", Slice);
    end
  end
  for (genvar coll = 0; coll < Colls; coll++) begin : g_held_check
    assert property (@(posedge clk) disable iff (!rst_ni) held_q[coll] != '0 |-> !release_coll[coll])
    else $error("gsc_collector: slice %0d collector %0d left while holding a scrub", Slice, coll);
    for (genvar src = 0; src < NumSrcs; src++) begin : g_src
      logic taken;
      logic [HeldWaitBits-1:0] held_wait_q;

      always_comb begin
        taken = 1'b0;
        for (int bank = 0; bank < NumBanks; bank++) begin
          if (held_take[bank] && held_coll[bank] == coll_idx_t'(coll) && held_src[bank] == 2'(src)) begin
            taken = 1'b1;
          end
        end
      end

      always_ff @(posedge clk or negedge rst_ni) begin
        if (!rst_ni) held_wait_q <= '0;
        else if (!held_q[coll][src]) held_wait_q <= '0;
        else if (held_wait_q <= HeldWaitBits'(HeldBound)) held_wait_q <= held_wait_q + 1'b1;
      end

      assert property (@(posedge clk) disable iff (!rst_ni) held_q[coll][src] && !taken |=>
                       held_q[coll][src])
      else $error("gsc_collector: slice %0d collector %0d dropped a held scrub", Slice, coll);
      assert property (@(posedge clk) disable iff (!rst_ni) held_q[coll][src] |->
                       held_wait_q <= HeldWaitBits'(HeldBound))
      else
        $error("gsc_collector: slice %0d collector %0d held a scrub past its bound", Slice, coll);
    end
  end
  for (genvar coll = 0; coll < Colls; coll++) begin : g_ord_flag_check
    assert property (@(posedge clk) disable iff (!rst_ni) ord_flag_q[coll] ==
                     (busy_q[coll] && lsu_path(dec_q[coll].pipe, dec_q[coll].op)))
    else $error("gsc_collector: slice %0d ordered flag of collector %0d out of step", Slice, coll);
  end
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
