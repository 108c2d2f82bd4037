// ============================================================================
// gsw_buf_banks.sv : data banks and read response pipeline
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf_banks
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
(
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // Writes
  input  logic         [NUM_BANKS-1:0]             bank_we_i,
  input  logic         [NUM_BANKS-1:0][PORT_W-1:0] bank_writer_i,
  input  logic         [NUM_BANKS-1:0][ROW_W-1:0]  wr_row_i,
  input  beat_data_t   [NUM_PORTS-1:0]             wr_data_i,

  // Reads
  input  logic         [NUM_BANKS-1:0]             bank_re_i,
  input  logic         [NUM_BANKS-1:0][ROW_W-1:0]  rd_row_i,
  input  cell_req_t    [NUM_PORTS-1:0]             cell_rd_i,
  input  logic         [NUM_PORTS-1:0]             cell_rd_gnt_i,
  output cell_rd_rsp_t [NUM_PORTS-1:0]             cell_rd_o
);

  beat_data_t [NUM_BANKS-1:0] rdata;

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    gsw_ram_sp #(
      .DEPTH(BANK_ROWS),
      .WIDTH(BEAT_BITS)
    ) u_ram (
      .clk_i  (clk_i),
      .en_i   (bank_we_i[bank] || bank_re_i[bank]),
      .we_i   (bank_we_i[bank]),
      .addr_i (bank_we_i[bank] ? wr_row_i[bank] : rd_row_i[bank]),
      .wdata_i(wr_data_i[bank_writer_i[bank]]),
      .rdata_o(rdata[bank])
    );

    `GSW_ASSERT(single_access, !(bank_we_i[bank] && bank_re_i[bank]))
  end

  // ==========================================================================
  // Response pipeline
  // ==========================================================================

  logic         [NUM_PORTS-1:0]             pend_q;
  logic         [NUM_PORTS-1:0][BANK_W-1:0] pend_bank_q;
  cell_rd_rsp_t [NUM_PORTS-1:0]             rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= '0;
      pend_bank_q <= '0;
      rsp_q       <= '0;
    end else begin
      for (int reader = 0; reader < NUM_PORTS; reader++) begin
        pend_q[reader]      <= cell_rd_gnt_i[reader];
        pend_bank_q[reader] <= cell_rd_i[reader].addr.bank;
        rsp_q[reader].valid <= pend_q[reader];
        if (pend_q[reader]) begin
          rsp_q[reader].data <= rdata[pend_bank_q[reader]];
        end
      end
    end
  end

  assign cell_rd_o = rsp_q;

  for (genvar reader = 0; reader < NUM_PORTS; reader++) begin : g_check
    `GSW_ASSERT(read_bank_enabled, !cell_rd_gnt_i[reader] || bank_re_i[cell_rd_i[reader].addr.bank])
  end

endmodule
