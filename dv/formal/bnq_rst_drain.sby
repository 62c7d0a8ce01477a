[tasks]
time
rules
reach

[options]
~reach: mode prove
time: depth 4
reach: mode cover
reach: depth 16
timeout 300

[engines]
time: smtbmc bitwuzla
rules: abc pdr
reach: smtbmc bitwuzla

[script]
time: read_slang -D DRAIN_TIME -f drain.f
rules: read_slang -D DRAIN_RULES -f drain.f
reach: read_slang -D DRAIN_REACH -f drain.f
prep -top bnq_rst_drain

[files]
drain.f
../../rtl/include/bnq_defs.vh
../../rtl/bnq_rst_drain.v
bnq_rst_drain_formal.sv
bnq_rst_drain_formal_bind.sv
