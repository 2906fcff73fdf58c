# The floorplan has rows here and its own repair has run, so the SDC read again
# now adds the reset delays, and the constraints written at the end of this step
# carry them into placement.
read_sdc [file join [file dirname [info script]] shk.sdc]
