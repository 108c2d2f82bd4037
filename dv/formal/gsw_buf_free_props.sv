// ============================================================================
// gsw_buf_free_props.sv : cell ownership and conservation properties
// ============================================================================

`include "gsw_fv.svh"

module gsw_buf_free_props
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
#(
  parameter int unsigned NUM_FREE   = NUM_FREES,
  parameter int unsigned BANK_FIRST = 0,
  parameter int unsigned BANK_LAST  = NUM_BANKS - 1
) (
  input logic                                  clk_i,
  input logic                                  rst_ni,
  input logic       [NUM_BANKS-1:0]            take_i,
  input logic       [NUM_FREE-1:0]             free_valid_i,
  input cell_addr_t [NUM_FREE-1:0]             free_addr_i,
  input logic       [NUM_BANKS-1:0]            row_valid_o,
  input logic       [NUM_BANKS-1:0][ROW_W-1:0] next_row_o,

  // State of the free list
  input logic       [NUM_BANKS-1:0][BANK_ROWS-1:0] map_i,
  input logic       [NUM_BANKS-1:0]                row_valid_i,
  input logic       [NUM_BANKS-1:0][ROW_W-1:0]     row_i,
  input logic       [NUM_BANKS-1:0]                spare_valid_i,
  input logic       [NUM_BANKS-1:0][ROW_W-1:0]     spare_i
);

  typedef logic [BANK_ROWS-1:0] row_map_t;

  // --------------------------------------------------------------------------
  // Rows offered and cells held
  // --------------------------------------------------------------------------
  // A take writes the row offered in the cycle before, and a held cell is
  // one taken and not yet returned.
  logic     [NUM_BANKS-1:0]            offered_valid_q;
  logic     [NUM_BANKS-1:0][ROW_W-1:0] offered_q;
  row_map_t [NUM_BANKS-1:0]            held_q;
  row_map_t [NUM_BANKS-1:0]            returned;
  row_map_t [NUM_BANKS-1:0]            taken;

  always_comb begin
    returned = '0;
    taken    = '0;
    for (int index = 0; index < NUM_FREE; index++) begin
      if (free_valid_i[index]) begin
        returned[free_addr_i[index].bank][free_addr_i[index].row] = 1'b1;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (take_i[bank]) begin
        taken[bank][offered_q[bank]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offered_valid_q <= '0;
      offered_q       <= '0;
      held_q          <= '0;
    end else begin
      offered_valid_q <= row_valid_o;
      offered_q       <= next_row_o;
      held_q          <= (held_q & ~returned) | taken;
    end
  end

  // --------------------------------------------------------------------------
  // Interface rules
  // --------------------------------------------------------------------------
  // Only an offered row is taken, only a held cell is returned, and one cell
  // is returned at most once a cycle
  for (genvar bank = BANK_FIRST; bank <= BANK_LAST; bank++) begin : g_take
    `GSW_FV_ASSUME(take_offered, !take_i[bank] || offered_valid_q[bank])
  end

  for (genvar index = 0; index < NUM_FREE; index++) begin : g_free
    for (genvar bank = BANK_FIRST; bank <= BANK_LAST; bank++) begin : g_bank
      `GSW_FV_ASSUME(free_held,
                     !(free_valid_i[index] && (free_addr_i[index].bank == BANK_W'(bank)))
                     || held_q[bank][free_addr_i[index].row])
    end
    for (genvar other = index + 1; other < NUM_FREE; other++) begin : g_pair
      `GSW_FV_ASSUME(free_once, !(free_valid_i[index] && free_valid_i[other]
                                  && (free_addr_i[index] == free_addr_i[other])))
    end
  end

  // --------------------------------------------------------------------------
  // Ownership and conservation
  // --------------------------------------------------------------------------
  // Every cell is in exactly one place: the free map, the prefetched row, the
  // spare row or held by a TLP, so free plus held is the whole buffer.
  for (genvar bank = BANK_FIRST; bank <= BANK_LAST; bank++) begin : g_bank
    row_map_t row_bit;
    row_map_t spare_bit;

    assign row_bit   = row_valid_i[bank] ? (row_map_t'(1) << row_i[bank]) : '0;
    assign spare_bit = spare_valid_i[bank] ? (row_map_t'(1) << spare_i[bank]) : '0;

    `GSW_FV_ASSERT(spare_behind_row, !spare_valid_i[bank] || row_valid_i[bank])
    `GSW_FV_ASSERT(never_taken_twice, !take_i[bank] || !held_q[bank][offered_q[bank]])
    `GSW_FV_ASSERT(offer_is_row,
                   !offered_valid_q[bank] || (row_valid_i[bank] && (row_i[bank] == offered_q[bank])))
    `GSW_FV_ASSERT(held_not_free, (held_q[bank] & map_i[bank]) == '0)
    `GSW_FV_ASSERT(row_not_free, (row_bit & (held_q[bank] | map_i[bank])) == '0)
    `GSW_FV_ASSERT(spare_not_free,
                   (spare_bit & (held_q[bank] | map_i[bank] | row_bit)) == '0)
    `GSW_FV_ASSERT(cells_conserved,
                   (held_q[bank] | map_i[bank] | row_bit | spare_bit) == '1)
  end

endmodule
