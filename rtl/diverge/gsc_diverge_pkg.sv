// Types of the divergence unit
package gsc_diverge_pkg;
  import gsc_pkg::*;

  // PCs are stored as instruction indices, because instructions are 8-byte aligned
  localparam int unsigned IpcBits = 29;
  typedef logic [IpcBits-1:0] ipc_t;

  typedef enum logic [1:0] {
    SplitFree  = 2'd0,
    SplitReady = 2'd1,
    SplitBar   = 2'd2,
    SplitGang  = 2'd3
  } split_state_e;

  typedef struct packed {
    split_state_e state;
    ipc_t         pc;
    lmask_t       mask;
    logic         linked;
    split_t       link;
    logic         epoch;
  } split_entry_t;

  typedef struct packed {
    logic   valid;
    ipc_t   reconv;
    lmask_t expected;
    lmask_t arrived;
    logic   outer_valid;
    split_t outer;
  } merge_entry_t;

  typedef struct packed {
    logic                         gang_wait;
    ipc_t                         gang_pc;
    merge_entry_t [MaxSplits-1:0] merge;
    split_entry_t [MaxSplits-1:0] split;
  } table_row_t;

  localparam int unsigned RowBits = $bits(table_row_t);
  localparam int unsigned RowWords = (RowBits + WordBits - 1) / WordBits;
  localparam int unsigned RowWordBits = $clog2(RowWords);
  localparam int unsigned RamBits = RowWords * CodeBits;

  typedef enum logic [2:0] {
    EventInit   = 3'd0,
    EventBranch = 3'd1,
    EventBar    = 3'd2,
    EventExit   = 3'd3,
    EventPark   = 3'd4,
    EventRejoin = 3'd5
  } event_e;

  // Ordered-path group of one slice, registered
  typedef struct packed {
    logic   entry;  // holds an event credit, even when void
    logic   bra;
    logic   bar;
    logic   ret;
    logic   ganged;
    slot_t  slot;
    split_t split;
    cta_t   cta;
    lmask_t active;
    lmask_t taken;
    pc_t    target;
    pc_t    fall;
    pc_t    reconv;
    logic   epoch;
  } ord_res_t;

  // Resolution from the ordered path
  typedef struct packed {
    logic   valid;
    event_e kind;
    slot_t  slot;
    lmask_t taken;
    lmask_t lanes;       // exiting lanes
    pc_t    target;
    pc_t    fall;
    pc_t    reconv;
    logic   gang_split;
    logic   epoch;
  } resolve_t;

  // Table event, from the select stage on
  typedef struct packed {
    logic   valid;
    event_e kind;
    slot_t  slot;
    split_t split;
    lmask_t mask;
    ipc_t   pc;
    lmask_t taken;
    lmask_t fall;
    logic   uniform;
    ipc_t   uniform_pc;
    logic   park;
    logic   elide;
    logic   taken_at_reconv;
    logic   fall_at_reconv;
    ipc_t   target_pc;
    ipc_t   fall_pc;
    ipc_t   reconv_pc;
    logic   gang_split;
    logic   merge_en;
    logic   epoch;
    logic   linked;
    logic   stop_valid;
    ipc_t   stop_pc;
  } stage_t;

  // Context of one warp slot, loaded when its event leaves the pipeline
  typedef struct packed {
    logic   valid;
    slot_t  slot;
    logic   ready;
    logic   waiting;      // a split waiting at the barrier, loaded because none is ready
    split_t split;
    pc_t    pc;
    lmask_t mask;
    logic   linked;
    logic   stop_valid;
    pc_t    stop_pc;
    logic   epoch;
    logic   gang_parked;
    logic   all_wait;     // no split is ready or parked for the gang
  } ctx_load_t;

  // Table ECC error of one slice
  typedef struct packed {
    logic       valid;
    logic       uncorrectable;
    slot_t      slot;
    logic [RowWordBits-1:0] word;
    logic [6:0] syndrome;
    pc_t        pc;
  } table_err_t;

  function automatic pc_t pc_of(ipc_t ipc);
    return {ipc, 3'b000};
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */  // the byte offset of an instruction is zero
  function automatic ipc_t ipc_of(pc_t pc);
    return pc[31:3];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
