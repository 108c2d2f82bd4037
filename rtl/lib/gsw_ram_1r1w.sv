// ============================================================================
// gsw_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module gsw_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              wr_en_i,
  input  logic [ADDR_W-1:0] wr_addr_i,
  input  logic [WIDTH-1:0]  wr_data_i,
  input  logic              rd_en_i,
  input  logic [ADDR_W-1:0] rd_addr_i,
  output logic [WIDTH-1:0]  rd_data_o
);

`ifdef GSW_RAM_MACROS
  // Synthesis defines GSW_RAM_MACROS and takes arrays over this size as macros
  localparam int unsigned MACRO_MIN_BITS = 4096;
  localparam bit USE_MACROS = (DEPTH * WIDTH) > MACRO_MIN_BITS;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // --------------------------------------------------------------------------
  // Behavioural array
  // --------------------------------------------------------------------------
  if (!USE_MACROS) begin : g_array
    // A read of the address written in the same cycle returns the old word
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (wr_en_i) begin
        mem_q[wr_addr_i] <= wr_data_i;
      end
      if (rd_en_i) begin
        rd_data_o <= mem_q[rd_addr_i];
      end
    end
  end
`ifdef GSW_RAM_MACROS

  // --------------------------------------------------------------------------
  // Register file tiles
  // --------------------------------------------------------------------------
  // Narrow words are packed several to a macro row under the write mask.
  else begin : g_macro
    localparam int unsigned MACRO_WIDTH  = 64;
    localparam int unsigned MACRO_DEPTH  = 128;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned PACK         = (WIDTH <= 8)  ? 8 :
                                           (WIDTH <= 16) ? 4 :
                                           (WIDTH <= 32) ? 2 : 1;
    localparam int unsigned LANE_BITS    = $clog2(PACK);
    localparam int unsigned LANE_W       = (PACK > 1) ? LANE_BITS : 1;
    localparam int unsigned ROWS         = (DEPTH + PACK - 1) / PACK;
    localparam int unsigned TILE_ROWS    = (ROWS + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLS    = (PACK * WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W        = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned SPAN         = TILE_COLS * MACRO_WIDTH;
    localparam int unsigned TILE_SHIFT   = LANE_BITS + MACRO_ADDR_W;

    logic                    wr_pend_q;
    logic [ADDR_W-1:0]       wr_addr_q;
    logic [WIDTH-1:0]        wr_data_q;
    logic [LANE_W-1:0]       wr_lane;
    logic [SPAN-1:0]         wmask_next;
    logic [SPAN-1:0]         wmask_q;
    logic [MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [ROW_W-1:0]        wr_row;
    logic [SPAN-1:0]         wdata_span;
    logic                    rd_hit;
    logic [LANE_W-1:0]       rd_lane;
    logic [MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [ROW_W-1:0]        rd_row;
    logic [SPAN-1:0]         rdata_span[1 << ROW_W];
    logic [SPAN-1:0]         read_span;
    logic                    fresh_q;
    logic [ROW_W-1:0]        rd_row_q;
    logic [LANE_W-1:0]       rd_lane_q;
    logic [WIDTH-1:0]        word_q;

    // Lane mask
    assign wr_lane = LANE_W'(wr_addr_i & ADDR_W'(PACK - 1));

    always_comb begin
      wmask_next = '0;
      for (int lane = 0; lane < PACK; lane++) begin
        wmask_next[lane*WIDTH+:WIDTH] = {WIDTH{wr_lane == LANE_W'(lane)}};
      end
    end

    // Write staging
    // Writes reach the macro one cycle late and a read of the staged address
    // is served from wr_data_q, so the macro never sees a read and a write of
    // the same word in one cycle, whose result it leaves undefined. The mask
    // is staged bit by bit because every mask pin of the macro is a heavy load.
    always_ff @(posedge clk_i) begin
      wr_pend_q <= wr_en_i;
      if (wr_en_i) begin
        wr_addr_q <= wr_addr_i;
        wr_data_q <= wr_data_i;
        wmask_q   <= wmask_next;
      end
    end

    // Address split
    assign wr_macro_addr = MACRO_ADDR_W'(wr_addr_q >> LANE_BITS);
    assign wr_row        = ROW_W'((ADDR_W + TILE_SHIFT)'(wr_addr_q) >> TILE_SHIFT);
    assign rd_lane       = LANE_W'(rd_addr_i & ADDR_W'(PACK - 1));
    assign rd_macro_addr = MACRO_ADDR_W'(rd_addr_i >> LANE_BITS);
    assign rd_row        = ROW_W'((ADDR_W + TILE_SHIFT)'(rd_addr_i) >> TILE_SHIFT);
    assign rd_hit        = wr_pend_q && wr_addr_q == rd_addr_i;

    // Lane data
    always_comb begin
      wdata_span = '0;
      for (int lane = 0; lane < PACK; lane++) begin
        wdata_span[lane*WIDTH+:WIDTH] = wr_data_q;
      end
    end

    // Rows past the last tile read as zero
    for (genvar r = TILE_ROWS; r < (1 << ROW_W); r++) begin : g_pad
      assign rdata_span[r] = '0;
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        fakeregfile_128x64 u_macro (
          .rclk     (clk_i),
          .ren_in   (rd_en_i && rd_row == ROW_W'(r)),
          .raddr_in (rd_macro_addr),
          .rdata_out(rdata_span[r][c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wclk     (clk_i),
          .wen_in   (wr_pend_q && wr_row == ROW_W'(r)),
          .waddr_in (wr_macro_addr),
          .wdata_in (wdata_span[c*MACRO_WIDTH+:MACRO_WIDTH]),
          .wmask_in (wmask_q[c*MACRO_WIDTH+:MACRO_WIDTH])
        );
      end
    end

    // Read output hold
    // A read always loads the staged write word, and fresh_q later picks the
    // macro or that word, so the late address compare drives one register
    // only. No reset reaches the wrapper; fresh_q and wr_pend_q settle on the
    // first clock because the caller holds its enables low in reset.
    always_ff @(posedge clk_i) begin
      fresh_q <= rd_en_i && !rd_hit;
      if (rd_en_i) begin
        rd_row_q  <= rd_row;
        rd_lane_q <= rd_lane;
      end
      word_q <= rd_en_i ? wr_data_q : rd_data_o;
    end

    assign read_span = rdata_span[rd_row_q];
    assign rd_data_o = fresh_q ? read_span[rd_lane_q*WIDTH+:WIDTH] : word_q;
  end
`endif

endmodule
