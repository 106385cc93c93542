SHELL := /bin/bash
.SHELLFLAGS := -eu -o pipefail -c
.DEFAULT_GOAL := help

BUILD ?= build
JOBS ?= $(shell nproc)
BUILD_JOBS ?= 4
VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
PYTHON ?= python3
VERIBLE_FORMAT ?= verible-verilog-format

TOP_FILES := rtl/asd_top.f
LINT_UNITS := rtl/lint_units.list
SHIPPED_NUM_PE := 24 1
SV_SOURCES = $(shell find rtl dv -name '*.sv' | sort)
# Absolute paths of the files that synthesis reads from a file list
SYNTHESIZED = $(PYTHON) syn/synth_files.py

# COMPILER CACHE
# Every Verilator build compiles the same run-time library, and several tests build the same
# model, so C++ objects are cached for the whole run when ccache is installed. The cache lives
# in the build folder, which a clean clone starts without.
ifneq ($(shell command -v ccache 2> /dev/null),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

.PHONY: help lint elab test coverage mutants accuracy formal format format-check syn-unit synth \
  synth-unit synth-report gate gate-netlist pnr pnr-unit pnr-retime pnr-floorplan pnr-report

help:
	@echo "targets: lint elab test coverage formal mutants unit-<name> accuracy format format-check syn-unit UNIT=<module> FILES=<list> [HIERARCHICAL=1] [PARAMS=...] [RUN=<name>] synth synth-unit UNIT=<module> synth-report gate [GATE_ONLY=<modules>] [GATE_TEST=<test>] gate-netlist UNIT=<module> pnr pnr-unit UNIT=<run> pnr-retime UNIT=<run> pnr-floorplan UNIT=<run> pnr-report"

# LINT
# Each line of the units list is '<top> <file list> [PARAMETER=value ...]'.
lint:
	@failed=0; linted=0; \
	lint_one() { \
	  local label="$$1" top="$$2" files="$$3"; shift 3; \
	  local verilator_params=() slang_params=(); \
	  for assignment in "$$@"; do \
	    verilator_params+=("-G$$assignment"); slang_params+=(-G "$$assignment"); \
	  done; \
	  if [ ! -f "$$files" ]; then echo "lint $$label: file list $$files missing FAIL"; return 1; fi; \
	  if $(VERILATOR) --lint-only -Wall --top-module "$$top" -f "$$files" \
	      "$${verilator_params[@]}" > $(BUILD)/lint/verilator.log 2>&1; then \
	    echo "lint $$label: verilator PASS"; \
	  else \
	    echo "lint $$label: verilator FAIL"; grep -E '^%' $(BUILD)/lint/verilator.log || true; return 1; \
	  fi; \
	  if $(SLANG) --top "$$top" -f "$$files" "$${slang_params[@]}" > $(BUILD)/lint/slang.log 2>&1 \
	      && ! grep -q 'warning:' $(BUILD)/lint/slang.log; then \
	    echo "lint $$label: slang PASS"; \
	  else \
	    echo "lint $$label: slang FAIL"; grep -E 'error|warning' $(BUILD)/lint/slang.log || true; return 1; \
	  fi; \
	}; \
	mkdir -p $(BUILD)/lint; \
	if [ -f rtl/asd_top.sv ]; then \
	  for pes in $(SHIPPED_NUM_PE); do \
	    lint_one "asd_top NUM_PE=$$pes" asd_top $(TOP_FILES) NUM_PE=$$pes || failed=$$((failed + 1)); \
	    linted=$$((linted + 1)); \
	  done; \
	else \
	  echo "lint: rtl/asd_top.sv does not exist yet, linting the units only"; \
	fi; \
	while read -r top files params; do \
	  case "$$top" in ''|\#*) continue ;; esac; \
	  lint_one "$$top $$files$${params:+ $$params}" "$$top" "$$files" $$params || failed=$$((failed + 1)); \
	  linted=$$((linted + 1)); \
	done < $(LINT_UNITS); \
	if [ $$linted -eq 0 ]; then echo "lint: nothing to lint FAIL"; exit 1; fi; \
	echo "lint: $$linted builds, $$failed failed"; \
	[ $$failed -eq 0 ]

# ELABORATION CHECKS
# Checkers and binds are left out because Yosys does not take concurrent assertions. The top
# level is flattened at the reduced NUM_PE, because the full-size flat netlist does not fit
# in memory. A second run at the full NUM_PE keeps the hierarchy, so latches, undriven and
# multiply driven nets are checked at full size. It leaves the search PE as a black box because
# read_slang makes one module per instance and 24 PE copies take over 15 minutes. The PE has
# no NUM_PE parameter, so its one copy in the flat run stands for all of them. Combinational
# loops that cross module ports are found by the flat run only.
ELAB_NUM_PE ?= 1
ELAB_FULL_NUM_PE ?= 24
ELAB_FULL_BLACKBOX ?= asd_pe
elab:
	@failed=0; count=0; \
	elab_one() { \
	  local name="$$1" top="$$2" files="$$3" hierarchy="$$4" blackbox="$$5"; shift 5; \
	  local dir=$(BUILD)/elab/$$name; \
	  if [ ! -f "$$files" ]; then echo "elab $$name: file list $$files missing FAIL"; return 1; fi; \
	  mkdir -p $$dir; \
	  grep -v -E '^\s*(rtl/chk/|dv/bind/)' "$$files" > $$dir/files.f; \
	  ELAB_TOP="$$top" ELAB_LABEL="$$name" ELAB_FILES=$$dir/files.f ELAB_PARAMS="$$*" \
	    ELAB_HIERARCHY="$$hierarchy" ELAB_BLACKBOX="$$blackbox" ELAB_LOG_DIR=$$dir \
	    $(YOSYS) -q -l $$dir/yosys.log -c syn/elab.tcl || { echo "elab $$name: FAIL, see $$dir/yosys.log"; return 1; }; \
	}; \
	if [ -f rtl/asd_top.sv ]; then \
	  elab_one asd_top asd_top $(TOP_FILES) flat "" NUM_PE=$(ELAB_NUM_PE) || failed=$$((failed + 1)); \
	  elab_one asd_top_pe$(ELAB_FULL_NUM_PE) asd_top $(TOP_FILES) keep "$(ELAB_FULL_BLACKBOX)" \
	    NUM_PE=$(ELAB_FULL_NUM_PE) || failed=$$((failed + 1)); \
	  count=2; \
	else \
	  echo "elab: rtl/asd_top.sv does not exist yet, elaborating the units"; \
	  while read -r top files params; do \
	    case "$$top" in ''|\#*) continue ;; esac; \
	    count=$$((count + 1)); \
	    elab_one "$$count-$$top" "$$top" "$$files" flat "" $$params || failed=$$((failed + 1)); \
	  done < $(LINT_UNITS); \
	fi; \
	if [ $$count -eq 0 ]; then echo "elab: nothing to elaborate FAIL"; exit 1; fi; \
	echo "elab: $$count designs, $$failed failed"; \
	[ $$failed -eq 0 ]

# TESTS
test:
	$(PYTHON) dv/run_tests.py -j $(JOBS)

# COVERAGE
# The whole suite runs once with instrumented builds and also decides pass or fail. The
# per-test limit also covers the wait for the shared top-level build, which is slower with
# coverage.
COVERAGE_TEST_TIMEOUT ?= 3600
coverage:
	@rm -rf $(BUILD)/coverage; status=0; \
	COVERAGE=1 $(PYTHON) dv/run_tests.py -j $(JOBS) -t $(COVERAGE_TEST_TIMEOUT) || status=$$?; \
	$(PYTHON) dv/coverage.py || status=1; \
	exit $$status

# MUTANTS
# Each row of the table is applied to its own copy of rtl/ and run against its test.
MUTANT_TABLE ?= dv/mutants/table.tsv
mutants:
	$(PYTHON) dv/mutants/run.py --table $(MUTANT_TABLE) -j $(JOBS)

# UNIT TESTS
# Most unit testbenches simulate for a few seconds, so their C++ is compiled without
# optimization, which saves more build time than the simulation loses. The units listed here
# simulate for longer and take -O1, which builds faster than Verilator's default -Os and runs
# at least as fast.
# A second run of one testbench, such as the PE with other vectors, sets UNIT_RUN to a folder
# of its own and UNIT_PLUSARGS in place of the unit's plusargs file, so that it is built, run
# and judged like the first.
UNIT_LONG_SIMULATION := pe_array re_ingest regs_saturate timing
UNIT_RUN ?=
UNIT_PLUSARGS ?=
unit-%:
	@dir=$(BUILD)/unit/$(or $(UNIT_RUN),$*); mkdir -p $$dir; \
	test -f dv/unit/$*/files.f || { echo "unit-$*: dv/unit/$*/files.f missing"; exit 1; }; \
	$(VERILATOR) --binary --timing --assert -Wall --x-assign unique --x-initial unique \
	  -MAKEFLAGS OPT_FAST=$(if $(filter $*,$(UNIT_LONG_SIMULATION)),-O1,-O0) \
	  $${EXTRA_VERILATOR_FLAGS:-} -f dv/unit/$*/files.f --top-module tb_$* -Mdir $$dir -j $(BUILD_JOBS) \
	  > $$dir/build.log 2>&1 || { grep -E '^%' $$dir/build.log | head -40; echo "unit-$*: build FAIL"; exit 1; }; \
	plusargs="$(UNIT_PLUSARGS)"; \
	if [ -z "$$plusargs" ] && [ -f dv/unit/$*/plusargs ]; then plusargs=$$(grep -v '^#' dv/unit/$*/plusargs | tr '\n' ' '); fi; \
	if [ -n "$${COVERAGE_DIR:-}" ]; then plusargs+=" +verilator+coverage+file+$$COVERAGE_DIR/unit-$*.dat"; fi; \
	status=0; \
	$$dir/Vtb_$* +verilator+rand+reset+2 +verilator+seed+1 $$plusargs > $$dir/sim.log 2>&1 || status=$$?; \
	tail -20 $$dir/sim.log; \
	if [ $$status -ne 0 ]; then echo "unit-$*: simulation exit $$status FAIL"; exit 1; fi; \
	last=$$(grep -v -E '^- |^\s*$$' $$dir/sim.log | tail -1 || true); \
	if grep -q -E '%Error|%Fatal|%Warning|Assertion failed|^Error|^ERROR' $$dir/sim.log; then \
	  echo "unit-$*: error line in log FAIL"; exit 1; fi; \
	if ! [[ "$$last" =~ ^TEST\ PASSED\ \(([0-9]+)\ checks\)$$ ]] || [ "$${BASH_REMATCH[1]}" -eq 0 ]; then \
	  echo "unit-$*: no closing TEST PASSED line FAIL"; exit 1; fi; \
	echo "unit-$*: PASS"

# ACCURACY
accuracy:
	$(PYTHON) dv/tb/run_accuracy.py

# PROOFS
# Each harness has a bounded proof of every property, a cover run that shows the harness
# reaches its corner states, and an unbounded proof of the properties that abc pdr closes.
# The dispatcher's budget window properties are bounded in a task of their own.
FORMAL_PROOFS := dispatch egress
FORMAL_TASKS := prove reach unbounded
FORMAL_RUNS := $(foreach proof,$(FORMAL_PROOFS),$(foreach task,$(FORMAL_TASKS),formal-$(proof)-$(task))) \
  formal-dispatch-window

formal:
	@command -v sby > /dev/null || { echo "formal: sby is not on the PATH FAIL"; exit 1; }
	@$(MAKE) --no-print-directory -k -j $(JOBS) $(FORMAL_RUNS) || { echo "formal: FAIL"; exit 1; }
	@echo "formal: $(words $(FORMAL_RUNS)) runs PASS"

formal-%:
	@proof=$(word 1,$(subst -, ,$*)); task=$(word 2,$(subst -, ,$*)); \
	work=$(abspath $(BUILD))/formal/$*; rm -rf $$work; mkdir -p $(BUILD)/formal; start=$$(date +%s); \
	(cd formal/$$proof && sby -f -d $$work $$proof.sby $$task) > $$work.log 2>&1 || true; \
	seconds=$$(( $$(date +%s) - start )); \
	if grep -q 'DONE (PASS, rc=0)' $$work.log; then \
	  echo "formal $$proof $$task: PASS ($$seconds s)"; \
	else \
	  tail -20 $$work.log; echo "formal $$proof $$task: FAIL ($$seconds s), log $$work.log"; exit 1; \
	fi

# FORMATTING
format:
	$(VERIBLE_FORMAT) --inplace $(SV_SOURCES)

format-check:
	$(VERIBLE_FORMAT) --verify --inplace $(SV_SOURCES)

# UNIT SYNTHESIS
# make syn-unit UNIT=<module> FILES=<file list> [HIERARCHICAL=1] [PARAMS="NAME=value ..."]
#   [RUN=<name>]
# The flow stops after the first floorplan step, whose timing report is all that is read. PARAMS
# sets parameters of the top module, and RUN names the work folder when one module is run at
# several settings.
PARAMS ?=
RUN ?=
SYN_WORK = $(abspath $(BUILD))/syn/$(or $(RUN),$(UNIT))
syn-unit:
	@test -n "$(UNIT)" -a -f "$(FILES)" || { echo "usage: make syn-unit UNIT=<module> FILES=<file list>"; exit 1; }
	@test -n "$$FLOW_HOME" -a -d "$$FLOW_HOME" || { echo "syn-unit: FLOW_HOME is not set FAIL"; exit 1; }
	@mkdir -p $(SYN_WORK)
	@files=$$($(SYNTHESIZED) $(FILES)); \
	$(MAKE) --no-print-directory -C $$FLOW_HOME DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(SYN_WORK) SYN_UNIT=$(UNIT) SYN_DIR=$(CURDIR)/syn SYN_VERILOG_FILES="$$files" \
	  SYN_HIERARCHICAL=$(HIERARCHICAL) SYN_TOP_PARAMS="$(subst =, ,$(PARAMS))" NUM_CORES=$(JOBS) $(SYN_WORK)/results/asap7/$(UNIT)/base/2_1_floorplan.odb > $(SYN_WORK)/flow.log 2>&1 || { tail -30 $(SYN_WORK)/flow.log; echo "syn-unit $(UNIT): flow FAIL"; exit 1; }
	@$(PYTHON) syn/report.py $(SYN_WORK) $(UNIT)

# FULL-SIZE SYNTHESIS
# The design is built bottom-up because the flat netlist at NUM_PE = 24 does not fit in memory.
# Every line of syn/units.list is one run to the first floorplan step. A module that another
# line reads as a black box also gets a slow-corner Liberty model and an abstract LEF written
# from that floorplan, so the top level times every path between units.
SYNTH_HOME = $(abspath $(BUILD))/synth
SYNTH_UNITS := syn/units.list

synth:
	@for unit in $$(awk '$$1 !~ /^#/ {print $$1}' $(SYNTH_UNITS)); do \
	  $(MAKE) --no-print-directory synth-unit UNIT=$$unit || exit 1; \
	done
	@$(MAKE) --no-print-directory synth-report

synth-unit:
	@test -n "$$FLOW_HOME" -a -d "$$FLOW_HOME" || { echo "synth-unit: FLOW_HOME is not set FAIL"; exit 1; }
	@line=$$(awk -v unit="$(UNIT)" '$$1 == unit' $(SYNTH_UNITS)); \
	test -n "$$line" || { echo "synth-unit: '$(UNIT)' is not a line of $(SYNTH_UNITS) FAIL"; exit 1; }; \
	read -r unit files fields <<< "$$line"; \
	blackboxes=; hierarchical=0; \
	for field in $$fields; do \
	  case $$field in \
	    +hierarchical) hierarchical=1 ;; \
	    +*) echo "synth-unit $$unit: unknown option $$field FAIL"; exit 1 ;; \
	    *) blackboxes="$${blackboxes:+$$blackboxes }$$field" ;; \
	  esac; \
	done; \
	test -f "$$files" || { echo "synth-unit $$unit: file list $$files missing FAIL"; exit 1; }; \
	for box in $$blackboxes; do \
	  model=$(SYNTH_HOME)/$$box/results/asap7/$$box/base/$$box; \
	  for view in _WC.lib .lef; do \
	    test -f $$model$$view || { echo "synth-unit $$unit: model $$box$$view missing, run synth-unit UNIT=$$box first FAIL"; exit 1; }; \
	  done; \
	done; \
	boxed=$$(awk -v unit="$$unit" '$$1 !~ /^#/ { for (i = 3; i <= NF; i++) if ($$i == unit) print unit }' $(SYNTH_UNITS)); \
	work=$(SYNTH_HOME)/$$unit; mkdir -p $$work; \
	verilog=$$($(SYNTHESIZED) $$files); \
	flow=($(MAKE) --no-print-directory -C $$FLOW_HOME DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$$work SYN_UNIT=$$unit SYN_DIR=$(CURDIR)/syn SYN_VERILOG_FILES="$$verilog" \
	  SYN_BLACKBOXES="$$blackboxes" SYN_HIERARCHICAL=$$hierarchical SYN_MODEL_HOME=$(SYNTH_HOME) \
	  NUM_CORES=$(JOBS)); \
	echo "synth-unit $$unit: synthesis and floorplan, log in $$work/flow.log"; \
	"$${flow[@]}" $$work/results/asap7/$$unit/base/2_1_floorplan.odb > $$work/flow.log 2>&1 \
	  || { tail -30 $$work/flow.log; echo "synth-unit $$unit: flow FAIL"; exit 1; }; \
	if [ -n "$$boxed" ]; then \
	  echo "synth-unit $$unit: timing model"; \
	  "$${flow[@]}" do-generate_abstract ABSTRACT_SOURCE=2_1_floorplan >> $$work/flow.log 2>&1 \
	    || { tail -30 $$work/flow.log; echo "synth-unit $$unit: timing model FAIL"; exit 1; }; \
	fi; \
	$(PYTHON) syn/report.py --synth $(SYNTH_HOME) $(SYNTH_UNITS) $$unit

