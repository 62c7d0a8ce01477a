[tasks]
order
gapless
start
exclusive
reach

[options]
~reach: mode prove
reach: mode cover
reach: depth 72
timeout 300

[engines]
~reach: abc pdr
reach: smtbmc bitwuzla

[script]
order: read_slang -D WMEM_ORDER -f wmem.f
gapless: read_slang -D WMEM_GAPLESS -f wmem.f
start: read_slang -D WMEM_START -f wmem.f
exclusive: read_slang -D WMEM_EXCLUSIVE -f wmem.f
reach: read_slang -D WMEM_REACH -f wmem.f
# The bank RAMs are cut points, so their read data is free.
cutpoint -blackbox
hierarchy -top bnq_wmem
prep -top bnq_wmem

[files]
wmem.f
../../rtl/include/bnq_defs.vh
../../rtl/bnq_wmem.v
../../rtl/bnq_ram_sp.v
../../rtl/macro/fakeram7_64x256.v
../../rtl/macro/fakeram7_128x64.v
../../rtl/macro/fakeram7_256x256.v
../../rtl/macro/fakeram7_2048x39.v
../../rtl/macro/fakeregfile_128x64.v
../../rtl/macro/fakeregfile_64x64.v
../../rtl/macro/fakeregfile_32x46.v
bnq_wmem_formal.sv
bnq_wmem_formal_bind.sv
