# Salween-HN build targets

BUILD ?= build
JOBS ?= 2
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys

DESIGN_F := rtl/shn_top.f
CHECKERS_F := rtl/shn_checkers.f
TB_F := dv/shn_tb.f

.PHONY: all lint elab test coverage scale model formal mutants clean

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

# Random sharing at 200,000 transactions and stream shares over 100,000 cycles (outside CI)
scale:
	@mkdir -p $(BUILD)
	TEST_LIST=dv/scale_tests.txt TEST_TIMEOUT=7200 COVERAGE=0 bash dv/run_tests.sh $(BUILD)/scale

model:
	bash model/run.sh $(BUILD)/model

# Proofs at reduced sizes with SymbiYosys (outside CI)
formal:
	bash formal/run.sh $(BUILD)/formal

mutants:
	bash dv/mutants/run.sh $(BUILD)/mutants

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
PNR_FLOW = $(SYN_FLOW) FLOW_VARIANT=reduced VERILOG_TOP_PARAMS="$(PNR_PARAMS)"
PNR_NETLIST = $(SYN_BUILD)/results/asap7/shn_top/reduced/1_2_yosys.v

.PHONY: synth pnr

# Synthesize the full-size design and time it at both corners
synth:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "synth: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@echo "synth: shn_top at full size, flow synthesis in $(SYN_BUILD)"
	$(SYN_FLOW) FLOW_VARIANT=full synth
	@echo "synth: timing of the netlist at WC and BC"
	@rm -f $(SYN_LOGS)/full/synth_timing.log
	$(SYN_FLOW) FLOW_VARIANT=full RUN_SCRIPT=$(abspath syn/synth_timing.tcl) \
		RUN_LOG_NAME_STEM=synth_timing run > /dev/null
	@awk '/^synth result:/ { print; lines++ } \
		END { if (lines != 4) { print "synth: FAIL, " lines + 0 " of 4 result lines"; exit 1 } }' \
		$(SYN_LOGS)/full/synth_timing.log

# Lay out the reduced design, check the routed result and the netlist's reset
pnr:
	@test -f "$(FLOW_HOME)/Makefile" || { echo "pnr: FLOW_HOME does not hold the OpenROAD flow"; exit 1; }
	@echo "pnr: shn_top at $(PNR_PARAMS), flow to a routed design in $(SYN_BUILD)"
	$(PNR_FLOW) finish
	@echo "pnr: routing and timing checks at WC and BC"
	@rm -f $(SYN_LOGS)/reduced/pnr_check.log
	$(PNR_FLOW) RUN_SCRIPT=$(abspath syn/pnr_check.tcl) RUN_LOG_NAME_STEM=pnr_check run > /dev/null
	@awk '/^pnr result:/ { print; lines++ } \
		/^pnr result: (unrouted nets|router violations) [1-9]/ { failed++ } \
		/^pnr result: (setup|hold) .* -[0-9.]+ ps$$/ { failed++ } \
		END { if (lines != 7 || failed) { print "pnr: FAIL, " lines + 0 " of 7 result lines, " failed + 0 " failed"; exit 1 } }' \
		$(SYN_LOGS)/reduced/pnr_check.log
	@echo "pnr: gate-level reset check of the synthesized netlist in Icarus"
	@models=""; \
	for macro in $$(grep -oE '^ *fake[a-z0-9_]+' $(PNR_NETLIST) | sort -u); do \
		model=$$(ls $(ASAP7_VERILOG)/$$macro.v $(ASAP7_VERILOG)/$$macro.sv 2>/dev/null | head -1); \
		test -n "$$model" || { echo "pnr: no model of $$macro"; exit 1; }; \
		models="$$models $$model"; \
	done; \
	$(IVERILOG) -g2012 -o $(SYN_BUILD)/gate_reset.vvp -s shn_gate_reset_tb syn/shn_gate_reset_tb.sv \
		$(PNR_NETLIST) $(wildcard $(ASAP7_VERILOG)/stdcell/*RVT*.v) $(ASAP7_VERILOG)/stdcell/empty.v $$models
	$(VVP) -n $(SYN_BUILD)/gate_reset.vvp | tee $(SYN_BUILD)/gate_reset.log
	@grep -q '^PASS' $(SYN_BUILD)/gate_reset.log
