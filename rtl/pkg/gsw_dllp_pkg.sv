// ============================================================================
// gsw_dllp_pkg.sv : DLLP encodings, LCRC and DLLP CRC
// ============================================================================

package gsw_dllp_pkg;

  import gsw_pkg::*;

  // --------------------------------------------------------------------------
  // DLLP type byte
  // --------------------------------------------------------------------------
  localparam logic [7:0] DLLP_ACK         = 8'h00;
  localparam logic [7:0] DLLP_NAK         = 8'h10;
  localparam logic [7:0] DLLP_INITFC1_P   = 8'h40;
  localparam logic [7:0] DLLP_INITFC1_NP  = 8'h50;
  localparam logic [7:0] DLLP_INITFC1_CPL = 8'h60;
  localparam logic [7:0] DLLP_UPDATEFC_P  = 8'h80;
  localparam logic [7:0] DLLP_UPDATEFC_NP = 8'h90;
  localparam logic [7:0] DLLP_UPDATEFC_CPL = 8'hA0;
  localparam logic [7:0] DLLP_INITFC2_P   = 8'hC0;
  localparam logic [7:0] DLLP_INITFC2_NP  = 8'hD0;
  localparam logic [7:0] DLLP_INITFC2_CPL = 8'hE0;

  typedef enum logic [2:0] {
    DLLP_KIND_ACK      = 3'd0,
    DLLP_KIND_NAK      = 3'd1,
    DLLP_KIND_INITFC1  = 3'd2,
    DLLP_KIND_INITFC2  = 3'd3,
    DLLP_KIND_UPDATEFC = 3'd4,
    DLLP_KIND_OTHER    = 3'd7
  } dllp_kind_e;

  // Decoded DLLP
  typedef struct packed {
    logic         valid;
    dllp_kind_e   kind;
    tlp_class_e   cls;
    vc_id_t       vc;
    seq_num_t     seq;
    hdr_credit_t  hdr_fc;
    data_credit_t data_fc;
  } dllp_t;

  // --------------------------------------------------------------------------
  // CRC polynomials
  // --------------------------------------------------------------------------
  localparam logic [31:0] LCRC_POLY = 32'h04C1_1DB7;
  localparam logic [31:0] LCRC_SEED = 32'hFFFF_FFFF;
  localparam logic [15:0] DCRC_POLY = 16'h100B;
  localparam logic [15:0] DCRC_SEED = 16'hFFFF;

  // The LCRC starts at bit 15 of the sequence DW. This seed reaches LCRC_SEED
  // after the 16 bits above it, which are fed as zero, so every DW of a TLP
  // goes through the same matrices.
  localparam logic [31:0] LCRC_SEQ_SEED = 32'h09B9_3859;

  // Bytes of a DW in lane order, each with its bits reversed
  function automatic dword_t reverse_bytes(input dword_t dw);
    dword_t reversed;
    for (int unsigned bit_index = 0; bit_index < DW_BITS; bit_index++) begin
      reversed[bit_index] = dw[(bit_index & ~7) + 7 - (bit_index % 8)];
    end
    return reversed;
  endfunction

  // One DW into the LCRC register, byte 0 first and each byte from bit 0
  function automatic logic [31:0] lcrc_step(input logic [31:0] crc, input dword_t dw);
    logic [31:0] next;
    logic [31:0] serial;
    logic        feedback;
    next   = crc;
    serial = reverse_bytes(dw);
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      feedback = next[31] ^ serial[bit_index];
      next     = {next[30:0], 1'b0} ^ (feedback ? LCRC_POLY : 32'h0);
    end
    return next;
  endfunction

  // LCRC DW as placed on its lane, from the register
  function automatic dword_t lcrc_lane(input logic [31:0] crc);
    return reverse_bytes(~crc);
  endfunction

  // DLLP CRC bytes 4 and 5 over the body, byte 0 in bits 31:24
  function automatic logic [15:0] dllp_crc(input dword_t body);
    logic [15:0] crc;
    logic [31:0] serial;
    logic        feedback;
    crc    = DCRC_SEED;
    serial = reverse_bytes(body);
    for (int bit_index = 31; bit_index >= 0; bit_index--) begin
      feedback = crc[15] ^ serial[bit_index];
      crc      = {crc[14:0], 1'b0} ^ (feedback ? DCRC_POLY : 16'h0);
    end
    return 16'(reverse_bytes({16'h0000, ~crc}));
  endfunction

  // --------------------------------------------------------------------------
  // DLLP body encoding
  // --------------------------------------------------------------------------
  function automatic dword_t dllp_ack_body(input logic nak, input seq_num_t seq);
    return {(nak ? DLLP_NAK : DLLP_ACK), 12'h000, seq};
  endfunction

  function automatic dword_t dllp_fc_body(
    input dllp_kind_e   kind,
    input tlp_class_e   cls,
    input vc_id_t       vc,
    input hdr_credit_t  hdr_fc,
    input data_credit_t data_fc
  );
    logic [7:0] type_byte;
    unique case (kind)
      DLLP_KIND_INITFC1: type_byte = 8'h40;
      DLLP_KIND_INITFC2: type_byte = 8'hC0;
      default:           type_byte = 8'h80;
    endcase
    type_byte[5:4] = cls;
    type_byte[2:0] = 3'(vc);
    return {type_byte, 2'b00, hdr_fc, 2'b00, data_fc};
  endfunction

  // Two lanes of a DLLP slot: body, then reserved bytes and the CRC
  function automatic logic [1:0][31:0] dllp_slot(input dword_t body);
    return {{16'h0000, dllp_crc(body)}, body};
  endfunction

  function automatic dllp_t dllp_decode(input dword_t body);
    dllp_t d;
    d         = '0;
    d.valid   = 1'b1;
    d.seq     = body[11:0];
    d.hdr_fc  = body[21:14];
    d.data_fc = body[11:0];
    d.vc      = vc_id_t'(body[26:24]);
    d.cls     = tlp_class_e'(body[29:28]);
    if (body[31:24] == DLLP_ACK) begin
      d.kind = DLLP_KIND_ACK;
    end else if (body[31:24] == DLLP_NAK) begin
      d.kind = DLLP_KIND_NAK;
    end else if (body[29:28] != 2'b11 && body[27:25] == 3'b000) begin
      unique case (body[31:30])
        2'b01:   d.kind = DLLP_KIND_INITFC1;
        2'b11:   d.kind = DLLP_KIND_INITFC2;
        2'b10:   d.kind = DLLP_KIND_UPDATEFC;
        default: d.kind = DLLP_KIND_OTHER;
      endcase
    end else begin
      d.kind = DLLP_KIND_OTHER;
    end
    return d;
  endfunction

endpackage
