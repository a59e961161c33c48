include tools/tools.mk

SHELL := bash
.SHELLFLAGS := -eo pipefail -c
.DEFAULT_GOAL := ci

TOP := hm_top
RTL_LIST := rtl/hm.f
SDC := syn/hm_top.sdc
NPROC := $(shell nproc)

# Harmattan-DPC, the second block of the repository.
DPC_TOP := hm_dpc_top
DPC_RTL_LIST := rtl/hm_dpc.f
DPC_SDC := syn/hm_dpc_top.sdc
DPC_TEST_LISTS := dv/dpc/unit/*/tests.list dv/dpc/top/*/tests.list
DPC_KNOWN := dv/dpc/known_issues.list
DPC_COVER_EXCLUSIONS := dv/dpc/cover_exclusions.tsv

TEST_TIMEOUT ?= 900
FORMAL_TIMEOUT ?= 3600
SWEEP_TIMEOUT ?= 7200
SWEEP_PARTS ?= $(NPROC)
SWEEP_SAMPLE ?= 256
SWEEP_DIR ?= build/sweep

# Every row of both mutant tables runs, in ci too. MUTANT_UNITS and
# DPC_MUTANT_UNITS limit a run outside ci to the rows of the units they name.
MUTANT_UNITS ?=
DPC_MUTANT_UNITS ?=
DPC_UNITS := sense droop grant energy limit pstate regs
DPC_MUTANTS := TABLE=mutants/dpc_mutants.tsv WAIVERS=mutants/dpc_waivers.tsv PREFIX=hm_dpc ID=D \
  TEST_LISTS="$(DPC_TEST_LISTS)" KNOWN=$(DPC_KNOWN)

ASAP7_LIB_DIR := $(FLOW_HOME)/platforms/asap7/lib/NLDM
SLOW_LIBS := $(sort $(wildcard $(ASAP7_LIB_DIR)/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*))

export SIM SIM_ELAB SIM_INIT SIM_INIT_MODULE TEST_TIMEOUT
export JOBS := $(NPROC)

VERILATOR_LINT := verilator -Wall --lint-only --top-module $(TOP) rtl/lint/verilator.vlt
SLANG_LINT := slang --top $(TOP) -f rtl/lint/slang.f
DPC_VERILATOR_LINT := verilator -Wall --lint-only --top-module $(DPC_TOP) rtl/lint/dpc_verilator.vlt
DPC_SLANG_LINT := slang --top $(DPC_TOP) -f rtl/lint/slang.f

