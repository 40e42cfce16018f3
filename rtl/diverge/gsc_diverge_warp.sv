// Split and merge tables of one narrow warp.
//
// Every table lives in flops because an exit clears lanes from all entries at
// once and the merge check compares every entry in the same cycle. A split
// that reaches its stop PC is marked and joins its merge entry one cycle later,
// one split per cycle, so no event ever has to chase a chain of merges. A
// parked split gives its table entry back, and its lanes are then held in the
// merge entry's arrived mask until the entry fires into a new split.
// While its gang is branch-split, a base-level split that reaches the gang's
// re-join PC waits there in SplitGang until every live member has arrived.
module gsc_diverge_warp
  import gsc_pkg::*;
(
    input logic clk,
    /* verilator lint_off SYNCASYNCNET */  // the synchronous use is the assertions' disable
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    input logic   init_i,
    input pc_t    init_pc_i,
    input lmask_t init_live_i,
    input logic   init_merge_en_i,
    input logic   kill_i,
    input logic   halt_i,
    input logic   halt_done_i,

    input logic   adv_i,
    input split_t adv_split_i,
    input pc_t    adv_pc_i,
    input logic   adv_ctrl_i,
    input logic   adv_lead_i,

    input logic   bra_i,
    input logic   bar_i,
    input logic   exit_i,
    input logic   res_ganged_i,
    input split_t res_split_i,
    input lmask_t res_active_i,
    input lmask_t res_taken_i,
    input pc_t    res_target_i,
    input pc_t    res_fall_i,
    input pc_t    res_reconv_i,

    input logic bar_release_i,

    input logic gang_split_i,
    input logic gang_rejoin_i,

    output logic   ctx_valid_o,
    output split_t ctx_split_o,
    output pc_t    ctx_pc_o,
    output lmask_t ctx_mask_o,
    output logic   ctx_stop_valid_o,
    output pc_t    ctx_stop_pc_o,

    output lmask_t live_o,
    output logic   live_any_o,
    output logic   halting_o,
    output logic   blocked_o,
    output logic   gang_parked_o,
    output split_t base_split_o,
    output logic   lead_owed_o,
    output logic   parity_err_o
);

  typedef enum logic [2:0] {
    SplitFree   = 3'd0,
    SplitReady  = 3'd1,
    SplitCtrl   = 3'd2,
    SplitBar    = 3'd3,
    SplitArrive = 3'd4,
    SplitGang   = 3'd5
  } split_state_e;

  typedef struct packed {
    split_state_e state;
    pc_t          pc;
    lmask_t       mask;
    logic         link_valid;
    split_t       link;
    logic         bar_park;
    logic         parity;
  } split_entry_t;

  typedef struct packed {
    logic   valid;
    pc_t    reconv;
    lmask_t expected;
    lmask_t arrived;
    logic   outer_valid;
    split_t outer;
    logic   outer_same;
    logic   parity;
  } merge_entry_t;

  // Even parity: the whole entry, parity bit included, XORs to zero
  function automatic split_entry_t seal_split(split_entry_t entry);
    split_entry_t sealed;
    sealed = entry;
    sealed.parity = 1'b0;
    sealed.parity = ^sealed;
    return sealed;
  endfunction

  function automatic merge_entry_t seal_merge(merge_entry_t entry);
    merge_entry_t sealed;
    sealed = entry;
    sealed.parity = 1'b0;
    sealed.parity = ^sealed;
    return sealed;
  endfunction

  split_entry_t [MaxSplits-1:0] split_q;
  split_entry_t [MaxSplits-1:0] split_d;
  merge_entry_t [MaxSplits-1:0] merge_q;
  merge_entry_t [MaxSplits-1:0] merge_d;

  lmask_t live_q;
  lmask_t live_d;
  logic   merge_en_q;
  logic   halting_q;
  logic   halting_d;

  logic   ctx_valid_q;
  split_t ctx_split_q;
  pc_t    ctx_pc_q;
  lmask_t ctx_mask_q;
  logic   ctx_stop_valid_q;
  pc_t    ctx_stop_pc_q;

  logic   ctx_valid_d;
  split_t ctx_split_d;
  pc_t    ctx_pc_d;
  lmask_t ctx_mask_d;
  logic   ctx_stop_valid_d;
  pc_t    ctx_stop_pc_d;

  logic   live_any_q;
  logic   blocked_q;
  logic   blocked_d;
  logic   gang_parked_q;
  split_t base_split_q;

  // Re-join PC of a branch-split gang, and an advance still owed by decode
  logic   gang_wait_q;
  logic   gang_wait_d;
  pc_t    gang_pc_q;
  pc_t    gang_pc_d;
  logic   skip_q;
  logic   skip_d;
  logic   skip_lead_q;
  logic   skip_lead_d;

  // Events only touch a warp that still runs
  logic   running;
  logic   adv_go;
  logic   bra_go;
  logic   bar_go;
  logic   exit_go;
  logic   release_go;
  logic   adv_skip;

  assign running    = (live_q != '0) && !halting_q;
  assign adv_go     = adv_i && running;
  assign adv_skip   = adv_go && skip_q && (adv_lead_i == skip_lead_q);
  assign bra_go     = bra_i && running;
  assign bar_go     = bar_i && running;
  assign exit_go    = exit_i && running;
  assign release_go = bar_release_i && running;

  // Stop PC of the advancing and of the resolving split
  split_entry_t adv_entry;
  split_entry_t res_entry;
  merge_entry_t adv_link_entry;
  merge_entry_t res_link_entry;
  logic         adv_park;
  pc_t          res_stop_pc;
  logic         res_stop_valid;

  assign adv_entry      = split_q[adv_split_i];
  assign res_entry      = split_q[res_split_i];
  assign adv_link_entry = merge_q[adv_entry.link];
  assign res_link_entry = merge_q[res_entry.link];
  assign adv_park       = adv_entry.link_valid && (adv_pc_i == adv_link_entry.reconv);
  assign res_stop_valid = res_entry.link_valid;
  assign res_stop_pc    = res_link_entry.reconv;

  // The splitting branch itself may land on the re-join PC, so it compares
  // against its own reconvergence PC before the register is written.
  logic gang_park_on;
  pc_t  gang_park_pc;
  logic adv_gang_park;

  assign gang_park_on  = gang_wait_q || (gang_split_i && merge_en_q);
  assign gang_park_pc  = gang_split_i ? res_reconv_i : gang_pc_q;
  assign adv_gang_park = !adv_entry.link_valid && gang_wait_q && (adv_pc_i == gang_pc_q);

  // One marked split joins its merge entry per cycle
  logic         arrive_en;
  split_t       arrive_idx;
  split_entry_t arrive_entry;
  merge_entry_t arrive_link_entry;

  always_comb begin
    arrive_en  = 1'b0;
    arrive_idx = '0;
    for (int i = MaxSplits - 1; i >= 0; i--) begin
      if (split_q[i].state == SplitArrive) begin
        arrive_en  = 1'b1;
        arrive_idx = split_t'(i);
      end
    end
  end

  assign arrive_entry      = split_q[arrive_idx];
  assign arrive_link_entry = merge_q[arrive_entry.link];

  // Free entries for a divergent branch
  logic   split_free_any;
  split_t split_free_idx;
  logic   merge_free_any;
  split_t merge_free_idx;

  always_comb begin
    split_free_any = 1'b0;
    split_free_idx = '0;
    merge_free_any = 1'b0;
    merge_free_idx = '0;
    for (int i = MaxSplits - 1; i >= 0; i--) begin
      if (split_q[i].state == SplitFree) begin
        split_free_any = 1'b1;
        split_free_idx = split_t'(i);
      end
      if (!merge_q[i].valid) begin
        merge_free_any = 1'b1;
        merge_free_idx = split_t'(i);
      end
    end
  end

  // Branch outcome of the resolving split
  lmask_t taken_mask;
  lmask_t fall_mask;
  logic   uniform;
  pc_t    uniform_pc;

  assign taken_mask = res_entry.mask & res_taken_i;
  assign fall_mask  = res_entry.mask & ~res_taken_i;
  assign uniform    = (taken_mask == '0) || (fall_mask == '0);
  assign uniform_pc = (taken_mask != '0) ? res_target_i : res_fall_i;

  lmask_t exit_mask;
  assign exit_mask = exit_go ? (res_active_i & live_q) : '0;

  // A merge that fires at base level on the re-join PC parks for the gang
  function automatic logic fire_gang_park(logic outer_valid, pc_t reconv);
    return !outer_valid && gang_wait_q && (reconv == gang_pc_q);
  endfunction

  // Table update
  lmask_t       [MaxSplits-1:0] expected_next;
  lmask_t       [MaxSplits-1:0] arrived_next;
  logic         [MaxSplits-1:0] complete;
  logic         [MaxSplits-1:0] fire_exit;
  split_t                       exit_fire_idx;
  /* verilator lint_off UNUSEDSIGNAL */  // masks and parity come from the merge update
  merge_entry_t                 exit_fire_entry;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                         alloc_fail;

  // Merge entries complete on the arrival or on the exit
  always_comb begin
    for (int j = 0; j < MaxSplits; j++) begin
      expected_next[j] = merge_q[j].expected & ~exit_mask;
      arrived_next[j]  = merge_q[j].arrived;
      if (arrive_en && arrive_entry.link == split_t'(j)) begin
        arrived_next[j] = arrived_next[j] | arrive_entry.mask;
      end
      complete[j] = merge_q[j].valid && running && (arrived_next[j] == expected_next[j]);
      fire_exit[j] = complete[j] && (expected_next[j] != '0) &&
          !(arrive_en && arrive_entry.link == split_t'(j));
    end
  end

  always_comb begin
    exit_fire_idx = '0;
    for (int j = MaxSplits - 1; j >= 0; j--) begin
      if (fire_exit[j]) exit_fire_idx = split_t'(j);
    end
  end

  assign exit_fire_entry = merge_q[exit_fire_idx];

  always_comb begin
    split_d     = split_q;
    merge_d     = merge_q;
    live_d      = live_q;
    halting_d   = halting_q;
    alloc_fail  = 1'b0;
    gang_wait_d = gang_wait_q;
    gang_pc_d   = gang_pc_q;
    skip_d      = skip_q;
    skip_lead_d = skip_lead_q;

    // Parked split leaves the table
    if (arrive_en && running) begin
      split_d[arrive_idx] = '0;
    end

    // Fetch advance. A resolution that overtook its advance has already moved
    // the split, so the late advance only clears the debt.
    if (adv_skip) begin
      skip_d = 1'b0;
    end else if (adv_go) begin
      // A branch, barrier or exit just ahead of the stop PC resolves before the
      // split may park, so ctrl takes precedence over the stop compare.
      split_d[adv_split_i].pc = adv_pc_i;
      if (adv_ctrl_i) begin
        split_d[adv_split_i].state = SplitCtrl;
      end else if (adv_park) begin
        split_d[adv_split_i].state = SplitArrive;
      end else if (adv_gang_park) begin
        split_d[adv_split_i].state = SplitGang;
      end else begin
        split_d[adv_split_i].state = SplitReady;
      end
    end

    // The ordered path can beat decode's advance for the same pair
    if ((bra_go || bar_go || exit_go) && (res_entry.state != SplitCtrl) &&
        !(adv_go && !adv_skip && (adv_split_i == res_split_i))) begin
      skip_d      = 1'b1;
      skip_lead_d = res_ganged_i;
    end

    // Barrier wait
    if (bar_go) begin
      split_d[res_split_i].state    = SplitBar;
      split_d[res_split_i].pc       = res_fall_i;
      split_d[res_split_i].bar_park = res_stop_valid && (res_fall_i == res_stop_pc);
    end

    // Branch
    if (bra_go) begin
      if (uniform) begin
        split_d[res_split_i].pc = uniform_pc;
        if (res_stop_valid && (uniform_pc == res_stop_pc)) begin
          split_d[res_split_i].state = SplitArrive;
        end else if (!res_entry.link_valid && gang_park_on && (uniform_pc == gang_park_pc)) begin
          split_d[res_split_i].state = SplitGang;
        end else begin
          split_d[res_split_i].state = SplitReady;
        end
      end else if (!split_free_any || (merge_en_q && !merge_free_any)) begin
        alloc_fail = 1'b1;
      end else if (merge_en_q) begin
        merge_d[merge_free_idx].valid = 1'b1;
        merge_d[merge_free_idx].reconv = res_reconv_i;
        merge_d[merge_free_idx].expected = res_entry.mask;
        merge_d[merge_free_idx].arrived = '0;
        merge_d[merge_free_idx].outer_valid = res_entry.link_valid;
        merge_d[merge_free_idx].outer = res_entry.link;
        merge_d[merge_free_idx].outer_same = res_stop_valid && (res_reconv_i == res_stop_pc);

        split_d[res_split_i].pc = res_target_i;
        split_d[res_split_i].mask = taken_mask;
        split_d[res_split_i].link_valid = 1'b1;
        split_d[res_split_i].link = merge_free_idx;
        split_d[res_split_i].state = (res_target_i == res_reconv_i) ? SplitArrive : SplitReady;

        split_d[split_free_idx].pc = res_fall_i;
        split_d[split_free_idx].mask = fall_mask;
        split_d[split_free_idx].link_valid = 1'b1;
        split_d[split_free_idx].link = merge_free_idx;
        split_d[split_free_idx].bar_park = 1'b0;
        split_d[split_free_idx].state = (res_fall_i == res_reconv_i) ? SplitArrive : SplitReady;
      end else begin
        split_d[res_split_i].pc       = res_target_i;
        split_d[res_split_i].mask     = taken_mask;
        split_d[res_split_i].state    = SplitReady;

        split_d[split_free_idx]       = res_entry;
        split_d[split_free_idx].pc    = res_fall_i;
        split_d[split_free_idx].mask  = fall_mask;
        split_d[split_free_idx].state = SplitReady;
      end
    end

    // Exit clears lanes everywhere
    if (exit_go) begin
      live_d = live_q & ~exit_mask;
      for (int i = 0; i < MaxSplits; i++) begin
        split_d[i].mask = split_d[i].mask & ~exit_mask;
        if (split_d[i].state != SplitFree && split_d[i].mask == '0) begin
          split_d[i] = '0;
        end
      end
    end

    // Barrier release
    if (release_go) begin
      for (int i = 0; i < MaxSplits; i++) begin
        if (split_q[i].state == SplitBar) begin
          if (split_q[i].bar_park) begin
            split_d[i].state = SplitArrive;
          end else if (!split_q[i].link_valid && gang_wait_q && (split_q[i].pc == gang_pc_q)) begin
            split_d[i].state = SplitGang;
          end else begin
            split_d[i].state = SplitReady;
          end
          split_d[i].bar_park = 1'b0;
        end
      end
    end

    // Merge entries take the arrival and the exit
    for (int j = 0; j < MaxSplits; j++) begin
      if (merge_q[j].valid && running) begin
        merge_d[j].expected = expected_next[j];
        merge_d[j].arrived  = arrived_next[j];
        if (complete[j]) begin
          merge_d[j] = '0;
        end
      end
    end

    // A completed entry becomes a split in the slot of the split that
    // completed it: the arriving one, or the one whose exit emptied it
    if (arrive_en && complete[arrive_entry.link] && (expected_next[arrive_entry.link] != '0)) begin
      split_d[arrive_idx] = '0;
      split_d[arrive_idx].pc = arrive_link_entry.reconv;
      split_d[arrive_idx].mask = expected_next[arrive_entry.link];
      split_d[arrive_idx].link_valid = arrive_link_entry.outer_valid;
      split_d[arrive_idx].link = arrive_link_entry.outer;
      split_d[arrive_idx].state = arrive_link_entry.outer_same ?
          SplitArrive : (fire_gang_park(arrive_link_entry.outer_valid, arrive_link_entry.reconv) ?
                         SplitGang : SplitReady);
    end
    if (fire_exit != '0) begin
      split_d[res_split_i] = '0;
      split_d[res_split_i].pc = exit_fire_entry.reconv;
      split_d[res_split_i].mask = expected_next[exit_fire_idx];
      split_d[res_split_i].link_valid = exit_fire_entry.outer_valid;
      split_d[res_split_i].link = exit_fire_entry.outer;
      split_d[res_split_i].state = exit_fire_entry.outer_same ?
          SplitArrive : (fire_gang_park(exit_fire_entry.outer_valid, exit_fire_entry.reconv) ?
                         SplitGang : SplitReady);
    end

    // Gang branch split and re-join
    if (bra_go && gang_split_i) begin
      gang_wait_d = merge_en_q;
      gang_pc_d   = res_reconv_i;
    end
    if (gang_rejoin_i) begin
      gang_wait_d = 1'b0;
      for (int i = 0; i < MaxSplits; i++) begin
        if (split_q[i].state == SplitGang) begin
          split_d[i].state = SplitReady;
        end
      end
    end

    // Entry, halt and kill override the rest
    if (init_i) begin
      split_d          = '0;
      merge_d          = '0;
      split_d[0].state = SplitReady;
      split_d[0].pc    = init_pc_i;
      split_d[0].mask  = init_live_i;
      live_d           = init_live_i;
      halting_d        = 1'b0;
      gang_wait_d      = 1'b0;
      skip_d           = 1'b0;
    end else if (kill_i) begin
      split_d     = '0;
      merge_d     = '0;
      live_d      = '0;
      halting_d   = 1'b0;
      gang_wait_d = 1'b0;
      skip_d      = 1'b0;
    end else if (halt_i && running) begin
      split_d     = '0;
      merge_d     = '0;
      halting_d   = 1'b1;
      gang_wait_d = 1'b0;
      skip_d      = 1'b0;
    end else if (halt_done_i && halting_q) begin
      live_d    = '0;
      halting_d = 1'b0;
    end

    for (int i = 0; i < MaxSplits; i++) begin
      split_d[i] = seal_split(split_d[i]);
      merge_d[i] = seal_merge(merge_d[i]);
    end
  end

  // Presented split: rotate past the current one on an advance
  logic   [MaxSplits-1:0] ready_d;
  logic                   pick_any;
  split_t                 pick_idx;
  split_t                 pick_start;
  split_t                 probe;
  logic                   repick;

  always_comb begin
    for (int i = 0; i < MaxSplits; i++) begin
      ready_d[i] = (split_d[i].state == SplitReady);
    end
    pick_start = init_i ? '0 : split_t'(ctx_split_q + 1'b1);
    pick_any   = 1'b0;
    pick_idx   = '0;
    for (int k = 0; k < MaxSplits; k++) begin
      probe = split_t'(pick_start + split_t'(k));
      if (!pick_any && ready_d[probe]) begin
        pick_any = 1'b1;
        pick_idx = probe;
      end
    end
  end

  assign repick = init_i || kill_i || halt_i || adv_go || !ctx_valid_q;

  // Sole split of a joined member and the gang park flag
  logic   gang_parked_d;
  split_t base_split_d;

  always_comb begin
    gang_parked_d = 1'b0;
    base_split_d  = '0;
    for (int i = MaxSplits - 1; i >= 0; i--) begin
      if (split_d[i].state == SplitGang) gang_parked_d = 1'b1;
      if (split_d[i].state != SplitFree) base_split_d = split_t'(i);
    end
  end

  always_comb begin
    ctx_valid_d      = ctx_valid_q;
    ctx_split_d      = ctx_split_q;
    ctx_pc_d         = ctx_pc_q;
    ctx_mask_d       = ctx_mask_q;
    ctx_stop_valid_d = ctx_stop_valid_q;
    ctx_stop_pc_d    = ctx_stop_pc_q;
    if (repick) begin
      ctx_valid_d      = pick_any;
      ctx_split_d      = pick_idx;
      ctx_pc_d         = split_d[pick_idx].pc;
      ctx_mask_d       = split_d[pick_idx].mask;
      ctx_stop_valid_d = split_d[pick_idx].link_valid;
      ctx_stop_pc_d    = merge_d[split_d[pick_idx].link].reconv;
      // A base-level split of a branch-split gang must not be fetched past
      // the re-join PC
      if (!split_d[pick_idx].link_valid && gang_wait_d) begin
        ctx_stop_valid_d = 1'b1;
        ctx_stop_pc_d    = gang_pc_d;
      end
    end
  end

  // Blocked: live threads, and every split waits at the barrier
  always_comb begin
    blocked_d = (live_d != '0) && !halting_d;
    for (int i = 0; i < MaxSplits; i++) begin
      if (split_d[i].state inside {SplitReady, SplitCtrl, SplitArrive, SplitGang}) begin
        blocked_d = 1'b0;
      end
    end
  end

  // Parity of every entry read this cycle
  always_comb begin
    parity_err_o = 1'b0;
    if (running) begin
      if (adv_i && (^adv_entry)) parity_err_o = 1'b1;
      if (adv_i && adv_entry.link_valid && (^adv_link_entry)) parity_err_o = 1'b1;
      if ((bra_i || bar_i || exit_i) && (^res_entry)) parity_err_o = 1'b1;
      if ((bra_i || bar_i) && res_entry.link_valid && (^res_link_entry)) parity_err_o = 1'b1;
      if (arrive_en && ((^arrive_entry) || (^arrive_link_entry))) parity_err_o = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q          <= '0;
      merge_q          <= '0;
      live_q           <= '0;
      halting_q        <= 1'b0;
      merge_en_q       <= 1'b0;
      ctx_valid_q      <= 1'b0;
      ctx_split_q      <= '0;
      ctx_pc_q         <= '0;
      ctx_mask_q       <= '0;
      ctx_stop_valid_q <= 1'b0;
      ctx_stop_pc_q    <= '0;
      live_any_q       <= 1'b0;
      blocked_q        <= 1'b0;
      gang_parked_q    <= 1'b0;
      base_split_q     <= '0;
      gang_wait_q      <= 1'b0;
      gang_pc_q        <= '0;
      skip_q           <= 1'b0;
      skip_lead_q      <= 1'b0;
    end else begin
      split_q          <= split_d;
      merge_q          <= merge_d;
      live_q           <= live_d;
      halting_q        <= halting_d;
      ctx_valid_q      <= ctx_valid_d;
      ctx_split_q      <= ctx_split_d;
      ctx_pc_q         <= ctx_pc_d;
      ctx_mask_q       <= ctx_mask_d;
      ctx_stop_valid_q <= ctx_stop_valid_d;
      ctx_stop_pc_q    <= ctx_stop_pc_d;
      live_any_q       <= (live_d != '0);
      blocked_q        <= blocked_d;
      gang_parked_q    <= gang_parked_d;
      base_split_q     <= base_split_d;
      gang_wait_q      <= gang_wait_d;
      gang_pc_q        <= gang_pc_d;
      skip_q           <= skip_d;
      skip_lead_q      <= skip_lead_d;
      if (init_i) begin
        merge_en_q <= init_merge_en_i;
      end
    end
  end

  // A presented context is stale while its advance is owed
  assign ctx_valid_o      = ctx_valid_q && !skip_q;
  assign ctx_split_o      = ctx_split_q;
  assign ctx_pc_o         = ctx_pc_q;
  assign ctx_mask_o       = ctx_mask_q;
  assign ctx_stop_valid_o = ctx_stop_valid_q;
  assign ctx_stop_pc_o    = ctx_stop_pc_q;
  assign live_o           = live_q;
  assign live_any_o       = live_any_q;
  assign halting_o        = halting_q;
  assign blocked_o        = blocked_q;
  assign gang_parked_o    = gang_parked_q;
  assign base_split_o     = base_split_q;
  assign lead_owed_o      = skip_q && skip_lead_q;

`ifndef SYNTHESIS
  // Splits and parked lanes are disjoint and cover the live threads
  lmask_t covered;
  logic   overlap;

  always_comb begin
    covered = '0;
    overlap = 1'b0;
    for (int i = 0; i < MaxSplits; i++) begin
      if (split_q[i].state != SplitFree) begin
        overlap = overlap || ((covered & split_q[i].mask) != '0);
        covered = covered | split_q[i].mask;
      end
      if (merge_q[i].valid) begin
        overlap = overlap || ((covered & merge_q[i].arrived) != '0);
        covered = covered | merge_q[i].arrived;
      end
    end
  end

  assert property (@(posedge clk) disable iff (!rst_ni) !halting_q |-> !overlap)
  else $error("gsc_diverge_warp: split masks overlap");

  assert property (@(posedge clk) disable iff (!rst_ni) !halting_q |-> (covered == live_q))
  else $error("gsc_diverge_warp: splits do not cover the live threads");

  assert property (@(posedge clk) disable iff (!rst_ni) !alloc_fail)
  else $error("gsc_diverge_warp: more than eight splits or merge entries");

  assert property (@(posedge clk) disable iff (!rst_ni) $onehot0(fire_exit))
  else $error("gsc_diverge_warp: one exit completed two merge entries");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   (adv_go && !adv_skip && !init_i && !kill_i) |-> (adv_entry.state == SplitReady))
  else $error("gsc_diverge_warp: advance of a split that is not ready");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   ((bra_go || bar_go || exit_go) && !init_i && !kill_i)
                   |-> (res_entry.state inside {SplitCtrl, SplitReady} &&
                        res_active_i == res_entry.mask))
  else $error("gsc_diverge_warp: resolution for a split that does not wait or with other lanes");

  assert property (@(posedge clk) disable iff (!rst_ni)
                   ((bra_go || bar_go || exit_go) && !init_i && !kill_i && !halt_i) |-> !skip_q)
  else $error("gsc_diverge_warp: second resolution while an advance is owed");

  assert property (@(posedge clk) disable iff (!rst_ni) adv_skip |-> adv_ctrl_i)
  else $error("gsc_diverge_warp: owed advance without a control instruction");

  logic [MaxSplits-1:0] used;
  always_comb begin
    for (int i = 0; i < MaxSplits; i++) used[i] = (split_q[i].state != SplitFree);
  end

  assert property (@(posedge clk) disable iff (!rst_ni) gang_parked_q |-> $onehot(used))
  else $error("gsc_diverge_warp: gang-parked warp with more than one split");
`endif

endmodule