synth-report:
	@$(PYTHON) syn/report.py --synth $(SYNTH_HOME) $(SYNTH_UNITS)

# GATE-LEVEL CHECK
# Each line of the gate units list is synthesized with the unit synthesis set-up and the flow
# stops at its Yosys netlist. The top test then runs on the netlists, and every netlist leaves
# reset from unknown flop state in Icarus.
GATE_HOME = $(abspath $(BUILD))/gate
# GATE_ONLY picks some units for a rerun, and the others are then reported as not run. GATE_TEST
# runs another one-PE top test on the netlists.
GATE_UNITS := dv/gate/units.list
GATE_ONLY ?=
GATE_TEST ?= top_one_pe

gate:
	@$(PYTHON) dv/gate/run_gate.py --units $(GATE_UNITS) --jobs $(BUILD_JOBS) --test $(GATE_TEST) \
	  $(foreach unit,$(GATE_ONLY),--only $(unit))

gate-netlist:
	@test -n "$$FLOW_HOME" -a -d "$$FLOW_HOME" || { echo "gate-netlist: FLOW_HOME is not set FAIL"; exit 1; }
	@line=$$(awk -v unit="$(UNIT)" '$$1 == unit' $(GATE_UNITS)); \
	test -n "$$line" || { echo "gate-netlist: '$(UNIT)' is not a line of $(GATE_UNITS) FAIL"; exit 1; }; \
	read -r unit files fields <<< "$$line"; \
	params=; hierarchical=0; \
	for field in $$fields; do \
	  case $$field in \
	    +hierarchical) hierarchical=1 ;; \
	    *=*) params="$${params:+$$params }$${field%%=*} $${field#*=}" ;; \
	    *) echo "gate-netlist $$unit: unknown field $$field FAIL"; exit 1 ;; \
	  esac; \
	done; \
	test -f "$$files" || { echo "gate-netlist $$unit: file list $$files missing FAIL"; exit 1; }; \
	work=$(GATE_HOME)/$$unit; mkdir -p $$work; \
	verilog=$$($(SYNTHESIZED) $$files); \
	$(MAKE) --no-print-directory -C $$FLOW_HOME DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$$work SYN_UNIT=$$unit SYN_DIR=$(CURDIR)/syn SYN_VERILOG_FILES="$$verilog" \
	  SYN_HIERARCHICAL=$$hierarchical VERILOG_TOP_PARAMS="$$params" NUM_CORES=$(BUILD_JOBS) \
	  $$work/results/asap7/$$unit/base/1_2_yosys.v > $$work/flow.log 2>&1 \
	  || { tail -30 $$work/flow.log; echo "gate-netlist $$unit: flow FAIL"; exit 1; }; \
	echo "gate-netlist $$unit: $$work/results/asap7/$$unit/base/1_2_yosys.v"

