// ============================================================================
// gsw_buf_first.sv : two-level search for the lowest set bit
// ============================================================================

module gsw_buf_first #(
  parameter  int unsigned WIDTH       = 512,
  parameter  int unsigned CHUNK       = 32,
  localparam int unsigned CHUNKS      = WIDTH / CHUNK,
  localparam int unsigned IDX_W       = $clog2(WIDTH),
  localparam int unsigned CHUNK_IDX_W = $clog2(CHUNKS),
  localparam int unsigned BIT_W       = $clog2(CHUNK)
) (
  input  logic [WIDTH-1:0] bits_i,
  output logic             any_o,
  output logic [IDX_W-1:0] index_o
);

  logic [CHUNKS-1:0]      chunk_any;
  logic [CHUNK_IDX_W-1:0] chunk_idx;
  logic [CHUNK-1:0]       chunk_bits;
  logic [BIT_W-1:0]       bit_idx;

  // Lowest non-empty chunk
  always_comb begin
    for (int chunk = 0; chunk < CHUNKS; chunk++) begin
      chunk_any[chunk] = |bits_i[chunk*CHUNK+:CHUNK];
    end
    chunk_idx = '0;
    for (int chunk = CHUNKS - 1; chunk >= 0; chunk--) begin
      if (chunk_any[chunk]) begin
        chunk_idx = CHUNK_IDX_W'(chunk);
      end
    end
  end

  // Lowest bit inside it
  always_comb begin
    chunk_bits = bits_i[int'(chunk_idx)*CHUNK+:CHUNK];
    bit_idx    = '0;
    for (int position = CHUNK - 1; position >= 0; position--) begin
      if (chunk_bits[position]) begin
        bit_idx = BIT_W'(position);
      end
    end
  end

  assign any_o   = |chunk_any;
  assign index_o = {chunk_idx, bit_idx};

endmodule
