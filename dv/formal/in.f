--top bnq_in
--blackboxed-module bnq_agc
bnq_in.v
bnq_agc.v
bnq_in_formal.sv
bnq_in_formal_bind.sv
