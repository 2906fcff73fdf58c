# DESIGN
export DESIGN_NAME = shk_top
export PLATFORM = ihp-sg13g2

# The layout starts from the netlist of synthesis and reads the same SDC.
# Every path is relative to this folder, so the flow runs from any work folder.
export SYNTH_NETLIST_FILES = $(DESIGN_DIR)/../build/synth/shk_top.v
export SDC_FILE = $(DESIGN_DIR)/shk.sdc

# CORNERS
# Setup is met at the slow corner (1.08 V, 125 C) and hold at the fast one
# (1.32 V, -40 C). Both are timed in every step.
export CORNERS = slow fast

# FLOORPLAN
# The memories, OTP, cores and clock controllers lie outside the block, so
# there are no macros. The power ring sits in the 20 um between core and die.
# Hold repair adds about a fifth to the cell count, so the core leaves room for
# it. At 60 % the repair stopped at its buffer limit and hold failed at the
# fast corner.
export CORE_UTILIZATION = 50
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 20
export PLACE_DENSITY = 0.58

# TIMING REPAIR
export HOLD_SLACK_MARGIN = 0.2
export SETUP_SLACK_MARGIN = 0
export TNS_END_PERCENT = 100

# HOOKS
# The reset is timed from the end of the floorplan on (see the SDC).
export POST_FLOORPLAN_TCL = $(DESIGN_DIR)/floorplan_post.tcl
export POST_FINAL_REPORT_TCL = $(DESIGN_DIR)/final_report.tcl
