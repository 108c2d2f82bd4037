# ============================================================================
# qm_barrier.sby : a met candidate stays met, an unmet one is judged unmet
# ============================================================================
# Full-size queue manager. The watched queues are source 3, destination 6
# and VC 0. The link store's read data and grants are cut, so a fetched
# entry is free, and the other engines drop out. Full proof by k-induction.

[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -D SYNTHESIS -D FORMAL -I . gsw_pkg.sv gsw_tlp_pkg.sv gsw_core_pkg.sv gsw_egr_pkg.sv gsw_rr_arb.sv gsw_ram_1r1w.sv gsw_qm_order.sv gsw_qm_queues.sv gsw_qm_link.sv gsw_qm_fin_part.sv gsw_qm_fin.sv gsw_qm.sv gsw_qm_order_track.sv gsw_qm_barrier_props.sv gsw_fv_qm_barrier.sv --top gsw_fv_qm_barrier -G TRACK_SRC=3 -G TRACK_DEST=6 -G TRACK_VC=0
hierarchy -top gsw_fv_qm_barrier
proc
flatten
cutpoint w:u_qm.u_link.part_rd_data w:u_qm.fetch_gnt
prep -top gsw_fv_qm_barrier

[files]
../../rtl/include/gsw_assert.svh
gsw_fv.svh
../../rtl/pkg/gsw_pkg.sv
../../rtl/pkg/gsw_tlp_pkg.sv
../../rtl/pkg/gsw_core_pkg.sv
../../rtl/core/gsw_egr_pkg.sv
../../rtl/lib/gsw_rr_arb.sv
../../rtl/lib/gsw_ram_1r1w.sv
../../rtl/core/gsw_qm_order.sv
../../rtl/core/gsw_qm_queues.sv
../../rtl/core/gsw_qm_link.sv
../../rtl/core/gsw_qm_fin_part.sv
../../rtl/core/gsw_qm_fin.sv
../../rtl/core/gsw_qm.sv
gsw_qm_order_track.sv
gsw_qm_barrier_props.sv
gsw_fv_qm_barrier.sv
