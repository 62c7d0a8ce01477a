# PLACE AND ROUTE
# One unit per call: make pnr PNR_UNIT=bnq_tc_axi. Each unit is synthesized on its own from the
# test-chip file list, which holds every module of both builds.
PNR_UNIT ?= bnq_rst_drain
PNR_FILES ?= $(TEST_CHIP_F)

# Parameters of the unit as NAME=VALUE, for a unit that is instantiated with other values than its
# defaults (make pnr PNR_UNIT=bnq_cpr_fd PNR_PARAMS=DECISION_AIDED=1). Each set has its own folder.
PNR_PARAMS ?=
PNR_EMPTY :=
PNR_SPACE := $(PNR_EMPTY) $(PNR_EMPTY)
PNR_COMMA := ,
# $(call pnr_name,unit,parameters) names the folder of one layout.
pnr_name = $(1)$(subst $(PNR_SPACE),,$(subst =,,$(addprefix _,$(2))))
PNR_NAME = $(call pnr_name,$(PNR_UNIT),$(PNR_PARAMS))

# A unit of a few cells gets a lower utilization, because the taps take most of a tiny core. A unit
# with far more ports than cells gets one that leaves room for its pins on the die edge (bnq_mlp_tile
# has 4,916 ports, which need about 472 um of edge, bnq_adapt_tap at nine taps 7,510 ports, and bnq_adapt
# with both tap sets of the settings 5,569 ports, which need about 535 um).
PNR_UTILIZATION_bnq_rst_sync := 5
PNR_UTILIZATION_bnq_rst_sync_keep := 5
PNR_UTILIZATION_bnq_mlp_tile := 2.5
PNR_UTILIZATION_bnq_csr := 30
PNR_UTILIZATION_bnq_adapt_switch := 25
PNR_UTILIZATION_bnq_adapt_tap := 15
PNR_UTILIZATION_bnq_adapt := 28

# Hold repair works to a margin in ps. A unit whose fast-corner hold slack ended just below zero after
# routing, where clock skew grew after the repair, gets a margin.
PNR_HOLD_MARGIN_bnq_cpr_metric := 10
PNR_HOLD_MARGIN_bnq_cpr_bps := 10
PNR_HOLD_MARGIN_bnq_mlp := 10
PNR_HOLD_MARGIN_bnq_mlp_tile := 10
PNR_HOLD_MARGIN_bnq_adapt_tap := 10
PNR_HOLD_MARGIN_bnq_adapt := 10
# The write data of bnq_tc_cap is selected once, from the port or the capture stage, and drives the
# same pins of all eight memories. The far pins lost at least 14 and 20 ps of hold slack at BC between
# the repair's global-route estimate and the routed layout, so 10 ps is not enough.
PNR_HOLD_MARGIN_bnq_tc_cap := 25

# A unit without a clock port is timed from its inputs to its outputs against a virtual clock of the
# SDC's period, and its equivalence job names no clock.
PNR_UNCLOCKED := bnq_mlp_count

# bnq_mlp_post misses 2.5 ns by 4 ps by the estimate at the default effort, on the add from its
# rounding input port, whose 500 ps input delay stands in for a register of bnq_mlp_array. It meets
# the clock at the higher effort with the same RTL, and in the full builds at the default effort.
PNR_SYNTH_OPTIONS_bnq_mlp_post := $(SYNTH_EFFORT_OPTIONS)

PNR_UTILIZATION := $(or $(PNR_UTILIZATION_$(PNR_UNIT)),40)
PNR_MACRO_HALO := $(or $(PNR_MACRO_HALO_$(PNR_UNIT)),2 2)
PNR_HOLD_MARGIN := $(or $(PNR_HOLD_MARGIN_$(PNR_UNIT)),0)
PNR_CLOCK := $(if $(filter $(PNR_UNIT),$(PNR_UNCLOCKED)),,clk)

PNR_CONFIG := syn/config.mk
PNR_WORK = $(abspath $(BUILD))/pnr/$(PNR_NAME)
PNR_SYNTH_DIR = $(PNR_WORK)/synth
PNR_NETLIST = $(PNR_SYNTH_DIR)/$(PNR_UNIT).v
PNR_RESULTS = $(PNR_WORK)/results/asap7/$(PNR_UNIT)/base
PNR_REPORTS = $(PNR_WORK)/reports/asap7/$(PNR_UNIT)/base
PNR_LOGS = $(PNR_WORK)/logs/asap7/$(PNR_UNIT)/base
PNR_EQ_DIR = $(PNR_WORK)/eq
export PNR_UNIT PNR_WORK PNR_UTILIZATION PNR_MACRO_HALO PNR_HOLD_MARGIN

