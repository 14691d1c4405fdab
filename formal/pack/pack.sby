# Packer beat stream proofs
#
# beats: the beat stage's live flag is high only in a cycle that brings a
# beat into the stage, with every input of the packer free. Closed by
# k-induction at depth 12 in a few seconds. The beat stage alone does not
# meet it, because its tag inputs can stop mid-flit, so the proof takes the
# whole packer. paths: covers of a flit in progress from the hold and from a
# direct fetch ahead, so the proof is not vacuous there.

[tasks]
beats
paths

[options]
beats: mode prove
beats: depth 12
paths: mode cover
paths: depth 24

[engines]
smtbmc yices

[script]
beats: read_slang -I . pal_crc32_slice.v pal_ffs.v pal_rr_arb.v pal_pack_sched.v pal_pack_fetch.v pal_pack_beat.v pal_pack.v pal_pack_fv.sv --top pal_pack
paths: read_slang -I . -D COVER_PATHS pal_crc32_slice.v pal_ffs.v pal_rr_arb.v pal_pack_sched.v pal_pack_fetch.v pal_pack_beat.v pal_pack.v pal_pack_fv.sv --top pal_pack
prep -top pal_pack

[files]
rtl/include/pal_params.vh
rtl/include/pal_flit.vh
rtl/common/pal_crc32.vh
rtl/common/pal_crc32_slice.v
rtl/common/pal_ffs.v
rtl/common/pal_rr_arb.v
rtl/pack/pal_pack_sched.v
rtl/pack/pal_pack_fetch.v
rtl/pack/pal_pack_beat.v
rtl/pack/pal_pack.v
formal/pack/pal_pack_fv.sv
