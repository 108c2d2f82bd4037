// ============================================================================
// gsw_dll_tb_pkg.sv : TLP, CRC and DLLP helpers for DLL tests
// ============================================================================

package gsw_dll_tb_pkg;

  import gsw_pkg::*;
  import gsw_dllp_pkg::*;
  import gsw_tlp_pkg::*;

  typedef logic [31:0] dw_q_t[$];

  localparam int SEQ_SPACE = 4096;
  localparam int SEQ_HALF  = 2048;

  // --------------------------------------------------------------------------
  // Sequence arithmetic
  // --------------------------------------------------------------------------
  function automatic int seq_mod(input int value);
    return value & (SEQ_SPACE - 1);
  endfunction

  function automatic seq_num_t seq_of(input int abs_index);
    return seq_num_t'(seq_mod(abs_index));
  endfunction

  // --------------------------------------------------------------------------
  // CRCs, written independently of the design packages
  // --------------------------------------------------------------------------
  // Bit-serial in the reflected form, each byte fed from bit 0. EDB88320 and
  // D008 are 04C11DB7 and 100B with their bits reversed.
  function automatic logic [31:0] crc32_byte(input logic [31:0] crc, input logic [7:0] data);
    logic [31:0] value;
    value = crc;
    for (int i = 0; i < 8; i++) begin
      if (value[0] ^ data[i]) begin
        value = {1'b0, value[31:1]} ^ 32'hEDB8_8320;
      end else begin
        value = {1'b0, value[31:1]};
      end
    end
    return value;
  endfunction

  // Complement of the LCRC DW over the sequence DW (bits 15:0 only) and the
  // TLP DWs, as a nullified TLP carries it
  function automatic logic [31:0] lcrc_register(input dw_q_t words);
    logic [31:0] value;
    value = 32'hFFFF_FFFF;
    foreach (words[i]) begin
      for (int byte_index = (i == 0) ? 1 : 3; byte_index >= 0; byte_index--) begin
        value = crc32_byte(value, words[i][byte_index*8+:8]);
      end
    end
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Bits 15:0 of the CRC lane, byte 4 in bits 15:8
  function automatic logic [15:0] crc16_body(input logic [31:0] body);
    logic [15:0] value;
    value = 16'hFFFF;
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      for (int i = 0; i < 8; i++) begin
        if (value[0] ^ body[byte_index*8+i]) begin
          value = {1'b0, value[15:1]} ^ 16'hD008;
        end else begin
          value = {1'b0, value[15:1]};
        end
      end
    end
    value = ~value;
    return {value[7:0], value[15:8]};
  endfunction

  // Worked examples of the interface specification; returns an empty string
  // when both match
  function automatic string crc_example_error();
    dw_q_t       frame;
    logic [31:0] lcrc_dw;
    logic [15:0] dllp_lane;
    frame     = {32'h0000_0000, 32'h4000_0001, 32'h0000_000F, 32'h1000_0000, 32'h1234_5678};
    lcrc_dw   = ~lcrc_register(frame);
    dllp_lane = crc16_body(32'h4010_0200);
    if (lcrc_dw === 32'h4CCF_BC5C && dllp_lane === 16'h840D) begin
      return "";
    end
    return $sformatf("CRC functions give LCRC %08h and DLLP CRC %04h, expected 4CCFBC5C and 840D",
                     lcrc_dw, dllp_lane);
  endfunction

  // --------------------------------------------------------------------------
  // DLLP bodies
  // --------------------------------------------------------------------------
  function automatic logic [31:0] acknak_body(input bit nak, input seq_num_t seq);
    return {(nak ? 8'h10 : 8'h00), 12'h000, seq};
  endfunction

  // kind 0 InitFC1, 1 InitFC2, 2 UpdateFC
  function automatic logic [31:0] fc_body(input int kind, input int cls, input int vc,
                                          input int hdr, input int data);
    logic [7:0] type_byte;
    case (kind)
      0:       type_byte = 8'h40;
      1:       type_byte = 8'hC0;
      default: type_byte = 8'h80;
    endcase
    type_byte[5:4] = 2'(cls);
    type_byte[2:0] = 3'(vc);
    return {type_byte, 2'b00, 8'(hdr), 2'b00, 12'(data)};
  endfunction

  function automatic logic [31:0] random_fc_body();
    return fc_body($urandom_range(0, 2), $urandom_range(0, 2), $urandom_range(0, 1),
                   $urandom_range(0, 255), $urandom_range(0, 4095));
  endfunction

  // --------------------------------------------------------------------------
  // TLP bodies (header and payload, without sequence DW and LCRC)
  // --------------------------------------------------------------------------
  // A zero payload bound gives a 3-DW read.
  function automatic dw_q_t make_tlp(input int id, input int max_payload_dw,
                                     input int min_payload_dw = 1);
    dw_q_t    dws;
    hdr_dw0_t dw0;
    int       kind;
    int       payload_dw;

    kind = (max_payload_dw == 0) ? 2 : $urandom_range(0, 3);
    if (min_payload_dw > 1 && kind == 2) begin
      kind = 0;
    end
    payload_dw = (kind == 2) ? 0 : $urandom_range(min_payload_dw, max_payload_dw);

    dw0 = '0;
    case (kind)
      0: begin
        dw0.fmt      = FMT_3DW_DATA;
        dw0.tlp_type = TYPE_MEM;
      end
      1: begin
        dw0.fmt      = FMT_4DW_DATA;
        dw0.tlp_type = TYPE_MEM;
      end
      2: begin
        dw0.fmt      = FMT_3DW_NODATA;
        dw0.tlp_type = TYPE_MEM;
      end
      default: begin
        dw0.fmt      = FMT_3DW_DATA;
        dw0.tlp_type = TYPE_CPL;
      end
    endcase
    dw0.length = (kind == 2) ? 10'($urandom_range(1, 128)) : 10'(payload_dw);

    dws.push_back(dw0);
    dws.push_back({16'(id >> 8), 8'(id), 8'hFF});
    dws.push_back({$urandom_range(0, 32'h3FFF_FFFF), 2'b00});
    if (kind == 1) begin
      dws.push_back({$urandom_range(0, 32'h3FFF_FFFF), 2'b00});
    end
    for (int i = 0; i < payload_dw; i++) begin
      dws.push_back($urandom());
    end
    return dws;
  endfunction

  // Sequence DW, TLP DWs and the LCRC DW as they appear on the link
  function automatic dw_q_t frame_tlp(input seq_num_t seq, input dw_q_t dws, input bit nullified);
    dw_q_t       words;
    logic [31:0] crc;
    words = dws;
    words.push_front({20'h0, seq});
    crc = lcrc_register(words);
    words.push_back(nullified ? crc : ~crc);
    return words;
  endfunction

  function automatic bit same_words(input dw_q_t left, input dw_q_t right);
    if (left.size() != right.size()) begin
      return 1'b0;
    end
    foreach (left[i]) begin
      if (left[i] !== right[i]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // --------------------------------------------------------------------------
  // One TLP as framed on the link
  // --------------------------------------------------------------------------
  class link_tlp;
    dw_q_t    words;
    int       id;
    int       abs_index;
    int       epoch;
    seq_num_t seq;
    bit       bad;
    bit       nullified;
    bit       aborted;
    bit       may_skip;
    bit       ignored;
  endclass

endpackage
