include tools/tools.mk

TOP := lcr_lsu
RTL_LIST := rtl/lcr_lsu.f
ASAP7_LIST := rtl/lcr_lsu_asap7.f
TEST_LIST := dv/tests.list
KNOWN_ISSUES := dv/known_failing.list
LINT_WAIVERS := $(wildcard rtl/lint_waivers.vlt)
SDC := syn/$(TOP).sdc
BUILD := build
JOBS ?= $(shell nproc)

# Clock gate wrappers, which hold an intended latch
export CLOCK_GATES ?=

# ASAP7
PLATFORM_DIR = $(FLOW_HOME)/platforms/asap7
SLOW_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz OA_RVT_SS_nldm_211120.lib.gz \
  SEQ_RVT_SS_nldm_220123.lib SIMPLE_RVT_SS_nldm_211120.lib.gz)
FAST_LIBS = $(addprefix $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_, \
  AO_RVT_FF_nldm_211120.lib.gz INVBUF_RVT_FF_nldm_220122.lib.gz OA_RVT_FF_nldm_211120.lib.gz \
  SEQ_RVT_FF_nldm_220123.lib SIMPLE_RVT_FF_nldm_211120.lib.gz)
DONT_USE = *x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*

# Every macro model in rtl/asap7 is named after the fakeram macro that it stands for.
MACROS = $(shell sed -n 's|^.*asap7/\(fake[a-z0-9_]*\)\.s\{0,1\}v *$$|\1|p' $(ASAP7_LIST) 2>/dev/null)
MACRO_LIBS = $(MACROS:%=$(PLATFORM_DIR)/lib/NLDM/%.lib)

COVERAGE_EXCLUSIONS := dv/coverage_exclusions.list

.PHONY: ci lint test coverage coverage-report spike-streams elab mutants mutants-all formal formal-ci synth pnr-synth \
  pnr pnr-units gates model format-check clean check-flow-home

# CI
# The Verilator build inside test is the longest step, so lint, elab and the proofs run beside it. The
# mutants then take their unmutated results from the simulator runs of test, which ran the same sources.
ci:
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory --output-sync=target -j $(JOBS) lint elab formal-ci coverage && \
	echo "ci: lint, elab, formal, test and coverage took $$(($$(date +%s) - start)) s" && \
	$(MAKE) --no-print-directory mutants MUTANT_BASE=$(BUILD)/test/sim && \
	echo "ci: all steps took $$(($$(date +%s) - start)) s"

# LINT
# Both builds are also linted at the small configuration of the proofs. Casts that widen at full size keep
# the same width there, so slang's useless-cast warning is off for those runs.
SMALL_LINT_WAIVERS := $(LINT_WAIVERS) rtl/lint_waivers_small.vlt

lint:
	verilator --lint-only -Wall +incdir+rtl --top-module $(TOP) $(LINT_WAIVERS) -f $(RTL_LIST)
	verilator --lint-only -Wall +incdir+rtl +define+LCR_ASAP7 --top-module $(TOP) $(LINT_WAIVERS) -f $(ASAP7_LIST)
	verilator --lint-only -Wall +incdir+rtl +define+LCR_SMALL --top-module $(TOP) $(SMALL_LINT_WAIVERS) -f $(RTL_LIST)
	verilator --lint-only -Wall +incdir+rtl +define+LCR_SMALL +define+LCR_ASAP7 --top-module $(TOP) \
	  $(SMALL_LINT_WAIVERS) -f $(ASAP7_LIST)
	slang -Wextra -Werror -I rtl --top $(TOP) -f $(RTL_LIST)
	slang -Wextra -Werror -I rtl -DLCR_ASAP7 --top $(TOP) -f $(ASAP7_LIST)
	slang -Wextra -Werror -Wno-useless-cast -I rtl -DLCR_SMALL --top $(TOP) -f $(RTL_LIST)
	slang -Wextra -Werror -Wno-useless-cast -I rtl -DLCR_SMALL -DLCR_ASAP7 --top $(TOP) -f $(ASAP7_LIST)

