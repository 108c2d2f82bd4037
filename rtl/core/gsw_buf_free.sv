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

  localparam int unsigned GROUP_ROWS  = FREE_GROUP_ROWS;
  localparam int unsigned GROUPS      = ROWS / GROUP_ROWS;
  localparam int unsigned GROUP_W     = $clog2(GROUPS);
  localparam int unsigned OFFSET_W    = $clog2(GROUP_ROWS);
  localparam int unsigned SLOTS       = FREE_PREFETCH;
  localparam int unsigned BACK_W      = $clog2(NUM_FREE + 1);
  localparam int unsigned RECENT_W    = BACK_W + 1;

  typedef logic [ROWS-1:0]       row_map_t;
  typedef logic [GROUPS-1:0]     summary_t;
  typedef logic [GROUP_ROWS-1:0] window_t;
  typedef logic [GROUP_W-1:0]    group_idx_t;
  typedef logic [SLOTS-1:0]      slot_bits_t;

  // Any and more than one set bit, as a tree
  function automatic logic [1:0] occupancy(window_t bits);
    logic [GROUP_ROWS-1:0] any;
    logic [GROUP_ROWS-1:0] multi;
    any   = bits;
    multi = '0;
    for (int span = 1; span < GROUP_ROWS; span *= 2) begin
      for (int base = 0; base + span < GROUP_ROWS; base += 2 * span) begin
        multi[base] = multi[base] || multi[base+span] || (any[base] && any[base+span]);
        any[base]   = any[base] || any[base+span];
      end
    end
    return {any[0], multi[0]};
  endfunction

  function automatic summary_t summary_of(row_map_t map);
    summary_t summary;
    for (int group = 0; group < GROUPS; group++) begin
      summary[group] = |map[group*GROUP_ROWS+:GROUP_ROWS];
    end
    return summary;
  endfunction

  // Return stage
  logic       [NUM_FREE-1:0]                        ret_valid_q;
  cell_addr_t [NUM_FREE-1:0]                        ret_addr_q;
  logic       [NUM_BANKS-1:0][BACK_W-1:0]           back_q;

  // Free map with its group summary
  row_map_t   [NUM_BANKS-1:0]                       map_q;
  summary_t   [NUM_BANKS-1:0]                       summary_q;

  // Group being searched
  window_t    [NUM_BANKS-1:0]                       window_q;
  group_idx_t [NUM_BANKS-1:0]                       window_group_q;
  logic       [NUM_BANKS-1:0]                       window_any_q;
  logic       [NUM_BANKS-1:0]                       window_multi_q;

  // Prefetched rows, slot 0 first
  slot_bits_t [NUM_BANKS-1:0]                       slot_valid_q;
  logic       [NUM_BANKS-1:0][SLOTS-1:0][ROW_W-1:0] slot_row_q;

  row_cnt_t   [NUM_BANKS-1:0]                       count_q;

  // ==========================================================================
  // Returned rows
  // ==========================================================================

  // Returns are registered before they reach the maps, and counted per bank
  // on the way in so that the count does not wait for the row decode. A
  // reduced build for layout keeps the first ROWS rows of each bank and
  // ignores returns above them.
  logic     [NUM_FREE-1:0]              kept;
  logic     [NUM_BANKS-1:0][BACK_W-1:0] back;

  always_comb begin
    back = '0;
    for (int index = 0; index < NUM_FREE; index++) begin
      kept[index] = free_valid_i[index] && int'(free_addr_i[index].row) < ROWS;
      if (kept[index]) begin
        back[free_addr_i[index].bank] += BACK_W'(1);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ret_valid_q <= '0;
      ret_addr_q  <= '0;
      back_q      <= '0;
    end else begin
      ret_valid_q <= kept;
      ret_addr_q  <= free_addr_i;
      back_q      <= back;
    end
  end

  row_map_t [NUM_BANKS-1:0] returned;

  always_comb begin
    returned = '0;
    for (int index = 0; index < NUM_FREE; index++) begin
      if (ret_valid_q[index]) begin
        returned[ret_addr_q[index].bank][ret_addr_q[index].row] = 1'b1;
      end
    end
  end

  // ==========================================================================
  // Search and prefetch
  // ==========================================================================

  // The search takes two cycles. The lowest group with a free row is picked
  // from the registered summary and its rows move from the map into the
  // window. The window then gives its lowest row to the prefetch slots in
  // every cycle that a slot is open, and the next group is loaded in the
  // cycle the window gives its last row, so a bank hands out a row a cycle
  // without a gap. Three slots cover the cycle between a take and the row
  // that refills it.
  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    // Group pick
    summary_t   group_hot;
    group_idx_t group_idx;
    window_t    group_word;
    logic       load;

    always_comb begin
      group_hot  = summary_q[bank] & (~summary_q[bank] + 1'b1);
      group_idx  = '0;
      group_word = '0;
      for (int group = 0; group < GROUPS; group++) begin
        group_idx  |= group_hot[group] ? group_idx_t'(group) : '0;
        group_word |= group_hot[group] ? map_q[bank][group*GROUP_ROWS+:GROUP_ROWS] : '0;
      end
    end

    // Row out of the window
    window_t             lowest;
    logic [OFFSET_W-1:0] offset;
    logic                extract;
    logic                window_done;
    window_t             window_next;
    logic                window_next_any;
    logic                window_next_multi;

    always_comb begin
      lowest = window_q[bank] & (~window_q[bank] + 1'b1);
      offset = '0;
      for (int position = 0; position < GROUP_ROWS; position++) begin
        offset |= lowest[position] ? OFFSET_W'(position) : '0;
      end
    end

    assign extract     = window_any_q[bank] && !slot_valid_q[bank][SLOTS-1];
    assign window_done = !window_any_q[bank] || (extract && !window_multi_q[bank]);
    assign load        = window_done && (|summary_q[bank]);
    assign window_next = load ? group_word : (window_q[bank] & ~(extract ? lowest : '0));

    assign {window_next_any, window_next_multi} = occupancy(window_next);

    // Map and summary
    row_map_t map_next;
    summary_t summary_next;

    always_comb begin
      map_next = map_q[bank];
      for (int group = 0; group < GROUPS; group++) begin
        if (load && group_hot[group]) begin
          map_next[group*GROUP_ROWS+:GROUP_ROWS] = '0;
        end
      end
      map_next     = map_next | returned[bank];
      summary_next = summary_of(map_next);
    end

    // Slots after the take, and the row pushed behind them
    slot_bits_t                  kept_valid;
    logic [SLOTS-1:0][ROW_W-1:0] kept_row;
    slot_bits_t                  slot_valid_next;
    logic [SLOTS-1:0][ROW_W-1:0] slot_row_next;
    logic [ROW_W-1:0]            found_row;

    assign found_row = (ROW_W'(window_group_q[bank]) << OFFSET_W) | ROW_W'(offset);

    always_comb begin
      kept_valid = take_i[bank] ? (slot_valid_q[bank] >> 1) : slot_valid_q[bank];
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (take_i[bank] && slot + 1 < SLOTS) begin
          kept_row[slot] = slot_row_q[bank][slot+1];
        end else begin
          kept_row[slot] = slot_row_q[bank][slot];
        end
      end
      slot_valid_next = kept_valid;
      slot_row_next   = kept_row;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (extract && !kept_valid[slot] && (slot == 0 || kept_valid[slot-1])) begin
          slot_valid_next[slot] = 1'b1;
          slot_row_next[slot]   = found_row;
        end
      end
    end

    // The bank leaves reset with rows 0 to 2 prefetched and the rest of
    // group 0 in the window
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        map_q[bank]          <= ~row_map_t'(window_t'('1));
        summary_q[bank]      <= ~summary_t'(1);
        window_q[bank]       <= ~window_t'((1 << SLOTS) - 1);
        window_group_q[bank] <= '0;
        window_any_q[bank]   <= 1'b1;
        window_multi_q[bank] <= 1'b1;
        slot_valid_q[bank]   <= '1;
        for (int slot = 0; slot < SLOTS; slot++) begin
          slot_row_q[bank][slot] <= ROW_W'(slot);
        end
      end else begin
        map_q[bank]          <= map_next;
        summary_q[bank]      <= summary_next;
        window_q[bank]       <= window_next;
        window_any_q[bank]   <= window_next_any;
        window_multi_q[bank] <= window_next_multi;
        if (load) begin
          window_group_q[bank] <= group_idx;
        end
        slot_valid_q[bank] <= slot_valid_next;
        slot_row_q[bank]   <= slot_row_next;
      end
    end

    assign row_valid_o[bank] = take_i[bank] ? slot_valid_q[bank][1] : slot_valid_q[bank][0];
    assign next_row_o[bank]  = take_i[bank] ? slot_row_q[bank][1] : slot_row_q[bank][0];

    // Ranking count
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_q[bank] <= row_cnt_t'(ROWS);
      end else begin
        count_q[bank] <= count_q[bank] + row_cnt_t'(back_q[bank]) - row_cnt_t'(take_i[bank]);
      end
    end

    // ------------------------------------------------------------------------
    // Checks
    // ------------------------------------------------------------------------
`ifndef SYNTHESIS
    // Rows returned in the last three cycles may still be on their way to a
    // slot, and every older free row keeps the bank offering one
    logic [RECENT_W-1:0] recent;
    logic [BACK_W-1:0]   back_late_q;
    logic [BACK_W-1:0]   back_later_q;
    row_map_t            window_rows;
    logic                slot_match;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        back_late_q  <= '0;
        back_later_q <= '0;
      end else begin
        back_late_q  <= back_q[bank];
        back_later_q <= back_late_q;
      end
    end

    always_comb begin
      recent      = RECENT_W'(back_late_q) + RECENT_W'(back_later_q);
      window_rows = row_map_t'(window_q[bank]) << (int'(window_group_q[bank]) * GROUP_ROWS);
      slot_match  = 1'b0;
      for (int slot = 0; slot < SLOTS; slot++) begin
        slot_match |= slot_valid_q[bank][slot]
                      && returned[bank][slot_row_q[bank][slot]];
      end
    end

    `GSW_ASSERT(shows_free_row, row_valid_o[bank]
                                || (int'(count_q[bank]) - int'(take_i[bank]) <= int'(recent)))
    `GSW_ASSERT(take_has_row, !take_i[bank] || slot_valid_q[bank][0])
    `GSW_ASSERT(slots_in_order, ((slot_valid_q[bank] + 1'b1) & slot_valid_q[bank]) == '0)
    `GSW_ASSERT(summary_matches_map, summary_q[bank] == summary_of(map_q[bank]))
    `GSW_ASSERT(window_flags, window_any_q[bank] == (window_q[bank] != '0)
                              && window_multi_q[bank] == ($countones(window_q[bank]) > 1))
    `GSW_ASSERT(no_double_free, (returned[bank] & (map_q[bank] | window_rows)) == '0)
    `GSW_ASSERT(no_free_of_prefetch, !slot_match)
    `GSW_ASSERT(count_matches_map, int'(count_q[bank]) == $countones(map_q[bank])
                                   + $countones(window_q[bank]) + $countones(slot_valid_q[bank]))
`endif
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
