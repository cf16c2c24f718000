# Salween-HN build targets

BUILD ?= build
JOBS ?= 2
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

DESIGN_F := rtl/shn_top.f
CHECKERS_F := rtl/shn_checkers.f
TB_F := dv/shn_tb.f

.PHONY: all lint elab test coverage scale model formal mutants mutants_top clean

# Share one compiler cache between the testbench builds of test, mutants and scale
TB_CCACHE_DIR ?= $(if $(shell command -v ccache),$(abspath $(BUILD))/ccache)
export TB_CCACHE_DIR

all: lint elab test

# Lint the shipped build and the build with its checkers
lint:
	@echo "lint: verilator -Wall on $(DESIGN_F)"
	$(VERILATOR) --lint-only -Wall rtl/shn_lint.vlt -f $(DESIGN_F) --top-module shn_top
	@echo "lint: verilator -Wall on $(DESIGN_F) with $(CHECKERS_F)"
	$(VERILATOR) --lint-only -Wall --assert rtl/shn_lint.vlt -f $(DESIGN_F) -f $(CHECKERS_F) --top-module shn_top
	@echo "lint: slang on $(DESIGN_F)"
	$(SLANG) -f $(DESIGN_F) --top shn_top
	@echo "lint: slang on $(DESIGN_F) with $(CHECKERS_F)"
	$(SLANG) -f $(DESIGN_F) -f $(CHECKERS_F) --top shn_top

# Read the whole design in Yosys and refuse latches, loops, undriven and multiply driven nets
# Yosys's slang front end drives an unassigned variable with its default value, so slang's own
# analysis finds undriven variables and ports first.
elab:
	@mkdir -p $(BUILD)/elab
	@echo "elab: slang analysis for unassigned variables and undriven ports"
	$(SLANG) -f $(DESIGN_F) --top shn_top -Wunassigned-variable -Wundriven-port -Werror
	@echo "elab: yosys read_slang, proc, flatten, latch and net checks"
	$(YOSYS) -q -l $(BUILD)/elab/yosys.log -c syn/elab.tcl

# Instrument the top-level testbench for coverage, so that the coverage target reads what test wrote
COVERAGE ?= 1
export COVERAGE

# Unit tests, then the top-level tests
test:
	@mkdir -p $(BUILD)
	bash dv/run_all.sh $(BUILD)/test

# Merge the top-level tests' coverage and check it against the test plan
coverage:
	python3 dv/coverage.py $(BUILD)/test/top $(BUILD)/coverage

# Random sharing at 200,000 transactions, stream shares over 100,000 cycles and the filter unit
# test on ten seeds (outside CI)
# Both parts run even after one fails, and the target fails at the end.
SCALE_SF_SEEDS ?= 1 2 3 4 5 6 7 8 9 10

scale:
	@mkdir -p $(BUILD)
	@failed=""; \
	bash dv/unit/sf/run.sh $(BUILD)/scale_unit_sf $(SCALE_SF_SEEDS) || failed="$$failed unit_sf"; \
	TEST_LIST=dv/scale_tests.txt TEST_TIMEOUT=7200 COVERAGE=0 bash dv/run_tests.sh $(BUILD)/scale \
		|| failed="$$failed top"; \
	if [ -n "$$failed" ]; then echo "scale: FAIL:$$failed"; exit 1; fi; \
	echo "scale: PASS, the filter unit test on seeds $(SCALE_SF_SEEDS) and the scale tests"

model:
	bash model/run.sh $(BUILD)/model

# Proofs at reduced sizes with SymbiYosys (outside CI)
formal:
	bash formal/run.sh $(BUILD)/formal

# Mutant rows caught by unit tests, for the units in dv/mutants/ci_units.txt
mutants:
	MUTANT_ROWS=unit bash dv/mutants/run.sh $(BUILD)/mutants

# Mutant rows caught by top-level tests, each a rebuild of the testbench (outside CI, every release)
MUTANT_TOP_UNITS ?= trk csr common sf dbuf rx snp mem io amo rty
mutants_top:
	MUTANT_ROWS=top bash dv/mutants/run.sh $(BUILD)/mutants_top $(MUTANT_TOP_UNITS)