# PLACE AND ROUTE
# Every line of syn/pnr.list is one layout through detailed route and the final report, from
# the config and SDC of synthesis with SYN_STAGE=pnr. make pnr goes on past a failed run so that
# the report lists every run.
PNR_HOME = $(abspath $(BUILD))/pnr
PNR_RUNS := syn/pnr.list
PNR_CORES ?= 4

# make pnr starts the lines in list order through syn/pnr_queue.py, up to PNR_JOBS layouts at
# once on PNR_CORES cores each, while the peaks in syn/pnr_memory.list of the running layouts add
# up to at most PNR_MEMORY GB. A line above that budget runs alone, and PNR_JOBS=1 runs one
# layout at a time. PNR_ONLY="<run> ..." lays out only the named lines, and the report still
# covers every line. Each layout logs to build/pnr/<run>.log. The report is skipped when the
# queue did not get through the list (a table that does not match the list, or Ctrl-C).
PNR_JOBS ?= 2
PNR_MEMORY ?= 20
PNR_ONLY ?=
PNR_PEAKS := syn/pnr_memory.list

pnr:
	@queue=0; report=0; \
	$(PYTHON) syn/pnr_queue.py --make "$(MAKE)" --jobs $(PNR_JOBS) --cores $(PNR_CORES) \
	  --memory $(PNR_MEMORY) --logs $(PNR_HOME) $(PNR_RUNS) $(PNR_PEAKS) $(PNR_ONLY) || queue=$$?; \
	test $$queue -le 1 || exit $$queue; \
	$(MAKE) --no-print-directory pnr-report || report=1; \
	test $$queue -eq 0 -a $$report -eq 0