PROOFS := $(basename $(notdir $(wildcard formal/*.sby)))
FORMAL_KNOWN := formal/known_issues.list
LONG_PROOFS := $(filter inv4_requant,$(PROOFS))

.PHONY: ci lint lint-dpc test test-dpc elab elab-dpc coverage coverage-dpc formal $(PROOFS:%=formal-%) mutants mutants-draw mutants-dpc mutants-dpc-draw synth synth-mpm synth-dpc netlist equiv equiv-routed sweep pnr pnr-mpm pnr-dpc check-tools clean

# With two jobs (make -j2 ci) the longest proof runs beside coverage from the
# start, and the other proofs and checks follow one by one as jobs free up.
# Each proof is a job of its own, so no proof runs twice.
ci: MUTANT_UNITS =
ci: DPC_MUTANT_UNITS =
ci: $(LONG_PROOFS:%=formal-%) coverage $(if $(PROOFS),$(PROOFS:%=formal-%),formal) lint test elab mutants

check-tools:
	@missing=0; \
	for tool in $(TOOL_COMMANDS) verilator verilator_coverage slang sby yosys lcov shuf timeout; do \
	  command -v $$tool >/dev/null || { echo "MISSING $$tool"; missing=1; }; \
	done; \
	exit $$missing

# LINT
# make lint checks both blocks, and reports every failure before it stops.
lint:
	@mkdir -p build/lint
	@status=0; \
	for size in full HM_SMALL; do \
	  define=$$([[ $$size == full ]] || echo -D$$size); \
	  echo "verilator, $$size"; \
	  $(VERILATOR_LINT) $$define -f $(RTL_LIST) 2>&1 | tee build/lint/verilator_$$size.log || status=1; \
	  echo "slang, $$size"; \
	  $(SLANG_LINT) $$define -f $(RTL_LIST) 2>&1 | tee build/lint/slang_$$size.log || status=1; \
	done; \
	$(MAKE) --no-print-directory lint-dpc || status=1; \
	exit $$status

lint-dpc:
	@mkdir -p build/dpc_lint
	@status=0; \
	for size in full HM_DPC_SMALL; do \
	  define=$$([[ $$size == full ]] || echo -D$$size); \
	  echo "verilator, $(DPC_TOP), $$size"; \
	  $(DPC_VERILATOR_LINT) $$define -f $(DPC_RTL_LIST) 2>&1 | tee build/dpc_lint/verilator_$$size.log || status=1; \
	  echo "slang, $(DPC_TOP), $$size"; \
	  $(DPC_SLANG_LINT) $$define -f $(DPC_RTL_LIST) 2>&1 | tee build/dpc_lint/slang_$$size.log || status=1; \
	done; \
	exit $$status

# SIMULATION
# The two blocks keep their own test lists and known issues.
test:
	@status=0; \
	scripts/run_tests.sh build/test || status=1; \
	$(MAKE) --no-print-directory test-dpc || status=1; \
	exit $$status

test-dpc:
	TEST_LISTS="$(DPC_TEST_LISTS)" KNOWN=$(DPC_KNOWN) scripts/run_tests.sh build/dpc_test

# Every command from 0 to 16383, with the per-phase check on every MSB
# boundary and on a fixed random sample of SWEEP_SAMPLE other commands.
sweep:
	@mkdir -p $(SWEEP_DIR)
	awk -v parts=$(SWEEP_PARTS) -v sample=$(SWEEP_SAMPLE) '$$1 == "edge_sweep" { \
	    for (part = 0; part < parts; part++) { \
	      printf "dv/top/tb_plant edge_sweep_%d %s %s", part, $$2, $$3; \
	      for (field = 4; field <= NF; field++) if ($$field !~ /^\+(d_(first|last|stride)|sample_size)=/) printf " %s", $$field; \
	      printf " +d_first=%d +d_last=16383 +d_stride=%d +sample_size=%d\n", part, parts, sample; \
	    } \
	    found = 1 } \
	  END { if (!found) { print "no edge_sweep line in dv/top/tb_plant/tests.list" > "/dev/stderr"; exit 1 } }' \
	  dv/top/tb_plant/tests.list >$(SWEEP_DIR)/sweep_jobs.txt
	TEST_TIMEOUT=$(SWEEP_TIMEOUT) scripts/run_tests.sh $(SWEEP_DIR) $(SWEEP_DIR)/sweep_jobs.txt

# COVERAGE
# Each block is measured on its own tests and reported against its own RTL.
coverage:
	@status=0; \
	scripts/coverage.sh build/coverage || status=1; \
	$(MAKE) --no-print-directory coverage-dpc || status=1; \
	exit $$status

coverage-dpc:
	TEST_LISTS="$(DPC_TEST_LISTS)" KNOWN=$(DPC_KNOWN) RTL_LIST=$(DPC_RTL_LIST) COVER_EXCLUSIONS=$(DPC_COVER_EXCLUSIONS) \
	  scripts/coverage.sh build/dpc_coverage

# ELABORATION
elab:
	@mkdir -p build/elab
	@status=0; \
	$(ELAB) --top $(TOP) -f $(RTL_LIST) 2>&1 | tee build/elab/elab.log || status=1; \
	$(MAKE) --no-print-directory elab-dpc || status=1; \
	exit $$status

elab-dpc:
	@mkdir -p build/dpc_elab
	$(ELAB) --top $(DPC_TOP) -f $(DPC_RTL_LIST) 2>&1 | tee build/dpc_elab/elab.log

# FORMAL
# The proofs run side by side, one job each, and each has its own time limit.
formal:
	@[[ -n "$(PROOFS)" ]] || { echo "no proofs in formal/"; exit 1; }
	@mkdir -p build/formal
	@$(MAKE) --no-print-directory -k -j$(words $(PROOFS)) $(PROOFS:%=formal-%)

# A proof in formal/known_issues.list that fails with a counterexample prints
# KNOWN and does not fail the target. A timeout or an error still fails it.
$(PROOFS:%=formal-%): formal-%:
	@mkdir -p build/formal
	@reason=$$(awk -v t=$* '$$1 == t { $$1 = ""; sub(/^ /, ""); print; exit }' $(FORMAL_KNOWN)); \
	if (cd formal && timeout --signal=INT --kill-after=60 $(FORMAL_TIMEOUT) sby -f --prefix ../build/formal/$* $*.sby) >build/formal/$*.log 2>&1; then \
	  echo "PASS $*$${reason:+, listed as a known issue but passes, so it can leave $(FORMAL_KNOWN)}"; \
	else \
	  tasks=$$(sed -nE 's/.*\/([A-Za-z0-9_]+)\] DONE \(([A-Z]+).*/\1 \2/p' build/formal/$*.log | paste -sd ' '); \
	  if [[ -n $$reason ]] && grep -q 'DONE (FAIL' build/formal/$*.log && \
	     ! grep -qE 'DONE \((ERROR|TIMEOUT|UNKNOWN)' build/formal/$*.log; then \
	    echo "KNOWN $*: $$tasks; known issue: $$reason"; \
	  else \
	    echo "FAIL $*: $$tasks (build/formal/$*.log, $(FORMAL_TIMEOUT) s limit)"; \
	    exit 1; \
	  fi; \
	fi

# MUTANTS
# The DPC rows have a table, waivers and row names of their own.
mutants:
	@status=0; \
	scripts/mutants.sh run build/mutants $(MUTANT_UNITS) || status=1; \
	$(DPC_MUTANTS) scripts/mutants.sh run build/dpc_mutants $(DPC_MUTANT_UNITS) || status=1; \
	exit $$status

mutants-draw:
	scripts/mutants.sh draw mutants/mutants.tsv

mutants-dpc:
	$(DPC_MUTANTS) scripts/mutants.sh run build/dpc_mutants $(DPC_MUTANT_UNITS)

mutants-dpc-draw:
	$(DPC_MUTANTS) UNITS="$(DPC_UNITS)" scripts/mutants.sh draw mutants/dpc_mutants.tsv

# SYNTHESIS
# Synthesis reads a copy of rtl/, so the netlist and its reports match one
# version of the source. The netlist is a file target, so the netlist, layout
# and equivalence targets reuse it until the source or the constraints change.
# make synth then checks its reports, and fails on negative setup slack.
SYNTH_DIR := build/synth
SYNTH_NETLIST := $(SYNTH_DIR)/$(TOP).v
RTL_SOURCES := $(RTL_LIST) $(wildcard rtl/*.sv rtl/*.svh)

$(SYNTH_NETLIST): $(RTL_SOURCES) $(SDC) tools/synth.tcl
	@[[ -n "$(SLOW_LIBS)" ]] || { echo "no ASAP7 slow-corner libraries under '$(ASAP7_LIB_DIR)'"; exit 1; }
	@rm -rf $(SYNTH_DIR)
	@mkdir -p $(SYNTH_DIR)
	@cp -r rtl $(SYNTH_DIR)/rtl
	@sed -E 's#(^|\+)rtl(/|$$)#\1$(SYNTH_DIR)/rtl\2#' $(RTL_LIST) >$(SYNTH_DIR)/files.f
	TMPDIR=/tmp NUM_CORES=$(NPROC) $(SYNTH) $(TOP) $(SYNTH_DIR)/files.f $(SDC) $(SYNTH_DIR) $(SLOW_LIBS) 2>&1 \
	  | tee $(SYNTH_DIR)/synth.log || { rm -f $@; exit 1; }
	@[[ -s $@ ]] || { echo "synthesis wrote no netlist"; exit 1; }

synth-mpm: $(SYNTH_NETLIST)
	$(SYNTH_CHECK) $(SYNTH_DIR)

# Harmattan-DPC at 500 MHz, slow corner. The same script and check take the
# DPC top, file list and constraints.
DPC_SYNTH_DIR := build/dpc_synth
DPC_SYNTH_NETLIST := $(DPC_SYNTH_DIR)/$(DPC_TOP).v
DPC_RTL_SOURCES := $(DPC_RTL_LIST) $(wildcard rtl/*.sv rtl/*.svh)

$(DPC_SYNTH_NETLIST): $(DPC_RTL_SOURCES) $(DPC_SDC) tools/synth.tcl
	@[[ -n "$(SLOW_LIBS)" ]] || { echo "no ASAP7 slow-corner libraries under '$(ASAP7_LIB_DIR)'"; exit 1; }
	@rm -rf $(DPC_SYNTH_DIR)
	@mkdir -p $(DPC_SYNTH_DIR)
	@cp -r rtl $(DPC_SYNTH_DIR)/rtl
	@sed -E 's#(^|\+)rtl(/|$$)#\1$(DPC_SYNTH_DIR)/rtl\2#' $(DPC_RTL_LIST) >$(DPC_SYNTH_DIR)/files.f
	TMPDIR=/tmp NUM_CORES=$(NPROC) $(SYNTH) $(DPC_TOP) $(DPC_SYNTH_DIR)/files.f $(DPC_SDC) $(DPC_SYNTH_DIR) $(SLOW_LIBS) 2>&1 \
	  | tee $(DPC_SYNTH_DIR)/synth.log || { rm -f $@; exit 1; }
	@[[ -s $@ ]] || { echo "synthesis wrote no netlist"; exit 1; }

synth-dpc: $(DPC_SYNTH_NETLIST)
	$(SYNTH_CHECK) $(DPC_SYNTH_DIR)

# make synth checks both blocks, each on its own, and fails if either misses.
synth: $(SYNTH_NETLIST) $(DPC_SYNTH_NETLIST)
	@status=0; \
	for dir in $(SYNTH_DIR) $(DPC_SYNTH_DIR); do \
	  echo "== $$dir"; $(SYNTH_CHECK) $$dir || status=1; \
	done; \
	exit $$status

# NETLIST SIMULATION
# Each test named here runs on the netlist of its block with the ASAP7 cell
# models, once with every flop started from a random value and once from
# unknown values. tb_top and tb_dpc compare the outputs with their model, and
# from the first fall of reset on fail on any unknown output.
NETLIST ?= $(SYNTH_NETLIST)
NETLIST_DIR ?= build/netlist
NETLIST_TESTS := loop_shed_fault reset
DPC_NETLIST ?= $(DPC_SYNTH_NETLIST)
DPC_NETLIST_DIR ?= build/dpc_netlist
DPC_NETLIST_TESTS := dpc_reset_first_cycle dpc_random_resets dpc_power_random_resets
DPC_NETLIST_LISTS := dv/dpc/top/tb_dpc/tests.list dv/dpc/top/tb_dpc_power/tests.list
NETLIST_STARTS := random x
ASAP7_CELL_MODELS := $(sort $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/asap7sc7p5t_*_RVT_TT_*.v))

# One block on its netlist. Arguments: netlist, output folder, file list,
# testbench folder, tests, test lists. The power tests of tb_dpc_power run the
# same testbench, so every DPC test builds from the files of tb_dpc.
define netlist_block
for start in $(NETLIST_STARTS); do \
  for test in $(5); do \
    line=$$(awk -v t=$$test '$$1 == t { print; exit }' $(6)); \
    if [[ -z $$line ]]; then echo "FAIL  $$test is not in $(6)"; status=1; continue; fi; \
    NETLIST_CELLS="$(ASAP7_CELL_MODELS)" NETLIST_LIST=$(3) $(NETLIST_SIM) $(2)/$$start $(1) $$start $(4) $$line || status=1; \
  done; \
done
endef

netlist: $(NETLIST) $(DPC_NETLIST)
	@[[ -n "$(ASAP7_CELL_MODELS)" ]] || { echo "no ASAP7 cell models under '$(FLOW_HOME)/platforms/asap7/verilog/stdcell'"; exit 1; }
	@rm -rf $(NETLIST_DIR) $(DPC_NETLIST_DIR)
	@mkdir -p $(NETLIST_DIR) $(DPC_NETLIST_DIR)
	@status=0; \
	$(call netlist_block,$(NETLIST),$(NETLIST_DIR),$(RTL_LIST),dv/top/tb_top,$(NETLIST_TESTS),dv/top/tb_top/tests.list); \
	$(call netlist_block,$(DPC_NETLIST),$(DPC_NETLIST_DIR),$(DPC_RTL_LIST),dv/dpc/top/tb_dpc,$(DPC_NETLIST_TESTS),$(DPC_NETLIST_LISTS)); \
	exit $$status

# LAYOUT
# The layout starts from the netlist of synthesis. Every run starts in an empty
# folder, so no report of an earlier run can be read as this run's.
PNR_DIR := build/pnr
PNR_LOGS := $(PNR_DIR)/logs/asap7/$(TOP)/base
ROUTED_NETLIST := $(PNR_DIR)/results/asap7/$(TOP)/base/6_final.v
ROUTED_DB := $(PNR_DIR)/results/asap7/$(TOP)/base/6_final.odb
PNR_METRICS := finish__timing__(setup|hold)__(ws|tns)|detailedroute__route__drc_errors|detailedroute__antenna__violating__nets|finish__design__instance__count__stdcell

$(ROUTED_NETLIST): $(SYNTH_NETLIST) syn/config.mk $(SDC) syn/reset_timing.tcl
	@rm -rf $(PNR_DIR)
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	  WORK_HOME=$(CURDIR)/$(PNR_DIR) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NPROC) || { rm -f $@; exit 1; }
	@[[ -s $@ ]] || { echo "the layout flow wrote no routed netlist"; exit 1; }

# The checks of a layout run: every metric present and numeric, no negative
# setup or hold slack (each the worst over both corners), no routing or antenna
# violation, and no open, dead end, ring or joint in the routed wiring.
# Arguments: log folder, run folder, routed database.
define pnr_check
{ grep -ohE '"($(PNR_METRICS))": [^,}]*' $(1)/5_2_route.json $(1)/6_report.json | tr -d '"'; \
  ROUTED_DB=$(3) $(ROUTE_CHECK) >$(2)/wiring.log 2>&1 && grep -E '^wiring faults: ' $(2)/wiring.log; } \
  | tee $(2)/summary.txt \
  && awk -F': ' '/__(ws|tns)/ && $$2 < 0 { bad = 1 } /(drc_errors|violating__nets|faults)/ && $$2 > 0 { bad = 1 } \
    $$2 !~ /^-?[0-9.e+-]+$$/ { bad = 1 } \
    !seen[$$1]++ { keys++ } END { exit bad || keys != 8 }' $(2)/summary.txt \
  || { echo "the layout in $(2) fails its checks"; false; }
endef

pnr-mpm: $(ROUTED_NETLIST)
	@$(call pnr_check,$(PNR_LOGS),$(PNR_DIR),$(ROUTED_DB))

# Harmattan-DPC from the netlist of synth-dpc, with its own configuration.
DPC_PNR_DIR := build/dpc_pnr
DPC_PNR_LOGS := $(DPC_PNR_DIR)/logs/asap7/$(DPC_TOP)/base
DPC_ROUTED_NETLIST := $(DPC_PNR_DIR)/results/asap7/$(DPC_TOP)/base/6_final.v
DPC_ROUTED_DB := $(DPC_PNR_DIR)/results/asap7/$(DPC_TOP)/base/6_final.odb

$(DPC_ROUTED_NETLIST): $(DPC_SYNTH_NETLIST) syn/dpc_config.mk $(DPC_SDC) syn/reset_timing.tcl
	@rm -rf $(DPC_PNR_DIR)
	TMPDIR=/tmp $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/dpc_config.mk \
	  WORK_HOME=$(CURDIR)/$(DPC_PNR_DIR) OPENROAD_EXE=$(PNR_EXE) NUM_CORES=$(NPROC) || { rm -f $@; exit 1; }
	@[[ -s $@ ]] || { echo "the layout flow wrote no routed netlist"; exit 1; }

pnr-dpc: $(DPC_ROUTED_NETLIST)
	@$(call pnr_check,$(DPC_PNR_LOGS),$(DPC_PNR_DIR),$(DPC_ROUTED_DB))

# make pnr lays out both blocks, each whole, checks each layout on its own,
# proves each routed netlist equal to its RTL, and fails if any of these misses.
pnr: $(ROUTED_NETLIST) $(DPC_ROUTED_NETLIST)
	@status=0; \
	echo "== $(PNR_DIR)"; $(call pnr_check,$(PNR_LOGS),$(PNR_DIR),$(ROUTED_DB)) || status=1; \
	echo "== $(DPC_PNR_DIR)"; $(call pnr_check,$(DPC_PNR_LOGS),$(DPC_PNR_DIR),$(DPC_ROUTED_DB)) || status=1; \
	echo "== routed netlists against the RTL"; $(equiv_routed); \
	exit $$status

# EQUIVALENCE
# The reference is read from the copy of rtl/ that synthesis read. equiv proves
# the synthesized netlists of both blocks, equiv-routed the routed ones, with
# the hints of synthesis. Arguments: run folder, netlist, synthesis folder, top.
equiv_run = NUM_CORES=$(NPROC) $(EQUIV) $(1) $(2) $(3)/stages $(4) $(3)/files.f $(SLOW_LIBS)
equiv_synth = $(call equiv_run,build/equiv/synth,$(SYNTH_NETLIST),$(SYNTH_DIR),$(TOP)) || status=1; \
  $(call equiv_run,build/equiv/dpc_synth,$(DPC_SYNTH_NETLIST),$(DPC_SYNTH_DIR),$(DPC_TOP)) || status=1
equiv_routed = $(call equiv_run,build/equiv/routed,$(ROUTED_NETLIST),$(SYNTH_DIR),$(TOP)) || status=1; \
  $(call equiv_run,build/equiv/dpc_routed,$(DPC_ROUTED_NETLIST),$(DPC_SYNTH_DIR),$(DPC_TOP)) || status=1

equiv: $(SYNTH_NETLIST) $(DPC_SYNTH_NETLIST)
	@status=0; $(equiv_synth); exit $$status

equiv-routed: $(ROUTED_NETLIST) $(DPC_ROUTED_NETLIST)
	@status=0; $(equiv_routed); exit $$status

clean:
	rm -rf build/lint build/test build/dpc_lint build/dpc_test build/dpc_elab build/sweep build/coverage build/dpc_coverage build/elab build/formal build/mutants build/dpc_mutants build/synth build/dpc_synth build/netlist build/dpc_netlist build/equiv build/pnr build/dpc_pnr
