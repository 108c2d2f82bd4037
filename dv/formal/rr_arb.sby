# ============================================================================
# rr_arb.sby : rr_arb grants every held request within its bound
# ============================================================================

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I . gsw_rr_arb.sv gsw_wrr_arb.sv gsw_rr_arb_props.sv gsw_fv_rr_arb.sv --top gsw_fv_rr_arb
prep -top gsw_fv_rr_arb

[files]
../../rtl/include/gsw_assert.svh
gsw_fv.svh
gsw_fv_arb_ports.svh
../../rtl/lib/gsw_rr_arb.sv
../../rtl/lib/gsw_wrr_arb.sv
gsw_rr_arb_props.sv
gsw_fv_rr_arb.sv
