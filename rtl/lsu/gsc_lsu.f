rtl/pkg/gsc_pkg.sv
rtl/pkg/gsc_secded_pkg.sv
rtl/lsu/gsc_lsu_pkg.sv
rtl/common/gsc_fifo.sv
rtl/common/gsc_rr_arb.sv
rtl/common/gsc_ram_sp.sv
rtl/common/gsc_ram_1r1w.sv
rtl/common/gsc_secded_enc.sv
rtl/common/gsc_secded_dec.sv
rtl/lsu/gsc_lsu_ecc_enc.sv
rtl/lsu/gsc_lsu_ecc_dec.sv
rtl/lsu/gsc_lsu_input.sv
rtl/lsu/gsc_lsu_smem.sv
rtl/lsu/gsc_lsu_coalesce.sv
rtl/lsu/gsc_lsu_write.sv
rtl/lsu/gsc_lsu_l1_array.sv
rtl/lsu/gsc_lsu_l1_mshr.sv
rtl/lsu/gsc_lsu_l1_fill.sv
rtl/lsu/gsc_lsu_l1.sv
rtl/lsu/gsc_lsu_axi.sv
rtl/lsu/gsc_lsu_return_count.sv
rtl/lsu/gsc_lsu_return_read.sv
rtl/lsu/gsc_lsu_return_finish.sv
rtl/lsu/gsc_lsu_return.sv
rtl/lsu/gsc_lsu.sv
