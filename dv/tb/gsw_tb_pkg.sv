// ============================================================================
// gsw_tb_pkg.sv : testbench transactions, encoders and link models
// ============================================================================

package gsw_tb_pkg;

  import gsw_pkg::NUM_PORTS;
  import gsw_pkg::phy_beat_t;
  import gsw_pkg::tlp_class_e;
  import gsw_pkg::CLASS_P;
  import gsw_pkg::CLASS_NP;
  import gsw_pkg::CLASS_CPL;

  typedef bit [31:0] dw_q_t[$];

  // --------------------------------------------------------------------------
  // Header codes
  // --------------------------------------------------------------------------
  localparam bit [2:0] FMT_3DW      = 3'b000;
  localparam bit [2:0] FMT_4DW      = 3'b001;
  localparam bit [2:0] FMT_3DW_DATA = 3'b010;
  localparam bit [2:0] FMT_4DW_DATA = 3'b011;

  localparam bit [4:0] TYPE_MRD   = 5'b00000;
  localparam bit [4:0] TYPE_MRDLK = 5'b00001;
  localparam bit [4:0] TYPE_IO    = 5'b00010;
  localparam bit [4:0] TYPE_CFG0  = 5'b00100;
  localparam bit [4:0] TYPE_CFG1  = 5'b00101;
  localparam bit [4:0] TYPE_CPL   = 5'b01010;
  localparam bit [4:0] TYPE_CPLLK = 5'b01011;
  localparam bit [4:0] TYPE_FADD  = 5'b01100;
  localparam bit [4:0] TYPE_SWAP  = 5'b01101;
  localparam bit [4:0] TYPE_CAS   = 5'b01110;
  localparam bit [4:0] TYPE_MSG   = 5'b10000;

  localparam bit [2:0] ROUTE_TO_RC  = 3'b000;
  localparam bit [2:0] ROUTE_BY_ADDR = 3'b001;
  localparam bit [2:0] ROUTE_BY_ID  = 3'b010;
  localparam bit [2:0] ROUTE_BCAST  = 3'b011;
  localparam bit [2:0] ROUTE_LOCAL  = 3'b100;
  localparam bit [2:0] ROUTE_GATHER = 3'b101;

  localparam bit [2:0] STATUS_SC  = 3'b000;
  localparam bit [2:0] STATUS_UR  = 3'b001;
  localparam bit [2:0] STATUS_CRS = 3'b010;
  localparam bit [2:0] STATUS_CA  = 3'b100;

  // DLLP type byte, high nibble
  localparam bit [3:0] DLLP_INITFC1 = 4'b0100;
  localparam bit [3:0] DLLP_INITFC2 = 4'b1100;
  localparam bit [3:0] DLLP_UPDATEFC = 4'b1000;

  // --------------------------------------------------------------------------
  // Run state
  // --------------------------------------------------------------------------
  longint unsigned cycle;
  int unsigned     error_count;
  int unsigned     error_limit = 50;

  /* verilator lint_off IMPURE */
  function automatic void tb_error(input string msg);
    /*verilator no_inline_task*/
    error_count++;
    if (error_count <= error_limit) begin
      $display("ERROR @%0d: %s", cycle, msg);
    end
  endfunction

  function automatic void tb_note(input string msg);
    /*verilator no_inline_task*/
    $display("NOTE  @%0d: %s", cycle, msg);
  endfunction

  // --------------------------------------------------------------------------
  // LCRC and DLLP CRC
  // --------------------------------------------------------------------------
  // Reflected tables, so that each byte is fed from bit 0 as the link sends
  // it. EDB88320 and D008 are 04C11DB7 and 100B with their bits reversed.
  bit [31:0] lcrc_table[256];
  bit [15:0] dcrc_table[256];
  bit        crc_tables_ready;

  function automatic void build_crc_tables();
    bit [31:0] value32;
    bit [15:0] value16;
    for (int index = 0; index < 256; index++) begin
      value32 = 32'(index);
      value16 = 16'(index);
      for (int step = 0; step < 8; step++) begin
        value32 = value32[0] ? ((value32 >> 1) ^ 32'hEDB8_8320) : (value32 >> 1);
        value16 = value16[0] ? ((value16 >> 1) ^ 16'hD008) : (value16 >> 1);
      end
      lcrc_table[index] = value32;
      dcrc_table[index] = value16;
    end
    crc_tables_ready = 1'b1;
  endfunction

  function automatic bit [31:0] lcrc_byte(input bit [31:0] crc, input bit [7:0] data);
    if (!crc_tables_ready) build_crc_tables();
    return (crc >> 8) ^ lcrc_table[crc[7:0] ^ data];
  endfunction

  // One DW, byte 0 (bits 31:24) first
  function automatic bit [31:0] lcrc_update(input bit [31:0] crc, input bit [31:0] dw);
    bit [31:0] result = crc;
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      result = lcrc_byte(result, dw[byte_index*8+:8]);
    end
    return result;
  endfunction

  // Complement of the LCRC DW of a frame, which is what a nullified TLP
  // carries. dws[0] is the sequence DW, of which only bits 15:0 are covered.
  function automatic bit [31:0] lcrc_register(input dw_q_t dws, input int count);
    bit [31:0] crc = 32'hFFFF_FFFF;
    if (count > 0) begin
      crc = lcrc_byte(crc, dws[0][15:8]);
      crc = lcrc_byte(crc, dws[0][7:0]);
    end
    for (int index = 1; index < count; index++) begin
      crc = lcrc_update(crc, dws[index]);
    end
    return {crc[7:0], crc[15:8], crc[23:16], crc[31:24]};
  endfunction

  // Bits 15:0 of the CRC lane of a DLLP, byte 4 in bits 15:8
  function automatic bit [15:0] dllp_crc16(input bit [31:0] body);
    bit [15:0] crc = 16'hFFFF;
    if (!crc_tables_ready) build_crc_tables();
    for (int byte_index = 3; byte_index >= 0; byte_index--) begin
      crc = (crc >> 8) ^ dcrc_table[crc[7:0] ^ body[byte_index*8+:8]];
    end
    crc = ~crc;
    return {crc[7:0], crc[15:8]};
  endfunction

  // Worked examples of the interface specification, and the sequence DW bits
  // that no CRC covers
  function automatic void check_crc_examples();
    dw_q_t frame = {32'h0000_0000, 32'h4000_0001, 32'h0000_000F, 32'h1000_0000,
                     32'h1234_5678};
    bit [31:0] lcrc_dw;
    bit [31:0] upper_dw;
    bit [15:0] dllp_lane;

    lcrc_dw   = ~lcrc_register(frame, frame.size());
    frame[0]  = 32'hFFFF_0000;
    upper_dw  = ~lcrc_register(frame, frame.size());
    dllp_lane = dllp_crc16(32'h4010_0200);
    if (lcrc_dw != 32'h4CCF_BC5C || upper_dw != lcrc_dw || dllp_lane != 16'h840D) begin
      tb_error($sformatf("LCRC %08h (%08h with sequence bits 31:16 set) and DLLP CRC %04h, expected 4CCFBC5C and 840D",
                         lcrc_dw, upper_dw, dllp_lane));
      $fatal(1, "testbench CRC functions do not match the worked examples");
    end
  endfunction

  // --------------------------------------------------------------------------
  // DLLP encode and decode
  // --------------------------------------------------------------------------
  typedef enum int {
    DLLP_ACK,
    DLLP_NAK,
    DLLP_INIT1,
    DLLP_INIT2,
    DLLP_UPDATE,
    DLLP_UNKNOWN
  } dllp_kind_e;

  typedef struct {
    dllp_kind_e kind;
    int         seq;
    tlp_class_e cls;
    int         vc;
    int         hdr_fc;
    int         data_fc;
  } dllp_info_t;

  function automatic bit [31:0] dllp_acknak(input bit nak, input int seq);
    return {nak ? 8'h10 : 8'h00, 12'h000, 12'(seq)};
  endfunction

  function automatic bit [31:0] dllp_fc(input dllp_kind_e kind, input tlp_class_e cls,
                                        input int vc, input int hdr_fc, input int data_fc);
    bit [3:0] high;
    case (kind)
      DLLP_INIT1: high = DLLP_INITFC1;
      DLLP_INIT2: high = DLLP_INITFC2;
      default:    high = DLLP_UPDATEFC;
    endcase
    high[1:0] = 2'(cls);
    return {high, 1'b0, 3'(vc), 2'b00, 8'(hdr_fc), 2'b00, 12'(data_fc)};
  endfunction

  function automatic bit [1:0][31:0] dllp_lanes(input bit [31:0] body);
    return {{16'h0000, dllp_crc16(body)}, body};
  endfunction

  function automatic dllp_info_t dllp_parse(input bit [31:0] body);
    dllp_info_t info;
    info.kind    = DLLP_UNKNOWN;
    info.seq     = int'(body[11:0]);
    info.vc      = int'(body[26:24]);
    info.cls     = tlp_class_e'(body[29:28]);
    info.hdr_fc  = int'(body[21:14]);
    info.data_fc = int'(body[11:0]);
    if (body[31:24] == 8'h00 && body[23:12] == 12'h000) begin
      info.kind = DLLP_ACK;
    end else if (body[31:24] == 8'h10 && body[23:12] == 12'h000) begin
      info.kind = DLLP_NAK;
    end else if (body[29:28] != 2'b11 && body[27] == 1'b0) begin
      case (body[31:30])
        2'b01:   info.kind = DLLP_INIT1;
        2'b11:   info.kind = DLLP_INIT2;
        2'b10:   info.kind = DLLP_UPDATE;
        default: info.kind = DLLP_UNKNOWN;
      endcase
    end
    return info;
  endfunction

  // --------------------------------------------------------------------------
  // TLP transaction
  // --------------------------------------------------------------------------
  class gsw_tlp;
    bit [31:0]   hdr[$];
    bit [31:0]   payload[$];
    bit [31:0]   digest;

    int          id;
    int          port = -1;
    int          seq = -1;
    int          vc;
    longint      first_cycle;
    longint      last_cycle;
    bit          tx_nullify;
    bit          tx_bad_lcrc;
    bit          tx_ignore_credits;
    int          tx_truncate_dws;

    static int   next_id;

    function new();
      id = next_id++;
    endfunction

    // Header fields
    function bit [2:0] fmt();         return hdr[0][31:29]; endfunction
    function bit [4:0] tlp_type();    return hdr[0][28:24]; endfunction
    function int       tc();          return int'(hdr[0][22:20]); endfunction
    function bit       ido();         return hdr[0][18]; endfunction
    function bit       td();          return hdr[0][15]; endfunction
    function bit       ep();          return hdr[0][14]; endfunction
    function bit       ro();          return hdr[0][13]; endfunction
    function bit       ns();          return hdr[0][12]; endfunction
    function bit       is_4dw();      return hdr[0][29]; endfunction
    function bit       has_data();    return hdr[0][30]; endfunction
    function int       hdr_dws();     return is_4dw() ? 4 : 3; endfunction

    function int length_dw();
      int field = int'(hdr[0][9:0]);
      return (field == 0) ? 1024 : field;
    endfunction

    function bit is_msg();  return tlp_type()[4:3] == 2'b10; endfunction
    function bit is_cpl();  return tlp_type() == TYPE_CPL || tlp_type() == TYPE_CPLLK; endfunction
    function bit is_cfg();  return tlp_type() == TYPE_CFG0 || tlp_type() == TYPE_CFG1; endfunction
    function bit is_mem();  return tlp_type() == TYPE_MRD || tlp_type() == TYPE_MRDLK; endfunction
    function bit is_mwr();  return tlp_type() == TYPE_MRD && has_data(); endfunction
    function bit is_mrd();  return is_mem() && !has_data(); endfunction

    function tlp_class_e tclass();
      if (is_cpl()) return CLASS_CPL;
      if (is_msg() || is_mwr()) return CLASS_P;
      return CLASS_NP;
    endfunction

    function int data_credits();
      return (payload.size() + 3) / 4;
    endfunction

    // Request and completion fields
    function bit [15:0] requester_id();
      return is_cpl() ? hdr[2][31:16] : hdr[1][31:16];
    endfunction

    function bit [7:0] tag();
      return is_cpl() ? hdr[2][15:8] : hdr[1][15:8];
    endfunction

    function bit [15:0] completer_id(); return hdr[1][31:16]; endfunction
    function bit [2:0]  cpl_status();   return hdr[1][15:13]; endfunction
    function bit [11:0] byte_count();   return hdr[1][11:0]; endfunction
    function bit [6:0]  lower_addr();   return hdr[2][6:0]; endfunction
    function bit [3:0]  first_be();     return hdr[1][3:0]; endfunction
    function bit [3:0]  last_be();      return hdr[1][7:4]; endfunction
    function bit [7:0]  msg_code();     return hdr[1][7:0]; endfunction
    function bit [2:0]  msg_route();    return tlp_type()[2:0]; endfunction

    function bit [63:0] address();
      if (is_4dw()) return {hdr[2], hdr[3][31:2], 2'b00};
      return {32'h0, hdr[2][31:2], 2'b00};
    endfunction

    // Target ID of configuration, ID-routed message or completion
    function bit [15:0] target_id();
      if (is_cpl()) return hdr[2][31:16];
      return hdr[2][31:16];
    endfunction

    function bit [7:0] cfg_bus();    return hdr[2][31:24]; endfunction
    function bit [4:0] cfg_dev();    return hdr[2][23:19]; endfunction
    function bit [2:0] cfg_fn();     return hdr[2][18:16]; endfunction
    function int       cfg_offset(); return int'({hdr[2][11:2], 2'b00}); endfunction

    // Header length field from the payload
    function void set_length();
      hdr[0][9:0] = 10'(payload.size());
      hdr[0][30]  = (payload.size() != 0);
    endfunction

    // Header, payload and digest as sent after the sequence DW
    function void to_dws(ref dw_q_t dws);
      dws.delete();
      foreach (hdr[index]) dws.push_back(hdr[index]);
      foreach (payload[index]) dws.push_back(payload[index]);
      if (td()) dws.push_back(digest);
    endfunction

    // Parse count DWs from dws[first]; returns an empty string when well formed
    function string from_dws(const ref dw_q_t dws, input int first, input int count);
      int header_len;
      int data_len;
      hdr.delete();
      payload.delete();
      if (count < 3) return $sformatf("%0d DWs is shorter than a header", count);
      hdr.push_back(dws[first]);
      header_len = hdr_dws();
      data_len   = has_data() ? length_dw() : 0;
      if (count != header_len + data_len + (td() ? 1 : 0)) begin
        return $sformatf("%0d DWs against %0d header, %0d data, digest %0b",
                         count, header_len, data_len, td());
      end
      for (int index = 1; index < header_len; index++) hdr.push_back(dws[first+index]);
      for (int index = 0; index < data_len; index++) payload.push_back(dws[first+header_len+index]);
      if (td()) digest = dws[first+count-1];
      return "";
    endfunction

    function gsw_tlp copy();
      gsw_tlp other = new();
      other.hdr         = hdr;
      other.payload     = payload;
      other.digest      = digest;
      other.port        = port;
      other.seq         = seq;
      other.vc          = vc;
      other.first_cycle = first_cycle;
      other.last_cycle  = last_cycle;
      return other;
    endfunction

    // Content compare; mismatch text goes to diff
    function bit compare(gsw_tlp other, output string diff);
      diff = "";
      if (other == null) begin
        diff = "no TLP";
        return 0;
      end
      if (hdr.size() != other.hdr.size()) begin
        diff = $sformatf("header %0d DWs, expected %0d", other.hdr.size(), hdr.size());
        return 0;
      end
      foreach (hdr[index]) begin
        if (hdr[index] != other.hdr[index]) begin
          diff = $sformatf("header DW%0d %08h, expected %08h", index, other.hdr[index], hdr[index]);
          return 0;
        end
      end
      if (payload.size() != other.payload.size()) begin
        diff = $sformatf("payload %0d DWs, expected %0d", other.payload.size(), payload.size());
        return 0;
      end
      foreach (payload[index]) begin
        if (payload[index] != other.payload[index]) begin
          diff = $sformatf("payload DW%0d %08h, expected %08h", index, other.payload[index],
                           payload[index]);
          return 0;
        end
      end
      if (td() && digest != other.digest) begin
        diff = $sformatf("digest %08h, expected %08h", other.digest, digest);
        return 0;
      end
      return 1;
    endfunction

    function string kind_name();
      if (is_cpl()) return has_data() ? "CplD" : "Cpl";
      if (is_msg()) return has_data() ? "MsgD" : "Msg";
      if (is_cfg()) return {has_data() ? "CfgWr" : "CfgRd", tlp_type()[0] ? "1" : "0"};
      if (is_mem()) return has_data() ? "MWr" : "MRd";
      if (tlp_type() == TYPE_IO) return has_data() ? "IOWr" : "IORd";
      return $sformatf("type%02h", {fmt(), tlp_type()});
    endfunction

    function string sprint();
      string text;
      text = $sformatf("#%0d %s len %0d tc %0d", id, kind_name(),
                       (has_data() || is_mrd()) ? length_dw() : 0, tc());
      if (is_cpl()) begin
        text = {text, $sformatf(" cid %04h rid %04h tag %02h st %0d", completer_id(),
                                requester_id(), tag(), cpl_status())};
      end else if (is_cfg()) begin
        text = {text, $sformatf(" rid %04h tag %02h bdf %02h:%02h.%0d off %03h", requester_id(),
                                tag(), cfg_bus(), cfg_dev(), cfg_fn(), cfg_offset())};
      end else if (is_msg()) begin
        text = {text, $sformatf(" rid %04h code %02h route %0d", requester_id(), msg_code(),
                                msg_route())};
      end else begin
        text = {text, $sformatf(" rid %04h tag %02h addr %0h", requester_id(), tag(), address())};
      end
      return text;
    endfunction
  endclass

  // --------------------------------------------------------------------------
  // TLP builders
  // --------------------------------------------------------------------------
  function automatic bit [31:0] dw0(input bit [2:0] fmt, input bit [4:0] tlp_type,
                                    input int tc, input int length_dw);
    return {fmt, tlp_type, 1'b0, 3'(tc), 4'b0000, 4'b0000, 2'b00, 10'(length_dw)};
  endfunction

  function automatic gsw_tlp tlp_raw(input dw_q_t header, input dw_q_t data);
    gsw_tlp tlp = new();
    tlp.hdr     = header;
    tlp.payload = data;
    return tlp;
  endfunction

  // Memory request header; 4DW above 4 GiB
  function automatic gsw_tlp tlp_mem(input bit write, input bit [63:0] addr, input int len_dw,
                                     input bit [15:0] rid, input bit [7:0] tag, input int tc,
                                     input bit [3:0] first_be, input bit [3:0] last_be);
    gsw_tlp   tlp  = new();
    bit       wide = (addr[63:32] != 0);
    bit [3:0] last = (len_dw == 1) ? 4'h0 : last_be;
    bit [2:0] fmt;
    if (write) fmt = wide ? FMT_4DW_DATA : FMT_3DW_DATA;
    else fmt = wide ? FMT_4DW : FMT_3DW;
    tlp.hdr.push_back(dw0(fmt, TYPE_MRD, tc, len_dw));
    tlp.hdr.push_back({rid, tag, last, first_be});
    if (wide) tlp.hdr.push_back(addr[63:32]);
    tlp.hdr.push_back({addr[31:2], 2'b00});
    return tlp;
  endfunction

  // Byte enables default to whole DWs
  function automatic gsw_tlp tlp_mem_write(input bit [63:0] addr, input dw_q_t data,
                                           input bit [15:0] rid = 16'h0000,
                                           input bit [7:0] tag = 8'h00, input int tc = 0,
                                           input bit [3:0] first_be = 4'hF,
                                           input bit [3:0] last_be = 4'hF);
    gsw_tlp tlp;
    tlp         = tlp_mem(1'b1, addr, data.size(), rid, tag, tc, first_be, last_be);
    tlp.payload = data;
    return tlp;
  endfunction

  function automatic gsw_tlp tlp_mem_read(input bit [63:0] addr, input int len_dw,
                                          input bit [15:0] rid = 16'h0000,
                                          input bit [7:0] tag = 8'h00, input int tc = 0,
                                          input bit [3:0] first_be = 4'hF,
                                          input bit [3:0] last_be = 4'hF);
    return tlp_mem(1'b0, addr, len_dw, rid, tag, tc, first_be, last_be);
  endfunction

  // Completion; data empty gives Cpl, otherwise CplD
  function automatic gsw_tlp tlp_completion(input bit [15:0] cid, input bit [2:0] status,
                                            input bit [15:0] rid, input bit [7:0] tag,
                                            input bit [6:0] lower_addr,
                                            input bit [11:0] byte_count, input dw_q_t data,
                                            input int tc = 0, input bit bcm = 1'b0);
    gsw_tlp tlp = new();
    tlp.hdr.push_back(dw0(data.size() != 0 ? FMT_3DW_DATA : FMT_3DW, TYPE_CPL, tc, data.size()));
    tlp.hdr.push_back({cid, status, bcm, byte_count});
    tlp.hdr.push_back({rid, tag, 1'b0, lower_addr});
    tlp.payload = data;
    return tlp;
  endfunction

  // Configuration request; offset is the byte offset of the DW (0 to 4095)
  function automatic gsw_tlp tlp_cfg(input bit write, input bit type1, input bit [7:0] bus,
                                     input bit [4:0] dev, input bit [2:0] fn, input int offset,
                                     input bit [15:0] rid = 16'h0000,
                                     input bit [7:0] tag = 8'h00,
                                     input bit [31:0] data = 32'h0,
                                     input bit [3:0] first_be = 4'hF);
    gsw_tlp tlp = new();
    tlp.hdr.push_back(dw0(write ? FMT_3DW_DATA : FMT_3DW, type1 ? TYPE_CFG1 : TYPE_CFG0, 0, 1));
    tlp.hdr.push_back({rid, tag, 4'h0, first_be});
    tlp.hdr.push_back({bus, dev, fn, 4'h0, 4'(offset >> 8), 6'(offset >> 2), 2'b00});
    if (write) tlp.payload.push_back(data);
    return tlp;
  endfunction

  // Message with a 4DW header; dw2 and dw3 carry the address or target ID
  function automatic gsw_tlp tlp_message(input bit [7:0] code, input bit [2:0] route,
                                         input bit [15:0] rid = 16'h0000,
                                         input bit [7:0] tag = 8'h00,
                                         input bit [31:0] dw2 = 32'h0,
                                         input bit [31:0] dw3 = 32'h0, input dw_q_t data = {},
                                         input int tc = 0);
    gsw_tlp tlp = new();
    tlp.hdr.push_back(dw0(data.size() != 0 ? FMT_4DW_DATA : FMT_4DW, {2'b10, route}, tc,
                          data.size()));
    tlp.hdr.push_back({rid, tag, code});
    tlp.hdr.push_back(dw2);
    tlp.hdr.push_back(dw3);
    tlp.payload = data;
    return tlp;
  endfunction

  // Attribute bits of any TLP
  function automatic void tlp_set_attr(gsw_tlp tlp, input bit ro, input bit ns,
                                       input bit ido = 1'b0);
    tlp.hdr[0][13] = ro;
    tlp.hdr[0][12] = ns;
    tlp.hdr[0][18] = ido;
  endfunction

  function automatic void tlp_set_poisoned(gsw_tlp tlp, input bit ep = 1'b1);
    tlp.hdr[0][14] = ep;
  endfunction

  // Incrementing payload pattern seeded by a tag
  function automatic dw_q_t pattern(input int len_dw, input bit [31:0] seed);
    dw_q_t data;
    for (int index = 0; index < len_dw; index++) begin
      data.push_back(seed + 32'(index) * 32'h0101_0101);
    end
    return data;
  endfunction

  // --------------------------------------------------------------------------
  // Enumeration plan used by the harness
  // --------------------------------------------------------------------------
  // Host at 00:00.0, upstream bridge at bus 1, internal bus 2, downstream
  // port p behind bus 2 + p with a 16 MiB memory window each.
  localparam bit [15:0] HOST_RID       = 16'h0000;
  localparam bit [7:0]  UPSTREAM_BUS   = 8'd1;
  localparam bit [7:0]  INTERNAL_BUS   = 8'd2;
  localparam bit [31:0] WINDOW_BASE    = 32'h8000_0000;
  localparam bit [31:0] WINDOW_SIZE    = 32'h0100_0000;

  localparam int CFG_COMMAND   = 'h04;
  localparam int CFG_BUS       = 'h18;
  localparam int CFG_MEM_RANGE = 'h20;
  localparam int CFG_PREF      = 'h24;

  function automatic bit [7:0] port_bus(input int port);
    return (port == 0) ? UPSTREAM_BUS : INTERNAL_BUS + 8'(port);
  endfunction

  function automatic bit [31:0] port_window(input int port);
    return WINDOW_BASE + WINDOW_SIZE * 32'(port - 1);
  endfunction

  // Routing ID of the bridge of a port
  function automatic bit [15:0] bridge_id(input int port);
    return (port == 0) ? {UPSTREAM_BUS, 8'h00} : {INTERNAL_BUS, 5'(port - 1), 3'b000};
  endfunction

  // Configuration data travels with byte 0 of the register in bits 31:24
  function automatic bit [31:0] cfg_wire(input bit [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

  // Memory base and limit register value for [base, base + size)
  function automatic bit [31:0] mem_range(input bit [31:0] base, input bit [31:0] size);
    bit [31:0] limit = base + size - 1;
    return {limit[31:20], 4'h0, base[31:20], 4'h0};
  endfunction

  // --------------------------------------------------------------------------
  // Observers
  // --------------------------------------------------------------------------
  // A scoreboard extends this class and registers itself with add_observer().
  // tlp_sent: a new TLP went out from a partner into the switch, first copy.
  // tlp_acked: the switch acknowledged it, so the switch owns it.
  // tlp_lost: a partner DLL reset dropped it unacknowledged; the switch may or
  //   may not have accepted it.
  // tlp_received: a partner accepted a good, in-sequence TLP from the switch.
  // link_changed: LinkUp of a port as the partner saw it.
  class gsw_tlp_observer;
    virtual function void tlp_sent(int port, gsw_tlp tlp);
    endfunction
    virtual function void tlp_acked(int port, gsw_tlp tlp);
    endfunction
    virtual function void tlp_lost(int port, gsw_tlp tlp);
    endfunction
    virtual function void tlp_received(int port, gsw_tlp tlp);
    endfunction
    virtual function void link_changed(int port, bit up);
    endfunction
  endclass

  gsw_tlp_observer observers[$];

  function automatic void add_observer(gsw_tlp_observer observer);
    observers.push_back(observer);
  endfunction

  // --------------------------------------------------------------------------
  // Link models
  // --------------------------------------------------------------------------
  `include "gsw_phy_ctl.svh"
  `include "gsw_partner_dll.svh"

  gsw_phy_ctl phys[NUM_PORTS];
  gsw_partner partners[NUM_PORTS];

  function automatic void build_env();
    check_crc_examples();
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (phys[port] == null) phys[port] = new(port);
      if (partners[port] == null) partners[port] = new(port);
      partners[port].trace = $test$plusargs("TB_TRACE");
    end
  endfunction

endpackage
