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

  localparam int unsigned ENTRY_W    = $bits(tlp_desc_t) + $bits(group_t);
  localparam int unsigned MAP_CHUNK  = 16;
  localparam int unsigned MAP_CHUNKS = HDR_ENTRIES / MAP_CHUNK;

  // Both search levels share one width
  if (MAP_CHUNKS != MAP_CHUNK) begin : g_map_width_check
    $error("gsw_hdr_store searches 16 chunks of 16 entries");
  end

  typedef struct packed {
    tlp_desc_t desc;
    group_t    group0;
  } entry_t;

  typedef logic [HDR_ENTRIES-1:0] entry_map_t;

  // Lowest set bit, one-hot, from a logarithmic prefix OR
  function automatic logic [MAP_CHUNK-1:0] lowest_one(logic [MAP_CHUNK-1:0] bits);
    logic [MAP_CHUNK-1:0] lower;
    lower = bits << 1;
    for (int step = 1; step < MAP_CHUNK; step *= 2) begin
      lower |= lower << step;
    end
    return bits & ~lower;
  endfunction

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
    entry_map_t            map_q;
    logic                  next_valid_q;
    hdr_idx_t              next_idx_q;
    entry_cnt_t            count_q;
    logic [MAP_CHUNKS-1:0] chunk_any;
    logic [MAP_CHUNKS-1:0] chunk_first;
    logic [MAP_CHUNK-1:0]  bit_first;
    entry_map_t            lowest;
    hdr_idx_t              first_free;
    logic                  any_free;
    logic                  load;
    entry_map_t            claim;
    entry_map_t            returned;

    // The lowest free entry is found as one-hot chunk and bit selects, so the
    // map update does not wait for an index to be encoded and decoded again
    always_comb begin
      logic [MAP_CHUNK-1:0] bits;
      for (int chunk = 0; chunk < MAP_CHUNKS; chunk++) begin
        chunk_any[chunk] = |map_q[chunk*MAP_CHUNK+:MAP_CHUNK];
      end
      chunk_first = lowest_one(chunk_any);
      bits        = '0;
      for (int chunk = 0; chunk < MAP_CHUNKS; chunk++) begin
        bits |= chunk_first[chunk] ? map_q[chunk*MAP_CHUNK+:MAP_CHUNK] : '0;
      end
      bit_first  = lowest_one(bits);
      first_free = '0;
      for (int chunk = 0; chunk < MAP_CHUNKS; chunk++) begin
        lowest[chunk*MAP_CHUNK+:MAP_CHUNK] = chunk_first[chunk] ? bit_first : '0;
        first_free |= chunk_first[chunk] ? hdr_idx_t'(chunk * MAP_CHUNK) : '0;
      end
      for (int position = 0; position < MAP_CHUNK; position++) begin
        first_free |= bit_first[position] ? hdr_idx_t'(position) : '0;
      end
      any_free = |chunk_any;
    end

    assign load     = !next_valid_q || take_i[part];
    assign claim    = load ? lowest : '0;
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

  logic [NUM_ENGINES-1:0][PORT_W-1:0] rd_part;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      rd_part[engine] = hdr_rd_i[engine].src;
    end
  end

  gsw_buf_rsp #(
    .ENGINES(NUM_ENGINES),
    .SOURCES(NUM_PORTS),
    .WIDTH  (ENTRY_W)
  ) u_rsp (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .gnt_i     (hdr_rd_gnt_o),
    .src_i     (rd_part),
    .walk_gnt_i(walk_gnt_o),
    .walk_src_i(walk_rd_i.src),
    .data_i    (rdata),
    .rsp_o     (hdr_rd_o),
    .walk_rsp_o(walk_rd_o)
  );

  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_check
    `GSW_ASSERT(grant_requested, !hdr_rd_gnt_o[engine] || hdr_rd_i[engine].valid)
  end

endmodule