.PHONY: pnr pnr-synth pnr-layout pnr-check pnr-eq

# The check and the equivalence run both, and either failing fails the target.
pnr:
	$(MAKE) --no-print-directory pnr-synth
	$(MAKE) --no-print-directory pnr-layout
	@status=0; \
	$(MAKE) --no-print-directory pnr-check || status=1; \
	$(MAKE) --no-print-directory pnr-eq || status=1; \
	exit $$status

# The synthesis of the unit must finish with every SDC line applied and the clock met.
pnr-synth:
	@rm -rf $(PNR_SYNTH_DIR) $(PNR_WORK)/check.txt
	@mkdir -p $(PNR_SYNTH_DIR)
	$(call SYNTH,$(PNR_UNIT),$(PNR_FILES),$(SDC),$(PNR_NETLIST),$(PNR_SYNTH_DIR)/stages,$(PNR_PARAMS),$(PNR_SYNTH_OPTIONS_$(PNR_UNIT))) \
		> $(PNR_SYNTH_DIR)/synth.log 2>&1
	$(call SYNTH_LOG_CHECK,$(PNR_SYNTH_DIR)/synth.log,$(PNR_SYNTH_DIR)/synth.txt)

# The layout starts afresh from the netlist of pnr-synth.
pnr-layout:
	@test -s $(PNR_NETLIST) || { echo "no netlist for $(PNR_UNIT), run make pnr-synth"; exit 1; }
	@rm -rf $(PNR_WORK)/results $(PNR_WORK)/reports $(PNR_WORK)/logs $(PNR_WORK)/objects
	@mkdir -p $(PNR_RESULTS)
	cp $(PNR_NETLIST) $(PNR_RESULTS)/1_2_yosys.v
	cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	$(call PNR_RUN,$(PNR_CONFIG),$(PNR_NETLIST),finish,$(PNR_RESULTS)) > $(PNR_WORK)/flow.log 2>&1

pnr-check:
	python3 syn/pnr_check.py $(PNR_NAME) $(PNR_REPORTS) $(PNR_LOGS) $(PNR_SYNTH_DIR)/synth.txt \
		| tee $(PNR_WORK)/check.txt; exit $${PIPESTATUS[0]}

# The routed netlist is compared with the RTL of the unit.
pnr-eq:
	@test -s $(PNR_RESULTS)/6_final.v || { echo "no routed netlist for $(PNR_UNIT)"; exit 1; }
	@rm -rf $(PNR_EQ_DIR)
	@mkdir -p $(PNR_EQ_DIR)/in
	$(call EQ_REF,$(PNR_UNIT),$(PNR_FILES),$(PNR_EQ_DIR)/in/ref.v,$(PNR_PARAMS)) > $(PNR_EQ_DIR)/ref.log 2>&1
	cp $(PNR_RESULTS)/6_final.v $(PNR_EQ_DIR)/in/net.v
	cp -r $(PNR_SYNTH_DIR)/stages $(PNR_EQ_DIR)/in/stages
	$(call EQ_JOB,$(PNR_UNIT),$(PNR_EQ_DIR),$(PNR_CLOCK))
	$(call EQ_RUN,$(PNR_EQ_DIR)) > $(PNR_EQ_DIR)/eq.log 2>&1; \
		status=$$?; echo "equivalence of $(PNR_UNIT): exit $$status" | tee $(PNR_EQ_DIR)/result.txt; \
		exit $$status

# UNIT TABLE
# One row per layout: the unit, then its parameters as NAME=VALUE, joined by commas. The rows follow
# the table of syn/pnr_units.txt, which gives the size of each and its reason.
PNR_ROWS := \
	bnq_rst_sync \
	bnq_rst_sync_keep \
	bnq_rst_drain \
	bnq_tc_ctrl \
	bnq_wmem \
	bnq_tc_play \
	bnq_tc_axi \
	bnq_mon_snap \
	bnq_mon_est \
	bnq_csr \
	bnq_tc_cap \
	bnq_out \
	bnq_mon \
	bnq_in \
	bnq_mimo,LANES=1,TAPS=5 \
	bnq_mimo_lane,TAPS=8 \
	bnq_adapt,TAPS=1 \
	bnq_adapt_queue \
	bnq_adapt_switch \
	bnq_adapt_err \
	bnq_adapt_sing \
	bnq_adapt_tap,TAPS=9 \
	bnq_adapt_grad,TAPS=5 \
	bnq_cpr,PHASES=8,LANES=1 \
	bnq_cpr_angle \
	bnq_cpr_fd \
	bnq_cpr_fd,DECISION_AIDED=1 \
	bnq_cpr_nco \
	bnq_cpr_out \
	bnq_cpr_metric,PHASES=44 \
	bnq_cpr_bps,PHASES=13,LANES=1 \
	bnq_mlp,TILES=5 \
	bnq_mlp,TILES=6 \
	bnq_mlp_count \
	bnq_mlp_post \
	bnq_mlp_tile,TILE=0 \
	bnq_mlp_tile,TILE=3 \
	bnq_mlp_tile,TILE=4 \
	bnq_mlp_tile,TILE=6 \
	bnq_mlp_tile,TILE=13 \
	bnq_mlp_tile,TILE=23 \
	bnq_mlp_tile,TILE=32 \
	bnq_mlp_tile,TILE=41 \
	bnq_mlp_tile,TILE=52 \
	bnq_mlp_tile,TILE=67 \
	bnq_mlp_tile,TILE=89 \
	bnq_mlp_tile,TILE=95 \
	bnq_mlp_window \
	bnq_mlp_array,TILES=6 \
	bnq_mlp_array,TILES=7

