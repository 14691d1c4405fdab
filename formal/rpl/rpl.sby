# Replay controller proofs at 4-bit sequence numbers (ring of 8, window 6, headroom 2)
#
# Every task is an unbounded proof. The order, lemma and stable tasks close
# with PDR. The ownership and progress tasks close by k-induction at depth 3,
# because PDR did not converge on them in ten minutes of trying; their
# properties carry the invariants that make them inductive. The ownership
# and progress tasks assume the lemma, and progress also assumes the
# ownership invariants, each proved in its own task.

[tasks]
order
lemma
ownership
progress
stable

[options]
mode prove
ownership: depth 3
progress: depth 3

[engines]
order: abc pdr
lemma: abc pdr
stable: abc pdr
ownership: smtbmc boolector
progress: smtbmc boolector

[script]
order: read_slang -I . -D PROVE_ORDER pal_ram_1r1w.v pal_rpl.v pal_rpl_fv.sv --top pal_rpl_fv
lemma: read_slang -I . -D PROVE_LEMMA pal_ram_1r1w.v pal_rpl.v pal_rpl_fv.sv --top pal_rpl_fv
ownership: read_slang -I . -D PROVE_OWNERSHIP pal_ram_1r1w.v pal_rpl.v pal_rpl_fv.sv --top pal_rpl_fv
progress: read_slang -I . -D PROVE_PROGRESS pal_ram_1r1w.v pal_rpl.v pal_rpl_fv.sv --top pal_rpl_fv
stable: read_slang -I . -D PROVE_STABLE pal_ram_1r1w.v pal_rpl.v pal_rpl_fv.sv --top pal_rpl_fv
prep -top pal_rpl_fv

[files]
rtl/include/pal_params.vh
rtl/include/pal_flit.vh
rtl/common/pal_crc32.vh
rtl/common/pal_ram_1r1w.v
rtl/rpl/pal_rpl.v
formal/rpl/pal_rpl_fv.sv
