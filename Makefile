SHELL := /bin/bash
TOP := shk_top
RTL_LIST := rtl/shk.f
JOBS ?= $(shell nproc)

# SHIPPED BUILDS
BUILDS := default ist_off bira_off compare_off lbist_off auth_off fbm_off sched_off bus1
PARAMS_default :=
PARAMS_ist_off := IST_EN=0
PARAMS_bira_off := BIRA_EN=0
PARAMS_compare_off := COMPARE_EN=0
PARAMS_lbist_off := LBIST_EN=0
PARAMS_auth_off := AUTH_EN=0
PARAMS_fbm_off := FBM_EN=0
PARAMS_sched_off := SCHED_EN=0
PARAMS_bus1 := BUS_SEGMENTS=1

include tools/flow.mk
include tools/pnr.mk
include tools/gate.mk

.PHONY: lint test test-default-table repair-rate seg-figures rand-sweep coverage formal elab synth mutants mutants-draw clean FORCE

# LINT
lint: $(BUILDS:%=build/lint/%.log)

build/lint/%.log: FORCE
	@mkdir -p $(@D)
	@{ verilator --lint-only -Wall --top-module $(TOP) rtl/lint.vlt -F $(RTL_LIST) \
	    $(addprefix -G,$(PARAMS_$*)) && \
	  slang --quiet -Werror --top $(TOP) -F $(RTL_LIST) $(addprefix -G,$(PARAMS_$*)); \
	} > $@ 2>&1 || { cat $@; echo "lint $*: FAILED (log in $@)"; exit 1; }
	@echo "lint $*: clean"

# SIMULATION
# TEST_ARGS passes further options to the runner, for example
# TEST_ARGS="--only mem_marchc_one --out build/one".
test:
	python3 dv/run_tests.py --out build/test -j $(JOBS) $(TEST_ARGS)

test-default-table:
	python3 dv/run_tests.py --table default --out build/test-default-table -j $(JOBS)

# Repair rate of the analysis engine over 10,000 seeded fault maps
REPAIR_MAPS ?= 10000
REPAIR_OUT ?= build/repair-rate

repair-rate:
	@mkdir -p $(REPAIR_OUT)
	@echo "engine_repair_rate 1 top=shk_engine_tb +MAPS=$(REPAIR_MAPS) +RATE_ONLY" \
	  "+WATCHDOG=100000000 timeout=7200" > $(REPAIR_OUT)/rate.list
	@python3 dv/run_tests.py $(REPAIR_OUT)/rate.list --out $(REPAIR_OUT) -j 1; \
	  status=$$?; grep -h -e "^maps" -e "repair rate" -e "C model" \
	  $(REPAIR_OUT)/engine_repair_rate.1/test.log; exit $$status

# Figures of the split six-core set, from the pins and from the sequencer
SEG_OUT ?= build/seg-figures

seg-figures:
	@mkdir -p $(SEG_OUT)
	@printf "seg_split_pins 61\nseg_split_ist 71\n" > $(SEG_OUT)/split.list
	@python3 dv/run_tests.py $(SEG_OUT)/split.list --out $(SEG_OUT) -j 2; \
	  status=$$?; grep -h "^METRIC split" $(SEG_OUT)/seg_split_*/test.log; exit $$status

# Seed sweep of the whole-block random test, SEEDS seeds from FIRST, outside CI
SEEDS ?= 50
FIRST ?= 1
SWEEP_SIM ?= sim
SWEEP_OUT ?= build/rand-sweep

rand-sweep:
	@python3 scripts/rand_sweep.py $(SWEEP_OUT) --write-list $(FIRST) $(SEEDS) $(SWEEP_SIM)
	@python3 dv/run_tests.py $(SWEEP_OUT)/sweep.list --out $(SWEEP_OUT) -j $(JOBS) \
	  > $(SWEEP_OUT)/run.log; grep -h -v " seed " $(SWEEP_OUT)/run.log | grep -e "^BUILD" -e "^REUSED" -e "^ERROR"; \
	  python3 scripts/rand_sweep.py $(SWEEP_OUT)

# COVERAGE
# Every list but the long runs, on the small table, on Verilator with coverage, then the report.
# Two builds run at a time, with two compile jobs each at JOBS=4. A compile job takes at
# most 0.8 GiB, so memory does not bound them.
COVERAGE_OUT ?= build/coverage
COVERAGE_LISTS := $(filter-out %/long.list %/known_failures.list,$(wildcard dv/tests/*.list))

coverage:
	@mkdir -p $(COVERAGE_OUT) && touch $(COVERAGE_OUT)/run.start
	@python3 dv/run_tests.py $(COVERAGE_LISTS) --coverage --builds 2 -j $(JOBS) \
	  --out $(COVERAGE_OUT)/run; status=$$?; \
	  python3 scripts/coverage_report.py --results $(COVERAGE_OUT)/run/results.json \
	  --since $(COVERAGE_OUT)/run.start --out $(COVERAGE_OUT) || status=1; exit $$status

# FORMAL
formal:
	scripts/formal_run.sh

# ELABORATION AND SYNTHESIS
elab: $(BUILDS:%=build/elab/%.log)

synth: build/synth/report.txt build/synth/margin/report.txt

# MUTANTS
mutants:
	python3 scripts/mutants_run.py -j $(JOBS) $(if $(ROWS),--row $(ROWS) --record)

mutants-draw:
	@test -n "$(UNIT)" -a -n "$(COUNT)" || \
	  { echo "usage: make mutants-draw UNIT=unit[,unit] COUNT=n [TEST=name] [SINCE=rev]"; exit 1; }
	scripts/mutants_draw.sh $(UNIT) $(COUNT) $(TEST) $(if $(SINCE),--since $(SINCE))

clean:
	rm -rf build
