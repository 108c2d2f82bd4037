// ============================================================================
// gsw_lcrc32.sv : LCRC-32 over one beat per cycle
// ============================================================================

`include "gsw_assert.svh"

module gsw_lcrc32
  import gsw_pkg::*;
  import gsw_dllp_pkg::*;
(
  input  logic              clk_i,
  input  logic              rst_ni,
  input  logic              valid_i,
  input  logic              sop_i,
  input  logic              eop_i,
  input  lane_t             eop_lane_i,
  input  beat_data_t        data_i,
  output logic              valid_o,
  output logic              eop_o,
  output logic       [31:0] crc_o
);

  localparam int unsigned CRC_W = 32;

  typedef logic [CRC_W-1:0][BEAT_BITS-1:0] data_matrix_t;
  typedef logic [LANES-1:0][CRC_W-1:0][CRC_W-1:0] state_matrix_t;
  typedef logic [LANES-1:0][CRC_W-1:0] seed_table_t;

  // --------------------------------------------------------------------------
  // Constant matrices
  // --------------------------------------------------------------------------
  // Row o of DATA_MATRIX selects the input bits that feed bit o of the register
  // after a full beat, starting from zero. Row o of STATE_MATRIX[k] selects the
  // register bits that feed bit o after k+1 DWs of zero data.

  function automatic data_matrix_t build_data_matrix();
    data_matrix_t matrix;
    logic [CRC_W-1:0] column;
    matrix = '0;
    for (int unsigned bit_index = 0; bit_index < CRC_W; bit_index++) begin
      column = lcrc_step('0, dword_t'(1) << bit_index);
      for (int unsigned depth = 0; depth < LANES; depth++) begin
        for (int unsigned row = 0; row < CRC_W; row++) begin
          matrix[row][(LANES-1-depth)*DW_BITS+bit_index] = column[row];
        end
        column = lcrc_step(column, '0);
      end
    end
    return matrix;
  endfunction

  function automatic state_matrix_t build_state_matrix();
    state_matrix_t matrix;
    logic [CRC_W-1:0] column;
    matrix = '0;
    for (int unsigned bit_index = 0; bit_index < CRC_W; bit_index++) begin
      column = 32'd1 << bit_index;
      for (int unsigned steps = 0; steps < LANES; steps++) begin
        column = lcrc_step(column, '0);
        for (int unsigned row = 0; row < CRC_W; row++) begin
          matrix[steps][row][bit_index] = column[row];
        end
      end
    end
    return matrix;
  endfunction

  function automatic seed_table_t build_seed_table();
    seed_table_t table_out;
    logic [CRC_W-1:0] value;
    value = LCRC_SEQ_SEED;
    for (int unsigned steps = 0; steps < LANES; steps++) begin
      value            = lcrc_step(value, '0);
      table_out[steps] = value;
    end
    return table_out;
  endfunction

  localparam data_matrix_t DATA_MATRIX = build_data_matrix();
  localparam state_matrix_t STATE_MATRIX = build_state_matrix();
  localparam seed_table_t SEED_TABLE = build_seed_table();

  // --------------------------------------------------------------------------
  // Stage 1: data contribution
  // --------------------------------------------------------------------------
  // The covered lanes are moved up so that the last one sits in lane 7. The
  // zero lanes below them add nothing to a register that starts at zero, so
  // one fixed matrix serves every end lane. Bits 31:16 of the sequence DW are
  // covered by no CRC and enter as zero.
  lane_t                 last_lane;
  beat_data_t            covered;
  logic  [BEAT_BITS-1:0] aligned;
  logic  [    CRC_W-1:0] data_part;

  logic                  s1_valid_q;
  logic                  s1_sop_q;
  logic                  s1_eop_q;
  lane_t                 s1_last_lane_q;
  logic  [    CRC_W-1:0] s1_data_part_q;

  always_comb begin
    covered = data_i;
    if (sop_i) begin
      covered[0][DW_BITS-1:16] = '0;
    end
  end

  assign last_lane = eop_i ? eop_lane_i : lane_t'(LANES - 1);
  assign aligned   = BEAT_BITS'(covered) << (DW_BITS * 32'(LANE_W'(LANES - 1) - last_lane));

  always_comb begin
    for (int unsigned row = 0; row < CRC_W; row++) begin
      data_part[row] = ^(aligned & DATA_MATRIX[row]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q     <= 1'b0;
      s1_sop_q       <= 1'b0;
      s1_eop_q       <= 1'b0;
      s1_last_lane_q <= '0;
      s1_data_part_q <= '0;
    end else begin
      s1_valid_q <= valid_i;
      if (valid_i) begin
        s1_sop_q       <= sop_i;
        s1_eop_q       <= eop_i;
        s1_last_lane_q <= last_lane;
        s1_data_part_q <= data_part;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Stage 2: register update
  // --------------------------------------------------------------------------
  logic [LANES-1:0][CRC_W-1:0] advanced;
  logic [CRC_W-1:0]            state_part;
  logic [CRC_W-1:0]            crc_d;
  logic [CRC_W-1:0]            crc_q;
  logic                        s2_valid_q;
  logic                        s2_eop_q;

  always_comb begin
    for (int unsigned steps = 0; steps < LANES; steps++) begin
      for (int unsigned row = 0; row < CRC_W; row++) begin
        advanced[steps][row] = ^(crc_q & STATE_MATRIX[steps][row]);
      end
    end
  end

  assign state_part = s1_sop_q ? SEED_TABLE[s1_last_lane_q] : advanced[s1_last_lane_q];
  assign crc_d      = state_part ^ s1_data_part_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      crc_q      <= LCRC_SEED;
      s2_valid_q <= 1'b0;
      s2_eop_q   <= 1'b0;
    end else begin
      s2_valid_q <= s1_valid_q;
      if (s1_valid_q) begin
        crc_q    <= crc_d;
        s2_eop_q <= s1_eop_q;
      end
    end
  end

  assign valid_o = s2_valid_q;
  assign eop_o   = s2_valid_q && s2_eop_q;
  assign crc_o   = lcrc_lane(crc_q);

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(a_valid_known, valid_i)
  `GSW_ASSERT(a_ctrl_known, valid_i |-> !$isunknown({sop_i, eop_i, eop_lane_i}))
  `GSW_ASSERT(a_out_known, valid_o |-> !$isunknown({eop_o, crc_o}))

endmodule
