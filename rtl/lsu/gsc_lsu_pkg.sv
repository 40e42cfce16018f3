// Load-store unit internal types
package gsc_lsu_pkg;

  import gsc_pkg::*;

  // Sizes
  localparam int unsigned GroupLanes = MaxGangLanes;
  localparam int unsigned LineBits = LineBytes * 8;
  localparam int unsigned LineStrbBits = LineBytes;
  localparam int unsigned LineAddrBits = AxiAddrBits - $clog2(LineBytes);
  localparam int unsigned BeatsPerLine = LineBits / AxiDataBits;
  localparam int unsigned InstrSlots = 32;
  localparam int unsigned MshrCount = 64;
  localparam int unsigned TargetsPerMshr = 4;
  localparam int unsigned SmemBanks = 32;
  localparam int unsigned SmemRows = 512;

  // Index and data types
  typedef logic [$clog2(InstrSlots)-1:0] islot_t;
  typedef logic [InstrSlots-1:0] islot_mask_t;
  typedef logic [$clog2(MshrCount)-1:0] mshr_t;
  typedef logic [LineAddrBits-1:0] line_t;
  typedef logic [GroupLanes-1:0][4:0] offsets_t;
  typedef logic [GroupLanes-1:0][WordBits-1:0] glanes_t;
  typedef logic [LineBits-1:0] line_data_t;
  typedef logic [LineStrbBits-1:0] line_strb_t;
  typedef logic [4:0] lane_t;
  typedef logic [$clog2(SmemBanks)-1:0] bank_t;
  typedef logic [$clog2(SmemRows)-1:0] srow_t;

  typedef enum logic [2:0] {
    KindGlobalLoad,
    KindGlobalStore,
    KindSharedLoad,
    KindSharedStore,
    KindShuffle,
    KindBarrier
  } kind_e;

  // Checked instruction, lanes indexed 8 * slice + lane
  typedef struct packed {
    kind_e   kind;
    op_e     op;
    slot_t   slot;
    smask_t  group;
    cta_t    cta;
    pc_t     pc;
    reg_t    rd;
    logic    precise;
    logic    lsplit;   // reports a load-split decision
    gmask_t  mask;
    glanes_t addr;     // address, or shuffle value
    glanes_t data;     // store data or shuffle operand
  } lsu_instr_t;

  // Global instruction
  typedef struct packed {
    logic    store;
    islot_t  islot;
    cta_t    cta;
    gmask_t  mask;
    glanes_t addr;
    glanes_t data;
  } global_instr_t;

  // 128-byte line piece
  typedef struct packed {
    logic       store;
    logic       last;     // last piece of its instruction
    islot_t     islot;
    cta_t       cta;
    line_t      line;
    gmask_t     lanes;
    offsets_t   offsets;
    line_data_t data;
    line_strb_t strb;
  } piece_t;

  // Load piece from hit or fill
  typedef struct packed {
    logic       valid;
    islot_t     islot;
    gmask_t     lanes;
    offsets_t   offsets;
    line_t      line;
    line_data_t data;
    logic       error;
    logic       lost;     // target row uncorrectable, lanes are the whole members
    logic [1:0] resp;
  } delivery_t;

  // First L1 lookup, in order
  typedef struct packed {
    logic   valid;
    logic   last;
    logic   miss;
    islot_t islot;
    gmask_t lanes;
  } lookup_t;

  // Store piece completion
  typedef struct packed {
    logic       valid;
    islot_t     islot;
    addr_t      addr;   // first lane of the piece
    lane_t      lane;
    logic [1:0] resp;
  } store_done_t;

  // Write data check of a piece on the request port
  typedef struct packed {
    logic       valid;
    logic       uncorrected;
    islot_t     islot;
    cta_t       cta;
    logic [6:0] syndrome;
    addr_t      location;     // codeword x entries + entry
  } wdata_check_t;

  // AXI master requests
  typedef struct packed {
    axi_id_t id;
    line_t   line;
  } read_req_t;

  typedef struct packed {
    line_t      line;
    line_data_t data;
    line_strb_t strb;
  } write_req_t;

  typedef struct packed {
    logic                   valid;
    mshr_t                  id;
    logic [AxiDataBits-1:0] data;
    logic [1:0]             resp;
    logic                   last;
  } read_beat_t;

  // Register file result
  typedef struct packed {
    slot_t   slot;
    smask_t  group;
    cta_t    cta;
    reg_t    rd;
    gmask_t  mask;
    glanes_t data;
  } group_wb_t;

  // SLVERR and DECERR both have the upper bit set, so one bit flags either.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic axi_error(logic [1:0] resp);
    return resp[1];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Index of lowest set bit
  function automatic lane_t first_lane(gmask_t mask);
    lane_t index;
    index = '0;
    for (int lane = GroupLanes - 1; lane >= 0; lane--) begin
      if (mask[lane]) index = lane_t'(lane);
    end
    return index;
  endfunction

  // One-hot instruction slot, empty when not valid
  function automatic islot_mask_t islot_select(logic valid, islot_t islot);
    islot_mask_t slots;
    for (int index = 0; index < InstrSlots; index++) begin
      slots[index] = valid && islot == islot_t'(index);
    end
    return slots;
  endfunction

  // Gang leader slice
  /* verilator lint_off UNUSEDSIGNAL */
  // A group whose lower three slices are clear can only be the top slice
  function automatic slice_t group_base(smask_t group);
    return group[0] ? 2'd0 : group[1] ? 2'd1 : group[2] ? 2'd2 : 2'd3;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Members owning any lane
  function automatic smask_t lane_members(gmask_t lanes);
    smask_t members;
    for (int slice = 0; slice < MaxSlices; slice++)
    members[slice] = lanes[slice*Lanes+:Lanes] != '0;
    return members;
  endfunction

  // Lanes of member slices
  function automatic gmask_t member_lanes(smask_t members);
    gmask_t lanes;
    for (int slice = 0; slice < MaxSlices; slice++)
    lanes[slice*Lanes+:Lanes] = {Lanes{members[slice]}};
    return lanes;
  endfunction

  // Lane index within the group
  function automatic lane_t group_lane(smask_t group, lane_t lane);
    return lane - lane_t'({group_base(group), 3'b000});
  endfunction

endpackage
