// ============================================================================
// gsw_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module gsw_ram_1r1w #(
  parameter int unsigned DEPTH = 256,
  parameter int unsigned WIDTH = 64,
  localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk_i,
  // The behavioural array has no control state to reset
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic              rst_ni,
  /* verilator lint_on UNUSEDSIGNAL */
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

  // Single-port macros
  // Every macro has the same area a bit, so the tiling that stores the
  // fewest macro bits is the smallest; a tie goes to the fewer macros.
  localparam int unsigned MACRO_TYPES   = 5;
  localparam int unsigned MACRO_256X256 = 0;
  localparam int unsigned MACRO_256X128 = 1;
  localparam int unsigned MACRO_256X64  = 2;
  localparam int unsigned MACRO_256X32  = 3;
  localparam int unsigned MACRO_512X8   = 4;
  localparam int unsigned MACRO_DEPTHS[MACRO_TYPES] = '{256, 256, 256, 256, 512};
  localparam int unsigned MACRO_WIDTHS[MACRO_TYPES] = '{256, 128, 64, 32, 8};

  function automatic int unsigned pick_macro(int unsigned depth, int unsigned width);
    int unsigned best;
    int unsigned best_bits;
    int unsigned best_count;
    best       = 0;
    best_bits  = '1;
    best_count = '1;
    for (int macro = 0; macro < MACRO_TYPES; macro++) begin
      int unsigned count;
      int unsigned bits;
      count = ((depth + MACRO_DEPTHS[macro] - 1) / MACRO_DEPTHS[macro])
            * ((width + MACRO_WIDTHS[macro] - 1) / MACRO_WIDTHS[macro]);
      bits  = count * MACRO_DEPTHS[macro] * MACRO_WIDTHS[macro];
      if (bits < best_bits || (bits == best_bits && count < best_count)) begin
        best       = macro;
        best_bits  = bits;
        best_count = count;
      end
    end
    return best;
  endfunction
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  // --------------------------------------------------------------------------
  // Behavioural array
  // --------------------------------------------------------------------------
  // A read of the address written in the same cycle returns the old word
  if (!USE_MACROS) begin : g_array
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
  // Two single-port copies
  // --------------------------------------------------------------------------
  // The write goes to the copy that the read of the same cycle leaves idle,
  // and a table of one bit an address records which copy holds the newest
  // word. The table is read in the cycle of the read, so no cycle is added.
  else begin : g_macro
    localparam int unsigned COPIES       = 2;
    localparam int unsigned MACRO        = pick_macro(DEPTH, WIDTH);
    localparam int unsigned MACRO_DEPTH  = MACRO_DEPTHS[MACRO];
    localparam int unsigned MACRO_WIDTH  = MACRO_WIDTHS[MACRO];
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_DEPTH);
    localparam int unsigned TILE_ROWS    = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int unsigned TILE_COLS    = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W        = (TILE_ROWS > 1) ? $clog2(TILE_ROWS) : 1;
    localparam int unsigned SPAN         = TILE_COLS * MACRO_WIDTH;

    logic [DEPTH-1:0]        newest_q;
    logic                    rd_copy;
    logic                    wr_copy;
    logic [MACRO_ADDR_W-1:0] rd_macro_addr;
    logic [MACRO_ADDR_W-1:0] wr_macro_addr;
    logic [ROW_W-1:0]        rd_row;
    logic [ROW_W-1:0]        wr_row;
    logic [SPAN-1:0]         wdata_span;
    logic [SPAN-1:0]         rdata_span[COPIES][1 << ROW_W];
    /* verilator lint_off UNUSEDSIGNAL */
    logic [SPAN-1:0]         read_span;
    /* verilator lint_on UNUSEDSIGNAL */
    logic                    copy_q;
    logic [ROW_W-1:0]        row_q;

    // Copy choice
    // With no read the write takes copy 0; the enable gates the table output
    // so that an idle read address never steers the write.
    assign rd_copy = newest_q[rd_addr_i];
    assign wr_copy = rd_en_i && !rd_copy;

    // Reset points every address at copy 0. Without it a read of an address
    // never written leaves the copy unknown, and a write in the same cycle
    // then enables both copies.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        newest_q <= '0;
      end else if (wr_en_i) begin
        newest_q[wr_addr_i] <= wr_copy;
      end
    end

    // Address split
    assign rd_macro_addr = MACRO_ADDR_W'(rd_addr_i);
    assign wr_macro_addr = MACRO_ADDR_W'(wr_addr_i);
    assign rd_row        = ROW_W'((ADDR_W + MACRO_ADDR_W)'(rd_addr_i) >> MACRO_ADDR_W);
    assign wr_row        = ROW_W'((ADDR_W + MACRO_ADDR_W)'(wr_addr_i) >> MACRO_ADDR_W);
    assign wdata_span    = SPAN'(wr_data_i);

    // Macros
    for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
      logic rd_here;
      logic wr_here;

      assign rd_here = rd_en_i && rd_copy == 1'(copy);
      assign wr_here = wr_en_i && wr_copy == 1'(copy);

      // Rows past the last tile read as zero
      for (genvar r = TILE_ROWS; r < (1 << ROW_W); r++) begin : g_pad
        assign rdata_span[copy][r] = '0;
      end

      for (genvar r = 0; r < TILE_ROWS; r++) begin : g_row
        logic                    ce;
        logic [MACRO_ADDR_W-1:0] addr;

        assign ce   = (rd_here && rd_row == ROW_W'(r)) || (wr_here && wr_row == ROW_W'(r));
        assign addr = wr_here ? wr_macro_addr : rd_macro_addr;

        for (genvar c = 0; c < TILE_COLS; c++) begin : g_col
          logic [MACRO_WIDTH-1:0] wdata;
          logic [MACRO_WIDTH-1:0] rdata;

          assign wdata = wdata_span[c*MACRO_WIDTH+:MACRO_WIDTH];
          assign rdata_span[copy][r][c*MACRO_WIDTH+:MACRO_WIDTH] = rdata;

          case (MACRO)
            MACRO_256X256: begin : g_256x256
              fakeram7_256x256 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (wr_here),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
              );
            end
            MACRO_256X128: begin : g_256x128
              fakeram_256x128 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (wr_here),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
              );
            end
            MACRO_256X64: begin : g_256x64
              fakeram_256x64 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (wr_here),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
              );
            end
            MACRO_256X32: begin : g_256x32
              fakeram7_256x32 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (wr_here),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
              );
            end
            MACRO_512X8: begin : g_512x8
              fakeram_512x8 u_macro (
                .clk    (clk_i),
                .ce_in  (ce),
                .we_in  (wr_here),
                .addr_in(addr),
                .wd_in  (wdata),
                .rd_out (rdata)
              );
            end
          endcase
        end
      end
    end

    // Read word
    // The word is valid in the cycle after the read only, because a write
    // to the copy that was read changes its output.
    always_ff @(posedge clk_i) begin
      if (rd_en_i) begin
        copy_q <= rd_copy;
        row_q  <= rd_row;
      end
    end

    assign read_span = rdata_span[copy_q][row_q];
    assign rd_data_o = read_span[WIDTH-1:0];
  end
`endif

endmodule
