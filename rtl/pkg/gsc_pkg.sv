// Greta-SC shared configuration, ISA encoding and inter-unit types
package gsc_pkg;

  // Some constants serve only the testbench and the register header
  /* verilator lint_off UNUSEDPARAM */

  // ---------------------------------------------------------------------------
  // Build configuration
  // ---------------------------------------------------------------------------

  typedef struct packed {
    int unsigned num_slices;
    int unsigned warps_per_slice;
    int unsigned num_cta_slots;
    int unsigned rf_rows;
    int unsigned num_collectors;
    int unsigned smem_bytes;
    int unsigned l1_sets;
    int unsigned l1_ways;
    int unsigned num_mshrs;
    int unsigned icache_sets;
    int unsigned icache_ways;
    int unsigned max_writes;
    int unsigned watchdog_reset;
  } gsc_cfg_t;

  localparam gsc_cfg_t GscFullCfg = '{
      num_slices: 4,
      warps_per_slice: 32,
      num_cta_slots: 16,
      rf_rows: 256,
      num_collectors: 8,
      smem_bytes: 65536,
      l1_sets: 64,
      l1_ways: 4,
      num_mshrs: 64,
      icache_sets: 32,
      icache_ways: 4,
      max_writes: 32,
      watchdog_reset: 4096
  };

  // Reduced two-slice build
  localparam gsc_cfg_t GscReducedCfg = '{
      num_slices: 2,
      warps_per_slice: 16,
      num_cta_slots: 16,
      rf_rows: 256,
      num_collectors: 8,
      smem_bytes: 65536,
      l1_sets: 64,
      l1_ways: 4,
      num_mshrs: 64,
      icache_sets: 32,
      icache_ways: 4,
      max_writes: 32,
      watchdog_reset: 4096
  };

  // Widths of the full build
  localparam int unsigned MaxSlices = 4;
  localparam int unsigned MaxSlots = 32;
  localparam int unsigned MaxWarps = MaxSlices * MaxSlots;
  localparam int unsigned Lanes = 8;
  localparam int unsigned MaxGangLanes = MaxSlices * Lanes;
  localparam int unsigned NumRegs = 64;
  localparam int unsigned NumBanks = 4;
  localparam int unsigned MaxCtas = 16;
  localparam int unsigned MaxSplits = 8;
  localparam int unsigned MaxThreads = 1024;
  localparam int unsigned LineBytes = 128;
  localparam int unsigned SmemGranule = 1024;
  localparam int unsigned WordBits = 32;
  localparam int unsigned CodeBits = 39;

  // Common types
  typedef logic [1:0] slice_t;
  typedef logic [4:0] slot_t;
  typedef logic [6:0] warp_t;  // {slice, slot}
  typedef logic [3:0] cta_t;
  typedef logic [2:0] split_t;
  typedef logic [5:0] reg_t;
  typedef logic [7:0] row_t;
  typedef logic [31:0] pc_t;
  typedef logic [31:0] addr_t;
  typedef logic [31:0] word_t;
  typedef logic [Lanes-1:0] lmask_t;
  typedef logic [MaxGangLanes-1:0] gmask_t;
  typedef logic [MaxSlices-1:0] smask_t;
  typedef logic [Lanes-1:0][WordBits-1:0] lanes_t;
  typedef logic [CodeBits-1:0] code_t;
  typedef logic [9:0] tid_t;
  typedef logic [10:0] tcount_t;  // 1 to 1,024
  typedef logic [MaxSlots-1:0] slot_vec_t;
  typedef logic [MaxCtas-1:0] cta_vec_t;

  // Warp number of a slot
  function automatic warp_t warp_id(slice_t slice, slot_t slot);
    return {slice, slot};
  endfunction

  // ---------------------------------------------------------------------------
  // Instruction set
  // ---------------------------------------------------------------------------

  // Opcode values
  typedef enum logic [6:0] {
    OpNop    = 7'h00,
    OpAdd    = 7'h01,
    OpSub    = 7'h02,
    OpAnd    = 7'h03,
    OpOr     = 7'h04,
    OpXor    = 7'h05,
    OpShl    = 7'h06,
    OpShr    = 7'h07,
    OpSra    = 7'h08,
    OpMin    = 7'h09,
    OpMax    = 7'h0a,
    OpMinu   = 7'h0b,
    OpMaxu   = 7'h0c,
    OpSeteq  = 7'h0d,
    OpSetne  = 7'h0e,
    OpSetlt  = 7'h0f,
    OpSetle  = 7'h10,
    OpSetltu = 7'h11,
    OpSetleu = 7'h12,
    OpSel    = 7'h13,
    OpMullo  = 7'h14,
    OpMulhi  = 7'h15,
    OpMulhiu = 7'h16,
    OpSad    = 7'h17,
    OpAvg    = 7'h18,
    OpMovi   = 7'h19,
    OpS2r    = 7'h1a,

    OpFfma   = 7'h20,
    OpFadd   = 7'h21,
    OpFmul   = 7'h22,
    OpFmin   = 7'h23,
    OpFmax   = 7'h24,
    OpFseteq = 7'h25,
    OpFsetlt = 7'h26,
    OpFsetle = 7'h27,
    OpF2i    = 7'h28,
    OpF2u    = 7'h29,
    OpI2f    = 7'h2a,
    OpU2f    = 7'h2b,
    OpHfma2  = 7'h30,
    OpHadd2  = 7'h31,
    OpHmul2  = 7'h32,

    OpRcp = 7'h40,
    OpRsq = 7'h41,
    OpEx2 = 7'h42,
    OpLg2 = 7'h43,

    OpLdg    = 7'h50,
    OpStg    = 7'h51,
    OpLds    = 7'h52,
    OpSts    = 7'h53,
    OpShfIdx = 7'h54,
    OpShfUp  = 7'h55,
    OpShfDn  = 7'h56,
    OpShfXor = 7'h57,

    OpBra  = 7'h60,
    OpBar  = 7'h61,
    OpExit = 7'h62
  } op_e;

  // Branch conditions
  typedef enum logic [1:0] {
    CondAlways = 2'd0,
    CondNonzero = 2'd1,
    CondZero = 2'd2
  } cond_e;

  // Special registers
  typedef enum logic [1:0] {
    SregTid   = 2'd0,
    SregCtaid = 2'd1,
    SregNtid  = 2'd2,
    SregParam = 2'd3
  } sreg_e;

  // Instruction word, with the branch fields in rb and imm
  //
  // [63]    imm_b   source B is imm
  // [62:56] opcode
  // [55:50] rd
  // [49:44] ra
  // [43:38] rb      (branch: [43:42] condition)
  // [37:32] rc
  // [31:0]  imm     (branch: [31:16] target offset, [15:0] reconvergence offset,
  //                  both signed counts of instructions from the branch)
  typedef struct packed {
    logic imm_b;
    logic [6:0] opcode;
    reg_t rd;
    reg_t ra;
    reg_t rb;
    reg_t rc;
    logic [31:0] imm;
  } instr_t;

  // Canonical NaNs
  localparam word_t CanonicalNan = 32'h7fc0_0000;
  localparam logic [15:0] CanonicalNanHalf = 16'h7e00;

  // Issue pipes
  typedef enum logic [2:0] {
    PipeInt,
    PipeFma,
    PipeSfu,  // two lanes, four cycles for an 8-lane instruction
    PipeMem,  // ordered path to the LSU
    PipeCtrl  // ordered path to the divergence unit
  } pipe_e;

  // Pipe latencies
  localparam int unsigned IntLatency = 3;
  localparam int unsigned FmaLatency = 4;
  localparam int unsigned SfuLatency = 6;
  localparam int unsigned SfuLanes = 2;

  // Decoded instruction
  typedef struct packed {
    op_e op;
    pipe_e pipe;
    reg_t rd;
    reg_t ra;
    reg_t rb;
    reg_t rc;
    logic wr_rd;
    logic use_ra;
    logic use_rb;  // clear when imm_b replaces rb
    logic use_rc;
    logic imm_b;
    logic [31:0] imm;
    logic invalid;
    logic lsplit;  // ganged global load whose L1 outcome may split the gang
  } dec_t;

  // Share-counted LSU instructions
  function automatic logic lsu_path(pipe_e pipe, op_e op);
    return pipe == PipeMem || (pipe == PipeCtrl && op != OpBra);
  endfunction

  // Memory stall instructions
  function automatic logic load_store(op_e op);
    return op inside {OpLdg, OpStg, OpLds, OpSts};
  endfunction

  // ---------------------------------------------------------------------------
  // Top-level ports
  // ---------------------------------------------------------------------------

  // Gang widths
  typedef enum logic [1:0] {
    GangOne  = 2'd0,
    GangTwo  = 2'd1,
    GangFour = 2'd2
  } gang_e;

  // CTA descriptor
  typedef struct packed {
    logic invalidate;   // clear the I-cache and L1 before the first fetch
    logic [31:0] param_addr;
    logic [2:0] gang_size;  // 1, 2 or 4
    logic [16:0] smem_bytes;  // 0 to 65,536
    logic [6:0] regs;     // 1 to 64
    logic [10:0] threads; // 1 to 1,024
    logic [31:0] cta_id;
    pc_t entry_pc;
  } cta_desc_t;

  // Completion status
  typedef enum logic [2:0] {
    StatusOk = 3'd0,
    StatusFault = 3'd1,
    StatusKilled = 3'd2,
    StatusLaunchError = 3'd3,
    StatusAborted = 3'd4
  } status_e;

  // Error classes
  typedef enum logic [4:0] {
    ErrNone = 5'd0,
    ErrRfCorrected = 5'd1,
    ErrRfUncorrected = 5'd2,
    ErrSmemCorrected = 5'd3,
    ErrSmemUncorrected = 5'd4,
    ErrIcacheParity = 5'd5,
    ErrL1Parity = 5'd6,
    ErrTableParity = 5'd7,
    ErrAxiRead = 5'd8,
    ErrAxiWrite = 5'd9,
    ErrAxiFill = 5'd10,
    ErrMisaligned = 5'd11,
    ErrSmemRange = 5'd12,
    ErrInvalidOp = 5'd13,
    ErrWatchdog = 5'd14,
    ErrBarrier = 5'd15,
    ErrLaunch = 5'd16,
    ErrRfUnconsumed = 5'd17,
    ErrTableCorrected = 5'd18,
    ErrRetCorrected = 5'd19,
    ErrRetUncorrected = 5'd20,
    ErrAxiStall = 5'd21,
    ErrLineCorrected = 5'd22,
    ErrLineUncorrected = 5'd23,
    ErrTargetCorrected = 5'd24,
    ErrTargetUncorrected = 5'd25,
    ErrWdataCorrected = 5'd26,
    ErrWdataUncorrected = 5'd27
  } err_class_e;

  // Error record
  typedef struct packed {
    err_class_e cls;
    warp_t      warp;
    cta_t       cta;
    logic [4:0] lane;      // lane within the issuing group
    logic [6:0] syndrome;  // SECDED syndrome or parity position
    logic [1:0] resp;
    pc_t        pc;
    addr_t      addr;      // memory address, or RAM row for array errors
  } err_rec_t;

  // Completion report
  typedef struct packed {
    logic [31:0] cta_id;
    status_e status;
    err_rec_t first_error;
  } done_t;

  // AXI4 master
  localparam int unsigned AxiIdBits = 7;
  localparam int unsigned AxiAddrBits = 32;
  localparam int unsigned AxiDataBits = 256;
  localparam int unsigned AxiStrbBits = AxiDataBits / 8;
  localparam logic [AxiIdBits-1:0] AxiWriteId = 7'd0;
  localparam logic [AxiIdBits-1:0] AxiFillIdBase = 7'd64;

  typedef logic [AxiIdBits-1:0] axi_id_t;

  // Channel numbers of an AXI_STALL record (its lane field)
  typedef enum logic [2:0] {
    AxiChanAr = 3'd0,
    AxiChanAw = 3'd1,
    AxiChanW  = 3'd2,
    AxiChanR  = 3'd3,
    AxiChanB  = 3'd4
  } axi_chan_e;
  localparam int unsigned AxiChannels = 5;

  // AXI channel payloads
  typedef struct packed {
    axi_id_t id;
    logic [AxiAddrBits-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    logic [AxiDataBits-1:0] data;
    logic [AxiStrbBits-1:0] strb;
    logic last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t id;
    logic [AxiDataBits-1:0] data;
    logic [1:0] resp;
    logic last;
  } axi_r_t;

  // AXI request and response
  typedef struct packed {
    axi_ax_t aw;
    logic aw_valid;
    axi_w_t w;
    logic w_valid;
    logic b_ready;
    axi_ax_t ar;
    logic ar_valid;
    logic r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // AXI response codes
  localparam logic [1:0] AxiOkay = 2'b00;
  localparam logic [1:0] AxiSlverr = 2'b10;
  localparam logic [1:0] AxiDecerr = 2'b11;
  localparam logic [1:0] AxiBurstIncr = 2'b01;

  // APB3 port
  typedef struct packed {
    logic [11:0] paddr;
    logic psel;
    logic penable;
    logic pwrite;
    logic [31:0] pwdata;
  } apb_req_t;

  typedef struct packed {
    logic [31:0] prdata;
    logic pready;
    logic pslverr;
  } apb_rsp_t;

  // ---------------------------------------------------------------------------
  // APB register map (byte addresses)
  // ---------------------------------------------------------------------------

  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegConfig = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00c;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqEnable = 12'h014;
  localparam logic [11:0] RegWatchdog = 12'h018;
  localparam logic [11:0] RegErrCount = 12'h020;  // eight counters to 0x03c
  localparam logic [11:0] RegRecStatus = 12'h040;
  localparam logic [11:0] RegRecWord = 12'h044;  // four words to 0x050
  localparam logic [11:0] RegRecPop = 12'h054;
  localparam logic [11:0] RegPerfCycles = 12'h080;
  localparam logic [11:0] RegPerfIssues = 12'h088;
  localparam logic [11:0] RegPerfLanes = 12'h090;
  localparam logic [11:0] RegPerfGang = 12'h098;
  localparam logic [11:0] RegPerfStalls = 12'h0a0;
  localparam logic [11:0] RegPerfLsplits = 12'h0a8;
  localparam logic [11:0] RegPerfCtrl = 12'h0b0;
  localparam logic [11:0] RegPerfHolds = 12'h0b8;
  localparam logic [11:0] RegPerfMemstalls = 12'h0c0;

  // Register fields
  localparam logic [31:0] GscIdValue = 32'h4753_4301;

  typedef enum int unsigned {
    CtrlMergeEnable = 0,
    CtrlLoadSplitEnable = 1,
    CtrlPrecise = 2,
    CtrlQuiesce = 4,
    CtrlLocalReset = 5
  } ctrl_bit_e;

  typedef enum int unsigned {
    IrqKill = 0,
    IrqFault = 1,
    IrqWatchdog = 2,
    IrqBarrier = 3,
    IrqLaunch = 4,
    IrqOverflow = 5
  } irq_bit_e;

  // ---------------------------------------------------------------------------
  // Inter-unit types
  // ---------------------------------------------------------------------------

  // Policy, sampled at dispatch
  typedef struct packed {
    logic merge_en;
    logic loadsplit_en;
    logic precise;
  } policy_t;

  // Per-CTA information
  typedef struct packed {
    logic valid;
    logic [31:0] cta_id;
    tcount_t threads;
    logic [31:0] param_addr;
    logic [6:0] smem_base;  // first 1 KB granule
    logic [16:0] smem_bytes;
    policy_t policy;
  } cta_info_t;

  // Warp initialization broadcast
  typedef struct packed {
    logic       valid;
    warp_t      warp;
    cta_t       cta;
    pc_t        pc;
    lmask_t     live;
    row_t       row_base;
    logic [4:0] row_count;  // ceil(R/4), 1 to 16
    tid_t       tid_base;   // thread index of lane 0
    gang_e      gang;
    smask_t     members;    // slices of the gang's members, or the warp's own slice
    policy_t    policy;
  } warp_init_t;

  // Register row clear
  typedef struct packed {
    logic valid;
    row_t row_base;
    logic [4:0] row_count;
  } rf_clear_t;

  // Shared-memory zeroing
  typedef struct packed {
    logic valid;
    logic [6:0] granule_base;
    logic [6:0] granule_count;  // 1 to 64
  } smem_clear_t;

  // Warp or gang fetch context
  typedef struct packed {
    logic   valid;       // a ready split to fetch for, leader only while joined
    split_t split;
    pc_t    pc;
    logic   stop_valid;
    pc_t    stop_pc;     // reconvergence PC of the split's innermost merge entry
    gmask_t mask;        // member m of a joined gang at bits [8m +: 8]
    gang_e  width;       // GangOne unless joined
    logic   lsplit;      // load-split member, stops at the next BRA or SHFL
  } fetch_ctx_t;

  // Fetched instruction pair
  typedef struct packed {
    logic             valid;
    warp_t            warp;
    split_t           split;
    pc_t              pc;          // PC of the first valid instruction
    logic [1:0]       count;       // one or two instructions
    logic [1:0][63:0] instr;
    logic             fault;       // the fill returned an error, fault at pc
    logic [1:0]       resp;
    gmask_t           mask;
    gang_e            width;
    logic             stop_valid;
    pc_t              stop_pc;
    logic             lsplit;
  } fetch_pkt_t;

  // Instruction buffer advance
  typedef struct packed {
    logic   valid;
    warp_t  warp;
    split_t split;
    pc_t    next_pc;
    logic   ctrl;     // fetch waits on a buffered branch, barrier, exit or split-check load
    logic   park;     // load-split member stops at next_pc, a BRA or SHFL not buffered
  } fetch_adv_t;

  // I-cache line fill
  typedef struct packed {
    logic       valid;
    logic [1:0] id;     // AXI ID 64 + id
    addr_t      addr;
  } ifill_req_t;

  // I-cache fill response
  typedef struct packed {
    logic valid;
    logic [1:0] id;
    logic [AxiDataBits-1:0] data;
    logic [1:0] beat;
    logic last;
    logic [1:0] resp;
  } ifill_rsp_t;

  // Issue to one slice's collectors
  typedef struct packed {
    logic   valid;
    slot_t  slot;
    split_t split;
    pc_t    pc;
    lmask_t mask;
    dec_t   dec;
    smask_t group;  // slices of a joined gang, or the issuing slice alone
  } issue_t;

  // Source reads for WAR check
  typedef struct packed {
    logic busy;
    slot_t slot;
    reg_t [2:0] src;
    logic [2:0] pending;  // source not yet read from its bank
  } coll_src_t;

  // Pipe request
  typedef struct packed {
    logic valid;
    slot_t slot;
    cta_t cta;
    op_e op;
    reg_t rd;
    logic wr_rd;
    lmask_t mask;
    lanes_t a;
    lanes_t b;
    lanes_t c;
  } ex_req_t;

  // Register writeback
  typedef struct packed {
    logic   valid;
    slot_t  slot;
    cta_t   cta;
    reg_t   rd;
    lmask_t mask;
    lanes_t data;
    logic   sb_clear;  // last write of the instruction clears the scoreboard bit
  } wb_t;

  // Scoreboard clear per bank
  typedef struct packed {
    logic  valid;
    slot_t slot;
    reg_t  rd;
  } sb_clear_t;

  // Ordered-path lane
  typedef struct packed {
    logic   valid;
    slot_t  slot;
    split_t split;
    cta_t   cta;
    pc_t    pc;
    lmask_t mask;
    dec_t   dec;
    lanes_t a;      // address base, shuffle value or branch condition
    lanes_t b;      // store data or shuffle lane operand
  } ord_lane_t;

  // Ordered-path group
  typedef struct packed {
    logic valid;
    logic credit;
    slot_t slot;
    smask_t group;
    ord_lane_t [MaxSlices-1:0] lane;
  } ord_group_t;

  // Ordered-path request per slot
  typedef struct packed {
    logic [MaxSlots-1:0]   ready;
    logic [MaxSlots-1:0]   lsu;
    logic [MaxSlots-1:0]   credit;
    smask_t [MaxSlots-1:0] group;
  } ord_req_t;

  // Ordered-path grant
  typedef struct packed {
    logic   valid;
    logic   credit;  // holds an event credit of every member slice
    slot_t  slot;
    smask_t group;
  } ord_gnt_t;

  // One bit per narrow warp
  typedef logic [MaxWarps-1:0] warp_vec_t;

  // Barrier arrival
  typedef struct packed {
    logic   valid;
    cta_t   cta;
    slot_t  slot;
    smask_t group;
    gmask_t mask;
    pc_t    pc;
  } bar_arrive_t;

  // Thread exit or halt
  typedef struct packed {
    logic   valid;
    warp_t  warp;
    cta_t   cta;
    lmask_t mask;
    logic   halt;   // halted on a fault rather than exited
  } exit_evt_t;

  // Precise fault of a group, which halts every member warp
  typedef struct packed {
    logic valid;
    slot_t slot;
    smask_t group;
    cta_t cta;
    err_rec_t rec;
  } fault_t;

  // Split-check load outcome
  typedef struct packed {
    logic   valid;
    slot_t  slot;
    smask_t group;
    cta_t   cta;
    logic   split;  // some members hit and some missed
  } lsplit_res_t;

  // Member branch resolution
  typedef struct packed {
    logic valid;
    warp_t warp;
    split_t split;
    lmask_t active;
    lmask_t taken;
    pc_t target;
    pc_t fallthrough;
    pc_t reconv;
  } br_res_t;

  // Error event
  typedef struct packed {
    logic     valid;
    logic     irq;    // raises the interrupt, otherwise a record only while room is left
    err_rec_t rec;
  } err_evt_t;

  // AXI_STALL events, one per channel
  typedef err_evt_t [AxiChannels-1:0] axi_stall_t;

  // Bank read events of one slice
  typedef err_evt_t [NumBanks-1:0] collector_err_t;

  // Kill records: the divergence unit per slice, the gang manager, the LSU
  // and every collector bank
  localparam int unsigned KillErrSources = MaxSlices + NumBanks * MaxSlices + 2;
  typedef err_evt_t [KillErrSources-1:0] kill_err_t;

  // I-cache parity events of one cycle, tag and data of both lookups
  localparam int unsigned FetchErrSources = 4;
  typedef err_evt_t [FetchErrSources-1:0] fetch_err_t;

  // Per-slice performance events
  typedef struct packed {
    logic       issue;
    logic [3:0] lanes;
    logic       gang;   // issue belongs to a joined gang (counted once, at the leader)
    logic       stall;     // a free collector would have let an eligible head issue
    logic       memstall;  // only loads and stores held by a full share, LSU input backlogged
    logic       hold;      // issued while a head was held by the share
  } perf_evt_t;

  // CTA kill
  typedef struct packed {
    logic valid;
    cta_t cta;
  } kill_t;

  // Testbench retire observation
  typedef struct packed {
    logic valid;
    slot_t slot;
    pc_t pc;
    lmask_t mask;
  } retire_t;

  /* verilator lint_on UNUSEDPARAM */

endpackage
