# Butuan-PF lint, elaboration and tests
#
# Tests: every folder dv/unit/<unit>/, dv/formal/ and dv/tb/ that holds a tests.txt is picked up.
# Its lines:
#   build <build> <top module> <arguments...>
#   test <test> <build> [plusargs...]
# Build arguments are paths from the repository root: *.f file lists, *.sv sources,
# *.c/*.cc/*.cpp DPI sources and *.mk makefiles, which Verilator's makefile reads after its own
# (settings of single objects). Anything else goes to Verilator as it is (-GWIDTH=8,
# +define+NAME). A build compiles its C++ on two jobs unless its line gives -j N, and never on more
# jobs than JOBS. Most unit testbenches compile their C++ without optimization (-MAKEFLAGS
# OPT_FAST=-O0 and the like), which halves their build and costs little in their short runs. The
# runner keeps the compile jobs of running builds plus the running tests within JOBS. It starts
# the builds with the most jobs first, then those with the most tests, and the tests of a build
# once it is done, every waiting build ahead of every waiting test. The objects of Verilator's
# run-time library
# and of the DPI sources are compiled once per run for all builds with the same flags. The runner
# prints the wall and CPU time of every build, and writes the start and end of every build and
# run to timeline.txt in its output folder.
# Include paths are rtl/common, rtl and the test folder, and simulations run from the repository
# root. Test names must be unique over the repository. A test passes when the simulation exits
# with 0, prints a line starting with "PASS " and prints no "FAIL " line and no %Error or %Fatal.
# Every run gets +verilator+rand+reset+2 and +verilator+seed+$(SEED) unless the test line gives
# its own seed. Tests listed in dv/known_failures.txt (one name per line, then "# reason") still
# run and report XFAIL without failing the target. The wall-clock limits of a test run
# (TEST_TIMEOUT), a build (BUILD_TIMEOUT) and a proof (make formal) only catch a hung process, and
# the testbenches' own cycle watchdogs catch a hung design. They are set for a two-core machine
# with the side targets and the mutants running beside the tests, where the large testbench took
# 1,636 s to build and the jet finder proof did not finish in 400 s.

