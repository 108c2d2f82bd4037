# ============================================================================
# replay.sby : a purge frees exactly the acknowledged TLPs
# ============================================================================
# Full-size replay store with at most three TLPs unacknowledged. The replay
# RAM's read data and the replay busy flag are cut, because the pointers
# never read them, so the realigner drops out. Full proof by k-induction.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I . gsw_pkg.sv gsw_fifo.sv gsw_ram_sp.sv gsw_ram_1r1w.sv gsw_replay.sv gsw_replay_props.sv gsw_fv_replay.sv --top gsw_fv_replay
hierarchy -top gsw_fv_replay
proc
flatten
cutpoint w:u_dut.ram_rdata w:replay_busy
prep -top gsw_fv_replay

[files]
../../rtl/include/gsw_assert.svh
gsw_fv.svh
../../rtl/pkg/gsw_pkg.sv
../../rtl/lib/gsw_fifo.sv
../../rtl/lib/gsw_ram_sp.sv
../../rtl/lib/gsw_ram_1r1w.sv
../../rtl/port/gsw_replay.sv
gsw_replay_props.sv
gsw_fv_replay.sv
