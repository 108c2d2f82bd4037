# ============================================================================
# pnr_align.tcl : port clock follows the tree, sourced after floorplan
# ============================================================================

# The router keeps this setting in the database, so every later stage times
# the ports against the arrival of the clock at the unit's registers.
align_virtual_clocks -follow
