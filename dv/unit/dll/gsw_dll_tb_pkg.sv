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
  function automatic logic [31:0] crc32_dw(input logic [31:0] crc, input logic [31:0] dw);
    logic [31:0] value;
    value = crc;
    for (int i = 31; i >= 0; i--) begin
      if (value[31] ^ dw[i]) begin
        value = {value[30:0], 1'b0} ^ 32'h04C1_1DB7;
      end else begin
        value = {value[30:0], 1'b0};
      end
    end
    return value;
  endfunction

  // Final LCRC register over the sequence DW and the TLP DWs
  function automatic logic [31:0] lcrc_register(input dw_q_t words);
    logic [31:0] value;
    value = 32'hFFFF_FFFF;
    foreach (words[i]) begin
      value = crc32_dw(value, words[i]);
    end
    return value;
  endfunction

  function automatic logic [15:0] crc16_body(input logic [31:0] body);
    logic [15:0] value;
    value = 16'hFFFF;
    for (int i = 31; i >= 0; i--) begin
      if (value[15] ^ body[i]) begin
        value = {value[14:0], 1'b0} ^ 16'h100B;
      end else begin
        value = {value[14:0], 1'b0};
      end
    end
    return ~value;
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