clean:
	rm -rf $(BUILD)

# Synthesis and layout with the OpenROAD flow, outside the repository
SYN_BUILD ?= $(abspath $(BUILD))/syn
SYN_CORES ?= 2
SYN_FLOW = TMPDIR=/tmp $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(SYN_BUILD) NUM_CORES=$(SYN_CORES)
SYN_LOGS = $(SYN_BUILD)/logs/asap7/shn_top
ASAP7_VERILOG = $(FLOW_HOME)/platforms/asap7/verilog
IVERILOG ?= iverilog
VVP ?= vvp

# Reduced sizes for layout
PNR_PARAMS ?= SETS 64 POOL_VECTORS 64 TRACKERS 32 VICTIMS 16 READ_IDS 16 WRITE_IDS 16

# Smallest sizes for the gate-level tests
# Icarus needs about 10 kB per cell, so the netlist for the gate-level tests is synthesized at
# the smallest sizes that shn_top accepts. The filter's tags assume at least 16 sets, the
# admission counts at least 32 trackers, and the victim buffer one entry per partition.
GATE_PARAMS ?= SETS 16 POOL_VECTORS 4 TRACKERS 32 VICTIMS 4 READ_IDS 2 WRITE_IDS 2 STREAMS 2
GATE_FLOW = $(SYN_FLOW) FLOW_VARIANT=gate VERILOG_TOP_PARAMS="$(GATE_PARAMS)"
GATE_NETLIST = $(SYN_BUILD)/results/asap7/shn_top/gate/1_2_yosys.v
GATE_MEMORY_KB ?= 7000000
GNU_TIME ?= /usr/bin/time

# Units laid out one at a time, smallest first
# The reduced top is too large to route on one machine, so each unit is laid out alone at the
# reduced sizes. A unit with interface ports is laid out through its wrapper syn/UNIT_flat.sv.
PNR_UNITS ?= shn_io shn_csr shn_rty shn_fmp shn_mem shn_rx shn_amo shn_snp shn_dbuf \
	$(PNR_TRK_MODULES) $(PNR_SF_MODULES)

# Modules laid out in place of the tracker and the filter
# At the layout sizes shn_trk has 120,367 cells and shn_sf 216,303 and 176 macros, more than a
# detailed router fits in memory here, so each module that synthesis keeps under them is laid out
# alone. A module without a clock sits between the registers of its wrapper. The logic of
# shn_trk and shn_sf outside these modules is not laid out.
PNR_TRK_MODULES = shn_trk_stash shn_trk_out shn_trk_seq shn_trk_cam shn_trk_admit
PNR_SF_MODULES = shn_sf_decide shn_sf_count shn_sf_match shn_sf_maint_pick shn_sf_row_dec \
	shn_sf_bank
PNR_UNIT ?=
PNR_RUN_UNITS = $(if $(PNR_UNIT),$(PNR_UNIT),$(PNR_UNITS))
PNR_DESIGN = $(if $(wildcard syn/$(PNR_UNIT)_flat.sv),$(PNR_UNIT)_flat,$(PNR_UNIT))

# Sizes of the units laid out at other sizes than PNR_PARAMS
# The atomic unit's RAMs are flops at 32 trackers and macros at 128, where the unit has 60%
# fewer cells. The snoop unit is smallest at the gate-test sizes, with four victim entries.
PNR_PARAMS_shn_amo ?= TRACKERS 128
PNR_PARAMS_shn_snp ?= $(GATE_PARAMS)
PNR_UNIT_PARAMS = $(or $(PNR_PARAMS_$(PNR_UNIT)),$(PNR_PARAMS))

