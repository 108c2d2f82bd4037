# ============================================================================
# corner_modes.tcl : one timing mode for each corner
# ============================================================================

# A virtual clock that follows the tree takes one latency for all the scenes
# of its mode, which spans the WC and BC trees when both corners share a
# mode. Each corner is given a mode of its own, with the constraints of the
# stage, so the port clock takes the tree of that corner alone.
set mode_sdc $::env(OBJECTS_DIR)/corner_modes.sdc
write_sdc $mode_sdc

# The scenes made with the libraries cannot be removed, so they are left in
# a mode without constraints, where nothing is timed.
set_mode flow_scenes

foreach corner $::env(CORNERS) {
  read_sdc -mode $corner $mode_sdc
  define_scene $corner -mode $corner -liberty $::env(${corner}_LIB_FILES)
}

# The stage writes the constraints of the mode of commands
set_scene [lindex $::env(CORNERS) 0]