pnr-unit:
	@test -n "$$FLOW_HOME" -a -d "$$FLOW_HOME" || { echo "pnr-unit: FLOW_HOME is not set FAIL"; exit 1; }
	@line=$$(awk -v run="$(UNIT)" '$$1 == run' $(PNR_RUNS)); \
	test -n "$$line" || { echo "pnr-unit: '$(UNIT)' is not a line of $(PNR_RUNS) FAIL"; exit 1; }; \
	read -r run module files params <<< "$$line"; \
	test -f "$$files" || { echo "pnr-unit $$run: file list $$files missing FAIL"; exit 1; }; \
	work=$(PNR_HOME)/$$run; rm -rf $$work; mkdir -p $$work; \
	verilog=$$($(PYTHON) syn/pnr_report.py --stamp $(PNR_HOME) $(PNR_RUNS) $$run) \
	  || { echo "$$verilog"; exit 1; }; \
	echo "pnr-unit $$run: layout, log in $$work/flow.log"; \
	$(MAKE) --no-print-directory -C $$FLOW_HOME DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$$work SYN_UNIT=$$module SYN_DIR=$(CURDIR)/syn SYN_VERILOG_FILES="$$verilog" \
	  SYN_TOP_PARAMS="$$(tr '=' ' ' <<< "$$params")" SYN_STAGE=pnr PNR_RUN=$$run NUM_CORES=$(PNR_CORES) \
	  $$work/logs/asap7/$$module/base/6_report.log > $$work/flow.log 2>&1 \
	  || { tail -30 $$work/flow.log; echo "pnr-unit $$run: flow FAIL"; exit 1; }; \
	$(PYTHON) syn/pnr_report.py $(PNR_HOME) $(PNR_RUNS) $$run