# Clock tree insertion delay of each unit in ps
# The port delays count from a virtual clock with this latency. Each value is at most the
# earliest register's clock latency at BC in the unit's routed tree. shn_mem's is taken from its
# previous routed layout. A unit with no routed layout yet takes the earliest register of its
# global route, scaled by 1.267 as shn_mem's routed tree was, and rounded down to 10 ps.
# shn_snp and shn_rx are laid out on smaller dies than their global routes were measured on, so
# their values are set about 20% lower, to be checked against their new global routes.
PNR_LATENCY_shn_mem ?= 120
PNR_LATENCY_shn_dbuf ?= 80
PNR_LATENCY_shn_snp ?= 80
PNR_LATENCY_shn_rx ?= 100

# Port clock of the tracker and filter modules
# With no latency, the input registers of shn_sf_match's wrapper missed hold by up to 40 ps after
# the clock tree, and the hold repair reached the flow's buffer limit. 50 ps is below the earliest
# register of a small tree, which the global route and the routed check confirm for each module.
PNR_MODULE_LATENCY ?= 50
# shn_trk_stash's global route put its earliest register at 35.8 ps at BC, so it takes 40 ps.
PNR_LATENCY_shn_trk_stash ?= 40
$(foreach module,$(filter-out shn_sf_decide,$(PNR_TRK_MODULES) $(PNR_SF_MODULES)), \
	$(eval PNR_LATENCY_$(module) ?= $(PNR_MODULE_LATENCY)))
PNR_UNIT_LATENCY = $(or $(PNR_LATENCY_$(PNR_UNIT)),0)

# Core utilization and placement density of the units with a smaller die
# The detailed router's memory grows with the die area that it has routed in its first pass, not
# with the cells, so these units are packed more tightly than the configuration's 40%.
PNR_UTILIZATION_shn_rx ?= 60
PNR_DENSITY_shn_rx ?= 0.70
PNR_UTILIZATION_shn_snp ?= 60
PNR_DENSITY_shn_snp ?= 0.70

# Hold margin of the hold repair in ps
# shn_rx's beat RAM takes its read address straight from a flop, and the macro's 50 ps hold time
# left that input at -0.9 ps at BC after the detailed route of a layout repaired with no margin.
PNR_HOLD_MARGIN_shn_rx ?= 10

# Lower utilization of the modules with more ports than a die at 40% has room for on its edges
PNR_UTILIZATION_shn_trk_stash ?= 25
PNR_UTILIZATION_shn_sf_count ?= 15
PNR_UNIT_FLOORPLAN = $(if $(PNR_UTILIZATION_$(PNR_UNIT)),CORE_UTILIZATION=$(PNR_UTILIZATION_$(PNR_UNIT))) \
	$(if $(PNR_DENSITY_$(PNR_UNIT)),PLACE_DENSITY=$(PNR_DENSITY_$(PNR_UNIT)))

PNR_UNIT_DESIGN = DESIGN_NAME=$(PNR_DESIGN) DESIGN_NICKNAME=shn_top \
	VERILOG_TOP_PARAMS="$(PNR_UNIT_PARAMS)" $(PNR_UNIT_FLOORPLAN)
PNR_UNIT_FLOW = $(SYN_FLOW) FLOW_VARIANT=$(PNR_UNIT) $(PNR_UNIT_DESIGN) \
	SHN_CLOCK_LATENCY=$(PNR_UNIT_LATENCY) \
	$(if $(PNR_HOLD_MARGIN_$(PNR_UNIT)),HOLD_SLACK_MARGIN=$(PNR_HOLD_MARGIN_$(PNR_UNIT)))
PNR_UNIT_LOGS = $(SYN_LOGS)/$(PNR_UNIT)

# Clock tree of a unit without hold repair, for its latency
PNR_LATENCY_FLOW = $(SYN_FLOW) FLOW_VARIANT=$(PNR_UNIT)_latency $(PNR_UNIT_DESIGN) \
	SHN_CLOCK_LATENCY=0 SKIP_CTS_REPAIR_TIMING=1
PNR_LATENCY_LOGS = $(SYN_LOGS)/$(PNR_UNIT)_latency

