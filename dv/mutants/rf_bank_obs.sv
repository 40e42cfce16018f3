// Register-file bank with four rows, its scoreboard clear seen only under valid
module gsc_rf_bank_obs
  import gsc_pkg::*;
  import gsc_rf_pkg::*;
(
    input  logic         clk,
    input  logic         rst_ni,
    input  rf_cmd_t      cmd_i,
    input  wq_entry_t    head_i,
    input  logic         clear_i,
    input  logic [3:0]   clear_rows_i,
    input  cta_vec_t     cta_dead_i,
    output sb_clear_t    sb_clear_o
);
  function automatic gsc_cfg_t small_cfg();
    gsc_cfg_t cfg = GscFullCfg;
    cfg.rf_rows = 4;
    return cfg;
  endfunction
  localparam gsc_cfg_t Small = small_cfg();
  sb_clear_t sb_clear;
  gsc_rf_bank #(.Cfg(Small)) u_bank (
      .clk(clk), .rst_ni(rst_ni), .cmd_i(cmd_i), .head_i(head_i), .pop_o(),
      .clear_i(clear_i), .clear_rows_i(clear_rows_i), .cta_dead_i(cta_dead_i),
      .rd_data_o(), .obs_o(), .sb_clear_o(sb_clear),
      .write_o(), .write_entry_o(), .scrub_write_o(),
      .scrub_row_o(), .rmw_busy_o(), .rmw_slot_o());
  assign sb_clear_o = sb_clear.valid ? sb_clear : '0;
endmodule
