--top bnq_out
--blackboxed-module bnq_ram_1r1w
bnq_out.v
bnq_ram_1r1w.v
fakeregfile_128x64.v
fakeregfile_64x64.v
fakeregfile_32x46.v
bnq_out_formal.sv
bnq_out_formal_bind.sv
