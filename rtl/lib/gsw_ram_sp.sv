// ============================================================================
// gsw_ram_sp.sv : single-port RAM wrapper
// ============================================================================

module gsw_ram_sp #(
  parameter int unsigned DEPTH = 512,
  parameter int unsigned WIDTH = 256,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  input  logic              en_i,
  input  logic              we_i,
  input  logic [ADDR_W-1:0] addr_i,
  input  logic [WIDTH-1:0]  wdata_i,
  output logic [WIDTH-1:0]  rdata_o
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
    logic [WIDTH-1:0] mem_q[DEPTH];

    always_ff @(posedge clk_i) begin
      if (en_i) begin
        if (we_i) begin
          mem_q[addr_i] <= wdata_i;
        end else begin
          rdata_o <= mem_q[addr_i];
        end
      end
    end
  end
`ifdef GSW_RAM_MACROS

  // --------------------------------------------------------------------------
  // Macro tiles
  // --------------------------------------------------------------------------
  else begin : g_macro
    localparam int unsigned MACRO_WIDTH  = (WIDTH > 64) ? 256 : 64;
    localparam int unsigned MACRO_DEPTH  = (WIDTH > 64) ? 256 : 128;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_ROWS    = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLS    = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W        = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned SPAN         = TILE_COLS * MACRO_WIDTH;

    logic [MACRO_ADDR_W-1:0] macro_addr;
    logic [ROW_W-1:0]        row;
    logic [SPAN-1:0]         wdata_span;
    logic [SPAN-1:0]         rdata_span[1 << ROW_W];
    logic [SPAN-1:0]         read_span;
    logic                    fresh_q;
    logic [ROW_W-1:0]        row_q;
    logic [WIDTH-1:0]        word_q;

    assign macro_addr = MACRO_ADDR_W'(addr_i);
    assign row        = ROW_W'((ADDR_W + MACRO_ADDR_W)'(addr_i) >> MACRO_ADDR_W);
    assign wdata_span = SPAN'(wdata_i);

    // Rows past the last tile read as zero
    for (genvar r = TILE_ROWS; r < (1 << ROW_W); r++) begin : g_pad
      assign rdata_span[r] = '0;
    end

    for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
      for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
        if (MACRO_WIDTH == 256) begin : g_256x256
          fakeram7_256x256 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && row == ROW_W'(r)),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_span[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_span[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end else begin : g_128x64
          fakeram7_128x64 u_macro (
            .clk    (clk_i),
            .ce_in  (en_i && row == ROW_W'(r)),
            .we_in  (we_i),
            .addr_in(macro_addr),
            .wd_in  (wdata_span[c*MACRO_WIDTH+:MACRO_WIDTH]),
            .rd_out (rdata_span[r][c*MACRO_WIDTH+:MACRO_WIDTH])
          );
        end
      end
    end

    // Read output hold
    // The macro output changes on writes and idle cycles, so the last read
    // word is held in word_q. No reset reaches the wrapper; fresh_q settles
    // on the first clock because the caller holds en_i low in reset.
    always_ff @(posedge clk_i) begin
      fresh_q <= en_i && !we_i;
      if (en_i && !we_i) begin
        row_q <= row;
      end
      word_q <= rdata_o;
    end

    assign read_span = rdata_span[row_q];
    assign rdata_o   = fresh_q ? read_span[WIDTH-1:0] : word_q;
  end
`endif

endmodule
