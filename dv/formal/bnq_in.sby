[tasks]
kept
order
two_beats
progress
drain
reach

[options]
~reach: mode prove
reach: mode cover
reach: depth 20
timeout 300

[engines]
~reach: abc pdr
reach: smtbmc bitwuzla

[script]
kept: read_slang -D IN_KEPT -f in.f
order: read_slang -D IN_ORDER -f in.f
two_beats: read_slang -D IN_TWO_BEATS -f in.f
progress: read_slang -D IN_PROGRESS -f in.f
drain: read_slang -D IN_DRAIN -f in.f
reach: read_slang -D IN_REACH -f in.f
# Both AGCs are cut points, so the samples after them are free.
cutpoint -blackbox
hierarchy -top bnq_in
prep -top bnq_in

[files]
in.f
../../rtl/include/bnq_defs.vh
../../rtl/bnq_in.v
../../rtl/bnq_agc.v
bnq_in_formal.sv
bnq_in_formal_bind.sv