# A finished run is timed again with the SDC of the repository. The flow's own checks are kept
# beside the new ones as 6_checks_flow.rpt.
pnr-retime:
	@test -n "$$FLOW_HOME" -a -d "$$FLOW_HOME" || { echo "pnr-retime: FLOW_HOME is not set FAIL"; exit 1; }
	@line=$$(awk -v run="$(UNIT)" '$$1 == run' $(PNR_RUNS)); \
	test -n "$$line" || { echo "pnr-retime: '$(UNIT)' is not a line of $(PNR_RUNS) FAIL"; exit 1; }; \
	read -r run module files params <<< "$$line"; \
	work=$(PNR_HOME)/$$run; reports=$$work/reports/asap7/$$module/base; \
	test -f $$work/results/asap7/$$module/base/6_final.spef || { echo "pnr-retime $$run: no finished layout FAIL"; exit 1; }; \
	test -f $$reports/6_checks_flow.rpt || cp $$reports/6_checks.rpt $$reports/6_checks_flow.rpt; \
	rm -f $$reports/6_checks.rpt; \
	verilog=$$($(SYNTHESIZED) $$files); \
	$(MAKE) --no-print-directory -C $$FLOW_HOME DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$$work SYN_UNIT=$$module SYN_DIR=$(CURDIR)/syn SYN_VERILOG_FILES="$$verilog" \
	  SYN_TOP_PARAMS="$$(tr '=' ' ' <<< "$$params")" SYN_STAGE=pnr PNR_RUN=$$run NUM_CORES=1 \
	  RUN_SCRIPT=$(CURDIR)/syn/pnr_retime.tcl RUN_LOG_NAME_STEM=6_retime run > $$work/retime.log 2>&1 \
	  || { tail -30 $$work/retime.log; echo "pnr-retime $$run: FAIL"; exit 1; }; \
	$(PYTHON) syn/pnr_report.py $(PNR_HOME) $(PNR_RUNS) $$run

