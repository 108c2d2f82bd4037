// ============================================================================
// gsw_buf_free_props.sv : cell ownership and conservation properties
// ============================================================================

`include "gsw_fv.svh"

module gsw_buf_free_props
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
#(
  parameter  int unsigned NUM_FREE   = NUM_FREES,
  parameter  int unsigned BANK_FIRST = 0,
  parameter  int unsigned BANK_LAST  = NUM_BANKS - 1,
  localparam int unsigned SLOTS      = FREE_PREFETCH,
  localparam int unsigned GROUP_ROWS = FREE_GROUP_ROWS,
  localparam int unsigned GROUPS     = BANK_ROWS / FREE_GROUP_ROWS,
  localparam int unsigned GROUP_W    = $clog2(GROUPS)
) (
  input logic                                             clk_i,
  input logic                                             rst_ni,
  input logic       [NUM_BANKS-1:0]                       take_i,
  input logic       [NUM_FREE-1:0]                        free_valid_i,
  input cell_addr_t [NUM_FREE-1:0]                        free_addr_i,
  input logic       [NUM_BANKS-1:0]                       row_valid_o,
  input logic       [NUM_BANKS-1:0][ROW_W-1:0]            next_row_o,

  // State of the free list
  input logic       [NUM_FREE-1:0]                        ret_valid_i,
  input cell_addr_t [NUM_FREE-1:0]                        ret_addr_i,
  input logic       [NUM_BANKS-1:0][BANK_ROWS-1:0]        map_i,
  input logic       [NUM_BANKS-1:0][GROUPS-1:0]           summary_i,
  input logic       [NUM_BANKS-1:0][GROUP_ROWS-1:0]       window_i,
  input logic       [NUM_BANKS-1:0]                       window_any_i,
  input logic       [NUM_BANKS-1:0]                       window_multi_i,
  input logic       [NUM_BANKS-1:0][GROUP_W-1:0]          window_group_i,
  input logic       [NUM_BANKS-1:0][SLOTS-1:0]            slot_valid_i,
  input logic       [NUM_BANKS-1:0][SLOTS-1:0][ROW_W-1:0] slot_row_i
);

  typedef logic [BANK_ROWS-1:0] row_map_t;

  // Rows whose ownership is checked. The prover watches one row, picked
  // freely and held for the whole trace, so that the induction is on that
  // row alone, while simulation watches every row.
  row_map_t watched;

`ifdef FORMAL
  // A register with no reset that keeps its value starts anywhere, so the
  // prover treats its value as a free constant
  logic [ROW_W-1:0] watched_row_q;

  always_ff @(posedge clk_i) begin
    watched_row_q <= watched_row_q;
  end

  assign watched = row_map_t'(1) << watched_row_q;
