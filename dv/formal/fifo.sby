# ============================================================================
# fifo.sby : FIFO keeps order, loses and duplicates nothing
# ============================================================================
# Depth 3, so the pointer wrap is not a power of two. Full proof by PDR.

[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D SYNTHESIS -D FORMAL -I . gsw_fifo.sv gsw_fifo_props.sv gsw_fv_fifo.sv --top gsw_fv_fifo
prep -top gsw_fv_fifo

[files]
../../rtl/include/gsw_assert.svh
gsw_fv.svh
../../rtl/lib/gsw_fifo.sv
gsw_fifo_props.sv
gsw_fv_fifo.sv
