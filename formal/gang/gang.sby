[tasks]
table
table_apart
arb

[options]
mode prove

[engines]
abc pdr

[script]
table: read_slang -D FORMAL -D SYNTHESIS -D FV_SKIP_ARB gsc_pkg.sv gsc_rr_arb.sv gsc_gang_arb.sv gsc_gang.sv gsc_gang_fv.sv --top gsc_gang_fv
table_apart: read_slang -D FORMAL -D SYNTHESIS -D FV_SKIP_ARB -D FV_INIT_APART gsc_pkg.sv gsc_rr_arb.sv gsc_gang_arb.sv gsc_gang.sv gsc_gang_fv.sv --top gsc_gang_fv
arb: read_slang -D FORMAL -D SYNTHESIS -D FV_SKIP_TABLE gsc_pkg.sv gsc_rr_arb.sv gsc_gang_arb.sv gsc_gang.sv gsc_gang_fv.sv --top gsc_gang_fv
prep -top gsc_gang_fv

[files]
../../rtl/pkg/gsc_pkg.sv
../../rtl/common/gsc_rr_arb.sv
../../rtl/gang/gsc_gang_arb.sv
../../rtl/gang/gsc_gang.sv
gsc_gang_fv.sv
