PDK_ROOT ?= /opt/pdk
STDCELL_DIR := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SLOW_LIB := $(STDCELL_DIR)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
TECH_LEF := $(STDCELL_DIR)/lef/sg13g2_tech.lef

# SIMULATOR
# The test runner reads these. {seed} is replaced by the seed of each test.
# The runner starts one simulator per core, so each keeps to one thread. With its
# default threads, fbm_pins_rate took 21 s of processor time for 7 s of wall clock;
# with one simulation and one build thread it took 14 s.
SIM_NAME := poppy
SIM_CHECK := poppy sim --lint-only --build-threads 1 --timescale 1ns/1ps --top shk_tb
SIM_RUN := poppy sim --threads 1 --build-threads 1 --timescale 1ns/1ps --top shk_tb --seed {seed}
SIM_RANDOM_INIT := --two-state=random:{seed} --two-state-module shk_top
# The runner compiles the C model once into {lib}.so and loads it in every run,
# in place of the C sources that the simulator would compile for each test.
SIM_DPI_LIB := -sv_lib {lib}
export SIM_NAME SIM_CHECK SIM_RUN SIM_RANDOM_INIT SIM_DPI_LIB

# ELABORATION CHECK
# The intended latches sit behind wrappers: the TAP output latch, the latch words
# of the register file and the clock gate. These are black boxes here, and every
# other latch is refused. The check defines SYNTHESIS, under which the clock-gate
# wrapper places the library's gate, which the check has no library for, so the
# macro is taken back.
ELAB_BOXES := shk_latch shk_latch_word shk_clock_gate
ELAB_CHECK := gatesyn lint --top $(TOP) --rules chip --no-latches -U SYNTHESIS \
  $(addprefix --blackbox ,$(ELAB_BOXES))

build/elab/%.log: FORCE
	@mkdir -p $(@D)
	@if $(ELAB_CHECK) $(addprefix -G,$(PARAMS_$*)) -F $(RTL_LIST) > $@ 2>&1; then \
	  echo "elab $*: clean"; \
	else \
	  cat $@; echo "elab $*: FAILED (log in $@)"; exit 1; \
	fi

# SYNTHESIS
SYNTH_OPTIONS := --lib $(SLOW_LIB) --lef $(TECH_LEF) --sdc syn/shk.sdc --threads $(JOBS)

build/synth/report.txt: FORCE
	@mkdir -p $(@D)
	@grep -qx 'set clk_period 15.625' syn/shk.sdc || \
	  { echo "synth: syn/shk.sdc does not give the specification's clock of 15.625 ns"; exit 1; }
	@tools/synth.sh $(@D) $(TOP) $(RTL_LIST) $(SYNTH_OPTIONS)

# Synthesis spends spare slack on area, so a path's reported slack is not its
# margin. The design is built again at 90 % of the period, and every path keeps
# a tenth of the period when that build still meets its clock.
MARGIN_SDC := build/synth/margin/shk.sdc

build/synth/margin/report.txt: FORCE
	@mkdir -p $(@D)
	@awk '/^set clk_period / { $$3 = $$3 * 0.9; found = 1 } { print } END { exit !found }' \
	  syn/shk.sdc > $(MARGIN_SDC) || { echo "synth margin: no clock period in syn/shk.sdc"; exit 1; }
	@SYNTH_LATE_CHECK=0 tools/synth.sh $(@D) $(TOP) $(RTL_LIST) $(subst syn/shk.sdc,$(MARGIN_SDC),$(SYNTH_OPTIONS)) \
	  > $(@D)/synth.out 2>&1 || { cat $(@D)/synth.out; exit 1; }
	@line=$$(grep -E 'the clock of [0-9.]+ ns is met with' $@) || \
	  { echo "synth margin: the build at 90 % of the period misses its clock (see $@)"; exit 1; }; \
	  echo "margin: $$line"
