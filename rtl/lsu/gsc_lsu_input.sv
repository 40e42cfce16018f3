// LSU input: group buffer, address generation and check, dispatch
//
// Groups from the ordered path wait in a three-entry skid buffer, or pass
// straight to address generation when it is empty. One group per cycle gets
// its lane addresses and the alignment and shared-range checks, and is
// dispatched in order to the global path, shared memory or the shuffle
// network, or raised as a precise fault with no effect. A barrier leaves only
// once the shared and global paths report clear.
module gsc_lsu_input
  import gsc_pkg::*;
  import gsc_lsu_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_ni,
    input  ord_group_t                ord_i,
    output logic                      ready_o,
    output logic                      backlog_o,
    input  cta_info_t   [MaxCtas-1:0] cta_info_i,
    input  logic        [MaxCtas-1:0] killed_i,
    output logic                      global_valid_o,
    input  logic                      global_ready_i,
    output logic                      shared_valid_o,
    input  logic                      shared_ready_i,
    output lsu_instr_t                instr_o,
    output logic                      instr_no_lane_o,
    output logic                      shuffle_valid_o,
    input  logic                      shuffle_ready_i,
    output group_wb_t                 shuffle_o,
    input  logic                      bar_clear_i,
    output bar_arrive_t               bar_arrive_o,
    output warp_vec_t                 mem_pass_o,
    output logic                      fault_valid_o,
    input  logic                      fault_ready_i,
    output fault_t                    fault_o,
    output logic        [MaxCtas-1:0] cta_busy_o,
    output logic                      empty_o
);

  localparam int unsigned BufferDepth = 3;
  localparam int unsigned CountBits = $clog2(BufferDepth + 1);
  localparam int unsigned CreditBits = CountBits + 1;

  // Group buffer, three named registers so that synthesis sees no array
  logic                       push;
  logic                       bypass;
  logic                       buffer_push;
  logic                       buffer_valid;
  logic                       buffer_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  // The group's own valid bit is implied by the buffer
  ord_group_t                 buffer_head;
  ord_group_t                 buffer_second;
  ord_group_t                 buffer_third;
  /* verilator lint_on UNUSEDSIGNAL */
  logic                       head_valid;
  logic                       head_pop;
  logic       [CountBits-1:0] count;
  logic       [CountBits-1:0] count_next;
  logic       [CountBits-1:0] fill;
  logic                       ready_q;
  logic                       ready_prev;

  assign push = ord_i.valid && !ord_pipe_ctrl(ord_i);

  // Buffer bypass
  assign bypass = push && !buffer_valid && head_pop;
  assign buffer_push = push && !bypass;
  assign buffer_pop = buffer_valid && head_pop;
  assign head_valid = buffer_valid || push;
  assign count_next = count + CountBits'(buffer_push) - CountBits'(buffer_pop);
  assign fill = count - CountBits'(buffer_pop);

  // buffer_valid is a flop of its own because it selects the checked head
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      count <= '0;
      buffer_valid <= 1'b0;
    end else begin
      count <= count_next;
      buffer_valid <= count_next != '0;
    end
  end

  // Buffer shift
  always_ff @(posedge clk) begin
    if (buffer_push && fill == CountBits'(0)) buffer_head <= ord_i;
    else if (buffer_pop) buffer_head <= buffer_second;
    if (buffer_push && fill == CountBits'(1)) buffer_second <= ord_i;
    else if (buffer_pop) buffer_second <= buffer_third;
    if (buffer_push && fill == CountBits'(2)) buffer_third <= ord_i;
  end

  // The arbiter samples ready_o, registers its grant, and the collectors
  // present the lanes a cycle later, so a group may arrive up to two cycles
  // after a cycle with ready_o high. ready_o is raised only when the buffer has
  // room for every group that the last two ready cycles may still bring, plus
  // one. Three entries cover that round trip, so an empty buffer keeps ready_o
  // high in every cycle.
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
      ready_prev <= 1'b0;
    end else begin
      ready_q <= CreditBits'(count_next) + CreditBits'(ready_q) + CreditBits'(ready_prev) <
          CreditBits'(BufferDepth);
      ready_prev <= ready_q;
    end
  end

  assign ready_o = ready_q;

  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic ord_pipe_ctrl(ord_group_t group);
    logic ctrl;
    ctrl = 1'b0;
    for (int slice = 0; slice < MaxSlices; slice++) begin
      if (group.group[slice] && group.lane[slice].dec.pipe == PipeCtrl) ctrl = 1'b1;
    end
    return ctrl;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Address generation and check
  //
  // The buffer head and the arriving group are both checked, and buffer_valid
  // selects between the results, so the adders and range compares start from
  // registers rather than from the wide select of the head.
  typedef struct packed {
    lsu_instr_t checked;
    gmask_t     misaligned;
    gmask_t     out_of_range;
  } group_check_t;

  // Whether (x + y) mod 2^32 reaches a 17-bit bound, without an add ahead of
  // the compare. The low 17 bits are compared through one three-input sum,
  // and the upper bits are tested for zero without a carry chain, for a
  // carry into them of 0 and of 1, which the low sum then selects.
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the carry of the low sum and the sign end of the difference are read
  function automatic logic sum_at_least(logic [31:0] x, logic [31:0] y, logic [16:0] bound);
    logic [17:0] low_sum;
    logic [19:0] low_less;
    logic [14:0] high_x;
    logic [14:0] high_y;
    logic [14:0] high_or;
    logic        high_zero;
    logic        high_zero_carry;

    low_sum = 18'(x[16:0]) + 18'(y[16:0]);
    low_less = 20'(x[16:0]) + 20'(y[16:0]) - 20'(bound);
    high_x = x[31:17];
    high_y = y[31:17];
    high_or = high_x | high_y;
    high_zero = (high_x ^ high_y) == {high_or[13:0], 1'b0};
    high_zero_carry = (high_x ^ high_y) == {high_or[13:0], 1'b1};
    if (low_sum[17]) return !high_zero_carry || (!low_less[19] && low_less[18:17] != 2'b00);
    return !high_zero || !low_less[19];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  /* verilator lint_off UNUSEDSIGNAL */
  // Common fields come from the leader, lane operands from every member
  function automatic group_check_t check_group(ord_group_t group, cta_info_t [MaxCtas-1:0] infos);
    ord_lane_t    leader;
    cta_info_t    info;
    group_check_t result;

    leader = group.lane[0];
    for (int slice = MaxSlices - 1; slice >= 0; slice--) begin
      if (group.group[slice]) leader = group.lane[slice];
    end
    info = infos[leader.cta];

    result.checked.op = leader.dec.op;
    result.checked.slot = group.slot;
    result.checked.group = group.group;
    result.checked.cta = leader.cta;
    result.checked.pc = leader.pc;
    result.checked.rd = leader.dec.rd;
    result.checked.precise = info.policy.precise;
    unique case (leader.dec.op)
      OpLdg:   result.checked.kind = KindGlobalLoad;
      OpStg:   result.checked.kind = KindGlobalStore;
      OpLds:   result.checked.kind = KindSharedLoad;
      OpSts:   result.checked.kind = KindSharedStore;
      OpBar:   result.checked.kind = KindBarrier;
      default: result.checked.kind = KindShuffle;
    endcase
    result.checked.lsplit = leader.dec.lsplit && result.checked.kind == KindGlobalLoad;
    for (int slice = 0; slice < MaxSlices; slice++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        result.checked.mask[slice*Lanes+lane] = group.group[slice] && group.lane[slice].valid &&
            group.lane[slice].mask[lane];
        if (result.checked.kind == KindShuffle) begin
          result.checked.addr[slice*Lanes+lane] = group.lane[slice].a[lane];
          result.checked.data[slice*Lanes+lane] = leader.dec.imm_b ? leader.dec.imm :
              group.lane[slice].b[lane];
        end else begin
          result.checked.addr[slice*Lanes+lane] = group.lane[slice].a[lane] + leader.dec.imm;
          result.checked.data[slice*Lanes+lane] = group.lane[slice].b[lane];
        end
      end
    end

    for (int slice = 0; slice < MaxSlices; slice++) begin
      for (int lane = 0; lane < Lanes; lane++) begin
        automatic int position = slice * Lanes + lane;
        result.misaligned[position] = result.checked.mask[position] &&
            result.checked.addr[position][1:0] != 2'b00 &&
            result.checked.kind inside {KindGlobalLoad, KindGlobalStore, KindSharedLoad, KindSharedStore};
        result.out_of_range[position] = result.checked.mask[position] &&
            result.checked.kind inside {KindSharedLoad, KindSharedStore} &&
            sum_at_least(group.lane[slice].a[lane], leader.dec.imm, info.smem_bytes);
      end
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  group_check_t buffer_check;
  group_check_t arrival_check;
  lsu_instr_t   checked;
  gmask_t       misaligned;
  gmask_t       fault_lanes;

  assign buffer_check  = check_group(buffer_head, cta_info_i);
  assign arrival_check = check_group(ord_i, cta_info_i);

  always_comb begin
    if (buffer_valid) begin
      checked     = buffer_check.checked;
      misaligned  = buffer_check.misaligned;
      fault_lanes = buffer_check.misaligned | buffer_check.out_of_range;
    end else begin
      checked     = arrival_check.checked;
      misaligned  = arrival_check.misaligned;
      fault_lanes = arrival_check.misaligned | arrival_check.out_of_range;
    end
  end

  // Dispatch register
  logic             dispatch_valid;
  lsu_instr_t       dispatch;
  gmask_t           dispatch_fault_lanes;
  gmask_t           dispatch_misaligned;
  logic             dispatch_no_lane;
  logic             dispatch_fault;
  err_class_e       dispatch_class;
  lane_t            dispatch_lane;
  logic             dispatch_done;
  logic             dispatch_killed;
  logic             shuffle_busy;
  logic             shuffle_done;
  logic       [1:0] base_slice;

  assign base_slice = group_base(dispatch.group);

  assign head_pop   = !dispatch_valid || dispatch_done;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      dispatch_valid <= 1'b0;
    end else if (head_pop) begin
      dispatch_valid <= head_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (head_pop && head_valid) begin
      dispatch <= checked;
      dispatch_fault_lanes <= fault_lanes;
      dispatch_misaligned <= misaligned;
      dispatch_no_lane <= checked.mask == '0;
    end
  end

  // The first faulting lane is found after the register, off the adder path
  assign dispatch_fault = dispatch_fault_lanes != '0;
  assign dispatch_lane = first_lane(dispatch_fault_lanes);
  assign dispatch_class = dispatch_misaligned[dispatch_lane] ? ErrMisaligned : ErrSmemRange;
  assign dispatch_killed = killed_i[dispatch.cta];
  assign instr_o = dispatch;
  assign instr_no_lane_o = dispatch_no_lane;
  assign global_valid_o = dispatch_valid && !dispatch_killed && !dispatch_fault &&
      dispatch.kind inside {KindGlobalLoad, KindGlobalStore};
  assign shared_valid_o = dispatch_valid && !dispatch_killed && !dispatch_fault &&
      dispatch.kind inside {KindSharedLoad, KindSharedStore};
  assign fault_valid_o = dispatch_valid && !dispatch_killed && dispatch_fault;

  always_comb begin
    dispatch_done = 1'b0;
    if (dispatch_valid) begin
      if (dispatch_killed) dispatch_done = 1'b1;
      else if (dispatch_fault) dispatch_done = fault_ready_i;
      else begin
        unique case (dispatch.kind)
          KindGlobalLoad, KindGlobalStore: dispatch_done = global_ready_i;
          KindSharedLoad, KindSharedStore: dispatch_done = shared_ready_i;
          KindShuffle:                     dispatch_done = !shuffle_busy || shuffle_done;
          default:                         dispatch_done = bar_clear_i;
        endcase
      end
    end
  end

  // Fault record
  always_comb begin
    fault_o = '0;
    fault_o.valid = fault_valid_o;
    fault_o.slot = dispatch.slot;
    fault_o.group = dispatch.group;
    fault_o.cta = dispatch.cta;
    fault_o.rec.cls = dispatch_class;
    fault_o.rec.warp = warp_id(base_slice, dispatch.slot);
    fault_o.rec.cta = dispatch.cta;
    fault_o.rec.lane = group_lane(dispatch.group, dispatch_lane);
    fault_o.rec.pc = dispatch.pc;
    fault_o.rec.addr = dispatch.addr[dispatch_lane];
  end

  // Memory pass and barrier arrival
  logic pass_now;
  logic members_pass;

  assign pass_now = dispatch_valid && dispatch_done && !dispatch_killed && !dispatch_fault;
  assign members_pass = pass_now && dispatch.kind != KindBarrier &&
      !(dispatch.kind inside {KindGlobalLoad, KindGlobalStore} && dispatch.precise);

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_pass_o   <= '0;
      bar_arrive_o <= '0;
    end else begin
      mem_pass_o <= '0;
      if (members_pass) begin
        for (int slice = 0; slice < MaxSlices; slice++) begin
          if (dispatch.group[slice]) mem_pass_o[warp_id(slice_t'(slice), dispatch.slot)] <= 1'b1;
        end
      end
      bar_arrive_o.valid <= pass_now && dispatch.kind == KindBarrier;
      bar_arrive_o.cta   <= dispatch.cta;
      bar_arrive_o.slot  <= dispatch.slot;
      bar_arrive_o.group <= dispatch.group;
      bar_arrive_o.mask  <= dispatch.mask;
      bar_arrive_o.pc    <= dispatch.pc;
    end
  end

  // Shuffle network
  group_wb_t       shuffle_q;
  glanes_t         shuffle_result;
  logic            shuffle_take;
  logic      [5:0] group_size;

  always_comb begin
    group_size = 6'($countones(dispatch.group)) << 3;
    for (int position = 0; position < GroupLanes; position++) begin
      logic [32:0] index;
      logic [32:0] source;
      logic [31:0] operand;
      logic        inside_group;
      logic [ 4:0] source_position;
      index   = 33'(lane_t'(position) - lane_t'({base_slice, 3'b000}));
      operand = dispatch.data[position];
      unique case (dispatch.op)
        OpShfUp: begin
          source = index - 33'(operand);
          inside_group = 33'(operand) <= index;
        end
        OpShfDn: begin
          source = index + 33'(operand);
          inside_group = source < 33'(group_size);
        end
        OpShfXor: begin
          source = index ^ 33'(operand);
          inside_group = source < 33'(group_size);
        end
        default: begin
          source = 33'(operand);
          inside_group = source < 33'(group_size);
        end
      endcase
      source_position = source[4:0] + {base_slice, 3'b000};
      if (inside_group && dispatch.mask[source_position]) begin
        shuffle_result[position] = dispatch.addr[source_position];
      end else begin
        shuffle_result[position] = dispatch.addr[position];
      end
    end
  end

  // The shuffle's own condition is spelled out instead of taken from
  // dispatch_done, so the global ready of the coalescer and the load return
  // stays off the result flops.
  assign shuffle_take = dispatch_valid && !dispatch_killed && !dispatch_fault &&
      dispatch.kind == KindShuffle && (!shuffle_busy || shuffle_done);
  assign shuffle_done = shuffle_ready_i;

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      shuffle_busy <= 1'b0;
    end else if (shuffle_take) begin
      shuffle_busy <= 1'b1;
    end else if (shuffle_done) begin
      shuffle_busy <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (shuffle_take) begin
      shuffle_q.slot <= dispatch.slot;
      shuffle_q.group <= dispatch.group;
      shuffle_q.cta <= dispatch.cta;
      shuffle_q.rd <= dispatch.rd;
      shuffle_q.mask <= dispatch.mask;
      shuffle_q.data <= shuffle_result;
    end
  end

  assign shuffle_valid_o = shuffle_busy;
  assign shuffle_o = shuffle_q;

  // Buffered groups per CTA
  cta_t arriving_cta;
  cta_t buffer_leader_cta;
  logic [MaxCtas-1:0][CountBits-1:0] buffered;

  always_comb begin
    arriving_cta = ord_i.lane[0].cta;
    for (int slice = MaxSlices - 1; slice >= 0; slice--) begin
      if (ord_i.group[slice]) arriving_cta = ord_i.lane[slice].cta;
    end
    buffer_leader_cta = buffer_head.lane[0].cta;
    for (int slice = MaxSlices - 1; slice >= 0; slice--) begin
      if (buffer_head.group[slice]) buffer_leader_cta = buffer_head.lane[slice].cta;
    end
  end

  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) begin
      buffered <= '0;
    end else begin
      for (int c = 0; c < MaxCtas; c++) begin
        buffered[c] <= buffered[c] +
            CountBits'(buffer_push && arriving_cta == cta_t'(c)) -
            CountBits'(buffer_pop && buffer_leader_cta == cta_t'(c));
      end
    end
  end

  // Per-CTA occupancy
  always_comb begin
    cta_busy_o = '0;
    for (int entry = 0; entry < MaxSlices; entry++) begin
      if (ord_i.valid && ord_i.group[entry]) cta_busy_o[ord_i.lane[entry].cta] = 1'b1;
    end
    for (int c = 0; c < MaxCtas; c++) begin
      if (buffered[c] != '0) cta_busy_o[c] = 1'b1;
    end
    if (dispatch_valid) cta_busy_o[dispatch.cta] = 1'b1;
    if (shuffle_busy) cta_busy_o[shuffle_q.cta] = 1'b1;
  end

  assign empty_o = !buffer_valid && !dispatch_valid && !shuffle_busy;

  // Backlog to the schedulers
  always_ff @(posedge clk or negedge rst_ni) begin
    if (!rst_ni) backlog_o <= 1'b0;
    else backlog_o <= buffer_valid || (dispatch_valid && !dispatch_done);
  end

`ifndef SYNTHESIS
  assert property (@(posedge clk) disable iff (!rst_ni)
      buffer_push |-> count != CountBits'(BufferDepth) || buffer_pop)
  else $error("gsc_lsu_input: group arrived while the buffer was full");
  assert property (@(posedge clk) disable iff (!rst_ni) buffer_valid == (count != '0))
  else $error("gsc_lsu_input: buffer valid flag differs from its count");
  assert property (@(posedge clk) disable iff (!rst_ni)
      buffer_valid |-> buffered[buffer_leader_cta] != '0)
  else $error("gsc_lsu_input: buffered group missing from its CTA count");
  assert property (@(posedge clk) disable iff (!rst_ni) ord_i.valid |-> ord_i.group != '0)
  else $error("gsc_lsu_input: group with no member");
  assert property (@(posedge clk) disable iff (!rst_ni)
      shuffle_valid_o && !shuffle_ready_i |=> shuffle_valid_o && $stable(
      shuffle_o
  ))
  else $error("gsc_lsu_input: shuffle result dropped");
  assert property (@(posedge clk) disable iff (!rst_ni)
      fault_valid_o && !fault_ready_i |=> fault_valid_o)
  else $error("gsc_lsu_input: fault withdrawn");
  assert property (@(posedge clk) disable iff (!rst_ni)
      dispatch_valid |-> dispatch_no_lane == (dispatch.mask == '0))
  else $error("gsc_lsu_input: no-lane flag differs from the dispatched mask");
  assert property (@(posedge clk) disable iff (!rst_ni)
      shuffle_take == (pass_now && dispatch.kind == KindShuffle))
  else $error("gsc_lsu_input: shuffle taken out of step with its dispatch");
`endif

endmodule