# TESTS
test: spike-streams
	SIM_RUN=$(SIM_RUN) JOBS=$(JOBS) scripts/run_tests.sh $(TEST_LIST) $(KNOWN_ISSUES) $(BUILD)/test

# COVERAGE
# Line and branch coverage of the RTL and the test plan's cover points, merged from the data that every
# Verilator run of test writes. coverage-report reads the runs of the last test alone.
coverage: test
	$(MAKE) --no-print-directory coverage-report

coverage-report:
	RTL_LIST=$(RTL_LIST) scripts/coverage_run.sh $(TEST_LIST) $(KNOWN_ISSUES) $(BUILD)/test $(BUILD)/coverage \
	  $(COVERAGE_EXCLUSIONS)

# SPIKE STREAMS
# Each program in dv/tests/cases/spike_*.S runs on Spike, and its commit log becomes the stream that
# the spike tests replay. Zicclsm makes Spike perform misaligned accesses, as the LSU does, and its
# memory is given the two main memory regions of the default PMA table. Zvl256b gives the LSU's VLEN.
SPIKE_CC := riscv64-unknown-elf-gcc
SPIKE := spike
SPIKE_ISA := rv64gcv_zicclsm_zvl256b
SPIKE_MEMORY := 0x80000000:0x80000000,0x1000000000:0x1000000000
SPIKE_PROGRAMS := $(basename $(notdir $(wildcard dv/tests/cases/spike_*.S)))
SPIKE_STREAMS := $(SPIKE_PROGRAMS:%=$(BUILD)/spike/%.stream)

.PRECIOUS: $(BUILD)/spike/%.elf

spike-streams: $(SPIKE_STREAMS)

$(BUILD)/spike/%.elf: dv/tests/cases/%.S dv/spike/crt.S dv/spike/spike.h dv/spike/random_ops.h dv/spike/vector_ops.h \
  dv/spike/link.ld
	@mkdir -p $(@D)
	$(SPIKE_CC) -march=rv64gcv -mabi=lp64d -nostdlib -nostartfiles -Idv/spike -T dv/spike/link.ld \
	  dv/spike/crt.S $< -o $@

$(BUILD)/spike/%.stream: $(BUILD)/spike/%.elf dv/spike/log_to_stream.py
	timeout 120 $(SPIKE) --isa=$(SPIKE_ISA) -m$(SPIKE_MEMORY) -l --log-commits --log=$(BUILD)/spike/$*.log $<
	python3 dv/spike/log_to_stream.py $< $(BUILD)/spike/$*.log $@

# MUTANTS
# Deliberate one-line faults, each run on its own copy of the sources. MUTANT_BASE may name the simulator
# runs of a test target on the same sources, whose results then stand for the unmutated runs.
MUTANTS := dv/mutants
MUTANT_BASE ?=

mutants:
	SIM_RUN=$(SIM_RUN) JOBS=$(JOBS) MUTANT_BASE=$(MUTANT_BASE) scripts/mutants_run.sh $(MUTANTS) $(TEST_LIST) $(BUILD)/mutants $(MUTANTS)/units.enabled

mutants-all:
	SIM_RUN=$(SIM_RUN) JOBS=$(JOBS) scripts/mutants_run.sh $(MUTANTS) $(TEST_LIST) $(BUILD)/mutants all

# FORMAL
# Every task of every proof under formal/, four at a time, each cut off after FORMAL_TIMEOUT seconds. CI runs
# formal-ci, which leaves out the tasks of FORMAL_SLOW because they take too long for its aim of about ten minutes.
FORMAL_SLOW :=

formal:
	FORMAL_JOBS=4 scripts/formal_run.sh $(BUILD)/formal

formal-ci:
	FORMAL_JOBS=4 FORMAL_SKIP="$(FORMAL_SLOW)" scripts/formal_run.sh $(BUILD)/formal

# SYNTHESIS FRONT END
elab:
	$(ELAB) $(BUILD)/elab/elab.log $(TOP) $(RTL_LIST) LCR_SYNTHESIS

