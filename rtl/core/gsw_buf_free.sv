// ============================================================================
// gsw_buf_free.sv : per-bank free maps and row prefetch
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf_free
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
#(
  parameter int unsigned NUM_FREE = NUM_FREES,
  parameter int unsigned ROWS     = BANK_ROWS
) (
  input  logic                                  clk_i,
  input  logic                                  rst_ni,

  // Row written this cycle, granted in the cycle before
  input  logic       [NUM_BANKS-1:0]            take_i,

  // Cells returned this cycle
  input  logic       [NUM_FREE-1:0]             free_valid_i,
  input  cell_addr_t [NUM_FREE-1:0]             free_addr_i,

  // First row per bank not yet granted, and its ranking count
  output logic       [NUM_BANKS-1:0]            row_valid_o,
  output logic       [NUM_BANKS-1:0][ROW_W-1:0] next_row_o,
  output row_cnt_t   [NUM_BANKS-1:0]            free_rows_o
);

  localparam int unsigned CHUNK_BITS = 32;
  localparam int unsigned ROW_IDX_W  = $clog2(ROWS);
  localparam int unsigned BACK_W     = $clog2(NUM_FREE + 1);

  typedef logic [ROWS-1:0] row_map_t;

  row_map_t [NUM_BANKS-1:0]              map_q;
  logic     [NUM_BANKS-1:0]              row_valid_q;
  logic     [NUM_BANKS-1:0][ROW_W-1:0]   next_row_q;
  logic     [NUM_BANKS-1:0]              spare_valid_q;
  logic     [NUM_BANKS-1:0][ROW_W-1:0]   spare_row_q;
  row_cnt_t [NUM_BANKS-1:0]              count_q;

  // ==========================================================================
  // Returned rows
  // ==========================================================================

  // A reduced build for layout keeps the first ROWS rows of each bank and
  // ignores returns above them
  row_map_t [NUM_BANKS-1:0]             returned;
  logic     [NUM_BANKS-1:0][BACK_W-1:0] back;

  always_comb begin
    returned = '0;
    back     = '0;
    for (int index = 0; index < NUM_FREE; index++) begin
      if (free_valid_i[index] && int'(free_addr_i[index].row) < ROWS) begin
        returned[free_addr_i[index].bank][free_addr_i[index].row] = 1'b1;
        back[free_addr_i[index].bank] += BACK_W'(1);
      end
    end
  end

  // ==========================================================================
  // Maps and prefetch
  // ==========================================================================

  // Two rows are prefetched per bank. A take arrives a cycle after its grant,
  // so in that cycle the scheduler is shown the spare row, and the map only
  // has to refill one row a cycle behind a registered take.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    logic [ROW_IDX_W-1:0] first_free;
    logic             any_free;
    logic             keep_valid;
    logic [ROW_W-1:0] keep_row;
    logic             keep_spare;
    logic             load;
    row_map_t         claim;

    gsw_buf_first #(
      .WIDTH(ROWS),
      .CHUNK(CHUNK_BITS)
    ) u_first (
      .bits_i (map_q[bank]),
      .any_o  (any_free),
      .index_o(first_free)
    );

    assign keep_valid = take_i[bank] ? spare_valid_q[bank] : row_valid_q[bank];
    assign keep_row   = take_i[bank] ? spare_row_q[bank] : next_row_q[bank];
    assign keep_spare = !take_i[bank] && spare_valid_q[bank];
    assign load       = !keep_valid || !keep_spare;
    assign claim      = (load && any_free) ? (row_map_t'(1) << first_free) : '0;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        map_q[bank]         <= '1;
        row_valid_q[bank]   <= 1'b0;
        next_row_q[bank]    <= '0;
        spare_valid_q[bank] <= 1'b0;
        spare_row_q[bank]   <= '0;
      end else begin
        map_q[bank] <= (map_q[bank] | returned[bank]) & ~claim;
        if (!keep_valid) begin
          row_valid_q[bank]   <= any_free;
          next_row_q[bank]    <= first_free;
          spare_valid_q[bank] <= 1'b0;
        end else begin
          row_valid_q[bank] <= 1'b1;
          next_row_q[bank]  <= keep_row;
          if (!keep_spare) begin
            spare_valid_q[bank] <= any_free;
            spare_row_q[bank]   <= first_free;
          end
        end
      end
    end

    assign row_valid_o[bank] = take_i[bank] ? spare_valid_q[bank] : row_valid_q[bank];
    assign next_row_o[bank]  = take_i[bank] ? spare_row_q[bank] : next_row_q[bank];

    // Ranking count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[bank] <= row_cnt_t'(ROWS);
      end else begin
        count_q[bank] <= count_q[bank] + row_cnt_t'(back[bank]) - row_cnt_t'(take_i[bank]);
      end
    end

    `GSW_ASSERT(take_has_row, !take_i[bank] || row_valid_q[bank])
    `GSW_ASSERT(spare_behind_row, !spare_valid_q[bank] || row_valid_q[bank])
    `GSW_ASSERT(no_double_free, (returned[bank] & map_q[bank]) == '0)
    `GSW_ASSERT(no_free_of_prefetch, !(row_valid_q[bank] && returned[bank][next_row_q[bank]]))
    `GSW_ASSERT(no_free_of_spare, !(spare_valid_q[bank] && returned[bank][spare_row_q[bank]]))
    `GSW_ASSERT(count_matches_map, int'(count_q[bank]) == $countones(map_q[bank])
                                   + int'(row_valid_q[bank]) + int'(spare_valid_q[bank]))
  end

  assign free_rows_o = count_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  // Two returns of one cell in one cycle merge in the map, so they are checked in pairs
  for (genvar index = 0; index < NUM_FREE; index++) begin : g_unique
    for (genvar other = index + 1; other < NUM_FREE; other++) begin : g_pair
      `GSW_ASSERT(unique_return, !(free_valid_i[index] && free_valid_i[other]
                                   && free_addr_i[index] == free_addr_i[other]))
    end
  end

endmodule
