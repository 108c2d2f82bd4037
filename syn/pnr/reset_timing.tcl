# ============================================================================
# reset_timing.tcl : time reset recovery and removal after placement
# ============================================================================

# The reset net has been buffered by the placement repair, so the exception
# that synthesis and placement read from gsw.sdc is taken off, and recovery
# and removal are timed from clock tree synthesis on. The constraints written
# by this step carry the change into routing and the final reports.
unset_path_exceptions -from [get_ports rst_ni] -to [all_registers -async_pins]

# One mode for each corner
source [file join [file dirname [info script]] corner_modes.tcl]
