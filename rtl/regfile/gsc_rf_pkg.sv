// Bank commands and write-queue entries
package gsc_rf_pkg;

  import gsc_pkg::*;

  // The collector and the register file each use only some of these
  /* verilator lint_off UNUSEDPARAM */

  // Write queue shares
  localparam int unsigned WqDepth = 8;
  localparam int unsigned WqLsuEntries = 2;
  localparam int unsigned WqPipeCredits = WqDepth - WqLsuEntries;
  localparam int unsigned WqCountBits = $clog2(WqDepth + 1);
  localparam int unsigned WqUrgent = WqDepth / 2;
  localparam int unsigned WqPorts = 4;

  // Waiting limits in cycles. A request that has waited its limit goes ahead
  // of every request that has not, the oldest read first, then the write
  // queue's head, then the scrub queue's head.
  localparam int unsigned WriteAgeLimit = 16;
  localparam int unsigned ScrubAgeLimit = 16;
  localparam int unsigned ReadAgeLimit = 8;
  localparam int unsigned ScrubDepth = 4;

  // A scrub queue's head is granted within ScrubAgeLimit + 3 cycles, because
  // an aged read and a partial write with its lock cycle can still go first.
  // While the queue is not empty a scrub therefore leaves it at least once in
  // ScrubLeaveBound cycles. A held scrub waits behind at most three held
  // scrubs of every collector, one leaving the queue for each.
  localparam int unsigned ScrubHeadBound = ScrubAgeLimit + 3;
  localparam int unsigned ScrubLeaveBound = ScrubHeadBound + 1;

  /* verilator lint_on UNUSEDPARAM */

  // Bank access types
  localparam int unsigned BankBits = $clog2(NumBanks);

  typedef logic [BankBits-1:0] bank_t;
  typedef logic [Lanes-1:0][CodeBits-1:0] code_row_t;

  typedef enum logic [1:0] {
    RfIdle,
    RfRead,
    RfWrite,
    RfScrub
  } rf_op_e;

  // Bank command
  typedef struct packed {
    rf_op_e op;
    row_t   row;
  } rf_cmd_t;

  // Write queue entry
  typedef struct packed {
    slot_t  slot;
    cta_t   cta;
    reg_t   rd;
    row_t   row;
    lmask_t mask;
    lanes_t data;
    logic   sb_clear;
    logic   from_lsu;
  } wq_entry_t;

  // Register placement
  /* verilator lint_off UNUSEDSIGNAL */
  // Each helper takes whole identifiers and uses only the bits it needs
  function automatic bank_t bank_of(slot_t slot, reg_t register_index);
    return bank_t'(register_index[BankBits-1:0] + slot[BankBits-1:0]);
  endfunction

  function automatic row_t row_of(row_t base, reg_t register_index);
    return base + row_t'(register_index[5:BankBits]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

endpackage
