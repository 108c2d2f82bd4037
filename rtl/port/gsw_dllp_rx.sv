// ============================================================================
// gsw_dllp_rx.sv : receive DLLP CRC-16 check and decode
// ============================================================================

`include "gsw_assert.svh"

module gsw_dllp_rx
  import gsw_pkg::*;
  import gsw_dllp_pkg::*;
(
  input  logic                        clk_i,
  input  logic                        rst_ni,
  input  logic                        enable_i,
  input  logic                        valid_i,
  input  logic       [DLLP_SLOTS-1:0] dllp_valid_i,
  input  beat_data_t                  data_i,
  output dllp_t      [DLLP_SLOTS-1:0] dllp_o,
  output logic                        bad_dllp_o
);

  // --------------------------------------------------------------------------
  // Slot check
  // --------------------------------------------------------------------------
  logic  [DLLP_SLOTS-1:0] slot_present;
  logic  [DLLP_SLOTS-1:0] slot_good;
  dllp_t [DLLP_SLOTS-1:0] decoded;

  always_comb begin
    for (int unsigned slot = 0; slot < DLLP_SLOTS; slot++) begin
      slot_present[slot] = enable_i && valid_i && dllp_valid_i[slot];
      slot_good[slot]    = data_i[2*slot+1][15:0] == dllp_crc(data_i[2*slot]);
      decoded[slot]      = dllp_decode(data_i[2*slot]);
      if (!(slot_present[slot] && slot_good[slot])) begin
        decoded[slot] = '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Output register
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dllp_o     <= '0;
      bad_dllp_o <= 1'b0;
    end else begin
      dllp_o     <= decoded;
      bad_dllp_o <= |(slot_present & ~slot_good);
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(a_beat_valid_known, valid_i)
  `GSW_ASSERT(a_slots_known, valid_i |-> !$isunknown(dllp_valid_i))

  for (genvar slot = 0; slot < DLLP_SLOTS; slot++) begin : g_slot_check
    `GSW_ASSERT(a_good_only, dllp_o[slot].valid |-> $past(slot_good[slot]))
  end

endmodule
