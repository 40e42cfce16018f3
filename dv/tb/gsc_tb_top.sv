// Top-level testbench: gsc_core driven from the C++ harness through DPI
module gsc_tb_top (
    input logic clk,
    input logic rst_ni
);

  import gsc_pkg::*;

`ifdef GSC_REDUCED
  localparam gsc_cfg_t Cfg = GscReducedCfg;
`else
  localparam gsc_cfg_t Cfg = GscFullCfg;
`endif
  localparam int unsigned NumSlices = Cfg.num_slices;

  localparam int unsigned DescBits = $bits(cta_desc_t);
  localparam int unsigned DoneBits = $bits(done_t);
  localparam int unsigned AxiReqBits = $bits(axi_req_t);
  localparam int unsigned AxiRspBits = $bits(axi_rsp_t);
  localparam int unsigned ApbReqBits = $bits(apb_req_t);
  localparam int unsigned ApbRspBits = $bits(apb_rsp_t);
  localparam int unsigned IssueBits = $bits(issue_t);
  localparam int unsigned WbBits = $bits(wb_t);
  localparam int unsigned WarpInitBits = $bits(warp_init_t);
  localparam int unsigned CtaInfoBits = $bits(cta_info_t);

  import "DPI-C" context function void gsc_tb_init(
    input int num_slices,
    input int warps_per_slice,
    input int desc_bits,
    input int done_bits,
    input int axi_req_bits,
    input int axi_rsp_bits,
    input int apb_req_bits,
    input int apb_rsp_bits,
    input int issue_bits,
    input int wb_bits,
    input int warp_init_bits,
    input int cta_info_bits
  );

  import "DPI-C" function void gsc_tb_warp_init(
    input bit [WarpInitBits-1:0] init,
    input bit [ CtaInfoBits-1:0] info
  );

  import "DPI-C" function void gsc_tb_issue(
    input int slice,
    input bit [IssueBits-1:0] issue
  );

  import "DPI-C" function void gsc_tb_rf_write(
    input int slice,
    input int bank,
    input bit [WbBits-1:0] write
  );

  import "DPI-C" function void gsc_tb_step(
    input bit rst_n,
    input bit cta_ready,
    input bit done_valid,
    input bit [DoneBits-1:0] done,
    input bit [AxiReqBits-1:0] axi_req,
    input bit [ApbRspBits-1:0] apb_rsp,
    input bit irq,
    output bit cta_valid,
    output bit [DescBits-1:0] cta_desc,
    output bit done_ready,
    output bit [AxiRspBits-1:0] axi_rsp,
    output bit [ApbReqBits-1:0] apb_req
  );

  // Gang table parity flip. The harness names an entry and a bit, and the
  // entry is forced to its value with that bit inverted from one falling
  // edge to the next. Builds whose gang manager has no entry_q flops leave
  // GSC_GANG_TABLE_HOOK undefined, and the flip then reports that it was not
  // built, so the test fails instead of passing unchecked.
  int gang_flip_pair = -1;
  int gang_flip_slot = -1;
  int gang_flip_bit = 0;

  export "DPI-C" function gsc_tb_gang_flip;
  function automatic int gsc_tb_gang_flip(input int pair, input int slot, input int bit_index);
`ifdef GSC_GANG_TABLE_HOOK
    gang_flip_pair = pair;
    gang_flip_slot = slot;
    gang_flip_bit  = bit_index;
    return 1;
`else
    return 0;
`endif
  endfunction

