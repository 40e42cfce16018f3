[tasks]
prove
calm
order
read_bound
busy_rewrite
scrub_bound

[options]
prove: mode prove
calm: mode prove
calm: depth 12
order: mode prove
read_bound: mode prove
read_bound: depth 4
busy_rewrite: mode prove
scrub_bound: mode prove
scrub_bound: depth 40

[engines]
prove: abc pdr
calm: smtbmc yices
order: abc pdr
read_bound: smtbmc yices
busy_rewrite: abc pdr
scrub_bound: smtbmc yices

[script]
prove: read_slang -D FORMAL -D SYNTHESIS gsc_pkg.sv gsc_rf_pkg.sv gsc_fifo.sv gsc_coll_arb.sv gsc_coll_arb_fv.sv --top gsc_coll_arb_fv
calm: read_slang -D FORMAL -D SYNTHESIS -D FV_CALM gsc_pkg.sv gsc_rf_pkg.sv gsc_fifo.sv gsc_coll_arb.sv gsc_coll_arb_fv.sv --top gsc_coll_arb_fv
order: read_slang -D FORMAL -D SYNTHESIS -D FV_ORDER gsc_pkg.sv gsc_rf_pkg.sv gsc_fifo.sv gsc_coll_arb.sv gsc_coll_arb_fv.sv --top gsc_coll_arb_fv
read_bound: read_slang -D FORMAL -D SYNTHESIS -D FV_READ gsc_pkg.sv gsc_rf_pkg.sv gsc_fifo.sv gsc_coll_arb.sv gsc_coll_arb_fv.sv --top gsc_coll_arb_fv
busy_rewrite: read_slang -D FORMAL -D SYNTHESIS -D FV_BUSY_REWRITE gsc_pkg.sv gsc_rf_pkg.sv gsc_fifo.sv gsc_coll_arb.sv gsc_coll_arb_fv.sv --top gsc_coll_arb_fv
scrub_bound: read_slang -D FORMAL -D SYNTHESIS -D FV_SCRUB -D FV_ONE_BANK -D FV_SMALL_AGE gsc_pkg.sv gsc_rf_pkg.sv gsc_fifo.sv gsc_coll_arb.sv gsc_coll_arb_fv.sv --top gsc_coll_arb_fv
prep -top gsc_coll_arb_fv

[files]
../../rtl/pkg/gsc_pkg.sv
../../rtl/regfile/gsc_rf_pkg.sv
../../rtl/common/gsc_fifo.sv
../../rtl/collector/gsc_coll_arb.sv
gsc_coll_arb_fv.sv
