# ============================================================================
# qm_order_copy.sby : ordering behind broadcast copies of port 0
# ============================================================================
# Full-size counts. The watched queue is source 0, destination 3 and VC 0,
# whose counts also take the copies of broadcasts. Full proof by k-induction.

[options]
mode prove
depth 1

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . gsw_pkg.sv gsw_tlp_pkg.sv gsw_core_pkg.sv gsw_egr_pkg.sv gsw_qm_order.sv gsw_qm_order_track.sv gsw_qm_order_props.sv gsw_fv_qm_order.sv --top gsw_fv_qm_order -G TRACK_SRC=0 -G TRACK_DEST=3 -G TRACK_VC=0
prep -top gsw_fv_qm_order

[files]
../../rtl/include/gsw_assert.svh
gsw_fv.svh
../../rtl/pkg/gsw_pkg.sv
../../rtl/pkg/gsw_tlp_pkg.sv
../../rtl/pkg/gsw_core_pkg.sv
../../rtl/core/gsw_egr_pkg.sv
../../rtl/core/gsw_qm_order.sv
gsw_qm_order_track.sv
gsw_qm_order_props.sv
gsw_fv_qm_order.sv
