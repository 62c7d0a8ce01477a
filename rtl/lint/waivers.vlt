`verilator_config

// PADDING
// The last macro column is wider than the word, and its spare read bits are left unconnected on purpose.
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_ram_sp.v" -match "*'ram_rdata_pad'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/bnq_ram_1r1w.v" -match "*'ram_rdata_pad'*"