# $(call pnr_row_unit,row) and $(call pnr_row_params,row)
pnr_row_words = $(subst $(PNR_COMMA), ,$(1))
pnr_row_unit = $(firstword $(call pnr_row_words,$(1)))
pnr_row_params = $(wordlist 2,$(words $(call pnr_row_words,$(1))),$(call pnr_row_words,$(1)))
PNR_TABLE_UNITS := $(sort $(foreach row,$(PNR_ROWS),$(call pnr_row_unit,$(row))))

# EVERY ROW
# make pnr-all lays out every row of the table, or with PNR_ONLY the rows of the units named there,
# PNR_JOBS rows at a time. A layout can take several GB, so one runs at a time by default. A failing
# row does not stop the others, and the summary lists each row with its figures.
PNR_ONLY ?=
PNR_JOBS ?= 1
PNR_ALL_DIR = $(BUILD)/pnr-all
PNR_SELECTED = $(if $(strip $(PNR_ONLY)),$(foreach row,$(PNR_ROWS),$(if $(filter $(call pnr_row_unit,$(row)),$(PNR_ONLY)),$(row))),$(PNR_ROWS))
PNR_INDEXES = $(shell seq $(words $(PNR_SELECTED)))

.PHONY: pnr-all pnr-rows
pnr-all:
	@test -z "$(filter-out $(PNR_TABLE_UNITS),$(PNR_ONLY))" || \
		{ echo "PNR_ONLY names units outside the unit table: $(filter-out $(PNR_TABLE_UNITS),$(PNR_ONLY))"; exit 1; }
	@test -n "$(strip $(PNR_SELECTED))" || { echo "no row of the unit table is selected"; exit 1; }
	@rm -rf $(PNR_ALL_DIR) && mkdir -p $(PNR_ALL_DIR)
	@$(MAKE) --no-print-directory -j$(PNR_JOBS) $(addprefix pnr-row-,$(PNR_INDEXES))
	@python3 syn/pnr_summary.py $(PNR_ALL_DIR) $(abspath $(BUILD))/pnr $(words $(PNR_ROWS)) \
		$(words $(PNR_SELECTED)) $(PNR_JOBS) $(PNR_ONLY) | tee $(PNR_ALL_DIR)/summary.txt; exit $${PIPESTATUS[0]}

# The rows that pnr-all would lay out, with their folders.
pnr-rows:
	@$(foreach row,$(PNR_SELECTED),echo "$(call pnr_name,$(call pnr_row_unit,$(row)),$(call pnr_row_params,$(row)))";)

# One row, by its place in the selection. Its own layouts run one step at a time, whatever PNR_JOBS
# is, and the row records the exit status of make pnr for the summary.
pnr_row = $(word $*,$(PNR_SELECTED))
pnr_row_name = $(call pnr_name,$(call pnr_row_unit,$(pnr_row)),$(call pnr_row_params,$(pnr_row)))
pnr-row-%:
	@rm -rf $(abspath $(BUILD))/pnr/$(pnr_row_name)
	@echo "layout $(pnr_row_name)"
	@$(MAKE) --no-print-directory -j1 pnr PNR_UNIT=$(call pnr_row_unit,$(pnr_row)) \
		PNR_PARAMS='$(call pnr_row_params,$(pnr_row))' > $(PNR_ALL_DIR)/$(pnr_row_name).log 2>&1; \
		printf '%s\n' "$$?" "$(pnr_row_name)" "$(call pnr_row_unit,$(pnr_row))" \
		"$(call pnr_row_params,$(pnr_row))" > $(PNR_ALL_DIR)/$*.row

include dv/gate/gate.mk
