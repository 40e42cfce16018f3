[tasks]
equiv

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL -D SYNTHESIS gsc_pkg.sv gsc_rr_arb.sv gsc_decode_gang.sv gsc_decode_gang_ref.sv gsc_decode_gang_fv.sv --top gsc_decode_gang_fv
prep -top gsc_decode_gang_fv

[files]
../../rtl/pkg/gsc_pkg.sv
../../rtl/common/gsc_rr_arb.sv
../../rtl/decode/gsc_decode_gang.sv
gsc_decode_gang_ref.sv
gsc_decode_gang_fv.sv
