# AREA FOR SLACK
# Timing-driven placement and setup repair give the slack beyond the clock back for area.
# The setting is kept in the design, so every later step has it.
set_opt_config -spend_slack 1
