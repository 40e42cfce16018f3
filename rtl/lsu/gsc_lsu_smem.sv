// Shared memory with 32 SECDED banks, conflict replay, scrub and clear
//
// One instruction is held at a time. Each cycle a bank serves the row of its
// lowest pending lane and all pending lanes on that row, and the other lanes
// replay later. A single-bit error queues a locked read-correct-write scrub,
// which runs between instructions as clearing does.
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
  localparam int unsigned ScrubDepth = 4;
  localparam int unsigned ClearDepth = 2;

  typedef struct packed {
    bank_t bank;
    srow_t row;
  } scrub_t;

  typedef enum logic [1:0] {
    StateIdle,
    StateAccess,
    StateWriteback
  } state_e;

  typedef enum logic [1:0] {
    ScrubIdle,
    ScrubRead,
    ScrubCheck
  } scrub_state_e;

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

  // Scrub and clear queues
  logic         scrub_push;
  scrub_t       scrub_push_data;
  logic         scrub_pending;
  logic         scrub_pop;
  scrub_t       scrub_head;
  scrub_t       scrub_entry;
  scrub_state_e scrub_state;

  // A scrub found with the queue full is dropped. The next read finds it again.
  /* verilator lint_off PINCONNECTEMPTY */
  gsc_fifo #(
      .T    (scrub_t),
      .Depth(ScrubDepth)
  ) u_scrub_queue (
      .clk         (clk),
      .rst_ni      (rst_ni),
      .flush_i     (1'b0),
      .push_valid_i(scrub_push),
      .push_ready_o(),
      .push_data_i (scrub_push_data),
      .pop_valid_o (scrub_pending),
      .pop_ready_i (scrub_pop),
      .pop_data_o  (scrub_head),
      .count_o     ()
  );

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
  logic start_scrub;

  assign instr_ready_o = state == StateIdle && !clear_active && !clear_pending &&
      scrub_state == ScrubIdle && !scrub_pending;
  assign start_clear = state == StateIdle && !clear_active && clear_pending &&
      scrub_state == ScrubIdle;
  assign start_scrub = state == StateIdle && !clear_active && !clear_pending &&
      scrub_state == ScrubIdle && scrub_pending;
  assign clear_pop = start_clear;
  assign scrub_pop = start_scrub;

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
      served[lane] = pending[lane] && !conflict && state == StateAccess && !instr_killed;
    end
  end

  // Bank requests
  always_comb begin
    bank_req = '0;
    bank_we = '0;
    bank_row = '0;
    bank_wdata = '0;
    // Served lanes
    for (int bank = 0; bank < SmemBanks; bank++) begin
      code_t store_code;
      store_code = '0;
      for (int lane = GroupLanes - 1; lane >= 0; lane--) begin
        if (served[lane] && word[lane][4:0] == bank_t'(bank)) begin
          bank_req[bank] = 1'b1;
          bank_row[bank] = word[lane][13:5];
        end
      end
      for (int lane = 0; lane < GroupLanes; lane++) begin
        if (served[lane] && word[lane][4:0] == bank_t'(bank)) store_code = store_codes[lane];
      end
      bank_we[bank] = store;
      bank_wdata[bank] = store_code;
    end

    // Granule clear
    if (clear_active) begin
      bank_req = '1;
      bank_we = '1;
      bank_row = {SmemBanks{clear_row}};
      bank_wdata = '0;
    end

    // Scrub read and rewrite
    if (scrub_state == ScrubRead) begin
      bank_req[scrub_entry.bank] = 1'b1;
      bank_we[scrub_entry.bank]  = 1'b0;
      bank_row[scrub_entry.bank] = scrub_entry.row;
    end else if (scrub_state == ScrubCheck && bank_single[scrub_entry.bank]) begin
      bank_req[scrub_entry.bank] = 1'b1;
      bank_we[scrub_entry.bank] = 1'b1;
      bank_row[scrub_entry.bank] = scrub_entry.row;
      bank_wdata[scrub_entry.bank] = {
        gsc_secded_check(bank_data[scrub_entry.bank]), bank_data[scrub_entry.bank]
      };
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
  logic [SmemBanks-1:0] read_banks;
  logic                 read_double;
  logic                 read_single;
  bank_t                error_bank;

  always_comb begin
    read_banks = '0;
    for (int lane = 0; lane < GroupLanes; lane++) begin
      if (read_lanes[lane]) read_banks[word[lane][4:0]] = 1'b1;
    end
    read_double = read_active && (read_banks & bank_double) != '0;
    read_single = read_active && (read_banks & bank_single) != '0;
    error_bank  = '0;
    for (int bank = SmemBanks - 1; bank >= 0; bank--) begin
      if (read_banks[bank] && (read_double ? bank_double[bank] : bank_single[bank])) begin
        error_bank = bank_t'(bank);
      end
    end
  end

  // The record's lane is searched a cycle later from the registered bank,
  // because the bank search and the lane search do not both fit behind the
  // array read. The instruction and its words are still held in that cycle.
  logic          check_valid;
  logic          check_double;
  bank_t         check_bank;
  logic    [6:0] check_syndrome;
  gmask_t        check_lanes;
  lane_t         error_lane;
  err_evt_t      error_event;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) check_valid <= 1'b0;
    else check_valid <= read_double || read_single;
  end

  always_ff @(posedge clk) begin
    check_double   <= read_double;
    check_bank     <= error_bank;
    check_syndrome <= bank_syndrome[error_bank];
    check_lanes    <= read_lanes;
  end

  always_comb begin
    error_lane = '0;
    for (int lane = GroupLanes - 1; lane >= 0; lane--) begin
      if (check_lanes[lane] && word[lane][4:0] == check_bank) error_lane = lane_t'(lane);
    end
    error_event = '0;
    error_event.valid = check_valid;
    error_event.irq = check_double;
    error_event.rec.cls = check_double ? ErrSmemUncorrected : ErrSmemCorrected;
    error_event.rec.warp = warp_id(error_lane[4:3], instr.slot);
    error_event.rec.cta = instr.cta;
    error_event.rec.lane = group_lane(instr.group, error_lane);
    error_event.rec.syndrome = check_syndrome;
    error_event.rec.pc = instr.pc;
    error_event.rec.addr = {16'd0, word[error_lane], 2'b00};
  end

  assign scrub_push = check_valid && !check_double;
  assign scrub_push_data = '{bank: check_bank, row: word[error_lane][13:5]};

  // Error record
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) err_o <= '0;
    else err_o <= error_event;
  end

  // Instruction sequencing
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
          if ((pending & ~served) == '0 || instr_killed) state <= StateWriteback;
        end
        default: begin
          if (!read_active && (store || uncorrected || read_double || instr_killed || wb_ready_i))
          begin
            state <= StateIdle;
          end
        end
      endcase
    end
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

  // Scrub sequencing
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_state <= ScrubIdle;
    end else begin
      unique case (scrub_state)
        ScrubIdle: if (start_scrub) scrub_state <= ScrubRead;
        ScrubRead: scrub_state <= ScrubCheck;
        default:   scrub_state <= ScrubIdle;
      endcase
    end
  end

  // Scrub entry
  always_ff @(posedge clk) begin
    if (start_scrub) scrub_entry <= scrub_head;
  end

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
`endif

endmodule
