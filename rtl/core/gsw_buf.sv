// ============================================================================
// gsw_buf.sv : shared buffer, header store and accounting
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf
  import gsw_pkg::*;
  import gsw_core_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,

  // Ingress from the ports
  input  ing_cell_t    [NUM_PORTS-1:0]         ing_cell_i,
  input  ing_desc_t    [NUM_PORTS-1:0]         ing_desc_i,
  input  ing_end_t     [NUM_PORTS-1:0]         ing_end_i,
  output fc_release_t  [NUM_PORTS-1:0]         fc_release_o,

  // New entries and ingress progress per source
  output enq_t         [NUM_PORTS-1:0]         enq_o,
  output ing_prog_t    [NUM_PORTS-1:0]         prog_o,
  output ing_fin_t     [NUM_PORTS-1:0]         fin_o,

  // Header reads
  input  hdr_rd_req_t  [NUM_ENGINES-1:0]       hdr_rd_i,
  output logic         [NUM_ENGINES-1:0]       hdr_rd_gnt_o,
  output hdr_rd_rsp_t  [NUM_ENGINES-1:0]       hdr_rd_o,

  // Link reads
  input  cell_req_t    [NUM_ENGINES-1:0]       link_rd_i,
  output logic         [NUM_ENGINES-1:0]       link_rd_gnt_o,
  output link_rd_rsp_t [NUM_ENGINES-1:0]       link_rd_o,

  // Data reads
  input  cell_req_t    [NUM_PORTS-1:0]         cell_rd_i,
  output logic         [NUM_PORTS-1:0]         cell_rd_gnt_o,
  output cell_rd_rsp_t [NUM_PORTS-1:0]         cell_rd_o,

  // Release and discard
  input  free_req_t    [NUM_ENGINES-1:0]       free_i,
  input  discard_req_t [NUM_ENGINES-1:0]       discard_i,
  output logic         [NUM_ENGINES-1:0]       discard_ready_o,

  // Events
  output logic         [NUM_PORTS-1:0]         write_wait_o
);

  import gsw_buf_pkg::*;

  // ==========================================================================
  // Ingress contexts
  // ==========================================================================

  logic        [NUM_PORTS-1:0]             alloc_valid;
  hdr_idx_t    [NUM_PORTS-1:0]             alloc_idx;
  logic        [NUM_PORTS-1:0]             alloc_take;
  logic        [NUM_PORTS-1:0]             wr_valid;
  logic        [NUM_PORTS-1:0]             wr_tail;
  logic        [NUM_PORTS-1:0]             wr_link;
  logic        [NUM_PORTS-1:0]             wr_wait;
  logic        [NUM_PORTS-1:0]             fill_high;
  beat_data_t  [NUM_PORTS-1:0]             wr_data;
  logic        [NUM_PORTS-1:0]             tail_valid;
  logic        [NUM_PORTS-1:0][BANK_W-1:0] tail_bank;
  logic        [NUM_PORTS-1:0]             wr_gnt;
  cell_addr_t  [NUM_PORTS-1:0]             wr_addr;
  link_wr_t    [NUM_PORTS-1:0]             link_wr;
  hdr_wr_t     [NUM_PORTS-1:0]             hdr_wr;
  tlp_end_t    [NUM_PORTS-1:0]             tlp_end;
  cell_cnt_t   [NUM_PORTS-1:0]             charge;
  logic        [NUM_PORTS-1:0]             cell_written;
  list_wr_t    [NUM_PORTS-1:0]             list_wr;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_ing
    gsw_buf_ing u_ing (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .cell_i        (ing_cell_i[port]),
      .desc_i        (ing_desc_i[port]),
      .end_i         (ing_end_i[port]),
      .alloc_valid_i (alloc_valid[port]),
      .alloc_idx_i   (alloc_idx[port]),
      .alloc_take_o  (alloc_take[port]),
      .wr_valid_o    (wr_valid[port]),
      .wr_tail_o     (wr_tail[port]),
      .wr_link_o     (wr_link[port]),
      .wr_wait_o     (wr_wait[port]),
      .fill_high_o   (fill_high[port]),
      .wr_data_o     (wr_data[port]),
      .tail_valid_o  (tail_valid[port]),
      .tail_bank_o   (tail_bank[port]),
      .wr_gnt_i      (wr_gnt[port]),
      .wr_addr_i     (wr_addr[port]),
      .link_wr_o     (link_wr[port]),
      .hdr_wr_o      (hdr_wr[port]),
      .enq_o         (enq_o[port]),
      .prog_o        (prog_o[port]),
      .fin_o         (fin_o[port]),
      .tlp_end_o     (tlp_end[port]),
      .charge_o      (charge[port]),
      .cell_written_o(cell_written[port]),
      .list_wr_o     (list_wr[port]),
      .write_wait_o  (write_wait_o[port])
    );
  end

  // ==========================================================================
  // Bank scheduler and data banks
  // ==========================================================================

  logic       [NUM_BANKS-1:0]             row_valid;
  logic       [NUM_BANKS-1:0][ROW_W-1:0]  next_row;
  row_cnt_t   [NUM_BANKS-1:0]             free_rows;
  logic       [NUM_BANKS-1:0]             bank_we;
  logic       [NUM_BANKS-1:0][PORT_W-1:0] bank_writer;
  logic       [NUM_BANKS-1:0][ROW_W-1:0]  bank_wr_row;
  logic       [NUM_BANKS-1:0]             bank_re;
  logic       [NUM_BANKS-1:0][ROW_W-1:0]  bank_rd_row;

  gsw_buf_sched u_sched (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .wr_valid_i   (wr_valid),
    .wr_tail_i    (wr_tail),
    .wr_link_i    (wr_link),
    .wr_wait_i    (wr_wait),
    .fill_high_i  (fill_high),
    .tail_valid_i (tail_valid),
    .tail_bank_i  (tail_bank),
    .wr_gnt_o     (wr_gnt),
    .wr_addr_o    (wr_addr),
    .row_valid_i  (row_valid),
    .next_row_i   (next_row),
    .free_rows_i  (free_rows),
    .cell_rd_i    (cell_rd_i),
    .cell_rd_gnt_o(cell_rd_gnt_o),
    .bank_we_o    (bank_we),
    .bank_writer_o(bank_writer),
    .bank_wr_row_o(bank_wr_row),
    .bank_re_o    (bank_re),
    .bank_rd_row_o(bank_rd_row)
  );

  gsw_buf_banks u_banks (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .bank_we_i    (bank_we),
    .bank_writer_i(bank_writer),
    .wr_row_i     (bank_wr_row),
    .wr_data_i    (wr_data),
    .bank_re_i    (bank_re),
    .rd_row_i     (bank_rd_row),
    .cell_rd_i    (cell_rd_i),
    .cell_rd_gnt_i(cell_rd_gnt_o),
    .cell_rd_o    (cell_rd_o)
  );

  // ==========================================================================
  // Free maps
  // ==========================================================================

  logic       [NUM_FREES-1:0] drain_valid;
  cell_addr_t [NUM_FREES-1:0] drain_addr;

  gsw_buf_free u_free (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .take_i      (bank_we),
    .free_valid_i(drain_valid),
    .free_addr_i (drain_addr),
    .row_valid_o (row_valid),
    .next_row_o  (next_row),
    .free_rows_o (free_rows)
  );

  // ==========================================================================
  // Link RAMs
  // ==========================================================================

  cell_req_t    walk_link_rd;
  logic         walk_link_gnt;
  link_rd_rsp_t walk_link_rsp;

  gsw_buf_link u_link (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .link_wr_i    (link_wr),
    .link_rd_i    (link_rd_i),
    .link_rd_gnt_o(link_rd_gnt_o),
    .link_rd_o    (link_rd_o),
    .walk_rd_i    (walk_link_rd),
    .walk_gnt_o   (walk_link_gnt),
    .walk_rd_o    (walk_link_rsp)
  );

  // ==========================================================================
  // Header store
  // ==========================================================================

  entry_free_t [NUM_PORTS-1:0] entry_free;
  entry_cnt_t  [NUM_PORTS-1:0] free_entries;
  hdr_rd_req_t                 walk_hdr_rd;
  logic                        walk_hdr_gnt;
  hdr_rd_rsp_t                 walk_hdr_rsp;

  gsw_hdr_store u_hdr (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .hdr_wr_i      (hdr_wr),
    .take_i        (alloc_take),
    .alloc_valid_o (alloc_valid),
    .alloc_idx_o   (alloc_idx),
    .entry_free_i  (entry_free),
    .free_entries_o(free_entries),
    .hdr_rd_i      (hdr_rd_i),
    .hdr_rd_gnt_o  (hdr_rd_gnt_o),
    .hdr_rd_o      (hdr_rd_o),
    .walk_rd_i     (walk_hdr_rd),
    .walk_gnt_o    (walk_hdr_gnt),
    .walk_rd_o     (walk_hdr_rsp)
  );

  // ==========================================================================
  // Accounting and discard
  // ==========================================================================

  free_req_t    walk_free;
  logic         walk_free_ready;
  acct_rd_req_t walk_acct_rd;
  logic         walk_acct_gnt;
  acct_rd_rsp_t walk_acct_rsp;

  gsw_buf_acct u_acct (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .cell_written_i   (cell_written),
    .list_wr_i        (list_wr),
    .tlp_end_i        (tlp_end),
    .charge_i         (charge),
    .free_entries_i   (free_entries),
    .fc_release_o     (fc_release_o),
    .free_i           (free_i),
    .walk_free_i      (walk_free),
    .walk_free_ready_o(walk_free_ready),
    .walk_acct_rd_i   (walk_acct_rd),
    .walk_acct_gnt_o  (walk_acct_gnt),
    .walk_acct_rd_o   (walk_acct_rsp),
    .entry_free_o     (entry_free),
    .drain_valid_o    (drain_valid),
    .drain_addr_o     (drain_addr)
  );

  gsw_buf_discard u_discard (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .discard_i      (discard_i),
    .discard_ready_o(discard_ready_o),
    .hdr_rd_o       (walk_hdr_rd),
    .hdr_gnt_i      (walk_hdr_gnt),
    .hdr_rsp_i      (walk_hdr_rsp),
    .acct_rd_o      (walk_acct_rd),
    .acct_gnt_i     (walk_acct_gnt),
    .acct_rsp_i     (walk_acct_rsp),
    .link_rd_o      (walk_link_rd),
    .link_gnt_i     (walk_link_gnt),
    .link_rsp_i     (walk_link_rsp),
    .free_o         (walk_free),
    .free_ready_i   (walk_free_ready)
  );

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  // Cells out of the free maps, counted at the writes and the drains
  int held_cells;
  int free_cells;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_cells <= 0;
    end else begin
      held_cells <= held_cells + $countones(bank_we) - $countones(drain_valid);
    end
  end

  always_comb begin
    free_cells = $countones(u_free.ret_valid_q);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      free_cells += $countones(u_free.map_q[bank]) + $countones(u_free.window_q[bank])
                    + $countones(u_free.slot_valid_q[bank]);
    end
  end

  `GSW_ASSERT(cell_conservation, free_cells + held_cells == int'(NUM_CELLS))
`endif

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    `GSW_ASSERT_KNOWN(release_known, fc_release_o[port])
    `GSW_ASSERT_KNOWN(enq_known, enq_o[port].valid)
  end

  `GSW_ASSERT_KNOWN(rd_gnt_known, {hdr_rd_gnt_o, link_rd_gnt_o, cell_rd_gnt_o})
  `GSW_COVER(write_wait, |write_wait_o)

endmodule