# A run's floorplan alone, through macro placement, the tap cells, which cut the rows round the
# macros, and the power grid. It writes to build/floorplan/<run> and leaves the layout's own folder.
FLOORPLAN_HOME = $(abspath $(BUILD))/floorplan

pnr-floorplan:
	@test -n "$$FLOW_HOME" -a -d "$$FLOW_HOME" || { echo "pnr-floorplan: FLOW_HOME is not set FAIL"; exit 1; }
	@line=$$(awk -v run="$(UNIT)" '$$1 == run' $(PNR_RUNS)); \
	test -n "$$line" || { echo "pnr-floorplan: '$(UNIT)' is not a line of $(PNR_RUNS) FAIL"; exit 1; }; \
	read -r run module files params <<< "$$line"; \
	test -f "$$files" || { echo "pnr-floorplan $$run: file list $$files missing FAIL"; exit 1; }; \
	work=$(FLOORPLAN_HOME)/$$run; rm -rf $$work; mkdir -p $$work; \
	verilog=$$($(SYNTHESIZED) $$files); \
	$(MAKE) --no-print-directory -C $$FLOW_HOME DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$$work SYN_UNIT=$$module SYN_DIR=$(CURDIR)/syn SYN_VERILOG_FILES="$$verilog" \
	  SYN_TOP_PARAMS="$$(tr '=' ' ' <<< "$$params")" SYN_STAGE=pnr PNR_RUN=$$run NUM_CORES=$(JOBS) \
	  $$work/results/asap7/$$module/base/2_4_floorplan_pdn.odb > $$work/flow.log 2>&1 \
	  || { tail -30 $$work/flow.log; echo "pnr-floorplan $$run: flow FAIL"; exit 1; }; \
	FLOORPLAN_ODB=$$work/results/asap7/$$module/base/2_4_floorplan_pdn.odb \
	  openroad -no_init -no_splash -exit syn/floorplan_report.tcl > $$work/floorplan.rpt 2>&1 \
	  || { cat $$work/floorplan.rpt; echo "pnr-floorplan $$run: report FAIL"; exit 1; }; \
	grep -v -E '^(OpenROAD|Features|This program|license|$$)' $$work/floorplan.rpt

pnr-report:
	@$(PYTHON) syn/pnr_report.py $(PNR_HOME) $(PNR_RUNS)
