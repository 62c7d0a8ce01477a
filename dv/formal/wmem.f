--top bnq_wmem
--blackboxed-module bnq_ram_sp
bnq_wmem.v
bnq_ram_sp.v
fakeram7_64x256.v
fakeram7_128x64.v
fakeram7_256x256.v
fakeram7_2048x39.v
fakeregfile_128x64.v
fakeregfile_64x64.v
fakeregfile_32x46.v
bnq_wmem_formal.sv
bnq_wmem_formal_bind.sv
