`verilator_config

// PADDING
// The last macro column is wider than the word, and its spare read bits are left unconnected on purpose.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_ram_sp.v" -match "*'ram_rdata_pad'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_ram_1r1w.v" -match "*'ram_rdata_pad'*"

// SHARED DEFINITIONS
// Every unit includes the whole definitions file and uses only a part of it.
lint_off -rule UNUSEDPARAM -file "*rtl/include/bnq_defs.vh"
lint_off -rule UNUSEDPARAM -file "*rtl/include/bnq_regs.vh"
// Unused include parameters are reported against the including module, so the lines above miss them.
lint_off -rule UNUSEDPARAM -file "*" -match "*not used: 'BNQ_*'"

// REGISTER FILE
// Bits 1:0 of the APB byte address are ignored by the register map.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_csr.v" -match "*'paddr'[1:0]*"
// The packing functions take whole register words and place only their fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_csr.v" -match "*function variable*"

// MIMO AND ADAPTATION
// Each unit receives both whole settings sets and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_mimo.v" -match "*'csr_cfg?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_adapt.v" -match "*'csr_cfg?'*"
// Only lane 0 of each slot feeds the gradient.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_adapt.v" -match "*'mimo_data'[191:48]*"

// INPUT AND OUTPUT
// Each unit receives both whole settings sets and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_in.v" -match "*'csr_cfg?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_out.v" -match "*'csr_cfg?'*"

// WEIGHT BANKS
// Register addresses are word aligned, so the two byte-offset bits reach the bank store unused.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_wmem.v" -match "*'csr_wm_addr'[1:0]*"
// Each unit receives both whole settings sets and reads only its own fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_mlp.v" -match "*'csr_cfg?'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_mlp.v" -match "*'mlp_in_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_mlp.v" -match "*'mlp_emit_cfg'*"

// NETWORK ARRAY
// A tile reads only the bus chunks that some legal shape can route to it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_mlp_tile.v" -match "*'mlp_bus'*"
// Only group 0 of a position can be the output layer, so the 12-bit results of other groups stay unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_mlp_array.v" -match "*'mlp_group_corr'*"

// CARRIER RECOVERY
// Each stage reads only its own fields of the settings set of the slot it holds.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_cpr_*.v" -match "*'*_cfg'*"
// Rounding by 11 bits drops the fraction, and the rotated test points and feedback references fit fewer bits
// than the sum, so the top bits are copies of the sign.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_cpr_*.v" -match "*'sum_re'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_cpr_*.v" -match "*'sum_im'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_cpr_metric.v" -match "*'rot_re'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_cpr_metric.v" -match "*'rot_im'*"
// The phase step is a PH24 value, so only its low 24 bits are kept.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_cpr_fd.v" -match "*'upd1_prop'*"
// The fourth-power detector has no decision input.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_cpr_fd.v" -match "*'src_ref'*"

// RESETS
// The weight store samples the datapath reset as data to abandon a reload, and the units also use it as their reset.
lint_off -rule SYNCASYNCNET -file "*" -match "*csr_dp_rst_n_q*"
// The synchronized reset also holds PREADY and TREADY low as data while it is active.
lint_off -rule SYNCASYNCNET -file "*" -match "*sync_stage_q*"

// CARRIER RECOVERY REQUANTIZATION
// The rounding shift drops the low bits of the sum by design.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_cpr_requant.v" -match "*'requant_half'*"
