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
// CTRL.ENABLE reaches the input through csr_input_open_next and the ready flop of the drain unit, so
// the register file's own ENABLE output has no load in the engine.
lint_off -rule PINCONNECTEMPTY -file "*rtl/bnq_top.v" -match "*'csr_enable'*"
// Bits 1:0 of the APB byte address are ignored by the register map.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_csr_apb.v" -match "*'paddr'[1:0]*"
// The packing functions take whole register words and place only their fields.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_csr_regs.v" -match "*function variable*"
// The epoch control reads only the network fields of the two settings sets.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_csr_epoch.v" -match "*'csr_cfg?'*"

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
// The layer settings are decoded from the next shape, and the window length is not one of them.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_mlp_array.v" -match "*'mlp_shape_next'[3:0]*"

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
lint_off -rule SYNCASYNCNET -file "*" -match "*drain_dp_rst_n_q*"
// The reset synchronizer shifts its own stages as data and resets the units from the last one.
lint_off -rule SYNCASYNCNET -file "*" -match "*sync_stage_q*"

// MONITOR
// The estimator reads only the slicing fields of each settings set.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_mon_est.v" -match "*'cfg'*"
// The SNR of every legal setting fits 16 bits, so the sign copies above them are not read.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_mon_est.v" -match "*'snr_full'*"

// CARRIER RECOVERY REQUANTIZATION
// The rounding shift drops the low bits of the sum by design, and the feedback references, which fit 12 bits,
// also leave its top bits unread.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_cpr_round.v" -match "*'round_half'*"

// TEST-CHIP REGISTERS
// The register port carries 8-byte aligned word addresses.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_tc_ctrl.v" -match "*'tc_reg_addr'[2:0]*"
// Bytes 2 and 3 of TC_CTRL and TC_SKIP and the top bytes of TC_LEN hold no field, so their strobes
// have no effect.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_tc_ctrl.v" -match "*'tc_reg_wstrb'[7:6,3:2]*"
// Bits 1:0 of TC_SKIP are ignored, so a window is a whole number of beats.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_tc_cap.v" -match "*'tc_skip'[1:0]*"

// TEST-CHIP AXI SLAVE
// The burst length marks the last write beat, and wlast is checked by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_tc_axi.v" -match "*'s_axi_wlast'*"
