# Equivalence of a register-file bank mutant with the bank it was made from.
# @GOLD@ and @GATE@ stand for the two trees. The scoreboard clear register is
# left unmatched, so its reset value is compared only through the output.

[gold]
read_slang @GOLD@/rtl/pkg/gsc_pkg.sv @GOLD@/rtl/pkg/gsc_secded_pkg.sv @GOLD@/rtl/regfile/gsc_rf_pkg.sv @GOLD@/rtl/common/gsc_ram_sp.sv @GOLD@/rtl/common/gsc_secded_enc.sv @GOLD@/rtl/common/gsc_secded_dec.sv @GOLD@/rtl/regfile/gsc_rf_bank.sv @GOLD@/dv/mutants/rf_bank_obs.sv --top gsc_rf_bank_obs
prep -top gsc_rf_bank_obs
memory_map
async2sync

[gate]
read_slang @GATE@/rtl/pkg/gsc_pkg.sv @GATE@/rtl/pkg/gsc_secded_pkg.sv @GATE@/rtl/regfile/gsc_rf_pkg.sv @GATE@/rtl/common/gsc_ram_sp.sv @GATE@/rtl/common/gsc_secded_enc.sv @GATE@/rtl/common/gsc_secded_dec.sv @GATE@/rtl/regfile/gsc_rf_bank.sv @GATE@/dv/mutants/rf_bank_obs.sv --top gsc_rf_bank_obs
prep -top gsc_rf_bank_obs
memory_map
async2sync

[match *]
gold-nomatch *sb_clear*
gate-nomatch *sb_clear*

[strategy sat]
use sat
depth 5

[strategy sby]
use sby
depth 4
engine abc pdr
