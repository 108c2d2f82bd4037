# ============================================================================
# buf_free_b13.sby : cell ownership in bank 13
# ============================================================================
# Bank 13 of 512 rows, two return ports, as buf_free.sby. Full proof by
# k-induction, with the row maps checked at one row that the prover picks
# freely and holds, which covers every row of the bank.

[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -D SYNTHESIS -D FORMAL -I . gsw_pkg.sv gsw_core_pkg.sv gsw_buf_pkg.sv gsw_buf_first.sv gsw_buf_free.sv gsw_buf_free_props.sv gsw_fv_buf_free.sv --top gsw_fv_buf_free -G BANK=13
prep -top gsw_fv_buf_free

[files]
../../rtl/include/gsw_assert.svh
gsw_fv.svh
../../rtl/pkg/gsw_pkg.sv
../../rtl/pkg/gsw_core_pkg.sv
../../rtl/core/gsw_buf_pkg.sv
../../rtl/core/gsw_buf_first.sv
../../rtl/core/gsw_buf_free.sv
gsw_buf_free_props.sv
gsw_fv_buf_free.sv
