# Whole receive checker at 4-bit sequence numbers and a duplicate window of 8,
# with the CRC slices left open so every CRC result is free. The abc pdr
# engine proves every property for all depths (unbounded).

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -I . pal_crc32_slice_bb.v pal_rxchk_beat.v pal_rxchk_check.v pal_rxchk.v pal_rxchk_unit_fv.sv --top pal_rxchk_unit_fv
prep -top pal_rxchk_unit_fv
flatten
techmap t:$shiftx t:$shift
opt -fast
setundef -zero

[files]
rtl/include/pal_params.vh
rtl/include/pal_flit.vh
rtl/common/pal_crc32.vh
formal/rxchk/pal_crc32_slice_bb.v
rtl/rxchk/pal_rxchk_beat.v
rtl/rxchk/pal_rxchk_check.v
rtl/rxchk/pal_rxchk.v
formal/rxchk/pal_rxchk_follow.svh
formal/rxchk/pal_rxchk_unit_fv.sv
