# ============================================================================
# fc_gate_limit.sby : no TLP beyond the Credit Limit, checked exactly
# ============================================================================
# Full-size counters (8-bit header, 12-bit data), both VCs and all classes.

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . gsw_pkg.sv gsw_core_pkg.sv gsw_egr_pkg.sv gsw_fc_gate.sv gsw_fc_gate_props.sv gsw_fv_fc_gate.sv --top gsw_fv_fc_gate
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