`else
  assign watched = '1;
`endif

  // Returns as the banks see them. This decode copies the design's own on
  // purpose, so that staged_decode ties it to the per-bank decode below.
  row_map_t [NUM_BANKS-1:0] bank_returned;

  always_comb begin
    bank_returned = '0;
    for (int index = 0; index < NUM_FREE; index++) begin
      if (ret_valid_i[index]) begin
        bank_returned[ret_addr_i[index].bank][ret_addr_i[index].row] = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Interface rules
  // --------------------------------------------------------------------------
  // One cell is returned at most once a cycle
  for (genvar index = 0; index < NUM_FREE; index++) begin : g_free
    for (genvar other = index + 1; other < NUM_FREE; other++) begin : g_pair
      `GSW_FV_ASSUME(free_once, !(free_valid_i[index] && free_valid_i[other]
                                  && (free_addr_i[index] == free_addr_i[other])))
      `GSW_FV_ASSERT(staged_once, !(ret_valid_i[index] && ret_valid_i[other]
                                    && (ret_addr_i[index] == ret_addr_i[other])))
    end
  end

  // --------------------------------------------------------------------------
  // Ownership and conservation
  // --------------------------------------------------------------------------
  // Every cell is in exactly one place: held by a TLP, in the return stage,
  // the free map, the window or a prefetch slot, so together they are the
  // whole bank.
  for (genvar bank = BANK_FIRST; bank <= BANK_LAST; bank++) begin : g_bank
    // Rows offered and cells held. A take writes the row offered in the
    // cycle before, and a held cell is one taken and not yet returned. A
    // returned cell sits in the return stage for a cycle and is then young
    // for two more, while it may still be on its way to a prefetch slot.
    // The state is kept for the watched banks only, so a proof of one bank
    // leaves the others out of the model.
    logic             offered_valid_q;
    logic [ROW_W-1:0] offered_q;
    row_map_t         held_q;
    row_map_t         young_q;
    row_map_t         young_qq;
    row_map_t         returned;
    row_map_t         staged;
    row_map_t         taken;

    always_comb begin
      returned = '0;
      staged   = '0;
      taken    = '0;
      for (int index = 0; index < NUM_FREE; index++) begin
        if (free_valid_i[index] && (free_addr_i[index].bank == BANK_W'(bank))) begin
          returned[free_addr_i[index].row] = 1'b1;
        end
        if (ret_valid_i[index] && (ret_addr_i[index].bank == BANK_W'(bank))) begin
          staged[ret_addr_i[index].row] = 1'b1;
        end
      end
      if (take_i[bank]) begin
        taken[offered_q] = 1'b1;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        offered_valid_q <= 1'b0;
        offered_q       <= '0;
        held_q          <= '0;
        young_q         <= '0;
        young_qq        <= '0;
      end else begin
        offered_valid_q <= row_valid_o[bank];
        offered_q       <= next_row_o[bank];
        held_q          <= (held_q & ~returned) | taken;
        young_q         <= staged;
        young_qq        <= young_q;
      end
    end

    // Only an offered row is taken, and only a held cell is returned
    `GSW_FV_ASSUME(take_offered, !take_i[bank] || offered_valid_q)

    for (genvar index = 0; index < NUM_FREE; index++) begin : g_free
      `GSW_FV_ASSUME(free_held,
                     !(free_valid_i[index] && (free_addr_i[index].bank == BANK_W'(bank)))
                     || held_q[free_addr_i[index].row])
    end

    row_map_t window_rows;
    row_map_t slot_rows;
    row_map_t left_rows;
    logic     apart;

    logic [GROUPS-1:0]     summary;
    logic [GROUPS-1:0]     summary_below;
    logic [GROUPS-1:0]     summary_lowest;
    logic [GROUP_ROWS-1:0] window_below;
    logic [GROUP_ROWS-1:0] window_lowest;

    always_comb begin
      for (int group = 0; group < GROUPS; group++) begin
        summary[group] = |map_i[bank][group*GROUP_ROWS+:GROUP_ROWS];
      end
      summary_below[0] = 1'b0;
      for (int group = 1; group < GROUPS; group++) begin
        summary_below[group] = summary_below[group-1] || summary_i[bank][group-1];
      end
      summary_lowest = summary_i[bank] & (~summary_i[bank] + 1'b1);
    end

    always_comb begin
      window_rows = '0;
      for (int group = 0; group < GROUPS; group++) begin
        if (window_group_i[bank] == GROUP_W'(group)) begin
          window_rows[group*GROUP_ROWS+:GROUP_ROWS] = window_i[bank];
        end
      end
      // Rows below each window row
      window_below[0] = 1'b0;
      for (int position = 1; position < GROUP_ROWS; position++) begin
        window_below[position] = window_below[position-1] || window_i[bank][position-1];
      end
      window_lowest = window_i[bank] & (~window_i[bank] + 1'b1);

      slot_rows = '0;
      apart     = 1'b1;
      for (int slot = 0; slot < SLOTS; slot++) begin
        if (slot_valid_i[bank][slot]) begin
          slot_rows[slot_row_i[bank][slot]] = 1'b1;
        end
        for (int other = slot + 1; other < SLOTS; other++) begin
          apart &= !(slot_valid_i[bank][slot] && slot_valid_i[bank][other]
                     && slot_row_i[bank][slot] == slot_row_i[bank][other]
                     && watched[slot_row_i[bank][slot]]);
        end
      end
      left_rows = (map_i[bank] | window_rows) & ~(young_q | young_qq) & watched;
    end

    `GSW_FV_ASSERT(staged_decode, ((bank_returned[bank] ^ staged) & watched) == '0)
    `GSW_FV_ASSERT(summary_of_map, summary_i[bank] == summary)
    `GSW_FV_ASSERT(window_any, window_any_i[bank] == (window_i[bank] != '0))
    `GSW_FV_ASSERT(window_multi, window_multi_i[bank] == ((window_i[bank] & window_below) != '0))
    `GSW_FV_ASSERT(lowest_group, summary_lowest == (summary_i[bank] & ~summary_below))
    `GSW_FV_ASSERT(lowest_row, window_lowest == (window_i[bank] & ~window_below))
    `GSW_FV_ASSERT(slots_in_order, ((slot_valid_i[bank] + 1'b1) & slot_valid_i[bank]) == '0)
    `GSW_FV_ASSERT(slots_apart, apart)
    `GSW_FV_ASSERT(never_taken_twice,
                   !take_i[bank] || !(held_q[offered_q] && watched[offered_q]))
    `GSW_FV_ASSERT(offer_is_row,
                   !offered_valid_q
                   || (slot_valid_i[bank][0] && (slot_row_i[bank][0] == offered_q)))
    `GSW_FV_ASSERT(held_not_free,
                   (held_q & (staged | map_i[bank] | window_rows | slot_rows) & watched) == '0)
    `GSW_FV_ASSERT(staged_not_free,
                   (staged & (map_i[bank] | window_rows | slot_rows) & watched) == '0)
    `GSW_FV_ASSERT(window_not_mapped, (window_rows & map_i[bank] & watched) == '0)
    `GSW_FV_ASSERT(slot_not_searched,
                   (slot_rows & (map_i[bank] | window_rows) & watched) == '0)
    `GSW_FV_ASSERT(cells_conserved,
                   (held_q | staged | map_i[bank] | window_rows | slot_rows | ~watched) == '1)

    // A row leaves the return stage into the map and can reach the window
    // a cycle later, but no slot before it is old
    `GSW_FV_ASSERT(young_in_map, (young_q & ~map_i[bank] & watched) == '0)
    `GSW_FV_ASSERT(younger_searched,
                   (young_qq & ~(map_i[bank] | window_rows) & watched) == '0)

    // A free row is found again. A row in the map since the cycle before
    // keeps the window filled, and while the map or the window holds a row
    // that is no longer young, the bank offers a row.
    `GSW_FV_ASSERT(window_filled,
                   window_any_i[bank] || (map_i[bank] & ~young_q & watched) == '0)
    `GSW_FV_ASSERT(shows_free_row, row_valid_o[bank] || left_rows == '0)

    // Slots kept ahead of an old free row. Only an empty window lets the
    // slots run down, and its rows are then all young, so an old row means
    // one slot, and a second one behind an offered row that may be taken.
    `GSW_FV_ASSERT(slot_for_old_row, slot_valid_i[bank][0] || left_rows == '0)
    `GSW_FV_ASSERT(spare_for_offer,
                   !offered_valid_q || slot_valid_i[bank][1] || left_rows == '0)
  end

endmodule
