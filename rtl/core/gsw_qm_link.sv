// ============================================================================
// gsw_qm_link.sv : queue link stores and their read ports
// ============================================================================

`include "gsw_assert.svh"

module gsw_qm_link
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                                      clk_i,
  input  logic                                      rst_ni,

  // Link writes of every engine, per source partition
  input  link_wr_t    [NUM_ENGINES-1:0][NUM_PORTS-1:0] link_wr_i,

  // Successor fetches, answered in the cycle after the grant
  input  link_fetch_t [NUM_ENGINES-1:0]             fetch_i,
  output logic        [NUM_ENGINES-1:0]             fetch_gnt_o,
  output qm_entry_t   [NUM_ENGINES-1:0]             fetch_data_o
);

  localparam int unsigned ENGINE_W = $clog2(NUM_ENGINES);

  logic      [NUM_PORTS-1:0][NUM_ENGINES-1:0] part_req;
  logic      [NUM_PORTS-1:0][NUM_ENGINES-1:0] part_gnt;
  logic      [NUM_PORTS-1:0][ENGINE_W-1:0]    part_gnt_idx;
  logic      [NUM_PORTS-1:0]                  part_gnt_valid;
  qm_entry_t [NUM_PORTS-1:0]                  part_rd_data;
  port_id_t  [NUM_ENGINES-1:0]                fetch_src_q;

  // --------------------------------------------------------------------------
  // Link store per source partition
  // --------------------------------------------------------------------------
  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_part
    link_wr_t               part_wr;
    hdr_idx_t               rd_addr;
    logic [NUM_ENGINES-1:0] writer;

    // Only the destination engine of an enqueue writes
    always_comb begin
      part_wr = '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        part_wr = part_wr | link_wr_i[engine][part];
      end
    end

    for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_req
      assign part_req[part][engine] = fetch_i[engine].valid
                                   && (fetch_i[engine].src == PORT_W'(part));
      assign writer[engine]         = link_wr_i[engine][part].valid;
    end

    gsw_rr_arb #(
      .N(NUM_ENGINES)
    ) u_rd_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (part_req[part]),
      .advance_i  (1'b1),
      .gnt_o      (part_gnt[part]),
      .gnt_idx_o  (part_gnt_idx[part]),
      .gnt_valid_o(part_gnt_valid[part])
    );

    assign rd_addr = fetch_i[part_gnt_idx[part]].addr;

    gsw_ram_1r1w #(
      .DEPTH(HDR_ENTRIES),
      .WIDTH(QM_ENTRY_W)
    ) u_link_store (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (part_wr.valid),
      .wr_addr_i(part_wr.addr),
      .wr_data_i(part_wr.next),
      .rd_en_i  (part_gnt_valid[part]),
      .rd_addr_i(rd_addr),
      .rd_data_o(part_rd_data[part])
    );

    `GSW_ASSERT(one_link_writer, $onehot0(writer))
  end

  // --------------------------------------------------------------------------
  // Grant and answer per engine
  // --------------------------------------------------------------------------
  // Each engine asks one partition at a time, so it is granted at most once
  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      fetch_gnt_o[engine]  = part_gnt[fetch_i[engine].src][engine];
      fetch_data_o[engine] = part_rd_data[fetch_src_q[engine]];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fetch_src_q <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (fetch_gnt_o[engine]) begin
          fetch_src_q[engine] <= fetch_i[engine].src;
        end
      end
    end
  end

endmodule
