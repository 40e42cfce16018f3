[tasks]
bmc
sched

[options]
bmc: mode bmc
bmc: depth 14
sched: mode prove

[engines]
bmc: abc bmc3
sched: abc pdr

[script]
bmc: read_slang -D FORMAL -D SYNTHESIS gsc_pkg.sv gsc_secded_pkg.sv gsc_diverge_pkg.sv gsc_rr_arb.sv gsc_ram_1r1w.sv gsc_secded_enc.sv gsc_secded_dec.sv gsc_diverge_select.sv gsc_diverge_table.sv gsc_diverge_table_fv.sv --top gsc_diverge_table_fv
sched: read_slang -D FORMAL -D SYNTHESIS -D FV_SCHED gsc_pkg.sv gsc_secded_pkg.sv gsc_diverge_pkg.sv gsc_rr_arb.sv gsc_ram_1r1w.sv gsc_secded_enc.sv gsc_secded_dec.sv gsc_diverge_select.sv gsc_diverge_table.sv gsc_diverge_table_fv.sv --top gsc_diverge_table_fv
prep -top gsc_diverge_table_fv

[files]
../../rtl/pkg/gsc_pkg.sv
../../rtl/pkg/gsc_secded_pkg.sv
../../rtl/diverge/gsc_diverge_pkg.sv
../../rtl/common/gsc_rr_arb.sv
../../rtl/common/gsc_ram_1r1w.sv
../../rtl/common/gsc_secded_enc.sv
../../rtl/common/gsc_secded_dec.sv
../../rtl/diverge/gsc_diverge_select.sv
../../rtl/diverge/gsc_diverge_table.sv
gsc_diverge_table_fv.sv