BUILD_DIR ?= build/ci
JOBS ?= $(shell nproc)
SEED ?= 1
TEST_TIMEOUT ?= 900
TEST_FILTER ?= *
TEST_DIRS ?= $(patsubst %/tests.txt,%,$(wildcard dv/unit/*/tests.txt dv/formal/tests.txt dv/tb/tests.txt))

VERILATOR ?= verilator
SLANG ?= slang
YOSYS ?= yosys
VERIBLE_FORMAT ?= verible-verilog-format
VERIBLE_FLAGS := --column_limit=100 --indentation_spaces=2
PYTHON ?= python3

INCDIRS := rtl/common rtl
WAIVERS := $(wildcard lint/*.vlt)
SV_FILES = $(shell find rtl dv -name '*.sv' -o -name '*.svh' | sort)

# Both builds use bpf_top once their file list has it, before that every top-level module
CONFIGS := small large
BUILD_small := 0
BUILD_large := 1
filelist = rtl/bpf_$(1).f
has_top = $(shell grep -qx 'rtl/bpf_top.sv' $(call filelist,$(1)) && echo yes)
verilator_top = $(if $(call has_top,$(1)),--top-module bpf_top -GBUILD=$(BUILD_$(1)),-Wno-MULTITOP)
slang_top = $(if $(call has_top,$(1)),--top bpf_top -G BUILD=$(BUILD_$(1)))
# Elaboration takes the register-file macros as black boxes
yosys_read = read_verilog -lib syn/regfile_macros.v; read_slang -D SYNTHESIS $(addprefix -I ,$(INCDIRS)) $(call slang_top,$(1)) \
  -f $(call filelist,$(1))

.PHONY: all lint elab test weights model-check mutants formal format format-check clean \
	$(addprefix lint-verilator-,$(CONFIGS)) $(addprefix lint-slang-,$(CONFIGS)) \
	$(addprefix elab-,$(CONFIGS))

all: lint elab test weights model-check formal mutants

lint: $(addprefix lint-verilator-,$(CONFIGS)) $(addprefix lint-slang-,$(CONFIGS)) format-check

$(addprefix lint-verilator-,$(CONFIGS)): lint-verilator-%:
	@mkdir -p $(BUILD_DIR)/lint/$*
	$(VERILATOR) --lint-only -Wall --Mdir $(BUILD_DIR)/lint/$* $(addprefix +incdir+,$(INCDIRS)) \
	  $(call verilator_top,$*) $(WAIVERS) -f $(call filelist,$*)

# Waiver: a width cast sized by the build parameter is needed in one build and the same type in
# the other, which slang reports as a useless cast
$(addprefix lint-slang-,$(CONFIGS)): lint-slang-%:
	$(SLANG) -q -Wextra -Werror -Wno-useless-cast $(addprefix -I ,$(INCDIRS)) $(call slang_top,$*) \
	  -f $(call filelist,$*)

# verible --verify exits with 0 on a syntax error, so any message counts as a failure
format-check:
	@status=0; for file in $(SV_FILES); do \
	  if ! message=$$($(VERIBLE_FORMAT) $(VERIBLE_FLAGS) --verify $$file 2>&1 >/dev/null) \
	    || [ -n "$$message" ]; then echo "$${message:-$$file: needs formatting}"; status=1; fi; \
	done; \
	[ $$status = 0 ] && echo "format-check: $(words $(SV_FILES)) files clean"; exit $$status

format:
	$(VERIBLE_FORMAT) $(VERIBLE_FLAGS) --inplace $(SV_FILES)

elab: $(addprefix elab-,$(CONFIGS))

$(addprefix elab-,$(CONFIGS)): elab-%:
	@mkdir -p $(BUILD_DIR)/elab
	$(YOSYS) -q -l $(BUILD_DIR)/elab/$*.log -p '$(call yosys_read,$*); script syn/elab.ys'

test:
	$(PYTHON) scripts/run_tests.py --out $(BUILD_DIR)/test --jobs $(JOBS) --seed $(SEED) \
	  --timeout $(TEST_TIMEOUT) --filter '$(TEST_FILTER)' $(TEST_DIRS)

clean:
	rm -rf $(BUILD_DIR)

# Pile-up weights and missing transverse energy of the reference model against double-precision
# evaluations within their bounds
weights:
	$(PYTHON) dv/py/check_pu_weight.py --build $(BUILD_DIR)/weights
	$(PYTHON) dv/py/check_met.py --build $(BUILD_DIR)/weights

# Event processing of the reference model against a second implementation of the rules in
# Python, on generated events of both builds
model-check:
	$(PYTHON) dv/py/check_events.py --build $(BUILD_DIR)/model-check

# SymbiYosys proofs in dv/formal, two at a time. Proofs listed in dv/formal/known_failures.txt
# report XFAIL without failing the target.
FORMAL_JOBS ?= 2
FORMAL_FILTER ?= *
formal:
	$(PYTHON) dv/formal/run_formal.py --out $(BUILD_DIR)/formal --jobs $(FORMAL_JOBS) \
	  --filter '$(FORMAL_FILTER)'

# Deliberate test bugs from dv/mutants/mutants.tsv, each on a copy of the tree against its test.
# Only killed rows and the survivors in dv/mutants/waivers.txt pass. MUTANTS=M03 or MUTANTS=engine
# runs some rows only. Rows whose line is gone or that do not build leave the table with
# scripts/mutants.py prune, and scripts/mutants.py draw appends new rows up to 52. The rows' C++
# compiles pass through scripts/mutants.py compile, which copies the object of an identical
# earlier compile of the same run.
MUTANTS ?=
mutants:
	$(PYTHON) scripts/mutants.py run --out $(BUILD_DIR)/mutants --jobs $(JOBS) $(MUTANTS)

# Synthesis of one top with the OpenROAD flow scripts (ASAP7) and setup timing at the slow corner.
# Single units: make synth SYNTH_TOP=bpf_merge_node. Large build: SYNTH_LIST=rtl/bpf_large.f
# SYNTH_PARAMS="BUILD 1". Files outside the list go in SYNTH_EXTRA. SYNTH_HIERARCHICAL=1 keeps
# every module above about 1000 NAND2 equivalents as a netlist of its own and maps them one ABC
# run each. The slang front end gives every instance a module of its own, so every copy of a
# module is mapped again. Timing is flat in both cases.
SYNTH_TOP ?= bpf_top
SYNTH_LIST ?= rtl/bpf_small.f
SYNTH_EXTRA ?=
SYNTH_PARAMS ?=
SYNTH_HIERARCHICAL ?= 0
SYNTH_DIR ?= $(BUILD_DIR)/syn
SYNTH_FILES = $(shell grep -v '^\s*\(#\|$$\)' $(SYNTH_LIST)) $(SYNTH_EXTRA)

.PHONY: synth synth-sta
synth_flow = TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(SYNTH_DIR)/$(SYNTH_TOP)) \
  SYNTH_TOP=$(SYNTH_TOP) SYNTH_FILES="$(abspath $(SYNTH_FILES))" \
  SYNTH_INCDIRS="$(abspath $(INCDIRS))" SYNTH_PARAMS="$(SYNTH_PARAMS)" \
  SYNTH_HIERARCHICAL=$(SYNTH_HIERARCHICAL) RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=2_sta

synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(synth_flow) synth run

# Timing again on the netlist of an earlier synth run with the same variables, after a change of
# the constraints
synth-sta:
	@test -n "$(FLOW_HOME)" || { echo "synth-sta: FLOW_HOME is not set"; exit 1; }
	cp syn/constraints.sdc \
	  $(SYNTH_DIR)/$(SYNTH_TOP)/results/asap7/$(SYNTH_TOP)/base/1_synth.sdc
	$(synth_flow) run

# Synthesis of a top too large for one run, in parts that run side by side. Every module of
# SYNTH_PARTS is synthesized alone with the parameters of SYNTH_PARAMS it declares, and the top
# with these modules as black boxes. One netlist serves every instance of a part, so the
# instances must differ in no parameter that changes logic. syn/parts_check.py checks the box
# ports against the part netlists and the links, and counts the cells. The flow joins the
# netlists and OpenSTA times them with the report of make synth (SYNTH_PARTS_STA=openroad uses
# the flow's own timing, at more memory). A part in SYNTH_PARTS_MODELS is timed alone and joins
# as a liberty model of its ports. Large build: make synth-parts SYNTH_LIST=rtl/bpf_large.f
# SYNTH_PARAMS="BUILD 1" SYNTH_PARTS="bpf_region_engine bpf_regionizer bpf_vertex_finder" takes
# 16.6 GB in the timing, and 4.7 GB with SYNTH_PARTS_MODELS=bpf_region_engine, which gave the
# same report.
SYNTH_PARTS ?=
SYNTH_PARTS_MODELS ?=
SYNTH_PARTS_STA ?= opensta
SYNTH_PARTS_DIR = $(abspath $(SYNTH_DIR)/$(SYNTH_TOP)_parts)
STA ?= sta
part_flow = TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) --no-print-directory \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_PARTS_DIR)/$(1) SYNTH_TOP=$(1) \
  SYNTH_FILES="$(abspath $(SYNTH_FILES))" SYNTH_INCDIRS="$(abspath $(INCDIRS))" \
  SYNTH_PARAMS="$(shell $(PYTHON) syn/parts_check.py params --module $(1) \
    --params '$(SYNTH_PARAMS)' $(SYNTH_FILES))" SYNTH_HIERARCHICAL=1
part_results = $(SYNTH_PARTS_DIR)/$(1)/results/asap7/$(1)/base
joined_flow = TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) --no-print-directory NUM_CORES=$(JOBS) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(SYNTH_PARTS_DIR)/joined SYNTH_TOP=$(SYNTH_TOP) \
  SYNTH_NETLIST_FILES="$(foreach part,$(SYNTH_TOP) $(filter-out $(SYNTH_PARTS_MODELS),$(SYNTH_PARTS)),$(call part_results,$(part))/1_2_yosys.v)"
part_report = $(SYNTH_PARTS_DIR)/$(1)/reports/asap7/$(1)/base/sta_wc.txt
model_figures = $(foreach part,$(SYNTH_PARTS_MODELS),$(part) \
  $$(awk 'NR == 1 { print $$4 } $$1 == "design_area_um2" { print $$2 }' $(call part_report,$(part))))

.PHONY: synth-parts $(addprefix synth-part-,$(SYNTH_TOP) $(SYNTH_PARTS))
$(addprefix synth-part-,$(SYNTH_PARTS)): synth-part-%:
	$(call part_flow,$*) $(call part_results,$*)/1_2_yosys.v

synth-part-$(SYNTH_TOP):
	$(call part_flow,$(SYNTH_TOP)) SYNTH_BLACKBOXES="$(SYNTH_PARTS)" \
	  SYNTH_CANONICALIZE_TCL=$(CURDIR)/syn/blackbox_cost.tcl $(call part_results,$(SYNTH_TOP))/1_2_yosys.v

synth-parts:
	@test -n "$(FLOW_HOME)" || { echo "synth-parts: FLOW_HOME is not set"; exit 1; }
	@test -n "$(SYNTH_PARTS)" || { echo "synth-parts: SYNTH_PARTS is empty"; exit 1; }
	$(MAKE) --no-print-directory -j $(words $(SYNTH_TOP) $(SYNTH_PARTS)) \
	  $(addprefix synth-part-,$(SYNTH_TOP) $(SYNTH_PARTS))
	$(PYTHON) syn/parts_check.py check --top $(SYNTH_TOP) \
	  --top-netlist $(call part_results,$(SYNTH_TOP))/1_2_yosys.v \
	  --top-rtlil $(call part_results,$(SYNTH_TOP))/1_1_yosys_canonicalize.rtlil \
	  $(foreach part,$(SYNTH_PARTS),--part $(part)=$(call part_results,$(part))/1_2_yosys.v) \
	  --liberty $(filter-out WC_LIB_FILES:,$(shell $(MAKE) -s -C $(FLOW_HOME) --no-print-directory \
	    DESIGN_CONFIG=$(CURDIR)/syn/config.mk SYNTH_TOP=$(SYNTH_TOP) print-WC_LIB_FILES)) \
	  --out $(SYNTH_PARTS_DIR)/cells.txt
	$(foreach part,$(SYNTH_PARTS_MODELS),$(call part_flow,$(part)) NUM_CORES=$(JOBS) \
	  RUN_SCRIPT=$(CURDIR)/syn/sta_model.tcl RUN_LOG_NAME_STEM=2_sta \
	  OPENROAD_EXE=$(shell which $(STA)) run &&) true
	rm -rf $(SYNTH_PARTS_DIR)/joined
	$(joined_flow) $(SYNTH_PARTS_DIR)/joined/results/asap7/$(SYNTH_TOP)/base/1_2_yosys.v
ifeq ($(SYNTH_PARTS_STA),openroad)
	@test -z "$(SYNTH_PARTS_MODELS)" || { echo "synth-parts: models need OpenSTA"; exit 1; }
	$(joined_flow) RUN_SCRIPT=$(CURDIR)/syn/sta.tcl RUN_LOG_NAME_STEM=2_sta synth run
else
	$(joined_flow) RUN_SCRIPT=$(CURDIR)/syn/sta_netlist.tcl RUN_LOG_NAME_STEM=2_sta \
	  OPENROAD_EXE=$(shell which $(STA)) \
	  SYNTH_PARTS_LIBS="$(foreach part,$(SYNTH_PARTS_MODELS),$(call part_results,$(part))/$(part)_wc.lib)" \
	  SYNTH_PARTS_MODEL_FIGURES="$(model_figures)" run
endif
	@expected=$$(awk '$$1 == "total" { print $$3 }' $(SYNTH_PARTS_DIR)/cells.txt); \
	timed=$$(awk '$$1 == "top" { print $$4 }' \
	  $(SYNTH_PARTS_DIR)/joined/reports/asap7/$(SYNTH_TOP)/base/sta_wc.txt); \
	test -n "$$timed" -a "$$timed" = "$$expected" || \
	  { echo "synth-parts: $$timed cells timed, $$expected in the parts"; exit 1; }

# Every test of make test again, built with line, branch and user coverage. Fails when make test
# would, and when the lines or branches of rtl/ stay below 90 % after the exclusions in
# dv/coverage/, or a cover point of the top-level testbench is never hit. Builds matching
# COVERAGE_USER (folder/name globs) record their user cover points alone, and their runs count
# for the cover points only. Builds matching COVERAGE_PLAIN run their tests without coverage.
# Merged data, annotated sources and the missed points go to $(BUILD_DIR)/coverage.
COVERAGE_DIR ?= $(BUILD_DIR)/coverage
# Line coverage would more than double the compile time of the large top-level testbench, which
# already sets the length of the run, so it records only its cp_ points. The regionizer unit
# tests run plain. tb_small reaches every line of the regionizer and the region_member tests
# every line of the membership, and the small regionizer's coverage compile needs 9.6 GB.
COVERAGE_USER ?= dv/tb/tb_large
COVERAGE_PLAIN ?= dv/unit/regionizer/regionizer_small dv/unit/regionizer/regionizer_large
BUILD_TIMEOUT ?= 3600

.PHONY: coverage
coverage:
	@status=0; \
	$(PYTHON) scripts/run_tests.py --coverage --out $(COVERAGE_DIR)/test --jobs $(JOBS) \
	  --seed $(SEED) --timeout $(TEST_TIMEOUT) --build-timeout $(BUILD_TIMEOUT) \
	  --filter '$(TEST_FILTER)' $(addprefix --user-only ,$(COVERAGE_USER)) \
	  $(addprefix --plain ,$(COVERAGE_PLAIN)) $(TEST_DIRS) || status=1; \
	$(PYTHON) scripts/coverage.py --runs $(COVERAGE_DIR)/test/coverage_runs.txt \
	  --out $(COVERAGE_DIR) || status=1; \
	exit $$status

# Layout of one unit with the stock OpenROAD flow from the synthesis config and constraints, then
# syn/pnr_check.py, which fails unless every net is routed, the router reports no DRC violation,
# and setup and hold meet for every clock at WC and at BC. Example: make pnr PNR_TOP=bpf_pu_lane.
# File lists and parameters are given as for synth (PNR_LIST, PNR_PARAMS), and the flow runs on
# JOBS threads. A second run resumes after the last finished step, so clean PNR_DIR/<top> after a
# change of RTL, config or constraints. A unit with more ports than pin positions on the edge of
# its die stops in pin placement (PPL-0024, with the perimeter it needs). We lay it out again with
# a lower CORE_UTILIZATION on the command line, which gives a larger die, or with PNR_PINS=dense
# (syn/config.mk) when the ports alone would set the die.
PNR_TOP ?=
PNR_LIST ?= rtl/bpf_small.f
PNR_EXTRA ?=
PNR_PARAMS ?=
PNR_DIR ?= $(BUILD_DIR)/pnr
PNR_FILES = $(shell grep -v '^\s*\(#\|$$\)' $(PNR_LIST)) $(PNR_EXTRA)

.PHONY: pnr
pnr_flow = TMPDIR=/tmp $(MAKE) -C $(FLOW_HOME) --no-print-directory NUM_CORES=$(JOBS) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(abspath $(PNR_DIR)/$(PNR_TOP)) \
  SYNTH_TOP=$(PNR_TOP) SYNTH_FILES="$(abspath $(PNR_FILES))" \
  SYNTH_INCDIRS="$(abspath $(INCDIRS))" SYNTH_PARAMS="$(PNR_PARAMS)" SYNTH_HIERARCHICAL=0

pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -n "$(PNR_TOP)" || { echo "pnr: PNR_TOP is not set"; exit 1; }
	$(pnr_flow) finish
	$(pnr_flow) RUN_SCRIPT=$(CURDIR)/syn/pnr_report.tcl RUN_LOG_NAME_STEM=7_pnr_report run
	$(PYTHON) syn/pnr_check.py --work $(PNR_DIR)/$(PNR_TOP) --top $(PNR_TOP)

# Equivalence of the modules that differ between two trees (git revisions or folders), each at its
# default parameters in both builds, with its children as black boxes. Example, after a change
# that adds a parameter: make equiv EQUIV_GATE=. (the work tree against HEAD).
EQUIV_GOLD ?= HEAD
EQUIV_GATE ?=
EQUIV_MODULES ?=

.PHONY: equiv
equiv:
	@test -n "$(EQUIV_GATE)" || { echo "equiv: EQUIV_GATE is not set"; exit 1; }
	$(PYTHON) scripts/equiv_params.py --gold $(EQUIV_GOLD) --gate $(EQUIV_GATE) \
	  $(addprefix --module ,$(EQUIV_MODULES)) --out $(BUILD_DIR)/equiv

# Gate-level check of a bpf_top netlist with the ASAP7 RVT cell models: reset from X in Icarus,
# then a replay of GATE_TEST with the model's expected outputs, dumped from its Verilator run.
# GATE_SIM=verilator runs the replay in Verilator (GATE_JOBS compile jobs), which is much faster.
# The reset check stays in Icarus because Verilator has no X. NETLIST defaults to the make synth
# result of bpf_top. GATE_CHECKS=reset runs the first check only, and GATE_CLOCKS=N stops the
# replay after N core clocks, which counts as a failure. The register-file macros start at X
# (random bits in Verilator, from GATE_SEED), or at zero in the replay with GATE_RAM_ZERO=1.
# GATE_TIMEOUT bounds the compile and each check on its own, and GATE_MEMORY_GB their resident
# memory. GATE_EXPAND=1 gives Icarus every cell as the gates of its model, a combinational cell as
# one assignment, which takes less memory than the cell instances and propagates X the same way.
# GATE_EXPAND=table writes a combinational cell as a table primitive instead, its rows evaluated
# from the same gates, which takes about half the memory again. With either, GATE_START=random
# starts the flops and macro words of the Icarus replay at random values from GATE_SEED instead of
# X, as in Verilator. GATE_WAVE lists the scopes below bpf_top that Icarus dumps into an FST file
# per check, each as instance/instance with an optional depth in front (1:u_vertex_finder), from
# core clock GATE_WAVE_FROM on. GATE_LOCK names a file that the compile holds with flock, and
# GATE_DIR is the folder of the copies, logs and results.
GATE_BASE = $(SYNTH_DIR)/bpf_top/results/asap7/bpf_top/base
NETLIST ?= $(firstword $(wildcard $(GATE_BASE)/1_synth.v) $(GATE_BASE)/1_2_yosys.v)
GATE_TEST ?= tb_gate_smoke
GATE_CHECKS ?= reset,replay
GATE_SIM ?= icarus
GATE_SEED ?= 1
GATE_HORIZON ?= 1024
GATE_CLOCKS ?= -1
GATE_TIMEOUT ?= 6000
GATE_MEMORY_GB ?= 12
GATE_JOBS ?= 4
GATE_RAM_ZERO ?=
GATE_EXPAND ?=
GATE_START ?= x
GATE_WAVE ?=
GATE_WAVE_FROM ?= 0
GATE_LOCK ?=
GATE_DIR ?= $(BUILD_DIR)/gate

.PHONY: gate
gate:
	$(if $(findstring replay,$(GATE_CHECKS)),$(MAKE) test TEST_FILTER=$(GATE_TEST))
	$(PYTHON) dv/gate/run_gate.py --netlist $(NETLIST) --out $(GATE_DIR) \
	  --checks $(GATE_CHECKS) --simulator $(GATE_SIM) --start $(GATE_START) --seed $(GATE_SEED) \
	  --test $(GATE_TEST) --sim $(BUILD_DIR)/test/dv/tb/tb_small/obj/sim \
	  --horizon $(GATE_HORIZON) --clocks $(GATE_CLOCKS) --timeout $(GATE_TIMEOUT) \
	  --memory-gb $(GATE_MEMORY_GB) --jobs $(GATE_JOBS) $(if $(GATE_RAM_ZERO),--ram-zero) \
	  $(if $(GATE_EXPAND),--expand $(if $(filter table,$(GATE_EXPAND)),table,assign)) \
	  $(if $(GATE_WAVE),--wave '$(GATE_WAVE)' --wave-from $(GATE_WAVE_FROM)) \
	  $(if $(GATE_LOCK),--lock $(GATE_LOCK))

# Word-level Yosys netlist of the small-build top for bringing up make gate without a synthesis:
# make gate-word-netlist, then make gate NETLIST=$(BUILD_DIR)/gate/bpf_top_word.v
.PHONY: gate-word-netlist
GATE_WORD_PASSES = hierarchy -check -top bpf_top; proc; opt_clean; flatten; bwmuxmap; opt_clean; \
  write_verilog -noattr $(BUILD_DIR)/gate/bpf_top_word.v
gate-word-netlist:
	@mkdir -p $(BUILD_DIR)/gate
	$(YOSYS) -q -l $(BUILD_DIR)/gate/word_netlist.log -p '$(call yosys_read,small); $(GATE_WORD_PASSES)'
