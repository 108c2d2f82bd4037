// ============================================================================
// gsw_hdr_store.sv : header partitions and entry allocation
// ============================================================================

`include "gsw_assert.svh"

module gsw_hdr_store
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
(
  input  logic                           clk_i,
  input  logic                           rst_ni,

  // Entry writes from the ingress contexts
  input  hdr_wr_t      [NUM_PORTS-1:0]   hdr_wr_i,

  // Allocation and release
  input  logic         [NUM_PORTS-1:0]   take_i,
  output logic         [NUM_PORTS-1:0]   alloc_valid_o,
  output hdr_idx_t     [NUM_PORTS-1:0]   alloc_idx_o,
  input  entry_free_t  [NUM_PORTS-1:0]   entry_free_i,
  output entry_cnt_t   [NUM_PORTS-1:0]   free_entries_o,

  // Engine reads
  input  hdr_rd_req_t  [NUM_ENGINES-1:0] hdr_rd_i,
  output logic         [NUM_ENGINES-1:0] hdr_rd_gnt_o,
  output hdr_rd_rsp_t  [NUM_ENGINES-1:0] hdr_rd_o,

  // Discard walker read, ahead of the engines
  input  hdr_rd_req_t                    walk_rd_i,
  output logic                           walk_gnt_o,
  output hdr_rd_rsp_t                    walk_rd_o
);

  localparam int unsigned READERS = NUM_ENGINES + 1;
  localparam int unsigned ENTRY_W = $bits(tlp_desc_t) + $bits(group_t);

  typedef struct packed {
    tlp_desc_t desc;
    group_t    group0;
  } entry_t;

  typedef logic [HDR_ENTRIES-1:0] entry_map_t;

  // ==========================================================================
  // Read requests per partition
  // ==========================================================================

  logic [NUM_PORTS-1:0][NUM_ENGINES-1:0] rd_req;
  logic [NUM_PORTS-1:0][NUM_ENGINES-1:0] rd_pick;
  logic [NUM_PORTS-1:0]                  walk_take;
  entry_t [NUM_PORTS-1:0]                rdata;

  always_comb begin
    rd_req = '0;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      if (hdr_rd_i[engine].valid) begin
        rd_req[hdr_rd_i[engine].src][engine] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Partitions
  // ==========================================================================

  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_part
    logic                           any;
    hdr_idx_t                       engine_idx;
    logic                           rd_en;
    hdr_idx_t                       rd_idx;
    entry_t                         wr_entry;

    assign walk_take[part] = walk_rd_i.valid && walk_rd_i.src == PORT_W'(part);

    // The grant is used as a one-hot vector, so its index stays open.
    /* verilator lint_off PINCONNECTEMPTY */
    gsw_rr_arb #(
      .N(NUM_ENGINES)
    ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rd_req[part]),
      .advance_i  (!walk_take[part]),
      .gnt_o      (rd_pick[part]),
      .gnt_idx_o  (),
      .gnt_valid_o(any)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign rd_en           = walk_take[part] || any;
    always_comb begin
      engine_idx = '0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        engine_idx |= rd_pick[part][engine] ? hdr_rd_i[engine].idx : '0;
      end
    end

    assign rd_idx          = walk_take[part] ? walk_rd_i.idx : engine_idx;
    assign wr_entry.desc   = hdr_wr_i[part].desc;
    assign wr_entry.group0 = hdr_wr_i[part].group0;

    gsw_ram_1r1w #(
      .DEPTH(HDR_ENTRIES),
      .WIDTH(ENTRY_W)
    ) u_ram (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .wr_en_i  (hdr_wr_i[part].valid),
      .wr_addr_i(hdr_wr_i[part].idx),
      .wr_data_i(wr_entry),
      .rd_en_i  (rd_en),
      .rd_addr_i(rd_idx),
      .rd_data_o(rdata[part])
    );

    // Entry map with one prefetched free entry
    entry_map_t map_q;
    logic       next_valid_q;
    hdr_idx_t   next_idx_q;
    entry_cnt_t count_q;
    hdr_idx_t   first_free;
    logic       any_free;
    logic       load;
    entry_map_t claim;
    entry_map_t returned;

    gsw_buf_first #(
      .WIDTH(HDR_ENTRIES),
      .CHUNK(16)
    ) u_first (
      .bits_i (map_q),
      .any_o  (any_free),
      .index_o(first_free)
    );

    assign load     = !next_valid_q || take_i[part];
    assign claim    = (load && any_free) ? (entry_map_t'(1) << first_free) : '0;
    assign returned = entry_free_i[part].valid ? (entry_map_t'(1) << entry_free_i[part].idx) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        map_q        <= '1;
        next_valid_q <= 1'b0;
        next_idx_q   <= '0;
        count_q      <= entry_cnt_t'(HDR_ENTRIES);
      end else begin
        map_q   <= (map_q | returned) & ~claim;
        count_q <= count_q - entry_cnt_t'(take_i[part]) + entry_cnt_t'(entry_free_i[part].valid);
        if (load) begin
          next_valid_q <= any_free;
          next_idx_q   <= first_free;
        end
      end
    end

    assign alloc_valid_o[part]  = next_valid_q;
    assign alloc_idx_o[part]    = next_idx_q;
    assign free_entries_o[part] = count_q;

    `GSW_ASSERT(take_has_entry, !take_i[part] || next_valid_q)
    `GSW_ASSERT(no_double_entry_free, !entry_free_i[part].valid
                                      || (!map_q[entry_free_i[part].idx]
                                          && !(next_valid_q
                                               && next_idx_q == entry_free_i[part].idx)))
    `GSW_ASSERT(entry_count_match, count_q == entry_cnt_t'($countones(map_q))
                                              + entry_cnt_t'(next_valid_q))
  end

  always_comb begin
    hdr_rd_gnt_o = '0;
    for (int part = 0; part < NUM_PORTS; part++) begin
      if (!walk_take[part]) begin
        hdr_rd_gnt_o |= rd_pick[part];
      end
    end
  end

  assign walk_gnt_o = walk_rd_i.valid;

  // ==========================================================================
  // Response pipeline
  // ==========================================================================

  logic        [READERS-1:0]             pend_q;
  logic        [READERS-1:0][PORT_W-1:0] pend_part_q;
  hdr_rd_rsp_t [READERS-1:0]             rsp_q;
  logic        [READERS-1:0]             granted;
  logic        [READERS-1:0][PORT_W-1:0] gnt_part;

  always_comb begin
    for (int reader = 0; reader < NUM_ENGINES; reader++) begin
      granted[reader]  = hdr_rd_gnt_o[reader];
      gnt_part[reader] = hdr_rd_i[reader].src;
    end
    granted[READERS-1]  = walk_gnt_o;
    gnt_part[READERS-1] = walk_rd_i.src;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q      <= '0;
      pend_part_q <= '0;
      rsp_q       <= '0;
    end else begin
      for (int reader = 0; reader < READERS; reader++) begin
        pend_q[reader]      <= granted[reader];
        pend_part_q[reader] <= gnt_part[reader];
        rsp_q[reader].valid <= pend_q[reader];
        if (pend_q[reader]) begin
          rsp_q[reader].desc   <= rdata[pend_part_q[reader]].desc;
          rsp_q[reader].group0 <= rdata[pend_part_q[reader]].group0;
        end
      end
    end
  end

  always_comb begin
    for (int reader = 0; reader < NUM_ENGINES; reader++) begin
      hdr_rd_o[reader] = rsp_q[reader];
    end
    walk_rd_o = rsp_q[READERS-1];
  end

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_check
    `GSW_ASSERT(grant_requested, !hdr_rd_gnt_o[engine] || hdr_rd_i[engine].valid)
  end

endmodule
