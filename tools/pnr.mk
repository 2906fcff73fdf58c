# PLACE AND ROUTE
# OpenROAD-flow-scripts runs with laypnr as its OpenROAD. Its synthesis step
# only copies the netlist of synthesis, but it still starts Yosys to do so.
# Every run starts from an empty work folder, so that no report of an earlier
# run can stand in for one of this run.
# Every step runs at laypnr's high effort, and the floorplan hook has setup
# repair give the slack beyond the clock back for area (see README.rst). The
# final report's first hook writes the router's wiring check, and a run that
# takes longer than PNR_TIMEOUT seconds fails.
FLOW_HOME ?= /opt/orfs/flow
PNR_WORK := build/pnr
PNR_CORES ?= 4
PNR_TIMEOUT ?= 3600
LAYPNR := $(shell command -v laypnr)
YOSYS := $(shell command -v yosys)
PNR_FLOW := $(MAKE) --no-print-directory -f $(FLOW_HOME)/Makefile \
  FLOW_HOME=$(FLOW_HOME) \
  DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
  WORK_HOME=$(CURDIR)/$(PNR_WORK) \
  OPENROAD_EXE=$(LAYPNR) \
  YOSYS_EXE=$(YOSYS) \
  NUM_CORES=$(PNR_CORES) \
  OR_ARGS="-effort high" \
  PRE_FLOORPLAN_TCL=$(CURDIR)/tools/pnr_settings.tcl \
  PRE_FINAL_REPORT_TCL=$(CURDIR)/tools/pnr_wiring.tcl

.PHONY: pnr pnr-report

pnr: build/synth/report.txt
	@test -n "$(LAYPNR)" || { echo "pnr: laypnr is not on the path"; exit 1; }
	@test -n "$(YOSYS)" || { echo "pnr: yosys is not on the path"; exit 1; }
	@rm -rf $(addprefix $(PNR_WORK)/,logs objects reports results)
	@mkdir -p $(PNR_WORK)
	@echo "pnr: running the layout, log in $(PNR_WORK)/flow.log"
	@start=$$(date +%s); \
	  timeout $(PNR_TIMEOUT) $(PNR_FLOW) finish > $(PNR_WORK)/flow.log 2>&1; status=$$?; \
	  echo "pnr: flow ended with status $$status after $$(( $$(date +%s) - start )) s"; \
	  if [ $$status -eq 124 ]; then echo "pnr: the flow took more than $(PNR_TIMEOUT) s"; fi; \
	  if [ $$status -ne 0 ]; then tail -n 20 $(PNR_WORK)/flow.log; fi; \
	  python3 scripts/pnr_report.py $(PNR_WORK) || status=1; exit $$status

pnr-report:
	@python3 scripts/pnr_report.py $(PNR_WORK)
