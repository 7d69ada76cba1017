# =============================================================================
# Makefile : lint, tests, elaboration, models and sign-off runs
# =============================================================================

BUILD       ?= build
SEED        ?= 1
TESTS       ?= *
ERROR_LIMIT ?= 10
TOP         := hly_llc
FLIST       := rtl/hly_llc.f
MACRO_FLIST := rtl/common/macros/macros.f
MACRO_FILES  = $(shell grep -v '^\s*\(#\|//\|$$\)' $(MACRO_FLIST) 2>/dev/null)

.DEFAULT_GOAL := all

include tools/tools.mk

# Shipped builds: name and top parameters
BUILDS      := full:-GSLICES=8:-GSETS=512 test:-GSLICES=8:-GSETS=64 layout:-GSLICES=2:-GSETS=64

# Test entries and mutant rows that run in make regress instead of CI
REGRESS_LIST  := dv/regress.list
REGRESS_TESTS  = $(shell awk '$$1 == "test" {print $$2}' $(REGRESS_LIST))
REGRESS_ROWS   = $(shell awk '$$1 == "mutant" {print $$2}' $(REGRESS_LIST))

.PHONY: all lint test elab formal model sim mutants coverage regress synth pnr equiv gls clean

all: lint test elab

# -----------------------------------------------------------------------------
# Lint
# -----------------------------------------------------------------------------

