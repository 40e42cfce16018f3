// Greta-SC full file list, packages first
rtl/pkg/gsc_pkg.sv
rtl/pkg/gsc_secded_pkg.sv
rtl/cta/gsc_cta_pkg.sv
rtl/lsu/gsc_lsu_pkg.sv
rtl/regfile/gsc_rf_pkg.sv
rtl/diverge/gsc_diverge_pkg.sv
rtl/common/gsc_carry_save_array.sv
rtl/common/gsc_carry_select_adder.sv
rtl/common/gsc_fifo.sv
rtl/common/gsc_leading_zeros.sv
rtl/common/gsc_ram_1r1w.sv
rtl/common/gsc_ram_sp.sv
rtl/common/gsc_rr_arb.sv
rtl/common/gsc_rst_sync.sv
rtl/common/gsc_secded_dec.sv
rtl/common/gsc_secded_enc.sv
rtl/cta/gsc_cta_search.sv
rtl/cta/gsc_cta_place.sv
rtl/cta/gsc_cta_barrier.sv
rtl/cta/gsc_cta.sv
rtl/ras/gsc_ras_log.sv
rtl/ras/gsc_ras.sv
rtl/ifetch/gsc_ifetch.sv
rtl/decode/gsc_decode_adv.sv
rtl/decode/gsc_decode_fault.sv
rtl/decode/gsc_decode_gang.sv
rtl/decode/gsc_decode_issue.sv
rtl/decode/gsc_decode_pair.sv
rtl/decode/gsc_decode_sb.sv
rtl/decode/gsc_decode.sv
rtl/decode/gsc_decode_instr.sv
rtl/sched/gsc_sched.sv
rtl/diverge/gsc_diverge.sv
rtl/diverge/gsc_diverge_resolve.sv
rtl/diverge/gsc_diverge_select.sv
rtl/diverge/gsc_diverge_table.sv
rtl/diverge/gsc_diverge_warp.sv
rtl/gang/gsc_gang.sv
rtl/gang/gsc_gang_arb.sv
rtl/collector/gsc_coll_arb.sv
rtl/collector/gsc_coll_err.sv
rtl/collector/gsc_coll_read.sv
rtl/collector/gsc_collector.sv
rtl/regfile/gsc_regfile.sv
rtl/regfile/gsc_rf_bank.sv
rtl/regfile/gsc_rf_wqueue.sv
rtl/exec/gsc_exec.sv
rtl/exec/gsc_exec_fma.sv
rtl/exec/gsc_exec_int.sv
rtl/exec/gsc_exec_sfu.sv
rtl/exec/gsc_exec_tag.sv
rtl/exec/gsc_fma_core.sv
rtl/exec/gsc_fma_lane.sv
rtl/exec/gsc_sfu_lane.sv
rtl/exec/gsc_sfu_table.sv
rtl/lsu/gsc_lsu.sv
rtl/lsu/gsc_lsu_axi.sv
rtl/lsu/gsc_lsu_coalesce.sv
rtl/lsu/gsc_lsu_ecc_enc.sv
rtl/lsu/gsc_lsu_ecc_dec.sv
rtl/lsu/gsc_lsu_input.sv
rtl/lsu/gsc_lsu_l1_array.sv
rtl/lsu/gsc_lsu_l1_mshr.sv
rtl/lsu/gsc_lsu_l1_fill.sv
rtl/lsu/gsc_lsu_l1.sv
rtl/lsu/gsc_lsu_return_count.sv
rtl/lsu/gsc_lsu_return_read.sv
rtl/lsu/gsc_lsu_return_finish.sv
rtl/lsu/gsc_lsu_return.sv
rtl/lsu/gsc_lsu_smem.sv
rtl/lsu/gsc_lsu_write.sv
rtl/core/gsc_core.sv