# SYNTHESIS
check-flow-home:
	@test -d "$(PLATFORM_DIR)" || { echo "FLOW_HOME must name the OpenROAD flow scripts' flow folder" >&2; exit 1; }

# The layout synthesizes one unit of the same file list (PNR_TOP) into a folder of its own with the same
# settings, so the common ones are exported by both targets.
synth pnr-synth pnr: export SYNTH_FILELIST = $(ASAP7_LIST)
synth pnr-synth pnr: export SYNTH_DEFINES = LCR_SYNTHESIS LCR_ASAP7
synth pnr-synth pnr: export SYNTH_LIBS = $(SLOW_LIBS) $(MACRO_LIBS)
synth pnr-synth pnr: export SYNTH_MACROS = $(MACROS)
synth pnr-synth pnr: export SYNTH_SDC = $(SDC)
synth pnr-synth pnr: export SYNTH_RESET = rst_ni presetn_i
synth pnr-synth pnr: export SYNTH_DONT_USE = $(DONT_USE)
synth: export SYNTH_TOP = $(TOP)
synth: export SYNTH_THREADS = $(JOBS)
synth: export SYNTH_OUT = $(BUILD)/synth
synth: check-flow-home
	rm -rf $(BUILD)/synth
	mkdir -p $(BUILD)/synth
	$(call SYNTH,$(BUILD)/synth) >$(BUILD)/synth/report.txt 2>$(BUILD)/synth/synth.log || \
	  { cat $(BUILD)/synth/synth.log; exit 1; }
	@cat $(BUILD)/synth/summary.txt
	@awk '/worst setup slack/ { exit ($$4 < 0) }' $(BUILD)/synth/summary.txt || \
	  { echo "synth: negative setup slack, see $(BUILD)/synth/report.txt" >&2; exit 1; }

# LAYOUT
# make pnr lays out the whole block at the reduced sizes of LCR_SMALL, which hold every unit, and then runs the
# netlist of make synth through make gates. make pnr PNR_TOP=lcr_errlog lays out one unit at full size, and
# make pnr-units the units of PNR_UNITS in turn. Each is synthesized alone from the same file list and taken
# through the stock flow with one config and SDC. PNR_SMALL=1 or PNR_SMALL= picks the sizes, each into a folder
# of its own. The router gets PNR_JOBS cores. PNR_UTILIZATION, or PNR_UTILIZATION_<unit>, lowers the core
# utilization for a unit whose pins do not fit around its cells.
# The flow starts from our netlist, and -o keeps it from running its own synthesis over it.
PNR_UNITS = lcr_errlog lcr_pmp lcr_dtlb lcr_sq lcr_lq
# The PMP checker has 1,902 port bits and few cells, and with four tracks between pins its edges must be 365 um
# long, which it reaches at 5%.
PNR_UTILIZATION_lcr_pmp = 5
PNR_TOP ?= $(TOP)
PNR_SMALL ?= $(if $(filter $(TOP),$(PNR_TOP)),1)
PNR_JOBS ?= $(JOBS)
# At the reduced sizes the cache keeps its full-size macros while the logic shrinks, and at 40% the rows left
# between the macros were too short to carry the power grid, so the whole block takes 30%.
PNR_UTILIZATION_lcr_lsu_small = 30
PNR_UTILIZATION ?= $(or $(PNR_UTILIZATION_$(PNR_TOP)$(if $(PNR_SMALL),_small)),$(PNR_UTILIZATION_$(PNR_TOP)))
PNR_BUILD = $(abspath $(BUILD)/pnr/$(PNR_TOP)$(if $(PNR_SMALL),_small))
PNR_RESULTS = $(PNR_BUILD)/results/asap7/$(PNR_TOP)/base

