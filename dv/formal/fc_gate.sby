# ============================================================================
# fc_gate.sby : credits left, credit check and epochs of the credit gate
# ============================================================================
# Full-size counters (8-bit header, 12-bit data), both VCs and all classes.
# The Credit Limit bound across cycles is proved in fc_gate_limit.sby.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -D GSW_FV_FC_LOCAL -I . gsw_pkg.sv gsw_core_pkg.sv gsw_egr_pkg.sv gsw_fc_gate.sv gsw_fc_gate_props.sv gsw_fv_fc_gate.sv --top gsw_fv_fc_gate
prep -top gsw_fv_fc_gate

[files]
../../rtl/include/gsw_assert.svh
gsw_fv.svh
../../rtl/pkg/gsw_pkg.sv
../../rtl/pkg/gsw_core_pkg.sv
../../rtl/core/gsw_egr_pkg.sv
../../rtl/core/gsw_fc_gate.sv
gsw_fc_gate_props.sv
gsw_fv_fc_gate.sv
