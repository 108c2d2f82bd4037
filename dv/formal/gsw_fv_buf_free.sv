// ============================================================================
// gsw_fv_buf_free.sv : proof harness of the cell free list
// ============================================================================

`include "gsw_fv.svh"

module gsw_fv_buf_free
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
#(
  parameter int unsigned NUM_FREE = 2,
  parameter int unsigned BANK     = 0
) (
  input logic                       clk_i,
  input logic                       rst_ni,
  input logic       [NUM_BANKS-1:0] take_i,
  input logic       [NUM_FREE-1:0]  free_valid_i,
  input cell_addr_t [NUM_FREE-1:0]  free_addr_i
);

  logic     [NUM_BANKS-1:0]            row_valid;
  logic     [NUM_BANKS-1:0][ROW_W-1:0] next_row;
  row_cnt_t [NUM_BANKS-1:0]            free_rows;

  // Reset first
  `GSW_FV_RESET_FIRST()

  gsw_buf_free #(
    .NUM_FREE(NUM_FREE)
  ) u_dut (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .take_i      (take_i),
    .free_valid_i(free_valid_i),
    .free_addr_i (free_addr_i),
    .row_valid_o (row_valid),
    .next_row_o  (next_row),
    .free_rows_o (free_rows)
  );

  gsw_buf_free_props #(
    .NUM_FREE  (NUM_FREE),
    .BANK_FIRST(BANK),
    .BANK_LAST (BANK)
  ) u_props (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .take_i        (take_i),
    .free_valid_i  (free_valid_i),
    .free_addr_i   (free_addr_i),
    .row_valid_o   (row_valid),
    .next_row_o    (next_row),
    .ret_valid_i   (u_dut.ret_valid_q),
    .ret_addr_i    (u_dut.ret_addr_q),
    .map_i         (u_dut.map_q),
    .summary_i     (u_dut.summary_q),
    .window_i      (u_dut.window_q),
    .window_any_i  (u_dut.window_any_q),
    .window_multi_i(u_dut.window_multi_q),
    .window_group_i(u_dut.window_group_q),
    .slot_valid_i  (u_dut.slot_valid_q),
    .slot_row_i    (u_dut.slot_row_q)
  );

endmodule
