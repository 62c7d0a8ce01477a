TC_F := dv/tc/tb.f
# Extra plusargs for a debug run, for example +AXI_TRACE.
TC_PLUSARGS ?=
TC_C := $(sort $(wildcard dv/model/bnq_model*.c)) dv/model/bnq_channel.c dv/tc/bnq_tc_source.c

# PROGRAM
SIM_PROGRAMS += $(TC_F)
TC_PROGRAM := $(call sim_program,$(TC_F),bnq_tc_tb)

$(TC_PROGRAM): $(SIM_SOURCES) $(TC_F) $(wildcard dv/tc/*.sv dv/tc/*.svh dv/tc/*.c)
	$(call sim_program_build,$(TC_F),bnq_tc_tb,$(TC_C))

TOP_TESTS += tc_axi_bursts tc_axi_raw tc_axi_errors tc_axi_rate tc_play_m4 tc_play_m2 tc_play_m1 tc_cmp_clean \
	tc_cmp_rot tc_cmp_loop tc_cmp_slip tc_rst_n tc_rst_dp tc_rst_enable tc_rst_abort tc_rst_abort_m2 \
	tc_rst_abort_m1 tc_regs tc_regs_timed tc_random_start tc_axi_hold_w tc_axi_wrap tc_axi_strobes \
	tc_axi_partial tc_axi_decerr tc_pace_m4 tc_pace_m2 tc_pace_m1 tc_commit_keep tc_commit_rate tc_commit_pending \
	tc_commit_pending_dp tc_cmp_16qam tc_cmp_64qam tc_restart_abort_m1 tc_restart_dp tc_start_landing \
	tc_commit_held_short tc_commit_held_reload tc_tail_abort tc_tail_edge tc_keep_axi_write \
	tc_keep_capture tc_keep_compare tc_keep_axi_partial tc_axi_rst_valid

# AXI SLAVE
tc_axi_bursts:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,101,+TEST=axi_bursts $(TC_PLUSARGS),)

tc_axi_raw:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,104,+TEST=axi_raw $(TC_PLUSARGS),)

tc_axi_errors:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,102,+TEST=axi_errors $(TC_PLUSARGS),)

tc_axi_rate:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,103,+TEST=axi_rate $(TC_PLUSARGS),)

# The master holds each write's data until the read of the same word has returned.
tc_axi_hold_w:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,105,+TEST=axi_hold_w $(TC_PLUSARGS),)

tc_axi_wrap:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,106,+TEST=axi_wrap $(TC_PLUSARGS),)

tc_axi_strobes:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,107,+TEST=axi_strobes $(TC_PLUSARGS),)

# Register bursts that run past TC_SLICE into the rest of the register region.
tc_axi_partial:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,108,+TEST=axi_partial $(TC_PLUSARGS),)

# Bursts from an unmapped address: SLVERR cases, and WRAP bursts from past TC_SLICE into the registers.
tc_axi_decerr:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,109,+TEST=axi_decerr $(TC_PLUSARGS),)

# PLAYBACK AND CAPTURE
tc_play_m4:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,111,+TEST=play_m4 $(TC_PLUSARGS),)

tc_play_m2:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,112,+TEST=play_m2 $(TC_PLUSARGS),)

tc_play_m1:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,113,+TEST=play_m1 $(TC_PLUSARGS),)

# PACE FROM THE ENGINE
# A run in the named mode, then a commit of another mode on the stream ports and a run in that mode.
tc_pace_m4:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,114,+TEST=pace_m4 $(TC_PLUSARGS),)

tc_pace_m2:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,115,+TEST=pace_m2 $(TC_PLUSARGS),)

tc_pace_m1:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,116,+TEST=pace_m1 $(TC_PLUSARGS),)

# COMMITS DURING A RUN
tc_commit_keep:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,161,+TEST=commit_keep $(TC_PLUSARGS),)

tc_commit_rate:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,162,+TEST=commit_rate $(TC_PLUSARGS),)

tc_commit_pending:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,163,+TEST=commit_pending $(TC_PLUSARGS),)

# The same with a datapath reset after the abort in place of beats on the stream ports.
tc_commit_pending_dp:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,164,+TEST=commit_pending +DP_RESET_AFTER_ABORT $(TC_PLUSARGS),)

# A beat on the stream ports in the start cycle that lands a rate change.
tc_start_landing:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,165,+TEST=start_landing $(TC_PLUSARGS),)

# A commit pending at the start that the first played beat cannot land: after
# an open stream of 5 beats, and during the reload that follows a datapath reset.
tc_commit_held_short:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,166,+TEST=commit_held_short $(TC_PLUSARGS),)

tc_commit_held_reload:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,167,+TEST=commit_held_reload $(TC_PLUSARGS),)

# COMPARE
tc_cmp_clean:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,121,+TEST=cmp_clean $(TC_PLUSARGS),)

tc_cmp_rot:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,122,+TEST=cmp_rot $(TC_PLUSARGS),)

tc_cmp_loop:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,123,+TEST=cmp_loop $(TC_PLUSARGS),)

tc_cmp_slip:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,124,+TEST=cmp_slip $(TC_PLUSARGS),)

# RESETS IN MID-RUN
tc_rst_n:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,131,+TEST=rst_n $(TC_PLUSARGS),)

tc_rst_dp:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,132,+TEST=rst_dp $(TC_PLUSARGS),)

tc_rst_enable:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,133,+TEST=rst_enable $(TC_PLUSARGS),)

tc_rst_abort:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,134,+TEST=rst_abort $(TC_PLUSARGS),)

tc_rst_abort_m2:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,135,+TEST=rst_abort_m2 $(TC_PLUSARGS),)

tc_rst_abort_m1:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,136,+TEST=rst_abort_m1 $(TC_PLUSARGS),)

# The start after the aborted runs under a timed read of TC_STATUS, whose lock fields must stay clear.

tc_restart_abort_m1:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,136,+TEST=rst_abort_m1 +TIMED_RESTART $(TC_PLUSARGS),)

tc_restart_dp:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,132,+TEST=rst_dp +TIMED_RESTART $(TC_PLUSARGS),)

# A write with RUN clear and a datapath reset in each cycle of a run's tail,
# and in the cycle in which RUNNING falls.
tc_tail_abort:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,137,+TEST=tail_abort $(TC_PLUSARGS),)

tc_tail_edge:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,138,+TEST=tail_edge $(TC_PLUSARGS),)

# RST_N BETWEEN CLOCK EDGES: during an AXI write burst into the playback memory,
# during a capture run and during a compare run, with both memories read back.
tc_keep_axi_write:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,181,+TEST=keep_axi_write $(TC_PLUSARGS),)

tc_keep_capture:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,182,+TEST=keep_capture $(TC_PLUSARGS),)

tc_keep_compare:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,183,+TEST=keep_compare $(TC_PLUSARGS),)

# A one-byte write whose read-modify-write is cut by rst_n in each cycle after its W handshake.
tc_keep_axi_partial:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,184,+TEST=keep_axi_partial $(TC_PLUSARGS),)

# bvalid and rvalid held high, then rst_n between clock edges.
tc_axi_rst_valid:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,185,+TEST=axi_rst_valid $(TC_PLUSARGS),)

# REGISTERS, STARTS AND REFUSALS
tc_regs:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,141,+TEST=regs $(TC_PLUSARGS),)

# Register writes under a FIXED read of the same word, whose beat that meets the write waits a cycle.
tc_regs_timed:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,142,+TEST=regs_timed $(TC_PLUSARGS),)

# Every flop of the test chip starts from a random value.
tc_random_start:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,151,+TEST=random_start $(TC_PLUSARGS),bnq_tc_top)


# COMPARE OF QAM FORMATS
tc_cmp_16qam:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,171,+TEST=cmp_16qam $(TC_PLUSARGS),)

tc_cmp_64qam:
	$(call sim_test,$@,$(TC_F),$(TC_C),bnq_tc_tb,172,+TEST=cmp_64qam $(TC_PLUSARGS),)

# Every test of this testbench but the random start takes the program.
ifeq ($(SIM_MODE),program)
$(filter-out tc_random_start,$(filter tc_%,$(TOP_TESTS))): $(TC_PROGRAM)
endif
