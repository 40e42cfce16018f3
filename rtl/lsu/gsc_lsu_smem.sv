// Shared memory with 32 SECDED banks, conflict replay, scrub and clear
//
// One instruction is held at a time. Each cycle a bank serves the row of its
// lowest pending lane and all pending lanes on that row, and the other lanes
// replay later. A load marks every lane that read a single-bit error, and
// after its last access pass it scrubs the marked words in read-correct-write
// passes under the same conflict rule, before it writes back.
module gsc_lsu_smem
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
#(
    parameter gsc_pkg::gsc_cfg_t Cfg = gsc_pkg::GscFullCfg
) (
    input  logic                      clk,
    input  logic                      rst_ni,
    input  logic                      instr_valid_i,
    output logic                      instr_ready_o,
    input  lsu_instr_t                instr_i,
    input  cta_info_t   [MaxCtas-1:0] cta_info_i,
    input  logic        [MaxCtas-1:0] killed_i,
    input  smem_clear_t               smem_clear_i,
    output logic                      smem_clear_done_o,
    output logic                      wb_valid_o,
    input  logic                      wb_ready_i,
    output group_wb_t                 wb_o,
    output err_evt_t                  err_o,
    output logic                      idle_o,
    output logic        [MaxCtas-1:0] cta_busy_o
);

  localparam int unsigned Rows = Cfg.smem_bytes / (SmemBanks * 4);
  localparam int unsigned ClearDepth = 2;

  typedef enum logic [2:0] {
    StateIdle,
    StateAccess,
    StateWriteback,
    StateScrubRead,
    StateScrubWrite
  } state_e;

  // Instruction state
  state_e                            state;
  /* verilator lint_off UNUSEDSIGNAL */
  // Addresses are kept as bank words, and the kind as the store flag
  lsu_instr_t                        instr;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                              store;
  gmask_t                            pending;
  logic       [GroupLanes-1:0][13:0] word;
  gmask_t                            served;
  gmask_t                            scrub_marks;
  gmask_t                            scrub_lanes;
  gmask_t                            new_marks;
  logic                              scrubbing;
  gmask_t                            read_lanes;
  logic                              read_active;
  logic                              uncorrected;
  glanes_t                           result;
  // Store data is encoded at acceptance, so the bank write path is a select
  code_t      [GroupLanes-1:0]       store_codes;

  // Bank ports
  logic       [ SmemBanks-1:0]       bank_req;
  logic       [ SmemBanks-1:0]       bank_we;
  srow_t      [ SmemBanks-1:0]       bank_row;
  code_t      [ SmemBanks-1:0]       bank_wdata;
  code_t      [ SmemBanks-1:0]       bank_rdata;
  word_t      [ SmemBanks-1:0]       bank_data;
  logic       [ SmemBanks-1:0]       bank_single;
  logic       [ SmemBanks-1:0]       bank_double;
  logic       [ SmemBanks-1:0][ 6:0] bank_syndrome;

  for (genvar bank = 0; bank < SmemBanks; bank++) begin : g_bank
    gsc_ram_sp #(
        .Depth(Rows),
        .Width(CodeBits)
    ) u_ram (
        .clk    (clk),
        .req_i  (bank_req[bank]),
        .we_i   (bank_we[bank]),
        .addr_i (bank_row[bank]),
        .wdata_i(bank_wdata[bank]),
        .rdata_o(bank_rdata[bank])
    );

    gsc_secded_dec u_dec (
        .code_i    (bank_rdata[bank]),
        .data_o    (bank_data[bank]),
        .single_o  (bank_single[bank]),
        .double_o  (bank_double[bank]),
        .syndrome_o(bank_syndrome[bank])
    );
  end

  // Clear queue
  logic        clear_pending;
  logic        clear_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the valid bit of a queued clear is unused
  smem_clear_t clear_head;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        clear_active;
  srow_t       clear_row;
  srow_t       clear_last;
  logic        clear_ready;

  /* verilator lint_off PINCONNECTEMPTY */
  gsc_fifo #(
      .T    (smem_clear_t),
      .Depth(ClearDepth)
  ) u_clear_queue (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(smem_clear_i.valid),
      .push_ready_o(clear_ready),
      .push_data_i (smem_clear_i),
      .pop_valid_o (clear_pending),
      .pop_ready_i (clear_pop),
      .pop_data_o  (clear_head),
      .count_o     ()
  );

  /* verilator lint_on PINCONNECTEMPTY */

  // Start of work
  logic start_clear;

  assign instr_ready_o = state == StateIdle && !clear_active && !clear_pending;
  assign start_clear = state == StateIdle && !clear_active && clear_pending;
  assign clear_pop = start_clear;

  // Lane word addresses
  logic [GroupLanes-1:0][13:0] accept_word;

  always_comb begin
    for (int lane = 0; lane < GroupLanes; lane++) begin
      accept_word[lane] = {cta_info_i[instr_i.cta].smem_base[5:0], 8'd0} + instr_i.addr[lane][15:2];
    end
  end

  // A killed CTA's instruction stops at once, even between conflict passes
  logic instr_killed;

  assign instr_killed = killed_i[instr.cta];

  // Conflict resolution
  //
  // Access passes and scrub passes share the rule over the pending lanes,
  // which hold the marked lanes once the scrub passes start. We reload the
  // pending mask rather than select the marks here, because a select in
  // front of the conflict search put the state's fan-out on the bank write
  // data. A scrub pass reads in one cycle and rewrites in the next with the
  // same pending lanes, so both cycles pick the same rows.
  gmask_t access_lanes;

  assign scrubbing = state == StateScrubRead || state == StateScrubWrite;

  always_comb begin
    for (int lane = 0; lane < GroupLanes; lane++) begin
      logic conflict;
      conflict = 1'b0;
      for (int other = 0; other < lane; other++) begin
        if (pending[other] && word[other][4:0] == word[lane][4:0] &&
            word[other][13:5] != word[lane][13:5]) begin
          conflict = 1'b1;
        end
      end
      access_lanes[lane] = pending[lane] && !conflict && state == StateAccess;
      served[lane] = access_lanes[lane] && !instr_killed;
      scrub_lanes[lane] = pending[lane] && !conflict && scrubbing;
    end
  end

  // Bank requests
  //
  // The kill gates the bank requests rather than the lanes, which keeps the
  // CTA's kill select off the store data select.
  gmask_t pass_lanes;

  assign pass_lanes = access_lanes | scrub_lanes;

  always_comb begin
    bank_req = '0;
    bank_we = '0;
    bank_row = '0;
    bank_wdata = '0;
    // Served or scrubbed lanes
    for (int bank = 0; bank < SmemBanks; bank++) begin
      code_t store_code;
      store_code = '0;
      for (int lane = GroupLanes - 1; lane >= 0; lane--) begin
        if (pass_lanes[lane] && word[lane][4:0] == bank_t'(bank)) begin
          bank_req[bank] = 1'b1;
          bank_row[bank] = word[lane][13:5];
        end
      end
      for (int lane = 0; lane < GroupLanes; lane++) begin
        if (access_lanes[lane] && word[lane][4:0] == bank_t'(bank)) store_code = store_codes[lane];
      end
      bank_we[bank] = store;
      bank_wdata[bank] = store_code;

      // Kill gate, scrub read and rewrite of a word still showing one flip
      if (state == StateAccess) begin
        bank_req[bank] = bank_req[bank] && !instr_killed;
      end else if (state == StateScrubRead) begin
        bank_we[bank] = 1'b0;
      end else if (state == StateScrubWrite) begin
        bank_req[bank] = bank_req[bank] && bank_single[bank];
        bank_we[bank] = 1'b1;
        bank_wdata[bank] = {gsc_secded_check(bank_data[bank]), bank_data[bank]};
      end
    end

    // Granule clear
    if (clear_active) begin
      bank_req = '1;
      bank_we = '1;
      bank_row = {SmemBanks{clear_row}};
      bank_wdata = '0;
    end
  end

  // Check bits
  function automatic logic [6:0] gsc_secded_check(word_t data);
    logic [6:0] check;
    check = '0;
    for (int bit_index = 0; bit_index < WordBits; bit_index++) begin
      if (data[bit_index]) check ^= gsc_secded_pkg::DataColumn[bit_index];
    end
    return check;
  endfunction

  // Read check
  logic   [SmemBanks-1:0] read_banks;
  logic                   read_double;
  logic                   read_single;
  gmask_t                 double_lanes;

  always_comb begin
    read_banks = '0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (read_lanes[lane]) read_banks[word[lane][4:0]] = 1'b1;
    end
    read_double = read_active && (read_banks & bank_double) != '0;
    read_single = read_active && (read_banks & bank_single) != '0;
    // Every lane that shares a corrected word is marked
    for (int lane = 0; lane < GroupLanes; lane++) begin
      new_marks[lane] = read_active && read_lanes[lane] && bank_single[word[lane][4:0]];
      double_lanes[lane] = read_lanes[lane] && bank_double[word[lane][4:0]];
    end
  end

  // The record names the lowest lane of its class. We register the lanes of
  // both classes and every bank's syndrome, and search a cycle later, because
  // the lane search and the syndrome select do not fit behind the array read.
  // The instruction and its words are still held in that cycle.
  logic                          check_valid;
  logic                          check_double;
  gmask_t                        check_single_lanes;
  gmask_t                        check_double_lanes;
  logic     [SmemBanks-1:0][6:0] check_syndromes;
  lane_t                         error_lane;
  err_evt_t                      error_event;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) check_valid <= 1'b0;
    else check_valid <= read_double || read_single;
  end

  always_ff @(posedge clk) begin
    check_double       <= read_double;
    check_single_lanes <= new_marks;
    check_double_lanes <= double_lanes;
    check_syndromes    <= bank_syndrome;
  end

  always_comb begin
    error_lane = first_lane(check_double ? check_double_lanes : check_single_lanes);
    error_event = '0;
    error_event.valid = check_valid;
    error_event.irq = check_double;
    error_event.rec.cls = check_double ? ErrSmemUncorrected : ErrSmemCorrected;
    error_event.rec.warp = warp_id(error_lane[4:3], instr.slot);
    error_event.rec.cta = instr.cta;
    error_event.rec.lane = group_lane(instr.group, error_lane);
    error_event.rec.syndrome = check_syndromes[word[error_lane][4:0]];
    error_event.rec.pc = instr.pc;
    error_event.rec.addr = {16'd0, word[error_lane], 2'b00};
  end

  // Error record
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) err_o <= '0;
    else err_o <= error_event;
  end

  // Instruction sequencing
  //
  // The check of the last access pass runs in the cycle after it, so the
  // scrub passes start a cycle later still. The decision to scrub takes the
  // bank-level flag of that check rather than the new lane marks, to keep
  // the lane select off the state.
  logic scrub_next;
  logic scrub_done;

  assign scrub_next = scrub_marks != '0 || read_single;
  assign scrub_done = (pending & ~scrub_lanes) == '0;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      state <= StateIdle;
      pending <= '0;
      read_active <= 1'b0;
      read_lanes <= '0;
      uncorrected <= 1'b0;
    end else begin
      read_active <= 1'b0;
      read_lanes  <= '0;
      if (read_double) uncorrected <= 1'b1;
      unique case (state)
        StateIdle: begin
          if (instr_valid_i && instr_ready_o) begin
            state <= StateAccess;
            pending <= instr_i.mask;
            uncorrected <= 1'b0;
          end
        end
        StateAccess: begin
          pending <= pending & ~served;
          read_active <= !store && served != '0;
          read_lanes <= store ? '0 : served;
          // A kill ends the access passes but not the scrubs
          if (instr_killed && scrub_next) begin
            state   <= StateScrubRead;
            pending <= scrub_marks | new_marks;
          end else if (instr_killed || (pending & ~served) == '0) begin
            state <= StateWriteback;
          end
        end
        StateWriteback: begin
          if (read_active) begin
            if (scrub_next) begin
              state   <= StateScrubRead;
              pending <= scrub_marks | new_marks;
            end
          end else if (store || uncorrected || instr_killed || wb_ready_i) begin
            state <= StateIdle;
          end
        end
        StateScrubRead: state <= StateScrubWrite;
        default: begin
          pending <= pending & ~scrub_lanes;
          state   <= scrub_done ? StateWriteback : StateScrubRead;
        end
      endcase
    end
  end

  // Scrub marks
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) scrub_marks <= '0;
    else if (state == StateScrubWrite) scrub_marks <= scrub_marks & ~scrub_lanes;
    else scrub_marks <= scrub_marks | new_marks;
  end

  // Instruction payload and load data
  always_ff @(posedge clk) begin
    if (state == StateIdle && instr_valid_i && instr_ready_o) begin
      instr <= instr_i;
      store <= instr_i.kind == KindSharedStore;
      word  <= accept_word;
      for (int lane = 0; lane < GroupLanes; lane++) begin
        store_codes[lane] <= {gsc_secded_check(instr_i.data[lane]), instr_i.data[lane]};
      end
    end
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (read_active && read_lanes[lane]) result[lane] <= bank_data[word[lane][4:0]];
    end
  end

  // A load with an uncorrectable lane writes nothing and leaves its
  // destination pending, so the CTA kill that follows the record finds it.
  assign wb_valid_o = state == StateWriteback && !read_active && !store && !uncorrected &&
      !instr_killed;
  assign wb_o = '{
          slot: instr.slot,
          group: instr.group,
          cta: instr.cta,
          rd: instr.rd,
          mask: instr.mask,
          data: result
      };

  // Granule clearing
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_active <= 1'b0;
      clear_row <= '0;
      clear_last <= '0;
      smem_clear_done_o <= 1'b0;
    end else begin
      smem_clear_done_o <= 1'b0;
      if (start_clear) begin
        clear_active <= 1'b1;
        clear_row <= srow_t'({clear_head.granule_base[5:0], 3'b000});
        clear_last <= srow_t'({clear_head.granule_base[5:0] + clear_head.granule_count[5:0],
                               3'b000} - 9'd1);
      end else if (clear_active) begin
        clear_row <= clear_row + 1'b1;
        if (clear_row == clear_last) begin
          clear_active <= 1'b0;
          smem_clear_done_o <= 1'b1;
        end
      end
    end
  end

  // Occupancy
  always_comb begin
    cta_busy_o = '0;
    if (state != StateIdle || check_valid) cta_busy_o[instr.cta] = 1'b1;
    if (err_o.valid) cta_busy_o[err_o.rec.cta] = 1'b1;
  end

  // Idle after the record leaves
  assign idle_o = state == StateIdle && !check_valid && !err_o.valid;

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni) check_valid |-> state != StateIdle)
  else $error("gsc_lsu_smem: read check after its instruction left");
  assert property (@(posedge clk) disable iff (!rst_ni) smem_clear_i.valid |-> clear_ready)
  else $error("gsc_lsu_smem: clear request overflow");
  assert property (@(posedge clk) disable iff (!rst_ni)
      smem_clear_i.valid |-> smem_clear_i.granule_count != '0)
  else $error("gsc_lsu_smem: clear of no granule");
  assert property (@(posedge clk) disable iff (!rst_ni) state == StateAccess |-> pending != '0)
  else $error("gsc_lsu_smem: access with no pending lane");
  assert property (@(posedge clk) disable iff (!rst_ni)
      state == StateAccess && !instr_killed |-> served != '0)
  else $error("gsc_lsu_smem: access pass served no lane");
  assert property (@(posedge clk) disable iff (!rst_ni)
      wb_valid_o && !wb_ready_i && !instr_killed |=> wb_valid_o && $stable(
      wb_o
  ) || instr_killed)
  else $error("gsc_lsu_smem: writeback withdrawn");

  // Scrub checks
  //
  // A corrected lane is marked in the cycle after its check and loses its
  // mark only in the rewrite cycle of a pass that serves it. That pass reads
  // the lane's row, then rewrites it if the word still shows a single-bit
  // error, and the last rewrite comes within 65 cycles of the load's last
  // access pass. Nothing leaves the block with a mark still set.
  localparam int unsigned ScrubBound = 65;

  logic   [6:0] scrub_age;
  gmask_t       corrected_lanes;
  logic         scrub_read_missed;
  logic         scrub_write_missed;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) scrub_age <= '0;
    else if (state == StateAccess && served != '0 && !store) scrub_age <= 7'd1;
    else if (scrub_age != '1) scrub_age <= scrub_age + 7'd1;
  end

  always_comb begin
    scrub_read_missed  = 1'b0;
    scrub_write_missed = 1'b0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      corrected_lanes[lane] = read_active && read_lanes[lane] && bank_single[word[lane][4:0]];
      if (state == StateScrubRead && scrub_lanes[lane] &&
          !(bank_req[word[lane][4:0]] && !bank_we[word[lane][4:0]] &&
            bank_row[word[lane][4:0]] == word[lane][13:5])) begin
        scrub_read_missed = 1'b1;
      end
      if (state == StateScrubWrite && scrub_lanes[lane] && bank_single[word[lane][4:0]] &&
          !(bank_req[word[lane][4:0]] && bank_we[word[lane][4:0]] &&
            bank_row[word[lane][4:0]] == word[lane][13:5])) begin
        scrub_write_missed = 1'b1;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) read_active |=> (scrub_marks & $past(
      corrected_lanes
  )) == $past(
      corrected_lanes
  ))
  else $error("gsc_lsu_smem: corrected lane not marked for its scrub");
  assert property (@(posedge clk) disable iff (!rst_ni)
      state != StateScrubWrite |=> (scrub_marks & $past(
      scrub_marks
  )) == $past(
      scrub_marks
  ))
  else $error("gsc_lsu_smem: scrub mark cleared outside a rewrite");
  assert property (@(posedge clk) disable iff (!rst_ni) !scrub_read_missed)
  else $error("gsc_lsu_smem: scrub pass did not read a marked word");
  assert property (@(posedge clk) disable iff (!rst_ni) !scrub_write_missed)
  else $error("gsc_lsu_smem: corrected word left unscrubbed");
  assert property (@(posedge clk) disable iff (!rst_ni) scrubbing |-> pending == scrub_marks)
  else $error("gsc_lsu_smem: scrub pass lanes out of step with the marks");
  assert property (@(posedge clk) disable iff (!rst_ni) scrubbing |-> !read_active)
  else $error("gsc_lsu_smem: scrub pass during an access check");
  assert property (@(posedge clk) disable iff (!rst_ni) state == StateIdle |-> scrub_marks == '0)
  else $error("gsc_lsu_smem: instruction left with a scrub outstanding");
  assert property (@(posedge clk) disable iff (!rst_ni) wb_valid_o |-> scrub_marks == '0)
  else $error("gsc_lsu_smem: writeback ahead of its scrubs");
  assert property (@(posedge clk) disable iff (!rst_ni) state == StateScrubRead && $past(
      state
  ) != StateScrubWrite |-> scrub_age == 7'd2)
  else $error("gsc_lsu_smem: first scrub pass not two cycles after the last access pass");
  assert property (@(posedge clk) disable iff (!rst_ni)
      state == StateScrubWrite |-> scrub_age <= 7'(ScrubBound))
  else $error("gsc_lsu_smem: scrub rewrite later than its bound");
`endif

endmodule