lint:
	@mkdir -p $(BUILD)/lint
	@set -e; for b in $(BUILDS); do \
	  name=$${b%%:*}; params=$$(echo $${b#*:} | tr ':' ' '); \
	  echo "lint $$name: verilator"; \
	  verilator --lint-only -Wall --top-module $(TOP) $$params rtl/lint/waivers.vlt -f $(MACRO_FLIST) -f $(FLIST); \
	  echo "lint $$name: slang"; \
	  slang --top $(TOP) $$(echo $$params | sed 's/-G/-G /g') -f $(MACRO_FLIST) -f $(FLIST) -q; \
	done
	@echo "lint passed"

# -----------------------------------------------------------------------------
# Tests
# -----------------------------------------------------------------------------

# The entries of the regress list run here only when TESTS names one exactly
test:
	@SIM_CMD="$(SIM_CMD)" SIM_RANDOM="$(SIM_RANDOM)" SIM_ERRORS="$(SIM_ERRORS)" SKIP="$(REGRESS_TESTS)" \
	  dv/scripts/run_tests.sh dv/tests.list $(BUILD) '$(TESTS)'

# One simulation: make sim SIM_F=dv/unit/x/x_tb.f SIM_TOP=tb SEED=3 ARGS=+foo
sim:
	$(SIM_CMD) -f $(SIM_F) --top $(SIM_TOP) --seed $(SEED) $(ARGS)

# Mutants: every row of dv/mutants/mutants.tsv killed by its test, proved
# equivalent or waived
mutants:
	@JOBS=$${JOBS:-$$(nproc)} BUILD=$(BUILD)/mutants EXCLUDE="$(REGRESS_ROWS)" dv/mutants/run.sh

# Line, branch and cover-point coverage of the top-level tests in Verilator,
# against 90% of the lines and branches of rtl/
coverage:
	@dv/scripts/coverage.sh $(BUILD)

# Release run outside CI: the listed tests and mutant rows, then coverage.
# Every part runs, and the target fails if any of them fails.
regress:
	@rc=0; \
	echo "regress: tests"; \
	SIM_CMD="$(SIM_CMD)" SIM_RANDOM="$(SIM_RANDOM)" SIM_ERRORS="$(SIM_ERRORS)" ONLY="$(REGRESS_TESTS)" \
	  dv/scripts/run_tests.sh dv/tests.list $(BUILD) '*' || rc=1; \
	echo "regress: mutants"; \
	if [ -n "$(strip $(REGRESS_ROWS))" ]; then \
	  JOBS=$${JOBS:-$$(nproc)} BUILD=$(BUILD)/regress_mutants dv/mutants/run.sh $(REGRESS_ROWS) || rc=1; \
	else echo "no mutant rows in $(REGRESS_LIST)"; fi; \
	echo "regress: coverage"; \
	dv/scripts/coverage.sh $(BUILD) || rc=1; \
	if [ $$rc -eq 0 ]; then echo "regress passed"; else echo "regress failed"; fi; \
	exit $$rc

# -----------------------------------------------------------------------------
# Elaboration in synthesis
# -----------------------------------------------------------------------------

elab:
	@mkdir -p $(BUILD)/elab
	@set -e; for b in $(BUILDS); do \
	  name=$${b%%:*}; params=$$(echo $${b#*:} | tr ':' ' '); \
	  echo "elab $$name"; \
	  $(ELAB_CMD) --top $(TOP) $$params $(ELAB_MACROS) -f $(FLIST) >$(BUILD)/elab/$$name.log 2>&1 \
	    || { tail -n 30 $(BUILD)/elab/$$name.log; exit 1; }; \
	done
	@echo "elab passed"

# -----------------------------------------------------------------------------
# Formal proofs: every task of every formal/*/*.sby must pass
# -----------------------------------------------------------------------------

formal:
	@mkdir -p $(BUILD)/formal
	@set -e; for f in formal/*/*.sby; do \
	  name=$$(basename $$f .sby); \
	  echo "formal $$name"; \
	  (cd $$(dirname $$f) && sby -f --prefix $(abspath $(BUILD))/formal/$$name $$name.sby) \
	    >$(BUILD)/formal/$$name.log 2>&1 \
	    || { tail -n 20 $(BUILD)/formal/$$name.log; exit 1; }; \
	done
	@echo "formal passed"

# -----------------------------------------------------------------------------
# Synthesis and static timing of the full-size build (outside CI)
# -----------------------------------------------------------------------------

SYNTH_PARAMS ?= SLICES=8,SETS=512

synth:
	@$(SYNTH_RUN) $(BUILD)/synth $(TOP) $(FLIST) $(MACRO_FLIST) syn/$(TOP).sdc $(SYNTH_PARAMS)

# -----------------------------------------------------------------------------
# Layout, equivalence and gate-level runs of the layout build (outside CI)
# -----------------------------------------------------------------------------

PNR_PARAMS  ?= SLICES=2,SETS=64
PNR_DIR      = $(abspath $(BUILD))/pnr
PNR_RUN     := $(TOP)_layout
PNR_RESULTS  = $(PNR_DIR)/results/asap7/$(PNR_RUN)/base
PNR_NETLIST  = $(PNR_DIR)/synth/$(TOP).v
PNR_FINAL    = $(PNR_RESULTS)/6_final.v
PNR_FLOW     = $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
               DESIGN_CONFIG=$(abspath syn/config.mk) WORK_HOME=$(PNR_DIR) \
               OPENROAD_EXE=$(PNR_EXE) SYNTH_NETLIST_FILES=$(PNR_NETLIST) \
               CTS_ARGS="$(PNR_CTS_ARGS)"

# The second call names the copied netlist and constraints as old, because
# the flow would otherwise start again from synthesis
pnr:
	@$(LAYOUT_SYNTH_RUN) $(PNR_DIR)/synth $(TOP) $(FLIST) $(MACRO_FLIST) syn/$(TOP)_layout.sdc $(PNR_PARAMS)
	@rm -rf $(PNR_DIR)/results $(PNR_DIR)/logs $(PNR_DIR)/reports $(PNR_DIR)/objects
	$(PNR_FLOW) synth
	$(PNR_FLOW) -o $(PNR_RESULTS)/1_2_yosys.v -o $(PNR_RESULTS)/1_2_yosys.sdc finish
	@python3 syn/pnr_report.py $(PNR_DIR) $(PNR_RUN) >$(PNR_DIR)/summary.txt; rc=$$?; \
	  cat $(PNR_DIR)/summary.txt; exit $$rc

EQ_NETLIST ?= $(PNR_FINAL)

equiv:
	@$(EQ_RUN) $(BUILD)/equiv $(PNR_DIR)/synth $(EQ_NETLIST) $(TOP)

GLS_TESTS       ?= top_target2 top_random_1 top_stash_basic top_stash2_random_1 top_bw_rate_10pct \
                   top_bw_reset top_bw_commit_held top_bw_random_1
GLS_NETLIST     ?= $(PNR_FINAL)
GLS_LIMIT       ?= 7200
GLS_CELL_MODELS  = $(wildcard $(FLOW_HOME)/platforms/asap7/verilog/stdcell/*RVT*.v) \
                   $(FLOW_HOME)/platforms/asap7/verilog/stdcell/empty.v
GLS_DEFINES      = $(foreach p,$(subst $(comma), ,$(PNR_PARAMS)),+define+HLY_TB_$(p))
GLS_NETLIST_LINE = ^control outputs unknown before the first clock edge: [0-9]+ of [0-9]+ bits$$
comma           := ,

# The listed tests run from dv/tests.list with the netlist in place of the
# RTL, from unknown flop and RAM contents. The known issues of the RTL runs
# excuse no failure here. The same entries then run on the RTL of the layout
# build, and each netlist log must match its RTL log line for line.
gls:
	@mkdir -p $(BUILD)/gls/rtl
	@test -f $(GLS_NETLIST) || { echo "no netlist $(GLS_NETLIST)"; exit 1; }
	@: >$(BUILD)/gls/rtl/tests.list; \
	for t in $(GLS_TESTS); do \
	  rm -f $(BUILD)/gls/tests/$$t.log $(BUILD)/gls/rtl/tests/$$t.log; \
	  awk -v name=$$t -v limit=$(GLS_LIMIT) -v rtl=$(BUILD)/gls/rtl/tests.list \
	    '$$1 == name { $$2 = "dv/tb/hly_tb_layout.f"; print >>rtl; \
	                   $$2 = "dv/tb/hly_tb_gls.f"; $$5 = limit; print; found = 1 } \
	     END { if (!found) { print "no test " name > "/dev/stderr"; exit 1 } }' dv/tests.list \
	    || exit 1; \
	done >$(BUILD)/gls/tests.list
	@rc=0; \
	SIM_CMD="$(GLS_SIM_CMD) $(GLS_DEFINES) $(GLS_NETLIST)" SIM_RANDOM="" SIM_ERRORS="$(SIM_ERRORS)" KNOWN_ISSUES="" \
	  dv/scripts/run_tests.sh $(BUILD)/gls/tests.list $(BUILD)/gls || rc=1; \
	echo "gls: the same entries on the RTL"; \
	SIM_CMD="$(SIM_CMD)" SIM_RANDOM="$(SIM_RANDOM)" SIM_ERRORS="$(SIM_ERRORS)" KNOWN_ISSUES="" \
	  dv/scripts/run_tests.sh $(BUILD)/gls/rtl/tests.list $(BUILD)/gls/rtl || rc=1; \
	echo "gls: netlist logs against the RTL logs"; \
	dv/scripts/compare_logs.py $(GLS_LOG_DROP) --netlist '$(GLS_NETLIST_LINE)' \
	  $(BUILD)/gls/tests $(BUILD)/gls/rtl/tests $(GLS_TESTS) || rc=1; \
	exit $$rc

# -----------------------------------------------------------------------------
# Protocol models (outside CI)
# -----------------------------------------------------------------------------

# Each model runs on one thread, with a time limit in seconds and a memory
# limit in KiB. A model with a PLANS constant runs once per plan, with PLAN
# set to each value in turn, and every run has the full limits. MODEL_PLANS
# picks some of the plans, for example MODEL_PLANS='4 6'. MODEL_SET sets
# constants of the models the other way, for example
# MODEL_SET='ECC_HOLD=false', in a copy under $(BUILD)/model.
MODELS      ?= $(wildcard model/*.m)
MODEL_TIME  ?= 300
MODEL_MEM   ?= 4194304
MODEL_PLANS ?=
MODEL_SET   ?=

model:
	@mkdir -p $(BUILD)/model
	@command -v rumur >/dev/null || { echo "model: rumur not found"; exit 1; }
	@set -e; for m in $(MODELS); do \
	  plans=$$(sed -n 's/^ *PLANS *: *\([0-9]*\);.*/\1/p' $$m); \
	  runs=$$(seq 0 $$(( $${plans:-1} - 1 ))); \
	  [ -z "$$plans" ] || [ -z "$(MODEL_PLANS)" ] || runs="$(MODEL_PLANS)"; \
	  for plan in $$runs; do \
	  n=$$(basename $$m .m)$${plans:+_plan$$plan}; \
	  log=$(BUILD)/model/$$n.log; \
	  src=$(BUILD)/model/$$n.m; \
	  cp $$m $$src; \
	  for set in $${plans:+PLAN=$$plan} $(MODEL_SET); do \
	    key=$${set%%=*}; value=$${set#*=}; \
	    grep -q "^ *$$key *: .*;" $$src || { echo "model $$n: no constant $$key"; exit 1; }; \
	    sed -i "s/^\( *$$key *: *\)[^;]*;/\1$$value;/" $$src; \
	    echo "model $$n: $$key set to $$value"; \
	  done; \
	  rumur --threads 1 --output $(BUILD)/model/$$n.c $$src; \
	  cc -std=c11 -O2 -mcx16 -o $(BUILD)/model/$$n $(BUILD)/model/$$n.c -lpthread; \
	  echo "model $$n"; \
	  rc=0; start=$$(date +%s); \
	  ( ulimit -v $(MODEL_MEM); exec timeout $(MODEL_TIME) $(BUILD)/model/$$n ) >$$log 2>&1 || rc=$$?; \
	  grep -E 'failed|deadlock|cover "' $$log || true; \
	  sed -n '/^Status:/,$$p' $$log; \
	  echo "model $$n: exit $$rc after $$(( $$(date +%s) - start )) s"; \
	  if [ $$rc -eq 124 ]; then echo "model $$n: time-out"; exit 1; fi; \
	  if [ $$rc -ne 0 ] || ! grep -q 'No error found' $$log; then \
	    echo "model $$n: failed, see $$log"; exit 1; \
	  fi; \
	  done; \
	done

clean:
	rm -rf $(BUILD)
