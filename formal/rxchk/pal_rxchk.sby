# Receive checks and sequence state at 4-bit sequence numbers and a duplicate
# window of 8, fed with free flit events, headers, credit fields and CRC
# verdicts. The abc pdr engine proves every property for all depths
# (unbounded).

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . pal_rxchk_check.v pal_rxchk_fv.sv --top pal_rxchk_fv
prep -top pal_rxchk_fv
flatten
techmap t:$shiftx t:$shift
opt -fast
setundef -zero

[files]
rtl/include/pal_params.vh
rtl/include/pal_flit.vh
rtl/common/pal_crc32.vh
rtl/rxchk/pal_rxchk_check.v
formal/rxchk/pal_rxchk_follow.svh
formal/rxchk/pal_rxchk_fv.sv