# Gate-level tests with the project's RAM macro models
GATE_TESTS = shn_gate_reset_tb shn_gate_line_tb
GATE_MODELS = syn/shn_gate_rams.sv $(wildcard $(ASAP7_VERILOG)/stdcell/*RVT*.v) \
	$(ASAP7_VERILOG)/stdcell/empty.v

.PHONY: synth pnr pnr_unit pnr_latency pnr_route_latency pnr_netlist

# Synthesize the full-size design and time it at both corners
synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@echo "synth: shn_top at full size, flow synthesis in $(SYN_BUILD)"
	$(SYN_FLOW) FLOW_VARIANT=full synth
	@echo "synth: cells by unit"
	@python3 syn/unit_cells.py $(SYN_BUILD)/reports/asap7/shn_top/full/synth_stat.txt
	@echo "synth: timing of the netlist at WC and BC"
	@rm -f $(SYN_LOGS)/full/synth_timing.log
	$(SYN_FLOW) FLOW_VARIANT=full RUN_SCRIPT=$(abspath syn/synth_timing.tcl) \
		RUN_LOG_NAME_STEM=synth_timing run > /dev/null
	@awk '/^synth result:/ { print; lines++ } \
		END { if (lines != 4) { print "synth: FAIL, " lines + 0 " of 4 result lines"; exit 1 } }' \
		$(SYN_LOGS)/full/synth_timing.log

# Lay out every unit, then test the block's netlist at the gate-test sizes
# Every unit is run even after one fails, and the target fails at the end.
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@failed=""; \
	for unit in $(PNR_RUN_UNITS); do \
		$(MAKE) --no-print-directory pnr_unit PNR_UNIT=$$unit || failed="$$failed $$unit"; \
	done; \
	$(MAKE) --no-print-directory pnr_netlist || failed="$$failed netlist"; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL:$$failed"; exit 1; fi; \
	echo "pnr: PASS, $(PNR_RUN_UNITS) and the netlist checks"

# Lay out one unit and check the routed result
pnr_unit:
	@test -n "$(PNR_UNIT)" || { echo "pnr: no PNR_UNIT given"; exit 1; }
	@echo "pnr: $(PNR_DESIGN) at $(PNR_UNIT_PARAMS), flow to a routed design in $(SYN_BUILD)"
	$(PNR_UNIT_FLOW) finish
	@echo "pnr: $(PNR_UNIT) routing and timing checks at WC and BC"
	@rm -f $(PNR_UNIT_LOGS)/pnr_check.log
	$(PNR_UNIT_FLOW) RUN_SCRIPT=$(abspath syn/pnr_check.tcl) RUN_LOG_NAME_STEM=pnr_check run > /dev/null
	@awk '/^Elapsed time:/ { time = $$3; sub(/\[.*/, "", time); fields = split(time, part, ":"); seconds = 0; \
			for (i = 1; i <= fields; i++) seconds = seconds * 60 + part[i]; total += seconds } \
		/Peak memory:/ { kb = $$NF; sub(/KB\./, "", kb); if (kb + 0 > peak) peak = kb + 0 } \
		END { printf "pnr figures: $(PNR_UNIT) flow time %.0f min, peak memory %.1f GB\n", \
			total / 60, peak / 1048576 }' $(PNR_UNIT_LOGS)/[1-6]_*.log
	@awk '/^pnr result:/ { print "$(PNR_UNIT) " $$0; lines++ } \
		/^pnr result: (unrouted nets|router violations) [1-9]/ { failed++ } \
		/^pnr result: (setup|hold) .* -[0-9.]+ ps$$/ { failed++ } \
		END { if (lines != 7 || failed) { print "pnr: $(PNR_UNIT) FAIL, " lines + 0 " of 7 result lines, " failed + 0 " failed"; exit 1 } }' \
		$(PNR_UNIT_LOGS)/pnr_check.log

