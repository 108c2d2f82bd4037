// ============================================================================
// gsw_buf_link.sv : link RAMs beside the data banks
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf_link
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // Writes from the ingress contexts
  input  link_wr_t     [NUM_PORTS-1:0]   link_wr_i,

  // Engine reads
  input  cell_req_t    [NUM_ENGINES-1:0] link_rd_i,
  output logic         [NUM_ENGINES-1:0] link_rd_gnt_o,
  output link_rd_rsp_t [NUM_ENGINES-1:0] link_rd_o,

  // Discard walker read, ahead of the engines
  input  cell_req_t                      walk_rd_i,
  output logic                           walk_gnt_o,
  output link_rd_rsp_t                   walk_rd_o
);

  localparam int unsigned LINK_W = $bits(group_t);

  // ==========================================================================
  // Write routing
  // ==========================================================================

  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] wr_hit;
  logic [NUM_BANKS-1:0]                bank_we;
  logic [NUM_BANKS-1:0][ROW_W-1:0]     wr_row;
  group_t [NUM_BANKS-1:0]              wr_data;

  always_comb begin
    wr_hit  = '0;
    bank_we = '0;
    wr_row  = '0;
    wr_data = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (link_wr_i[port].valid) begin
        wr_hit[link_wr_i[port].addr.bank][port] = 1'b1;
        bank_we[link_wr_i[port].addr.bank]      = 1'b1;
        wr_row[link_wr_i[port].addr.bank]       = link_wr_i[port].addr.row;
        wr_data[link_wr_i[port].addr.bank]      = link_wr_i[port].next;
      end
    end
  end

  // ==========================================================================
  // Read arbitration, writes first
  // ==========================================================================

  logic [NUM_BANKS-1:0][NUM_ENGINES-1:0] rd_req;
  logic [NUM_BANKS-1:0][NUM_ENGINES-1:0] rd_pick;
  logic [NUM_BANKS-1:0]                  walk_take;
  logic [NUM_BANKS-1:0]                  bank_re;
  logic [NUM_BANKS-1:0][ROW_W-1:0]       rd_row;
  group_t [NUM_BANKS-1:0]                rdata;

  always_comb begin
    rd_req = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (link_rd_i[engine].valid) begin
        rd_req[link_rd_i[engine].addr.bank][engine] = 1'b1;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic                           any;
    logic                           engine_ok;
    logic [ROW_W-1:0]               engine_row;

    assign walk_take[bank] = walk_rd_i.valid && walk_rd_i.addr.bank == BANK_W'(bank)
                             && !bank_we[bank];
    assign engine_ok       = !bank_we[bank] && !walk_take[bank];

    // The grant is used as a one-hot vector, so its index stays open.
    /* verilator lint_off PINCONNECTEMPTY */
    gsw_rr_arb #(
      .N(NUM_ENGINES)
    ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rd_req[bank]),
      .advance_i  (engine_ok),
      .gnt_o      (rd_pick[bank]),
      .gnt_idx_o  (),
      .gnt_valid_o(any)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign bank_re[bank] = walk_take[bank] || (any && engine_ok);
    always_comb begin
      engine_row = '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        engine_row |= rd_pick[bank][engine] ? link_rd_i[engine].addr.row : '0;
      end
    end

    assign rd_row[bank]  = walk_take[bank] ? walk_rd_i.addr.row : engine_row;

    gsw_ram_sp #(
      .DEPTH(BANK_ROWS),
      .WIDTH(LINK_W)
    ) u_ram (
      .clk_i  (clk_i),
      .en_i   (bank_we[bank] || bank_re[bank]),
      .we_i   (bank_we[bank]),
      .addr_i (bank_we[bank] ? wr_row[bank] : rd_row[bank]),
      .wdata_i(wr_data[bank]),
      .rdata_o(rdata[bank])
    );

    `GSW_ASSERT(one_link_writer, $onehot0(wr_hit[bank]))
  end

  always_comb begin
    link_rd_gnt_o = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (!bank_we[bank] && !walk_take[bank]) begin
        link_rd_gnt_o |= rd_pick[bank];
      end
    end
  end

  assign walk_gnt_o = |walk_take;

  // ==========================================================================
  // Response pipeline
  // ==========================================================================

  logic [NUM_ENGINES-1:0][BANK_W-1:0] rd_bank;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      rd_bank[engine] = link_rd_i[engine].addr.bank;
    end
  end

  gsw_buf_rsp #(
    .ENGINES(NUM_ENGINES),
    .SOURCES(NUM_BANKS),
    .WIDTH  (LINK_W)
  ) u_rsp (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .gnt_i     (link_rd_gnt_o),
    .src_i     (rd_bank),
    .walk_gnt_i(walk_gnt_o),
    .walk_src_i(walk_rd_i.addr.bank),
    .data_i    (rdata),
    .rsp_o     (link_rd_o),
    .walk_rsp_o(walk_rd_o)
  );

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_check
    `GSW_ASSERT(grant_requested, !link_rd_gnt_o[engine] || link_rd_i[engine].valid)
  end

endmodule
