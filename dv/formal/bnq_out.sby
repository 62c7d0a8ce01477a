[tasks]
order
time
reach

[options]
~reach: mode prove
~reach: depth 2
reach: mode cover
reach: depth 24
timeout 300

[engines]
~reach: smtbmc bitwuzla
reach: smtbmc bitwuzla

[script]
order: read_slang -D OUT_ASSEMBLE -D OUT_ONCE -D OUT_HOLD -f out.f
time: read_slang -D OUT_TIME -D OUT_DUE -f out.f
reach: read_slang -D OUT_REACH -f out.f
# The release buffer RAM is a cut point, so the words it returns are free.
cutpoint -blackbox
hierarchy -top bnq_out
prep -top bnq_out
# The stamp queue read port is a cut point too, constrained by the harness.
cutpoint bnq_out/out_head_due

[files]
out.f
../../rtl/include/bnq_defs.vh
../../rtl/bnq_out.v
../../rtl/bnq_ram_1r1w.v
../../rtl/macro/fakeregfile_128x64.v
../../rtl/macro/fakeregfile_64x64.v
../../rtl/macro/fakeregfile_32x46.v
bnq_out_formal.sv
bnq_out_formal_bind.sv