# Measure the clock tree insertion delay of one unit
# The unit is placed and its clock tree built with no port latency and no hold repair, in a flow
# variant of its own.
pnr_latency:
	@test -n "$(PNR_UNIT)" || { echo "pnr: no PNR_UNIT given"; exit 1; }
	@echo "pnr: $(PNR_DESIGN) at $(PNR_UNIT_PARAMS), flow to the clock tree in $(SYN_BUILD)"
	$(PNR_LATENCY_FLOW) cts
	@echo "pnr: $(PNR_UNIT) clock tree latency at WC and BC"
	@rm -f $(PNR_LATENCY_LOGS)/clock_latency.log
	$(PNR_LATENCY_FLOW) RUN_SCRIPT=$(abspath syn/clock_latency.tcl) RUN_LOG_NAME_STEM=clock_latency \
		run > /dev/null
	@awk '/^pnr latency:/ { print "$(PNR_UNIT) " $$0; lines++ } \
		END { if (lines != 2) { print "pnr: $(PNR_UNIT) FAIL, " lines + 0 " of 2 latency lines"; exit 1 } }' \
		$(PNR_LATENCY_LOGS)/clock_latency.log

# Measure the clock tree of one unit after global routing
# The unit's own flow is run to its global route with its port latency, and the tree is timed
# with the wires that the global router estimates. pnr_unit goes on from the same global route.
pnr_route_latency:
	@test -n "$(PNR_UNIT)" || { echo "pnr: no PNR_UNIT given"; exit 1; }
	@echo "pnr: $(PNR_DESIGN) at $(PNR_UNIT_PARAMS), flow to the global route in $(SYN_BUILD)"
	$(PNR_UNIT_FLOW) grt
	@echo "pnr: $(PNR_UNIT) clock tree latency after global routing at WC and BC"
	@rm -f $(PNR_UNIT_LOGS)/route_latency.log
	$(PNR_UNIT_FLOW) RUN_SCRIPT=$(abspath syn/route_latency.tcl) RUN_LOG_NAME_STEM=route_latency \
		run > /dev/null
	@awk '/^pnr route latency:/ { print "$(PNR_UNIT) " $$0; lines++ } \
		END { if (lines != 2) { print "pnr: $(PNR_UNIT) FAIL, " lines + 0 " of 2 latency lines"; exit 1 } }' \
		$(PNR_UNIT_LOGS)/route_latency.log

# Synthesize the block at the gate-test sizes and run the gate-level tests in Icarus
# Each test compiles and runs under a memory limit, and the time and peak memory of each step
# are printed as gate figures.
pnr_netlist:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@echo "pnr: shn_top at $(GATE_PARAMS), flow synthesis in $(SYN_BUILD)"
	$(GATE_FLOW) synth
	@test -s $(GATE_NETLIST) || { echo "pnr: FAIL, no netlist at $(GATE_NETLIST)"; exit 1; }
	@echo "pnr: cells by unit of the netlist for the gate-level tests"
	@python3 syn/unit_cells.py $(SYN_BUILD)/reports/asap7/shn_top/gate/synth_stat.txt
	@echo "pnr: gate-level tests of the netlist in Icarus, each within $(GATE_MEMORY_KB) kB"
	@failed=""; \
	for test in $(GATE_TESTS); do \
		log=$(SYN_BUILD)/$$test.log; \
		rm -f $(SYN_BUILD)/$$test.vvp $$log; \
		( ulimit -v $(GATE_MEMORY_KB) && \
			$(GNU_TIME) -f "gate figures: $$test compile %e s, peak memory %M kB" \
				$(IVERILOG) -g2012 -o $(SYN_BUILD)/$$test.vvp -s $$test syn/$$test.sv \
				$(GATE_NETLIST) $(GATE_MODELS) && \
			$(GNU_TIME) -f "gate figures: $$test run %e s, peak memory %M kB" \
				$(VVP) -n $(SYN_BUILD)/$$test.vvp ) > $$log 2>&1; \
		status=$$?; \
		cat $$log; \
		if [ $$status -ne 0 ] || ! grep -q '^PASS' $$log; then failed="$$failed $$test"; fi; \
	done; \
	if [ -n "$$failed" ]; then echo "pnr: FAIL:$$failed"; exit 1; fi; \
	echo "pnr: PASS, $(GATE_TESTS) on the netlist"
