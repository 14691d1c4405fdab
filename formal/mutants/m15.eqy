# Equivalence of mutant 15 of dv/mutants.tsv with the admission accounting.
# Run after `make mutants` has written the mutated copy under build/mutants/rtl-m15:
#   eqy -f formal/mutants/m15.eqy -d build/eqy/m15

[gold]
read_verilog -sv -I rtl/include rtl/adm/pal_adm_acct.v rtl/common/pal_rr_arb.v rtl/common/pal_ffs.v
prep -top pal_adm_acct

[gate]
read_verilog -sv -I rtl/include build/mutants/rtl-m15/rtl/adm/pal_adm_acct.v rtl/common/pal_rr_arb.v rtl/common/pal_ffs.v
prep -top pal_adm_acct

[strategy sby]
use sby
depth 3
engine smtbmc bitwuzla