pnr-synth pnr: export SYNTH_DEFINES = LCR_SYNTHESIS LCR_ASAP7 $(if $(PNR_SMALL),LCR_SMALL)
pnr-synth pnr: export SYNTH_TOP = $(PNR_TOP)
pnr-synth: export SYNTH_THREADS = $(PNR_JOBS)
pnr-synth pnr: export SYNTH_OUT = $(PNR_BUILD)/synth
pnr-synth: export SYNTH_SAME_POLARITY = 1
pnr-synth: check-flow-home
	rm -rf $(PNR_BUILD)
	mkdir -p $(PNR_BUILD)/synth
	$(call SYNTH,$(PNR_BUILD)/synth) >$(PNR_BUILD)/synth/report.txt 2>$(PNR_BUILD)/synth/synth.log || \
	  { cat $(PNR_BUILD)/synth/synth.log; exit 1; }
	@cat $(PNR_BUILD)/synth/summary.txt

pnr: pnr-synth
	@test -x "$(ROUTER)" || { echo "pnr: the router is not installed" >&2; exit 1; }
	mkdir -p $(PNR_RESULTS)
	cp $(PNR_BUILD)/synth/$(PNR_TOP).v $(PNR_RESULTS)/1_2_yosys.v
	cp $(SDC) $(PNR_RESULTS)/1_2_yosys.sdc
	cd $(PNR_BUILD) && $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  DESIGN_NAME=$(PNR_TOP) WORK_HOME=$(PNR_BUILD) OPENROAD_EXE=$(ROUTER) \
	  SYNTH_NETLIST_FILES=$(PNR_BUILD)/synth/$(PNR_TOP).v MACROS="$(MACROS)" NUM_CORES=$(PNR_JOBS) \
	  CTS_ARGS="$(ROUTER_CTS_ARGS)" \
	  $(if $(PNR_UTILIZATION),CORE_UTILIZATION=$(PNR_UTILIZATION)) \
	  -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish >flow.log 2>&1 || \
	  { tail -n 30 flow.log; exit 1; }
	@status=0; \
	SLOW_LIBS="$(SLOW_LIBS)" FAST_LIBS="$(FAST_LIBS)" MACRO_LIBS="$(MACRO_LIBS)" \
	  scripts/pnr_check.sh $(PNR_BUILD) $(PNR_TOP) $(ROUTER) || status=1; \
	$(EQUIV_RUN) $(PNR_BUILD)/equiv $(PNR_TOP) $(PNR_RESULTS)/6_final.v || status=1; \
	if [ "$(PNR_TOP)" = "$(TOP)" ]; then $(MAKE) --no-print-directory gates || status=1; fi; \
	exit $$status

pnr-units:
	@status=0; \
	for unit in $(PNR_UNITS); do \
	  echo "pnr: $$unit"; \
	  $(MAKE) --no-print-directory pnr PNR_TOP=$$unit || { status=1; echo "pnr: $$unit FAILED"; }; \
	done; \
	exit $$status

# NETLIST SIMULATION
# The netlist of make synth runs the rows of dv/gate/tests.list with the ASAP7 cell models and our macro
# models, from the simulator's unknown start state. GATE_NETLIST may name another netlist of the block.
GATE_NETLIST ?= $(BUILD)/synth/$(TOP).v
CELL_MODELS = $(wildcard $(PLATFORM_DIR)/verilog/stdcell/asap7sc7p5t_*_RVT_*.v) \
  $(PLATFORM_DIR)/verilog/stdcell/empty.v

gates: check-flow-home
	GATE_SIM=$(GATE_SIM) CELL_MODELS="$(CELL_MODELS)" scripts/gates_run.sh dv/gate/tests.list $(GATE_NETLIST) \
	  $(BUILD)/gates

# PROTOCOL MODELS
ifneq ($(wildcard model/model.mk),)
include model/model.mk
else
model:
	@echo "model: model/model.mk is missing, so there is no protocol model to run" >&2
	@exit 1
endif

# FORMAT
format-check:
	@files=$$(find rtl dv -name '*.sv' -o -name '*.svh' 2>/dev/null | sort); \
	test -n "$$files" || { echo "format-check: no SystemVerilog files found" >&2; exit 1; }; \
	status=0; for file in $$files; do verible-verilog-format --verify $$file || status=1; done; exit $$status

clean:
	rm -rf $(BUILD)
