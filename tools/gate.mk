# NETLIST CHECKS
# Neither target runs in CI. NETLIST names another netlist of the default build.
# equiv proves the routed netlist equal to the RTL, and gate runs the netlist of
# make synth in the simulator.
ROUTED_NETLIST := build/pnr/results/ihp-sg13g2/$(TOP)/base/6_final.v
SYNTH_NETLIST := build/synth/$(TOP).v
CELL_PRIMITIVES := $(STDCELL_DIR)/verilog/sg13g2_udp.v
CELL_MODELS := $(STDCELL_DIR)/verilog/sg13g2_stdcell.v
EQUIV_BUDGET ?= 3600
EQUIV_THREADS ?= 2
EQUIV_OUT ?= build/equiv
GATE_JOBS ?= 2
GATE_TIMEOUT ?= 7200
GATE_OUT ?= build/gate

.PHONY: equiv gate

# EQUIVALENCE
equiv:
	@tools/equiv.sh $(EQUIV_OUT) $(or $(NETLIST),$(ROUTED_NETLIST)) $(TOP) $(RTL_LIST) \
	  $(SYNTH_OPTIONS) --threads $(EQUIV_THREADS) --budget $(EQUIV_BUDGET)

# GATE-LEVEL SIMULATION
# The netlist is synthesized again only when an RTL file or the constraints are newer.
RTL_FILES := $(addprefix $(dir $(RTL_LIST)),$(shell grep -vE '^\s*(\#|//|$$)' $(RTL_LIST)))

$(SYNTH_NETLIST): $(RTL_FILES) syn/shk.sdc
	@mkdir -p $(@D)
	@tools/synth.sh $(@D) $(TOP) $(RTL_LIST) $(SYNTH_OPTIONS)

# The netlist holds no parameters and the default memory table, so every test
# runs on that table, with the cell models' timing off and registers from x.
# The flip-flops, and the latches that clock gates open, come from a copy of the
# cell models in which their outputs change 10 ps after the edge, behind every
# gated clock of that step.
gate: $(or $(NETLIST),$(SYNTH_NETLIST))
	@rm -rf $(GATE_OUT)
	@mkdir -p $(GATE_OUT)
	@python3 tools/gate_netlist.py $< rtl/$(TOP).sv $(GATE_OUT)/netlist --cells $(CELL_MODELS) \
	  --clock-to-q 0.01
	@printf '%s\n' -nospecify $(abspath rtl/shk_pkg.sv) $(CELL_PRIMITIVES) cells_late.v \
	  $(TOP)_gates.v $(TOP).sv > $(GATE_OUT)/netlist/netlist.f
	@{ echo "gate_reset_x 2 table=default timeout=$(GATE_TIMEOUT)"; \
	  echo "fuse_repair_flow 13 table=default timeout=$(GATE_TIMEOUT)"; \
	  echo "lbist_gate 91 table=default timeout=$(GATE_TIMEOUT)"; \
	  echo "auth_gate 12 table=default timeout=$(GATE_TIMEOUT)"; \
	  echo "fbm_default_table 25 table=default timeout=$(GATE_TIMEOUT)"; \
	  echo "sched_bringup 1 table=default timeout=$(GATE_TIMEOUT)"; \
	  echo "seg_pins_two_sets 1 table=default timeout=$(GATE_TIMEOUT)"; \
	  echo "gate_gated_shift 3 table=default timeout=$(GATE_TIMEOUT)"; \
	  echo "gate_reset_traffic 1 table=default timeout=$(GATE_TIMEOUT)"; } > $(GATE_OUT)/gate.list
	python3 dv/run_tests.py $(GATE_OUT)/gate.list --table default \
	  --gate $(GATE_OUT)/netlist/netlist.f --out $(GATE_OUT)/run -j $(GATE_JOBS)