`ifdef GSC_GANG_TABLE_HOOK
  for (genvar pair = 0; pair < NumSlices / 2; pair++) begin : g_gang_pair
    for (genvar slot = 0; slot < Cfg.warps_per_slice; slot++) begin : g_gang_slot
      // Wide enough for any entry; the force truncates it to the entry's width
      logic [63:0] flipped;
      bit forced = 1'b0;

      always @(negedge clk) begin
        if (forced) begin
          release dut.u_gang.g_pair[pair].g_slot[slot].entry_q;
          forced = 1'b0;
        end
        if (gang_flip_pair == pair && gang_flip_slot == slot) begin
          flipped = 64'(dut.u_gang.g_pair[pair].g_slot[slot].entry_q) ^ (64'(1) << gang_flip_bit);
          force dut.u_gang.g_pair[pair].g_slot[slot].entry_q = flipped;
          forced = 1'b1;
          gang_flip_pair = -1;
          gang_flip_slot = -1;
        end
      end
    end
  end
`endif

  // RAM read-back. The harness names one register-file or shared-memory
  // bank, and at the next rising edge every row of that RAM model's array
  // goes to the harness, read through the hierarchy as the RAM holds it.
  localparam int unsigned DumpBits = 320;
  localparam int unsigned SmemBanks = gsc_lsu_pkg::SmemBanks;
  localparam int DumpNone = -1;
  localparam int DumpRegFile = 0;
  localparam int DumpShared = 1;
  int dump_array = DumpNone;
  int dump_slice = 0;
  int dump_bank = 0;

  import "DPI-C" function void gsc_tb_ram_row(
    input int row,
    input bit [DumpBits-1:0] data
  );

  export "DPI-C" function gsc_tb_ram_dump;
  function automatic int gsc_tb_ram_dump(input int array, input int slice, input int bank);
    dump_array = array;
    dump_slice = slice;
    dump_bank  = bank;
    if (array == DumpRegFile) return int'(slice >= 0 && slice < NumSlices && bank >= 0 && bank < NumBanks);
    if (array == DumpShared) return int'(slice == 0 && bank >= 0 && bank < SmemBanks);
    return 0;
  endfunction

  for (genvar slice = 0; slice < NumSlices; slice++) begin : g_rf_dump
    for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
      always @(posedge clk) begin
        if (dump_array == DumpRegFile && dump_slice == slice && dump_bank == bank) begin
          for (int row = 0; row < $size(dut.g_slice[slice].g_built.u_regfile.g_bank[bank].u_bank.u_ram.mem); row++)
            gsc_tb_ram_row(row, DumpBits'(dut.g_slice[slice].g_built.u_regfile.g_bank[bank].u_bank.u_ram.mem[row]));
        end
      end
    end
  end

  for (genvar bank = 0; bank < SmemBanks; bank++) begin : g_smem_dump
    always @(posedge clk) begin
      if (dump_array == DumpShared && dump_slice == 0 && dump_bank == bank) begin
        for (int row = 0; row < $size(dut.u_lsu.u_smem.g_bank[bank].u_ram.mem); row++)
          gsc_tb_ram_row(row, DumpBits'(dut.u_lsu.u_smem.g_bank[bank].u_ram.mem[row]));
      end
    end
  end

  // Core inputs, updated by the harness after every edge
  bit cta_valid;
  bit [DescBits-1:0] cta_desc;
  bit done_ready;
  bit [AxiRspBits-1:0] axi_rsp;
  bit [ApbReqBits-1:0] apb_req;

  logic cta_ready;
  logic done_valid;
  done_t done;
  axi_req_t axi_req;
  apb_rsp_t apb_rsp;
  logic irq;

  gsc_core #(
      .Cfg(Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) dut (
      .clk(clk),
      .rst_ni(rst_ni),
      .cta_valid_i(cta_valid),
      .cta_ready_o(cta_ready),
      .cta_desc_i(cta_desc_t'(cta_desc)),
      .done_valid_o(done_valid),
      .done_ready_i(done_ready),
      .done_o(done),
      .axi_req_o(axi_req),
      .axi_rsp_i(axi_rsp_t'(axi_rsp)),
      .apb_req_i(apb_req_t'(apb_req)),
      .apb_rsp_o(apb_rsp),
      .irq_o(irq)
  );

  initial begin
    gsc_tb_init(NumSlices, Cfg.warps_per_slice, DescBits, DoneBits, AxiReqBits, AxiRspBits,
                ApbReqBits, ApbRspBits, IssueBits, WbBits, WarpInitBits, CtaInfoBits);
  end

  // Observation points and port values are all sampled before the edge, so
  // the harness sees one consistent cycle. The inputs it returns take effect
  // after the edge, like any flop output.
  always @(posedge clk) begin
    bit next_cta_valid;
    bit [DescBits-1:0] next_cta_desc;
    bit next_done_ready;
    bit [AxiRspBits-1:0] next_axi_rsp;
    bit [ApbReqBits-1:0] next_apb_req;

    if (rst_ni && dut.warp_init.valid)
      gsc_tb_warp_init(dut.warp_init, dut.cta_info[dut.warp_init.cta]);
    for (int slice = 0; slice < NumSlices; slice++) begin
      if (rst_ni && dut.issue[slice].valid) gsc_tb_issue(slice, dut.issue[slice]);
      for (int bank = 0; bank < NumBanks; bank++) begin
        if (rst_ni && dut.rf_wr_obs[slice][bank].valid)
          gsc_tb_rf_write(slice, bank, dut.rf_wr_obs[slice][bank]);
      end
    end

    gsc_tb_step(rst_ni, cta_ready, done_valid, done, axi_req, apb_rsp, irq, next_cta_valid,
                next_cta_desc, next_done_ready, next_axi_rsp, next_apb_req);
    cta_valid <= next_cta_valid;
    cta_desc <= next_cta_desc;
    done_ready <= next_done_ready;
    axi_rsp <= next_axi_rsp;
    apb_req <= next_apb_req;
  end

endmodule
