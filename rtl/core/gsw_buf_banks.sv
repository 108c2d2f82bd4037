// ============================================================================
// gsw_buf_banks.sv : data banks and read response pipeline
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf_banks
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
#(
  parameter int unsigned CELL_BITS = BEAT_BITS
) (
  input  logic                                     clk_i,
  input  logic                                     rst_ni,

  // Writes, one cycle after their grant
  input  logic         [NUM_BANKS-1:0]             bank_we_i,
  input  logic         [NUM_BANKS-1:0][PORT_W-1:0] bank_writer_i,
  input  logic         [NUM_BANKS-1:0][ROW_W-1:0]  wr_row_i,
  input  beat_data_t   [NUM_PORTS-1:0]             wr_data_i,

  // Reads, one cycle after their grant
  input  logic         [NUM_BANKS-1:0]             bank_re_i,
  input  logic         [NUM_BANKS-1:0][ROW_W-1:0]  rd_row_i,
  input  cell_req_t    [NUM_PORTS-1:0]             cell_rd_i,
  input  logic         [NUM_PORTS-1:0]             cell_rd_gnt_i,
  output cell_rd_rsp_t [NUM_PORTS-1:0]             cell_rd_o
);

  // A reduced build for layout stores the low CELL_BITS bits of each cell
  typedef logic [CELL_BITS-1:0] cell_bits_t;

  cell_bits_t [NUM_BANKS-1:0] rdata;

  // ==========================================================================
  // Banks
  // ==========================================================================

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    gsw_ram_sp #(
      .DEPTH(BANK_ROWS),
      .WIDTH(CELL_BITS)
    ) u_ram (
      .clk_i  (clk_i),
      .en_i   (bank_we_i[bank] || bank_re_i[bank]),
      .we_i   (bank_we_i[bank]),
      .addr_i (bank_we_i[bank] ? wr_row_i[bank] : rd_row_i[bank]),
      .wdata_i(cell_bits_t'(wr_data_i[bank_writer_i[bank]])),
      .rdata_o(rdata[bank])
    );

    `GSW_ASSERT(single_access, !(bank_we_i[bank] && bank_re_i[bank]))
  end

  // ==========================================================================
  // Response pipeline
  // ==========================================================================

  // A read granted in cycle n accesses its bank in n+1, and the RAM output
  // goes to the engine unregistered in n+2, which keeps BUF_RD_LATENCY at two
  logic [NUM_PORTS-1:0]             access_q;
  logic [NUM_PORTS-1:0][BANK_W-1:0] access_bank_q;
  logic [NUM_PORTS-1:0]             out_q;
  logic [NUM_PORTS-1:0][BANK_W-1:0] out_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q      <= '0;
      access_bank_q <= '0;
      out_q         <= '0;
      out_bank_q    <= '0;
    end else begin
      for (int reader = 0; reader < NUM_PORTS; reader++) begin
        access_q[reader]      <= cell_rd_gnt_i[reader];
        access_bank_q[reader] <= cell_rd_i[reader].addr.bank;
        out_q[reader]         <= access_q[reader];
        out_bank_q[reader]    <= access_bank_q[reader];
      end
    end
  end

  always_comb begin
    for (int reader = 0; reader < NUM_PORTS; reader++) begin
      cell_rd_o[reader].valid = out_q[reader];
      cell_rd_o[reader].data  = beat_data_t'(rdata[out_bank_q[reader]]);
    end
  end

  for (genvar reader = 0; reader < NUM_PORTS; reader++) begin : g_check
    `GSW_ASSERT(read_bank_enabled, !access_q[reader] || bank_re_i[access_bank_q[reader]])
  end

endmodule
