// ============================================================================
// gsw_model_pkg.sv : switch reference model and scoreboard
// ============================================================================

package gsw_model_pkg;

  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
  import gsw_dllp_pkg::*;

  localparam int SRC_INTERNAL = 8;
  localparam int NO_PORT      = -1;

  // Beats that the transmit path of a port holds and the PHY has not taken
  localparam int PATH_BEATS   = 16;

  // Configuration register DW indices of the Type 1 header
  localparam int CFG_COMMAND     = 1;
  localparam int CFG_BUS_NUMBERS = 6;
  localparam int CFG_MEM_WINDOW  = 8;
  localparam int CFG_PREF_WINDOW = 9;
  localparam int CFG_PREF_BASE_U = 10;
  localparam int CFG_PREF_LIM_U  = 11;
  localparam int CFG_BRIDGE_CTRL = 15;
  localparam int CFG_DEV_CTRL    = 18;
  localparam int CFG_VC_CAP      = 64;
  localparam int CFG_VC0_RES_CTL = 69;
  localparam int CFG_VC1_RES_CTL = 72;

  // Error capabilities, DW indices
  localparam int CFG_AER          = 80;
  localparam int CFG_AER_UNC_STS  = 81;
  localparam int CFG_AER_UNC_MASK = 82;
  localparam int CFG_AER_UNC_SEV  = 83;
  localparam int CFG_AER_COR_STS  = 84;
  localparam int CFG_AER_COR_MASK = 85;
  localparam int CFG_AER_CTRL     = 86;
  localparam int CFG_AER_HDR_LOG  = 87;
  localparam int CFG_ACS          = 96;
  localparam int CFG_ACS_CTRL     = 97;
  localparam int CFG_DPC          = 104;
  localparam int CFG_DPC_CTRL     = 105;
  localparam int CFG_DPC_STATUS   = 106;

  localparam logic [31:0] CMD_MEM_ENABLE = 32'h0000_0002;
  localparam logic [31:0] CMD_BUS_MASTER = 32'h0000_0004;
  localparam logic [31:0] CTRL_SEC_RESET = 32'h0040_0000;
  localparam logic [31:0] CMD_SERR       = 32'h0000_0100;
  localparam logic [31:0] CTRL_SERR      = 32'h0002_0000;

  // AER status bits, uncorrectable and correctable
  localparam int UNC_DL_PROTOCOL    = 4;
  localparam int UNC_SURPRISE_DOWN  = 5;
  localparam int UNC_POISONED       = 12;
  localparam int UNC_FC_PROTOCOL    = 13;
  localparam int UNC_COMPLETER_ABORT = 15;
  localparam int UNC_UNEXPECTED_CPL = 16;
  localparam int UNC_RX_OVERFLOW    = 17;
  localparam int UNC_MALFORMED      = 18;
  localparam int UNC_UNSUPPORTED    = 20;
  localparam int UNC_ACS_VIOLATION  = 21;
  localparam int COR_RECEIVER       = 0;
  localparam int COR_BAD_TLP        = 6;
  localparam int COR_BAD_DLLP       = 7;
  localparam int COR_REPLAY_ROLL    = 8;
  localparam int COR_REPLAY_TIMEOUT = 12;
  localparam int COR_ADVISORY       = 13;

  localparam logic [31:0] UNC_IMPLEMENTED = 32'h0037_3030;
  localparam logic [31:0] COR_IMPLEMENTED = 32'h0000_31C1;
  localparam logic [31:0] UNC_SEV_RESET   = 32'h0006_2030;
  localparam logic [31:0] COR_MASK_RESET  = 32'h0000_2000;

  // Message codes
  localparam logic [7:0] MSG_UNLOCK        = 8'h00;
  localparam logic [7:0] MSG_PME_TURN_OFF  = 8'h19;
  localparam logic [7:0] MSG_PME_TO_ACK    = 8'h1B;
  localparam logic [7:0] MSG_ASSERT_INTA   = 8'h20;
  localparam logic [7:0] MSG_DEASSERT_INTA = 8'h24;
  localparam logic [7:0] MSG_DEASSERT_INTD = 8'h27;
  localparam logic [7:0] MSG_ERR_COR       = 8'h30;
  localparam logic [7:0] MSG_ERR_NONFATAL  = 8'h31;
  localparam logic [7:0] MSG_ERR_FATAL     = 8'h33;
  localparam logic [7:0] MSG_SLOT_POWER    = 8'h50;
  localparam logic [7:0] MSG_VENDOR_0      = 8'h7E;
  localparam logic [7:0] MSG_VENDOR_1      = 8'h7F;

  // ==========================================================================
  // TLP transaction
  // ==========================================================================
  class gsw_ref_tlp;
    dword_t     dws[$];
    dword_t     mask[$];
    int         src;
    int         dest;
    longint     serial;
    int         ingress_vc;
    int         egress_vc;
    bit         optional;
    bit         broadcast_copy;
    int         flushed_epoch;
    string      note;
    gsw_ref_tlp outputs[$];

    // Outcome at a port that is not in DL_Active: a TLP that may be dropped has
    // egress_drop set, one that must never leave has forbidden set, and a request
    // and the completion sent in its place name each other as alternative
    bit         delivered;
    bit         forbidden;
    bit         egress_drop;
    bit         cut;
    longint     routed_cycle;
    longint     start_cycle;
    int         vc1_leave_port;
    gsw_ref_tlp alternative;

    // Link-down at which the TLP may have been in the transmit path of its port, and
    // whether its drop may then be left uncounted
    int         path_group;
    bit         path_open;

    function new();
      src        = NO_PORT;
      dest       = NO_PORT;
      serial     = 0;
      ingress_vc = 0;
      egress_vc  = 0;
      optional       = 1'b0;
      broadcast_copy = 1'b0;
      flushed_epoch  = -1;
      note           = "";
      delivered      = 1'b0;
      forbidden      = 1'b0;
      egress_drop    = 1'b0;
      cut            = 1'b0;
      routed_cycle   = 0;
      start_cycle    = 0;
      vc1_leave_port = NO_PORT;
      alternative    = null;
      path_group     = -1;
      path_open      = 1'b0;
    endfunction

    // Header fields
    function hdr_dw0_t dw0();
      return hdr_dw0_t'(dws[0]);
    endfunction

    function logic [2:0] fmt();
      return dw0().fmt;
    endfunction

    function logic [4:0] tlp_type();
      return dw0().tlp_type;
    endfunction

    function int hdr_dws();
      return dw0().fmt[0] ? 4 : 3;
    endfunction

    // A TLP that starts with a prefix logs its first four DWs as received
    function int logged_dws();
      return (fmt() == FMT_PREFIX) ? 4 : hdr_dws();
    endfunction

    function bit has_data();
      return dw0().fmt[1];
    endfunction

    function int digest_dws();
      return dw0().td ? 1 : 0;
    endfunction

    function int payload_dws();
      int count;
      count = dws.size() - hdr_dws() - digest_dws();
      return (count < 0) ? 0 : count;
    endfunction

    function int length_dws();
      int length;
      length = int'(dw0().length);
      return (length == 0) ? 1024 : length;
    endfunction

    function logic [2:0] tc();
      return dw0().tc;
    endfunction

    function bit ro();
      return dw0().ro;
    endfunction

    function bit ido();
      return dw0().ido;
    endfunction

    function bit is_cpl();
      return type_is_cpl(tlp_type());
    endfunction

    function bit is_msg();
      return type_is_msg(tlp_type());
    endfunction

    function bit is_mem();
      return tlp_type() == TYPE_MEM || tlp_type() == TYPE_MEM_LK;
    endfunction

    function bit is_cfg();
      return tlp_type() == TYPE_CFG0 || tlp_type() == TYPE_CFG1;
    endfunction

    function bit is_io();
      return tlp_type() == TYPE_IO;
    endfunction

    function bit is_atomic();
      return type_is_atomic(tlp_type());
    endfunction

    function tlp_class_e klass();
      return tlp_class(fmt(), tlp_type());
    endfunction

    function bit is_posted();
      return klass() == CLASS_P;
    endfunction

    function logic [63:0] address();
      if (hdr_dws() == 4) begin
        return {dws[2], dws[3][31:2], 2'b00};
      end
      return {32'h0, dws[2][31:2], 2'b00};
    endfunction

    function logic [15:0] requester_id();
      return is_cpl() ? dws[2][31:16] : dws[1][31:16];
    endfunction

    function logic [15:0] completer_id();
      return dws[1][31:16];
    endfunction

    function logic [7:0] tag();
      return is_cpl() ? dws[2][15:8] : dws[1][15:8];
    endfunction

    function logic [15:0] order_id();
      return is_cpl() ? completer_id() : requester_id();
    endfunction

    function logic [3:0] first_be();
      return dws[1][3:0];
    endfunction

    function logic [7:0] target_bus();
      return dws[2][31:24];
    endfunction

    function logic [4:0] target_device();
      return dws[2][23:19];
    endfunction

    function logic [2:0] target_function();
      return dws[2][18:16];
    endfunction

    function int cfg_dw_index();
      return int'({dws[2][11:8], dws[2][7:2]});
    endfunction

    function logic [2:0] msg_route();
      return tlp_type()[2:0];
    endfunction

    function logic [7:0] msg_code();
      return dws[1][7:0];
    endfunction

    function logic [2:0] cpl_status();
      return dws[1][15:13];
    endfunction

    function int beats();
      return (dws.size() + int'(LANES) - 1) / int'(LANES);
    endfunction

    function int data_credits();
      if (!has_data()) begin
        return 0;
      end
      return (length_dws() + 3) / 4;
    endfunction

    // Copies and comparison
    function gsw_ref_tlp clone();
      gsw_ref_tlp copy;
      copy            = new();
      copy.dws        = dws;
      copy.mask       = mask;
      copy.src        = src;
      copy.dest       = dest;
      copy.serial     = serial;
      copy.ingress_vc = ingress_vc;
      copy.egress_vc  = egress_vc;
      copy.optional   = optional;
      copy.broadcast_copy = broadcast_copy;
      copy.flushed_epoch  = flushed_epoch;
      copy.note       = note;
      return copy;
    endfunction

    function void mask_all();
      mask.delete();
      foreach (dws[i]) begin
        mask.push_back(32'hFFFF_FFFF);
      end
    endfunction

    function bit agrees_with(gsw_ref_tlp actual);
      if (actual.dws.size() != dws.size()) begin
        return 1'b0;
      end
      foreach (dws[i]) begin
        if (((dws[i] ^ actual.dws[i]) & mask[i]) != 32'h0) begin
          return 1'b0;
        end
      end
      return 1'b1;
    endfunction

    function string kind_name();
      if (is_cpl()) return has_data() ? "CplD" : "Cpl";
      if (is_msg()) return has_data() ? "MsgD" : "Msg";
      if (is_cfg()) return $sformatf("Cfg%0d%s", tlp_type()[0], has_data() ? "Wr" : "Rd");
      if (is_mem()) return has_data() ? "MWr" : "MRd";
      if (is_io()) return has_data() ? "IOWr" : "IORd";
      if (is_atomic()) return "Atomic";
      return "Other";
    endfunction

    function string sprint();
      string text;
      int    shown;
      text = $sformatf("%s src=%0d len=%0d tc=%0d hdr=", kind_name(), src,
                       int'(dw0().length), tc());
      for (int i = 0; i < hdr_dws() && i < dws.size(); i++) begin
        text = {text, $sformatf("%08h ", dws[i])};
      end
      shown = 0;
      if (dws.size() > hdr_dws()) begin
        text = {text, "pay="};
        for (int i = hdr_dws(); i < dws.size() && shown < 4; i++) begin
          text = {text, $sformatf("%08h ", dws[i])};
          shown++;
        end
        if (dws.size() - hdr_dws() > 4) begin
          text = {text, "..."};
        end
      end
      return text;
    endfunction
  endclass

  // ==========================================================================
  // TLP builders
  // ==========================================================================
  function automatic dword_t make_dw0(logic [2:0] fmt, logic [4:0] tlp_type, logic [2:0] tc,
                                      bit ro, bit ido, int length);
    hdr_dw0_t dw0;
    dw0          = '0;
    dw0.fmt      = fmt;
    dw0.tlp_type = tlp_type;
    dw0.tc       = tc;
    dw0.ro       = ro;
    dw0.ido      = ido;
    dw0.length   = 10'(length);
    return dword_t'(dw0);
  endfunction

  // Memory request header, 4DW above 4 GB
  function automatic gsw_ref_tlp mem_header(logic [63:0] address, logic [15:0] requester,
                                        logic [7:0] tag, int length_dw, bit with_data,
                                        logic [2:0] tc, bit ro, bit ido);
    gsw_ref_tlp tlp;
    bit     wide;
    logic [2:0] fmt;
    logic [3:0] last_be;
    tlp     = new();
    wide    = address[63:32] != 0;
    fmt     = wide ? (with_data ? FMT_4DW_DATA : FMT_4DW_NODATA) :
                     (with_data ? FMT_3DW_DATA : FMT_3DW_NODATA);
    last_be = (length_dw > 1) ? 4'hF : 4'h0;
    tlp.dws.push_back(make_dw0(fmt, TYPE_MEM, tc, ro, ido, length_dw));
    tlp.dws.push_back({requester, tag, last_be, 4'hF});
    if (wide) begin
      tlp.dws.push_back(address[63:32]);
    end
    tlp.dws.push_back({address[31:2], 2'b00});
    return tlp;
  endfunction

  function automatic gsw_ref_tlp mem_write(logic [63:0] address, logic [15:0] requester,
                                       logic [7:0] tag, dword_t payload[$],
                                       logic [2:0] tc = 0, bit ro = 0, bit ido = 0);
    gsw_ref_tlp tlp;
    tlp = mem_header(address, requester, tag, payload.size(), 1'b1, tc, ro, ido);
    foreach (payload[i]) begin
      tlp.dws.push_back(payload[i]);
    end
    tlp.mask_all();
    return tlp;
  endfunction

  function automatic gsw_ref_tlp mem_read(logic [63:0] address, logic [15:0] requester,
                                      logic [7:0] tag, int length_dw,
                                      logic [2:0] tc = 0, bit ro = 0, bit ido = 0);
    gsw_ref_tlp tlp;
    tlp = mem_header(address, requester, tag, length_dw, 1'b0, tc, ro, ido);
    tlp.mask_all();
    return tlp;
  endfunction

  function automatic gsw_ref_tlp cfg_request(bit type1, bit write, logic [7:0] bus,
                                         logic [4:0] device, logic [2:0] function_num,
                                         int dw_index, logic [3:0] byte_enable,
                                         dword_t data, logic [15:0] requester,
                                         logic [7:0] tag, logic [2:0] tc = 0);
    gsw_ref_tlp tlp;
    tlp = new();
    tlp.dws.push_back(make_dw0(write ? FMT_3DW_DATA : FMT_3DW_NODATA,
                               type1 ? TYPE_CFG1 : TYPE_CFG0, tc, 0, 0, 1));
    tlp.dws.push_back({requester, tag, 4'h0, byte_enable});
    tlp.dws.push_back({bus, device, function_num, 4'h0, 4'(dw_index >> 6), 6'(dw_index), 2'b00});
    if (write) begin
      tlp.dws.push_back(data);
    end
    tlp.mask_all();
    return tlp;
  endfunction

  function automatic gsw_ref_tlp completion(logic [15:0] completer, logic [2:0] status,
                                        logic [15:0] requester, logic [7:0] tag,
                                        int byte_count, logic [6:0] lower_address,
                                        dword_t payload[$], logic [2:0] tc = 0,
                                        bit ro = 0, bit ido = 0);
    gsw_ref_tlp tlp;
    tlp = new();
    tlp.dws.push_back(make_dw0(payload.size() > 0 ? FMT_3DW_DATA : FMT_3DW_NODATA, TYPE_CPL,
                               tc, ro, ido, payload.size()));
    tlp.dws.push_back({completer, status, 1'b0, 12'(byte_count)});
    tlp.dws.push_back({requester, tag, 1'b0, lower_address});
    foreach (payload[i]) begin
      tlp.dws.push_back(payload[i]);
    end
    tlp.mask_all();
    return tlp;
  endfunction

  function automatic gsw_ref_tlp message(logic [2:0] route, logic [7:0] code,
                                     logic [15:0] requester, logic [7:0] tag,
                                     dword_t word2 = 0, dword_t word3 = 0,
                                     logic [2:0] tc = 0);
    gsw_ref_tlp tlp;
    tlp = new();
    tlp.dws.push_back(make_dw0(FMT_4DW_NODATA, {TYPE_MSG_PREFIX, route}, tc, 0, 0, 0));
    tlp.dws.push_back({requester, tag, code});
    tlp.dws.push_back(word2);
    tlp.dws.push_back(word3);
    tlp.mask_all();
    return tlp;
  endfunction

  function automatic gsw_ref_tlp tlp_from_dws(dword_t words[$]);
    gsw_ref_tlp tlp;
    tlp     = new();
    tlp.dws = words;
    tlp.mask_all();
    return tlp;
  endfunction

  // ==========================================================================
  // Bridge configuration state
  // ==========================================================================
  class gsw_bridge;
    int          port;
    logic [31:0] regs   [int];
    logic [31:0] wmask  [int];
    logic [31:0] w1c    [int];
    logic [31:0] known  [int];

    function new(int port_number, bit blank = 1'b0);
      port = port_number;
      if (!blank) reset();
    endfunction

    function void reset();
      regs.delete();
      wmask.delete();
      w1c.delete();
      known.delete();

      // Type 1 header
      define_reg(0,               32'h0808_5357, 32'h0000_0000);
      define_reg(CFG_COMMAND,     32'h0010_0000, 32'h0000_0546);
      define_reg(2,               32'h0604_0001, 32'h0000_0000);
      define_reg(3,               32'h0001_0000, 32'h0000_00FF);
      define_reg(CFG_BUS_NUMBERS, 32'h0000_0000, 32'h00FF_FFFF);
      define_reg(CFG_MEM_WINDOW,  32'h0000_FFF0, 32'hFFF0_FFF0);
      define_reg(CFG_PREF_WINDOW, 32'h0001_FFF1, 32'hFFF0_FFF0);
      define_reg(CFG_PREF_BASE_U, 32'h0000_0000, 32'hFFFF_FFFF);
      define_reg(CFG_PREF_LIM_U,  32'h0000_0000, 32'hFFFF_FFFF);
      define_reg(13,              32'h0000_0040, 32'h0000_0000);
      define_reg(CFG_BRIDGE_CTRL, 32'h0000_0100, 32'h0043_00FF);

      // PCI Express capability: only the header word is fixed, the rest carries link state
      define_reg(16, (port == 0) ? 32'h0052_8010 : 32'h0162_8010, 32'h0000_0000);
      for (int index = 17; index <= 28; index++) begin
        define_reg(index, 32'h0, 32'h0);
        known[index] = 32'h0;
      end

      // Only the enables of Device Control are modelled, not Device Status
      define_reg(CFG_DEV_CTRL, 32'h0000_2810, 32'h0000_7CFF);
      known[CFG_DEV_CTRL] = 32'h0000_FFFF;

      // MSI capability
      define_reg(32, 32'h0080_0005, 32'h0071_0000);
      define_reg(33, 32'h0000_0000, 32'hFFFF_FFFC);
      define_reg(34, 32'h0000_0000, 32'hFFFF_FFFF);
      define_reg(35, 32'h0000_0000, 32'h0000_FFFF);

      // VC capability; negotiation pending bits follow the link
      define_reg(CFG_VC_CAP,      32'h1401_0002, 32'h0000_0000);
      define_reg(CFG_VC_CAP + 1,  32'h0000_0001, 32'h0000_0000);
      define_reg(CFG_VC_CAP + 4,  32'h0000_0001, 32'h0000_0000);
      define_reg(CFG_VC0_RES_CTL, 32'h8000_00FF, 32'h0000_00FE);
      define_reg(CFG_VC_CAP + 6,  32'h0000_0000, 32'h0000_0000);
      known[CFG_VC_CAP + 6] = ~32'h0002_0000;
      define_reg(CFG_VC_CAP + 7,  32'h0000_0001, 32'h0000_0000);
      define_reg(CFG_VC1_RES_CTL, 32'h0100_0000, 32'h8000_00FE);
      define_reg(CFG_VC_CAP + 9,  32'h0000_0000, 32'h0000_0000);
      known[CFG_VC_CAP + 9] = ~32'h0002_0000;

      define_error_caps();
      irq_define_regs(this);
    endfunction

    // AER on every bridge; ACS and DPC on downstream bridges
    function void define_error_caps();
      logic [31:0] unc_bits;
      unc_bits = (port == 0) ? (UNC_IMPLEMENTED & ~32'h0000_0020) : UNC_IMPLEMENTED;
      define_reg(CFG_AER, (port == 0) ? 32'h0002_0001 : 32'h1802_0001, 32'h0);
      define_reg(CFG_AER_UNC_STS,  32'h0, 32'h0);
      w1c[CFG_AER_UNC_STS] = unc_bits;
      define_reg(CFG_AER_UNC_MASK, 32'h0, unc_bits);
      define_reg(CFG_AER_UNC_SEV,  UNC_SEV_RESET & unc_bits, unc_bits);
      define_reg(CFG_AER_COR_STS,  32'h0, 32'h0);
      w1c[CFG_AER_COR_STS] = COR_IMPLEMENTED;
      define_reg(CFG_AER_COR_MASK, COR_MASK_RESET, COR_IMPLEMENTED);
      define_reg(CFG_AER_CTRL,     32'h0, 32'h0);
      for (int index = 0; index < 4; index++) begin
        define_reg(CFG_AER_HDR_LOG + index, 32'h0, 32'h0);
      end
      if (port == 0) begin
        return;
      end
      define_reg(CFG_ACS,      32'h1A01_000D, 32'h0);
      define_reg(CFG_ACS_CTRL, 32'h0000_001F, 32'h001F_0000);
      define_reg(CFG_DPC,      32'h0001_001D, 32'h0);
      define_reg(CFG_DPC_CTRL, 32'h0000_0000, 32'h001F_0000);
      define_reg(CFG_DPC_STATUS, 32'h0, 32'h0);
      w1c[CFG_DPC_STATUS] = 32'h0000_0009;
    endfunction

    function void define_reg(int index, logic [31:0] value, logic [31:0] writable);
      regs[index]  = value;
      wmask[index] = writable;
      known[index] = 32'hFFFF_FFFF;
    endfunction

    // Offsets outside the table read as zero and ignore writes
    function void write(int index, logic [3:0] byte_enable, logic [31:0] data);
      logic [31:0] byte_mask;
      if (!regs.exists(index)) begin
        return;
      end
      if (irq_config_write(this, index, byte_enable, data)) begin
        return;
      end
      byte_mask = {{8{byte_enable[3]}}, {8{byte_enable[2]}}, {8{byte_enable[1]}},
                   {8{byte_enable[0]}}};
      regs[index] = (regs[index] & ~(wmask[index] & byte_mask)) |
                    (data & wmask[index] & byte_mask);
      if (w1c.exists(index)) begin
        regs[index] &= ~(data & w1c[index] & byte_mask);
      end
    endfunction

    function void read(int index, output logic [31:0] value, output logic [31:0] known_bits);
      if (regs.exists(index)) begin
        value      = regs[index];
        known_bits = known[index];
      end else begin
        value      = 32'h0;
        known_bits = 32'hFFFF_FFFF;
      end
    endfunction

    // A copy is made blank, because reset() calls the interrupt model, which would
    // clear the levels and wires of the live bridge of the same port.
    function gsw_bridge copy();
      gsw_bridge twin;
      twin      = new(port, 1'b1);
      twin.regs = regs;
      return twin;
    endfunction

    function bit vc1_enable();
      return regs[CFG_VC1_RES_CTL][31];
    endfunction

    function logic [7:0] vc0_tc_map();
      return regs[CFG_VC0_RES_CTL][7:0];
    endfunction

    function logic [7:0] vc1_tc_map();
      return regs[CFG_VC1_RES_CTL][7:0];
    endfunction

    // Decoded fields
    function bit mem_enable();
      return (regs[CFG_COMMAND] & CMD_MEM_ENABLE) != 0;
    endfunction

    function bit bus_master();
      return (regs[CFG_COMMAND] & CMD_BUS_MASTER) != 0;
    endfunction

    function logic [7:0] primary_bus();
      return regs[CFG_BUS_NUMBERS][7:0];
    endfunction

    function logic [7:0] secondary_bus();
      return regs[CFG_BUS_NUMBERS][15:8];
    endfunction

    function logic [7:0] subordinate_bus();
      return regs[CFG_BUS_NUMBERS][23:16];
    endfunction

    function bit secondary_reset();
      return (regs[CFG_BRIDGE_CTRL] & CTRL_SEC_RESET) != 0;
    endfunction

    // Error reporting controls
    function bit serr_enable();
      return (regs[CFG_COMMAND] & CMD_SERR) != 0;
    endfunction

    function bit bridge_serr_enable();
      return (regs[CFG_BRIDGE_CTRL] & CTRL_SERR) != 0;
    endfunction

    function bit report_enable(int index);
      return regs[CFG_DEV_CTRL][index];
    endfunction

    function bit acs_enable(int index);
      return port != 0 && regs[CFG_ACS_CTRL][16 + index];
    endfunction

    function logic [1:0] dpc_trigger_enable();
      return (port == 0) ? 2'b00 : regs[CFG_DPC_CTRL][17:16];
    endfunction

    function bit dpc_triggered();
      return port != 0 && regs[CFG_DPC_STATUS][0];
    endfunction

    function bit dpc_completion_abort();
      return regs[CFG_DPC_CTRL][18];
    endfunction

    // Configuration reset: the sticky AER and DPC status fields survive it
    function void config_reset();
      int          sticky[$];
      logic [31:0] saved[$];
      sticky = '{CFG_AER_UNC_STS, CFG_AER_UNC_MASK, CFG_AER_UNC_SEV, CFG_AER_COR_STS,
                 CFG_AER_COR_MASK, CFG_AER_CTRL, CFG_AER_HDR_LOG, CFG_AER_HDR_LOG + 1,
                 CFG_AER_HDR_LOG + 2, CFG_AER_HDR_LOG + 3, CFG_DPC_STATUS};
      foreach (sticky[index]) begin
        saved.push_back(regs.exists(sticky[index]) ? regs[sticky[index]] : 32'h0);
      end
      reset();
      foreach (sticky[index]) begin
        if (regs.exists(sticky[index])) begin
          regs[sticky[index]] = saved[index];
        end
      end
    endfunction

    function bit window_hit(logic [63:0] address);
      logic [43:0] page;
      logic [43:0] pref_base;
      logic [43:0] pref_limit;
      page = address[63:20];
      if (address[63:32] == 0 && regs[CFG_MEM_WINDOW][15:4] <= page[11:0] &&
          page[11:0] <= regs[CFG_MEM_WINDOW][31:20]) begin
        return 1'b1;
      end
      pref_base  = {regs[CFG_PREF_BASE_U], regs[CFG_PREF_WINDOW][15:4]};
      pref_limit = {regs[CFG_PREF_LIM_U], regs[CFG_PREF_WINDOW][31:20]};
      return pref_base <= page && page <= pref_limit;
    endfunction

    function bit covers(logic [63:0] address);
      return mem_enable() && window_hit(address);
    endfunction

    function bit claims_buses();
      return secondary_bus() > primary_bus();
    endfunction

    function bit bus_in_range(logic [7:0] bus);
      return secondary_bus() <= bus && bus <= subordinate_bus();
    endfunction

    function bit tc_mapped(logic [2:0] tc);
      logic [7:0] vc0_map;
      logic [7:0] vc1_map;
      vc0_map = vc0_tc_map();
      vc1_map = vc1_tc_map();
      return vc0_map[tc] || (vc1_enable() && vc1_map[tc]);
    endfunction

    function int tc_vc(logic [2:0] tc);
      logic [7:0] vc1_map;
      vc1_map = vc1_tc_map();
      return (vc1_enable() && vc1_map[tc]) ? 1 : 0;
    endfunction
  endclass

  // ==========================================================================
  // Routing decision
  // ==========================================================================
  typedef enum int {
    ROUTE_FORWARD,
    ROUTE_CONVERT,
    ROUTE_CONFIG,
    ROUTE_INTERNAL,
    ROUTE_BROADCAST,
    ROUTE_UR,
    ROUTE_DISCARD,
    ROUTE_MALFORMED
  } route_kind_e;

  // Rows of the internal function's message table, in the order they are tried
  typedef enum int {
    MSG_ROW_OTHER_TC,
    MSG_ROW_BCAST_DATA,
    MSG_ROW_COPY,
    MSG_ROW_ERR,
    MSG_ROW_INTX,
    MSG_ROW_PME_TO_ACK,
    MSG_ROW_SLOT_POWER,
    MSG_ROW_VENDOR_1,
    MSG_ROW_UNSUPPORTED
  } msg_row_e;

  typedef struct {
    route_kind_e kind;
    int          dest;
    int          bridge;
    string       reason;
  } route_t;

  // ==========================================================================
  // Reference model
  // ==========================================================================
  class gsw_ref_model;
    gsw_bridge bridges[NUM_PORTS];
    bit        port_active[NUM_PORTS];
    int        malformed[NUM_PORTS];
    int        posted_ur_drops[NUM_PORTS];
    int        cpl_drops[NUM_PORTS];
    int        ur_completions;
    int        ca_completions;
    int        config_completions;

    // Errors and containment. An error that meets DPC Trigger Enable this soon after a
    // trigger may have been taken into that trigger inside the switch, or have met a
    // port that was already contained, so its message may be sent or not.
    localparam int TRIGGER_WINDOW = 16;
    longint      now;
    longint      trigger_cycle[NUM_PORTS];
    logic [7:0]  trigger_code[NUM_PORTS];
    bit          contained[NUM_PORTS];
    int          dpc_triggers[NUM_PORTS];
    int          acs_drops[NUM_PORTS];
    int          err_fwd_drops;
    int          errors_logged;
    gsw_ref_tlp  messages[$];
    int          contain_requests[$];
    int          release_requests[$];
    longint      release_taken[$];

    // Route tables from before each register write, each with the cycle in which the
    // write takes effect. A TLP is handled on the table of two cycles after its first
    // beat. A configuration write takes effect 18 cycles after its beat in an idle
    // switch and may take longer under load, which is not modelled.
    localparam longint TABLE_HISTORY   = 4096;
    localparam int     TABLE_DELAY     = 2;
    localparam int     CFG_WRITE_TAKES = 18;
    localparam int     AXI_WRITE_TAKES = 2;
    typedef gsw_bridge table_t[NUM_PORTS];
    table_t      prior_tables[$];
    longint      prior_effect[$];
    table_t      live_bridges;

    function new();
      for (int port = 0; port < NUM_PORTS; port++) begin
        bridges[port] = new(port);
      end
      reset();
    endfunction

    function void reset();
      for (int port = 0; port < NUM_PORTS; port++) begin
        bridges[port].reset();
        port_active[port]     = 1'b0;
        malformed[port]       = 0;
        posted_ur_drops[port] = 0;
        cpl_drops[port]       = 0;
        contained[port]       = 1'b0;
        trigger_cycle[port]   = 0;
        trigger_code[port]    = 8'h00;
        dpc_triggers[port]    = 0;
        acs_drops[port]       = 0;
      end
      now                = 0;
      ur_completions     = 0;
      ca_completions     = 0;
      config_completions = 0;
      err_fwd_drops      = 0;
      errors_logged      = 0;
      messages.delete();
      contain_requests.delete();
      release_requests.delete();
      release_taken.delete();
      prior_tables.delete();
      prior_effect.delete();
    endfunction

    // ------------------------------------------------------------------------
    // Route table at a TLP's first beat
    // ------------------------------------------------------------------------
    function void keep_table(longint takes_effect);
      table_t tables;
      while (prior_effect.size() != 0 && prior_effect[0] < now - TABLE_HISTORY) begin
        void'(prior_tables.pop_front());
        void'(prior_effect.pop_front());
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        tables[port] = bridges[port].copy();
      end
      prior_tables.push_back(tables);
      prior_effect.push_back(takes_effect);
    endfunction

    // Only the pure checks and routing may run between these two calls, because every
    // write must reach the live bridges.
    function void use_table_at(longint first_beat);
      live_bridges = bridges;
      for (int index = 0; index < prior_effect.size(); index++) begin
        if (first_beat + TABLE_DELAY < prior_effect[index]) begin
          bridges = prior_tables[index];
          return;
        end
      end
    endfunction

    function void use_live_table();
      bridges = live_bridges;
    endfunction

    // ------------------------------------------------------------------------
    // Error logging, error messages and containment
    // ------------------------------------------------------------------------
    function gsw_ref_tlp error_message(logic [15:0] requester, logic [7:0] code);
      return message(MSG_ROUTE_RC, code, requester, 8'h00);
    endfunction

    function void signal(int bridge, logic [7:0] code, bit optional = 1'b0);
      gsw_ref_tlp request;
      request          = error_message(bridge_id(bridge), code);
      request.optional = optional;
      messages.push_back(request);
    endfunction

    function void log_correctable(int bridge, int bit_num);
      gsw_bridge target;
      target = bridges[bridge];
      target.regs[CFG_AER_COR_STS][bit_num] = 1'b1;
      if (!target.regs[CFG_AER_COR_MASK][bit_num] && target.report_enable(0)) begin
        signal(bridge, MSG_ERR_COR);
      end
    endfunction

    // One error detected at a bridge, with the header of its TLP or none
    function void log_error(int bridge, bit uncorrectable, int bit_num, bit advisory,
                            dword_t header[$]);
      gsw_bridge  target;
      int         first;
      bit         fatal;
      bit         allowed;
      bit         triggering;
      logic [7:0] code;
      target = bridges[bridge];
      errors_logged++;

      if (!uncorrectable) begin
        log_correctable(bridge, bit_num);
        return;
      end

      // A masked error sets its status and goes no further, except that Surprise Down
      // still contains the port
      first = int'(target.regs[CFG_AER_CTRL][4:0]);
      fatal = target.regs[CFG_AER_UNC_SEV][bit_num];
      if (target.regs[CFG_AER_UNC_MASK][bit_num]) begin
        target.regs[CFG_AER_UNC_STS][bit_num] = 1'b1;
        if (bit_num == UNC_SURPRISE_DOWN) begin
          void'(check_trigger(bridge, 1'b1));
        end
        return;
      end
      if (!target.regs[CFG_AER_UNC_STS][first]) begin
        target.regs[CFG_AER_CTRL][4:0] = 5'(bit_num);
        for (int index = 0; index < 4 && header.size() != 0; index++) begin
          target.regs[CFG_AER_HDR_LOG + index] = (index < header.size()) ? header[index] : 32'h0;
        end
      end
      target.regs[CFG_AER_UNC_STS][bit_num] = 1'b1;

      // A non-fatal error in the role of completer or intermediate receiver is advisory
      if (advisory && !fatal) begin
        log_correctable(bridge, COR_ADVISORY);
        return;
      end

      // An error that triggers containment is reported by the trigger alone. Of two
      // such errors just apart, the switch may take either one as the trigger and
      // report the other as an error at a contained port.
      allowed = target.serr_enable() || target.report_enable(fatal ? 2 : 1);
      if (bit_num == UNC_UNSUPPORTED && !target.report_enable(3)) begin
        allowed = 1'b0;
      end
      code = fatal ? MSG_ERR_FATAL : MSG_ERR_NONFATAL;
      triggering = meets_trigger(bridge, fatal || bit_num == UNC_SURPRISE_DOWN);
      if (check_trigger(bridge, fatal || bit_num == UNC_SURPRISE_DOWN)) begin
        trigger_code[bridge] = allowed ? code : 8'h00;
        return;
      end
      if (triggering && just_triggered(bridge) && trigger_code[bridge] != 8'h00) begin
        signal(bridge, trigger_code[bridge], 1'b1);
        trigger_code[bridge] = 8'h00;
      end
      if (allowed) begin
        signal(bridge, code, triggering && just_triggered(bridge));
      end
    endfunction

    function bit meets_trigger(int bridge, bit fatal);
      logic [1:0] enable;
      enable = bridges[bridge].dpc_trigger_enable();
      return bridge != UPSTREAM_PORT && ((enable == 2'b01 && fatal) || enable == 2'b10);
    endfunction

    // True when the error contains the port. One that meets Trigger Enable at a port that
    // is already contained is reported as usual, except just after the trigger.
    function bit check_trigger(int bridge, bit fatal);
      if (!meets_trigger(bridge, fatal)) begin
        return 1'b0;
      end
      if (!contained[bridge]) begin
        dpc_trigger(bridge, 2'b00, 16'h0000);
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function bit just_triggered(int bridge);
      return contained[bridge] && now - trigger_cycle[bridge] <= TRIGGER_WINDOW;
    endfunction

    function void dpc_trigger(int bridge, logic [1:0] reason, logic [15:0] source);
      gsw_bridge target;
      target = bridges[bridge];
      target.regs[CFG_DPC_STATUS] = {source, 12'h0, target.regs[CFG_DPC_CTRL][19], reason, 1'b1};
      contained[bridge]     = 1'b1;
      trigger_cycle[bridge] = now;
      trigger_code[bridge]  = 8'h00;
      dpc_triggers[bridge]++;
      contain_requests.push_back(bridge);
      if (target.regs[CFG_DPC_CTRL][20] && target.report_enable(0)) begin
        signal(bridge, MSG_ERR_COR);
      end
    endfunction

    // Containment ends once software has cleared Trigger Status. The release is
    // taken at the write handshake of a management write, or at the last beat of a
    // configuration write, which is the present cycle.
    function void check_release(int bridge, longint taken = -1);
      if (bridge != UPSTREAM_PORT && contained[bridge] && !bridges[bridge].dpc_triggered()) begin
        contained[bridge] = 1'b0;
        release_requests.push_back(bridge);
        release_taken.push_back(taken < 0 ? now : taken);
      end
    endfunction

    // An error message request merges into an identical one that has not left yet
    function bit same_message(gsw_ref_tlp first, gsw_ref_tlp second);
      return first.dws.size() == second.dws.size() && first.dws[0] == second.dws[0] &&
             first.dws[1] == second.dws[1];
    endfunction

    // Register write from the management window
    function void mgmt_write(int bridge, int index, logic [3:0] byte_enable, logic [31:0] data,
                             longint taken = -1);
      keep_table(((taken >= 0) ? taken : now) + AXI_WRITE_TAKES);
      bridges[bridge].write(index, byte_enable, data);
      check_release(bridge, taken);
    endfunction

    // ERR_COR, ERR_NONFATAL or ERR_FATAL from below
    function void receive_err_message(int src, gsw_ref_tlp tlp);
      logic [1:0] enable;
      logic [7:0] code;
      bit         triggering;
      gsw_ref_tlp forwarded;
      code = tlp.msg_code();
      if (src == UPSTREAM_PORT) begin
        return;
      end
      enable = bridges[src].dpc_trigger_enable();
      triggering = (enable == 2'b01 && code == MSG_ERR_FATAL) ||
                   (enable == 2'b10 && code != MSG_ERR_COR);
      if (triggering && !contained[src]) begin
        dpc_trigger(src, (code == MSG_ERR_FATAL) ? 2'b10 : 2'b01, tlp.requester_id());
        return;
      end
      // The message crosses bridge p and then bridge 0
      if (bridges[src].bridge_serr_enable() && bridges[UPSTREAM_PORT].bridge_serr_enable()) begin
        forwarded          = error_message(tlp.requester_id(), code);
        forwarded.optional = triggering && just_triggered(src);
        messages.push_back(forwarded);
      end else begin
        err_fwd_drops++;
      end
    endfunction

    function bit is_err_message(gsw_ref_tlp tlp);
      return tlp.is_msg() && (tlp.msg_code() == MSG_ERR_COR ||
                              tlp.msg_code() == MSG_ERR_NONFATAL ||
                              tlp.msg_code() == MSG_ERR_FATAL);
    endfunction

    // ACS checks on a request from below: source validation and translation blocking
    function bit acs_violation(int src, gsw_ref_tlp tlp, output string reason);
      reason = "";
      if (src == UPSTREAM_PORT || tlp.is_cpl()) begin
        return 1'b0;
      end
      if (bridges[src].acs_enable(0) && !bridges[src].bus_in_range(tlp.requester_id()[15:8])) begin
        reason = "ACS source validation";
        return 1'b1;
      end
      if (bridges[src].acs_enable(1) && tlp.dw0().at != 2'b00 &&
          (tlp.is_mem() || tlp.is_atomic())) begin
        reason = "ACS translation blocking";
        return 1'b1;
      end
      return 1'b0;
    endfunction

    // Identities
    function logic [7:0] internal_bus();
      return bridges[UPSTREAM_PORT].secondary_bus();
    endfunction

    function logic [15:0] bridge_id(int port);
      if (port == UPSTREAM_PORT) begin
        return {bridges[UPSTREAM_PORT].primary_bus(), 8'h00};
      end
      return {internal_bus(), 5'(port - 1), 3'd0};
    endfunction

    function int egress_vc(int port, logic [2:0] tc);
      return bridges[port].tc_vc(tc);
    endfunction

    // Directly told configuration, as software would write it
    function void set_vc(int port, bit enable, logic [7:0] vc1_map);
      logic [31:0] vc0_word;
      logic [31:0] vc1_word;
      vc0_word = {24'h0, ~(enable ? vc1_map : 8'h00)};
      vc1_word = {enable, 23'h0, vc1_map};
      bridges[port].write(CFG_VC0_RES_CTL, 4'b0001, vc0_word);
      bridges[port].write(CFG_VC1_RES_CTL, 4'b1001, vc1_word);
    endfunction

    function void reset_bridges(int first, int last);
      for (int port = first; port <= last; port++) begin
        bridges[port].config_reset();
      end
    endfunction

    function void set_port_active(int port, bit active);
      port_active[port] = active;
    endfunction

    // Ingress checks; the egress TC check needs the route
    function bit is_malformed(int src, gsw_ref_tlp tlp, output string reason);
      int expected_payload;
      reason = "";
      if (tlp.fmt() == FMT_PREFIX) begin
        reason = "prefix";
        return 1'b1;
      end
      expected_payload = tlp.has_data() ? tlp.length_dws() : 0;
      if (tlp.payload_dws() != expected_payload) begin
        reason = "length";
        return 1'b1;
      end
      if (tlp.has_data() && tlp.length_dws() > MAX_PAYLOAD_DW) begin
        reason = "maximum payload";
        return 1'b1;
      end
      if (!bridges[src].tc_mapped(tlp.tc())) begin
        reason = "ingress TC";
        return 1'b1;
      end
      if ((tlp.is_cfg() || tlp.is_io()) && tlp.tc() != 0) begin
        reason = "configuration TC";
        return 1'b1;
      end
      return 1'b0;
    endfunction

    function int first_window(logic [63:0] address, int skip_port);
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (port != skip_port && bridges[port].covers(address)) begin
          return port;
        end
      end
      return NO_PORT;
    endfunction

    function int first_bus_range(logic [7:0] bus);
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (bridges[port].bus_in_range(bus)) begin
          return port;
        end
      end
      return NO_PORT;
    endfunction

    function route_t route_without_dest(int src, route_kind_e kind, string reason = "");
      route_t result;
      result.kind   = kind;
      result.dest   = NO_PORT;
      result.bridge = src;
      result.reason = reason;
      return result;
    endfunction

    // Bus Master Enable gates memory requests but never messages
    function route_t route_memory(int src, logic [63:0] address, bit message = 1'b0);
      route_t result;
      int     target;
      bit     upstream_master;
      upstream_master = message || bridges[UPSTREAM_PORT].bus_master();
      result = route_without_dest(src, ROUTE_UR);
      if (src == UPSTREAM_PORT) begin
        target = first_window(address, NO_PORT);
        if (target != NO_PORT) begin
          result.kind = ROUTE_FORWARD;
          result.dest = target;
        end else begin
          result.reason = "no downstream window";
        end
        return result;
      end
      if (!message && !bridges[src].bus_master()) begin
        result.reason = "bus master disabled";
        return result;
      end
      target = first_window(address, NO_PORT);
      if (target == src) begin
        if (bridges[src].acs_enable(4) && upstream_master) begin
          result.kind   = ROUTE_FORWARD;
          result.dest   = UPSTREAM_PORT;
          result.reason = "ACS upstream forwarding";
        end else begin
          result.reason = "own window";
        end
        return result;
      end
      if (target != NO_PORT) begin
        result.kind = ROUTE_FORWARD;
        result.dest = target;
        return result;
      end
      if (bridges[UPSTREAM_PORT].window_hit(address)) begin
        result.reason = "upstream window";
        return result;
      end
      if (!upstream_master) begin
        result.reason = "upstream bus master disabled";
        return result;
      end
      result.kind = ROUTE_FORWARD;
      result.dest = UPSTREAM_PORT;
      return result;
    endfunction

    // Completions: another bridge's range, else upward from below when outside the
    // switch's own bus range, else unexpected
    function route_t route_completion(int src, logic [7:0] bus);
      route_t result;
      int     target;
      result = route_without_dest(src, ROUTE_DISCARD, "no destination");
      target = first_bus_range(bus);
      if (target != NO_PORT && target != src) begin
        result.kind = ROUTE_FORWARD;
        result.dest = target;
      end else if (target == NO_PORT && src != UPSTREAM_PORT &&
                   !bridges[UPSTREAM_PORT].bus_in_range(bus)) begin
        result.kind = ROUTE_FORWARD;
        result.dest = UPSTREAM_PORT;
      end
      return result;
    endfunction

    // A message by ID takes the completion rows, except that the internal bus goes to
    // the internal function, a bus of the ingress bridge goes upward under its ACS
    // Upstream Forwarding, and any other bus without a port is an Unsupported Request
    function route_t route_id(int src, logic [7:0] bus);
      route_t result;
      if (bridges[UPSTREAM_PORT].claims_buses() && bus == internal_bus()) begin
        return route_without_dest(src, ROUTE_INTERNAL);
      end
      result = route_completion(src, bus);
      if (result.kind == ROUTE_FORWARD) begin
        return result;
      end
      if (src != UPSTREAM_PORT && bridges[src].bus_in_range(bus) &&
          bridges[src].acs_enable(4)) begin
        result.kind   = ROUTE_FORWARD;
        result.dest   = UPSTREAM_PORT;
        result.reason = "ACS upstream forwarding";
      end else begin
        result.kind   = ROUTE_UR;
        result.reason = "no bus by ID";
      end
      return result;
    endfunction

    function route_t route_config(int src, gsw_ref_tlp tlp);
      route_t result;
      logic [7:0] bus;
      bit     on_internal;
      result = route_without_dest(src, ROUTE_UR);
      if (src != UPSTREAM_PORT) begin
        result.reason = "configuration from below";
        return result;
      end

      // Type 0 addresses the upstream bridge on any bus
      if (tlp.tlp_type() == TYPE_CFG0) begin
        if (tlp.target_function() != 0) begin
          result.reason = "absent function";
          return result;
        end
        result.kind   = ROUTE_CONFIG;
        result.bridge = UPSTREAM_PORT;
        return result;
      end

      // Internal bus
      bus = tlp.target_bus();
      on_internal = bus == internal_bus() &&
                    bridges[UPSTREAM_PORT].primary_bus() != bridges[UPSTREAM_PORT].secondary_bus();
      if (on_internal) begin
        if (int'(tlp.target_device()) < NUM_DS_PORTS && tlp.target_function() == 0) begin
          result.kind   = ROUTE_CONFIG;
          result.bridge = int'(tlp.target_device()) + 1;
        end else begin
          result.reason = "absent device or function";
        end
        return result;
      end

      // Below the downstream bridges, which do not forward ARI
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (bridges[port].claims_buses() && bus == bridges[port].secondary_bus()) begin
          if (tlp.target_device() != 0) begin
            result.reason = "device number on a secondary bus";
          end else begin
            result.kind = ROUTE_CONVERT;
            result.dest = port;
          end
          return result;
        end
      end
      for (int port = 1; port < NUM_PORTS; port++) begin
        if (bridges[port].claims_buses() && bus > bridges[port].secondary_bus() &&
            bus <= bridges[port].subordinate_bus()) begin
          result.kind = ROUTE_FORWARD;
          result.dest = port;
          return result;
        end
      end
      result.reason = "bus not below";
      return result;
    endfunction

    // The first row of the message table that matches. A row that names a code
    // takes it only with the routing of the Base Specification for that code.
    function msg_row_e message_row(int src, gsw_ref_tlp tlp);
      logic [7:0] code;
      logic [2:0] routing;
      bit         vendor;
      bit         below;
      code    = tlp.msg_code();
      routing = tlp.msg_route();
      vendor  = code == MSG_VENDOR_0 || code == MSG_VENDOR_1;
      below   = src != UPSTREAM_PORT;
      if (tlp.tc() != 0 && !(vendor && routing != MSG_ROUTE_BCAST)) begin
        return MSG_ROW_OTHER_TC;
      end
      if (!below && routing == MSG_ROUTE_BCAST) begin
        if (tlp.has_data()) begin
          return MSG_ROW_BCAST_DATA;
        end
        if (vendor || code == MSG_PME_TURN_OFF || code == MSG_UNLOCK) begin
          return MSG_ROW_COPY;
        end
      end
      if (below && routing == MSG_ROUTE_RC && is_err_message(tlp)) begin
        return MSG_ROW_ERR;
      end
      if (below && routing == MSG_ROUTE_LOCAL && code >= MSG_ASSERT_INTA &&
          code <= MSG_DEASSERT_INTD) begin
        return MSG_ROW_INTX;
      end
      if (below && routing == MSG_ROUTE_GATHER && code == MSG_PME_TO_ACK) begin
        return MSG_ROW_PME_TO_ACK;
      end
      if (!below && routing == MSG_ROUTE_LOCAL && code == MSG_SLOT_POWER) begin
        return MSG_ROW_SLOT_POWER;
      end
      if (code == MSG_VENDOR_1) begin
        return MSG_ROW_VENDOR_1;
      end
      return MSG_ROW_UNSUPPORTED;
    endfunction

    // A message of the last row is an Unsupported Request, like one that routing
    // refuses, so it is logged once either way. A poisoned one has its error
    // logged at the ingress already.
    function route_t route_message(int src, gsw_ref_tlp tlp);
      route_t result;
      result = route_without_dest(src, ROUTE_INTERNAL);
      unique case (tlp.msg_route())
        MSG_ROUTE_RC: begin
          // ERR messages from port 0 are left to the message table
          if (is_err_message(tlp)) begin
            result.kind = ROUTE_INTERNAL;
          end else if (src != UPSTREAM_PORT) begin
            result.kind = ROUTE_FORWARD;
            result.dest = UPSTREAM_PORT;
          end else begin
            result.kind   = ROUTE_UR;
            result.reason = "upstream-bound message from port 0";
          end
        end
        MSG_ROUTE_GATHER: begin
          if (src == UPSTREAM_PORT) begin
            result.kind   = ROUTE_UR;
            result.reason = "gathered message from port 0";
          end
        end
        MSG_ROUTE_BCAST: begin
          if (src == UPSTREAM_PORT) begin
            result.kind = ROUTE_BROADCAST;
          end else begin
            result.kind   = ROUTE_UR;
            result.reason = "broadcast from below";
          end
        end
        MSG_ROUTE_ADDR: result = route_memory(src, tlp.address(), 1'b1);
        MSG_ROUTE_ID:   result = route_id(src, tlp.target_bus());
        default:        result.kind = ROUTE_INTERNAL;
      endcase

      if ((result.kind == ROUTE_INTERNAL || result.kind == ROUTE_BROADCAST) && !tlp.dw0().ep &&
          message_row(src, tlp) == MSG_ROW_UNSUPPORTED) begin
        result.kind   = ROUTE_UR;
        result.reason = "unsupported message";
      end
      return result;
    endfunction

    function route_t route(int src, gsw_ref_tlp tlp);
      route_t result;
      if (tlp.is_cfg()) begin
        result = route_config(src, tlp);
      end else if (tlp.is_io() || tlp.is_atomic()) begin
        result = route_without_dest(src, ROUTE_UR, "I/O or AtomicOp");
      end else if (tlp.is_cpl()) begin
        result = route_completion(src, tlp.target_bus());
      end else if (tlp.is_msg()) begin
        result = route_message(src, tlp);
      end else begin
        result = route_memory(src, tlp.address());
      end

      // ACS redirect of peer-to-peer traffic to the upstream port
      if (result.kind == ROUTE_FORWARD && src != UPSTREAM_PORT && result.dest != UPSTREAM_PORT &&
          result.dest != src &&
          ((!tlp.is_cpl() && bridges[src].acs_enable(2)) ||
           (tlp.is_cpl() && !tlp.ro() && bridges[src].acs_enable(3)))) begin
        result.dest   = UPSTREAM_PORT;
        result.reason = "ACS redirect";
        if (tlp.is_mem() && !bridges[UPSTREAM_PORT].bus_master()) begin
          result.kind   = ROUTE_UR;
          result.dest   = NO_PORT;
          result.reason = "ACS redirect without upstream bus master enable";
        end
      end

      // A poisoned configuration write is not performed
      if (result.kind == ROUTE_CONFIG && tlp.has_data() && tlp.dw0().ep) begin
        result.kind   = ROUTE_UR;
        result.reason = "poisoned configuration write";
      end

      // Hairpin is never allowed
      if ((result.kind == ROUTE_FORWARD || result.kind == ROUTE_CONVERT) && result.dest == src) begin
        result.kind   = tlp.is_cpl() ? ROUTE_DISCARD : ROUTE_UR;
        result.dest   = NO_PORT;
        result.reason = "back out of its own port";
      end

      // Egress TC mapping
      if ((result.kind == ROUTE_FORWARD || result.kind == ROUTE_CONVERT) &&
          !bridges[result.dest].tc_mapped(tlp.tc())) begin
        result.kind   = ROUTE_MALFORMED;
        result.reason = "egress TC";
      end
      return result;
    endfunction

    // Switch completions
    function gsw_ref_tlp ur_completion(int src, gsw_ref_tlp request);
      gsw_ref_tlp cpl;
      dword_t     none[$];
      int         byte_count;
      logic [6:0] lower_address;
      none.delete();
      byte_count    = 4;
      lower_address = 7'h0;
      if (request.is_mem()) begin
        read_extent(request, byte_count, lower_address);
      end else if (request.is_atomic()) begin
        byte_count = request.payload_dws() * 4;
        if (request.tlp_type() == TYPE_CAS) begin
          byte_count = byte_count / 2;
        end
      end
      ur_completions++;
      cpl = completion(bridge_id(src), CPL_UR, request.requester_id(), request.tag(), byte_count,
                       lower_address, none, request.tc(), request.ro(), request.ido());
      if (request.tlp_type() == TYPE_MEM_LK) begin
        cpl.dws[0][28:24] = TYPE_CPL_LK;
      end
      cpl.dws[0][23]    = request.dws[0][23];
      cpl.dws[0][19]    = request.dws[0][19];
      cpl.dws[0][12]    = request.dws[0][12];
      return cpl;
    endfunction

    // Completion of a request flushed from, or routed to, a port that is down or contained
    function gsw_ref_tlp flush_completion(int src, gsw_ref_tlp request, int dest);
      gsw_ref_tlp cpl;
      cpl = ur_completion(src, request);
      if (dest != NO_PORT && contained[dest] && bridges[dest].dpc_completion_abort()) begin
        cpl.dws[1][15:13] = CPL_CA;
        ur_completions--;
        ca_completions++;
      end
      return cpl;
    endfunction

    // Completer Abort for a request that failed an ACS check
    function gsw_ref_tlp abort_completion(int src, gsw_ref_tlp request);
      gsw_ref_tlp cpl;
      cpl = ur_completion(src, request);
      ur_completions--;
      ca_completions++;
      cpl.dws[1][15:13] = CPL_CA;
      return cpl;
    endfunction

    // Byte count and lower address of a whole memory read
    function void read_extent(gsw_ref_tlp request, output int byte_count,
                              output logic [6:0] lower_address);
      logic [3:0] first_be;
      logic [3:0] last_be;
      int         first_skip;
      int         last_skip;
      first_be = request.dws[1][3:0];
      last_be  = request.dws[1][7:4];
      first_skip = 0;
      if (first_be != 0) begin
        while (!first_be[first_skip]) first_skip++;
      end
      if (request.length_dws() == 1) begin
        if (first_be == 0) begin
          byte_count = 1;
        end else begin
          last_skip = 0;
          while (!first_be[3 - last_skip]) last_skip++;
          byte_count = 4 - first_skip - last_skip;
        end
      end else begin
        last_skip = 0;
        if (last_be != 0) begin
          while (!last_be[3 - last_skip]) last_skip++;
        end
        byte_count = request.length_dws() * 4 - first_skip - last_skip;
      end
      if (byte_count >= 4096) begin
        byte_count = 0;
      end
      lower_address = {request.address()[6:2], 2'(first_skip)};
    endfunction

    // Configuration data travels in wire byte order
    function logic [31:0] byte_swap(logic [31:0] value);
      return {value[7:0], value[15:8], value[23:16], value[31:24]};
    endfunction

    function bit bridge_held(int bridge);
      return bridge != UPSTREAM_PORT && bridges[UPSTREAM_PORT].secondary_reset();
    endfunction

    function gsw_ref_tlp config_access(int bridge, gsw_ref_tlp request);
      gsw_ref_tlp cpl;
      dword_t     payload[$];
      logic [31:0] value;
      logic [31:0] known_bits;
      logic [31:0] byte_mask;
      logic [3:0]  byte_enable;
      logic [15:0] completer;
      bit          bus_write;
      payload.delete();
      config_completions++;
      byte_enable = request.first_be();
      completer   = bridge_id(bridge);
      bus_write   = request.has_data() && request.cfg_dw_index() == CFG_BUS_NUMBERS;
      if (request.has_data()) begin
        keep_table(now + CFG_WRITE_TAKES);
        if (!bridge_held(bridge)) begin
          bridges[bridge].write(request.cfg_dw_index(), byte_enable, byte_swap(request.dws[3]));
        end
        if (bridge == UPSTREAM_PORT && bridges[UPSTREAM_PORT].secondary_reset()) begin
          reset_bridges(1, NUM_PORTS - 1);
        end
        if (bridge != UPSTREAM_PORT && bridges[bridge].secondary_reset()) begin
          port_active[bridge] = 1'b0;
        end
        check_release(bridge);
        cpl = completion(completer, CPL_SC, request.requester_id(), request.tag(), 4, 7'h0,
                         payload, request.tc(), request.ro(), request.ido());
      end else begin
        bridges[bridge].read(request.cfg_dw_index(), value, known_bits);
        payload.push_back(byte_swap(value));
        cpl = completion(completer, CPL_SC, request.requester_id(), request.tag(), 4, 7'h0,
                         payload, request.tc(), request.ro(), request.ido());
        byte_mask = {{8{byte_enable[0]}}, {8{byte_enable[1]}}, {8{byte_enable[2]}},
                     {8{byte_enable[3]}}};
        cpl.mask[3] = byte_swap(known_bits) & byte_mask;
      end
      cpl.dws[0][23] = request.dws[0][23];
      cpl.dws[0][19] = request.dws[0][19];
      cpl.dws[0][12] = request.dws[0][12];

      // A write of the bus numbers may change the completer ID it is answered with
      if (bus_write && bridge == UPSTREAM_PORT) begin
        cpl.mask[1] = 32'h0000_FFFF;
      end
      return cpl;
    endfunction
  endclass

  // ==========================================================================
  // Counters of TLPs dropped at a port that is not in DL_Active
  // ==========================================================================
  typedef enum int {
    DROP_NONE,
    DROP_PORT_POSTED,
    DROP_PORT_CPL,
    DROP_INT_CPL,
    DROP_INT_UP,
    DROP_INT_BCAST,
    DROP_MESSAGE
  } drop_counter_e;

  // Messages from a link partner are left apart, because the counter that takes them
  // is not fixed
  function automatic drop_counter_e drop_counter(gsw_ref_tlp tlp);
    if (tlp.broadcast_copy) return DROP_INT_BCAST;
    if (tlp.src == SRC_INTERNAL) return tlp.is_cpl() ? DROP_INT_CPL : DROP_INT_UP;
    if (tlp.is_cpl()) return DROP_PORT_CPL;
    if (tlp.is_msg()) return DROP_MESSAGE;
    if (tlp.is_posted()) return DROP_PORT_POSTED;
    return DROP_NONE;
  endfunction

  // ==========================================================================
  // Traffic counters of the port registers
  // ==========================================================================
  // In register order from offset 0x40
  typedef enum int {
    COUNT_TLP_RX,
    COUNT_TLP_TX,
    COUNT_BYTES_RX,
    COUNT_BYTES_TX
  } port_count_e;

  localparam int          NUM_PORT_COUNTS    = 4;
  localparam logic [15:0] PORT_COUNT_OFFSET  = 16'h0040;
  localparam logic [15:0] MGMT_COUNTER_CLEAR = 16'h001C;

  typedef logic [31:0] port_counts_t[NUM_PORTS][NUM_PORT_COUNTS];

  typedef struct packed {
    longint cycle;
    longint amount;
    int     counter;
    logic   certain;
  } count_event_t;

  function automatic string count_name(int counter);
    case (counter)
      COUNT_TLP_RX:   return "TLP_RX";
      COUNT_TLP_TX:   return "TLP_TX";
      COUNT_BYTES_RX: return "BYTES_RX";
      default:        return "BYTES_TX";
    endcase
  endfunction

  // ==========================================================================
  // Scoreboard of the egress ports
  // ==========================================================================
  class gsw_scoreboard;
    gsw_ref_tlp pending[NUM_PORTS][$];
    int     delivered[NUM_PORTS];
    int     epoch[NUM_PORTS];
    longint now;
    longint ingress_start;
    gsw_ref_tlp last_match;

    // Serial of the last posted request sent, by egress port, ingress port and the
    // ingress and egress VCs
    longint last_posted[NUM_PORTS][NUM_PORTS][NUM_VCS][NUM_VCS];
    int     errors;
    int     max_reports;
    int     reports;
    bit     check_order;
    bit     verbose;

    // Transmit paths cleared by a link-down: port, cycle and beats left for the TLPs
    // behind the one on the link. A request lost there gets no completion, so it stays
    // owed for a while after the link-down in case the switch answers it.
    localparam int PATH_SETTLE = 2000;
    int     path_port[$];
    longint path_cycle[$];
    int     path_budget[$];

    function new();
      max_reports = 40;
      verbose     = 1'b0;
      reset();
    endfunction

    function void reset();
      for (int port = 0; port < NUM_PORTS; port++) begin
        pending[port].delete();
        delivered[port] = 0;
        epoch[port]     = 0;
        for (int src = 0; src < NUM_PORTS; src++) begin
          for (int ingress = 0; ingress < NUM_VCS; ingress++) begin
            for (int egress = 0; egress < NUM_VCS; egress++) begin
              last_posted[port][src][ingress][egress] = -1;
            end
          end
        end
      end
      now           = 0;
      ingress_start = 0;
      path_port.delete();
      path_cycle.delete();
      path_budget.delete();
      errors      = 0;
      reports     = 0;
      check_order = 1'b1;
    endfunction

    function void error(string text);
      errors++;
      if (reports < max_reports) begin
        $error("[SB] %s", text);
        reports++;
      end
    endfunction

    function void add(int port, gsw_ref_tlp expected);
      expected.dest         = port;
      expected.routed_cycle = now;
      expected.start_cycle  = ingress_start;
      pending[port].push_back(expected);
    endfunction

    // A request with an alternative is owed until it or its completion arrives
    function bit unresolved(gsw_ref_tlp owed);
      return owed.src != SRC_INTERNAL && owed.alternative != null && !owed.delivered &&
             !owed.alternative.delivered;
    endfunction

    function bit path_settled(gsw_ref_tlp owed);
      return owed.path_group >= 0 && now - path_cycle[owed.path_group] > PATH_SETTLE;
    endfunction

    function int outstanding(int port);
      int count;
      count = 0;
      for (int i = 0; i < pending[port].size(); i++) begin
        if (!pending[port][i].optional ||
            (unresolved(pending[port][i]) && !path_settled(pending[port][i]))) begin
          count++;
        end
      end
      return count;
    endfunction

    function int open_path(int port, int budget);
      path_port.push_back(port);
      path_cycle.push_back(now);
      path_budget.push_back(budget);
      return path_port.size() - 1;
    endfunction

    // Drops at the link-down that the transmit path may have taken uncounted. Which of
    // them it held is not seen, so as many of each counter as fit in its beats are left
    // open, the smallest first.
    function void open_path_drops(int port, int group);
      for (int counter = int'(DROP_PORT_POSTED); counter <= int'(DROP_MESSAGE); counter++) begin
        gsw_ref_tlp candidates[$];
        int         used;
        for (int i = 0; i < pending[port].size(); i++) begin
          gsw_ref_tlp owed;
          owed = pending[port][i];
          if (owed.path_group == group && owed.egress_drop && !owed.cut &&
              int'(drop_counter(owed)) == counter) begin
            candidates.push_back(owed);
          end
        end
        candidates.sort() with (item.beats());
        used = 0;
        foreach (candidates[i]) begin
          if (used + candidates[i].beats() > path_budget[group]) begin
            break;
          end
          used += candidates[i].beats();
          candidates[i].path_open = 1'b1;
        end
      end
    endfunction

    // Posted TLPs of the port that the switch may have dropped and that a later posted
    // request of their stream has passed, so that they can no longer be sent. These are
    // the ones counted in the port's posted drops and the ones lost in its transmit path
    // at a link-down.
    function int unsent_posted(int port);
      int count;
      count = 0;
      foreach (pending[port][index]) begin
        gsw_ref_tlp owed;
        owed = pending[port][index];
        if (owed.optional && drop_counter(owed) == DROP_PORT_POSTED && owed.src >= 0 &&
            owed.src < NUM_PORTS &&
            owed.serial < last_posted[port][owed.src][owed.ingress_vc][owed.egress_vc]) begin
          count++;
        end
      end
      return count;
    endfunction

    function int total_outstanding();
      int count;
      count = 0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        count += outstanding(port);
      end
      return count;
    endfunction

    // Make everything still owed at a port optional, and never owed once the link returns.
    // A switch completion for a port that went down is dropped, so the request that it
    // answers is no longer owed either way. At a LinkUp fall, a TLP routed after the given
    // cycle may still be sent on the returning link.
    function void release_port(int port, longint routed_by = -1);
      for (int i = 0; i < pending[port].size(); i++) begin
        gsw_ref_tlp owed;
        owed          = pending[port][i];
        owed.optional = 1'b1;
        if (owed.alternative != null && owed.alternative.delivered) begin
          continue;
        end
        owed.egress_drop = 1'b1;
        if (owed.flushed_epoch < 0 && (routed_by < 0 || owed.routed_cycle <= routed_by ||
                                       owed.cut)) begin
          owed.flushed_epoch = epoch[port];
        end
        if (owed.src == SRC_INTERNAL && owed.alternative != null) begin
          owed.alternative.alternative = null;
          owed.alternative             = null;
        end
      end
    endfunction

    // A TLP whose last beat came lead cycles or more before the release was taken is
    // routed before it and may never be sent on the returning link. Broadcast copies
    // are left out, because their message can wait in the internal function behind a
    // full copy queue of another port.
    function void hold_back(int port, longint taken, int lead);
      foreach (pending[port][index]) begin
        if (!pending[port][index].broadcast_copy &&
            pending[port][index].routed_cycle + lead <= taken) begin
          pending[port][index].forbidden = 1'b1;
          pending[port][index].note      = "routed before the release request";
        end
      end
    endfunction

    // TLPs that were dropped at a port because it was not in DL_Active, by the counter
    // that counts them; valid once every owed TLP has arrived. A TLP that was being
    // sent when the link fell is counted apart.
    function int egress_drops(int port, drop_counter_e counter, bit cut_only = 1'b0);
      int count;
      count = 0;
      for (int i = 0; i < pending[port].size(); i++) begin
        if (pending[port][i].egress_drop &&
            (pending[port][i].cut || pending[port][i].path_open) == cut_only &&
            drop_counter(pending[port][i]) == counter) begin
          count++;
        end
      end
      return count;
    endfunction

    function bit may_pass(gsw_ref_tlp later, gsw_ref_tlp earlier);
      if (later.is_posted()) begin
        return 1'b0;
      end
      if (later.is_cpl() && later.ro()) begin
        return 1'b1;
      end
      return later.ido() && earlier.requester_id() != later.order_id();
    endfunction

    // Where an unexpected TLP departs from an owed one with the same header
    function string closest_difference(int port, gsw_ref_tlp actual);
      for (int i = 0; i < pending[port].size(); i++) begin
        gsw_ref_tlp owed;
        bit         same_header;
        owed        = pending[port][i];
        same_header = owed.dws.size() >= actual.hdr_dws() && actual.dws.size() >= owed.hdr_dws();
        for (int word = 0; same_header && word < actual.hdr_dws(); word++) begin
          same_header = ((owed.dws[word] ^ actual.dws[word]) & owed.mask[word]) == 0;
        end
        if (same_header) begin
          if (owed.dws.size() != actual.dws.size()) begin
            return $sformatf(" (owed serial %0d has %0d DWs, seen %0d)", owed.serial,
                             owed.dws.size(), actual.dws.size());
          end
          for (int word = 0; word < actual.dws.size(); word++) begin
            if (((owed.dws[word] ^ actual.dws[word]) & owed.mask[word]) != 0) begin
              return $sformatf(" (owed serial %0d: DW %0d is %08h, expected %08h)", owed.serial,
                               word, actual.dws[word], owed.dws[word]);
            end
          end
        end
      end
      return " (no owed TLP has this header)";
    endfunction

    function void observe(int port, gsw_ref_tlp actual);
      int     found;
      gsw_ref_tlp match;

      // A TLP that may still leave is matched before an identical one that may not
      found      = -1;
      last_match = null;
      for (int i = 0; i < pending[port].size() && found < 0; i++) begin
        if (!pending[port][i].forbidden && pending[port][i].agrees_with(actual)) begin
          found = i;
        end
      end
      for (int i = 0; i < pending[port].size() && found < 0; i++) begin
        if (pending[port][i].agrees_with(actual)) begin
          found = i;
        end
      end
      if (found < 0) begin
        error($sformatf("port %0d: unexpected %s%s", port, actual.sprint(),
                        closest_difference(port, actual)));
        return;
      end
      match      = pending[port][found];
      last_match = match;
      if (match.flushed_epoch >= 0 && match.flushed_epoch != epoch[port]) begin
        error($sformatf("port %0d: %s (serial %0d) was flushed at a link-down and delivered after the link returned",
                        port, match.sprint(), match.serial));
      end else if (match.alternative != null && match.alternative.delivered) begin
        error($sformatf("port %0d: %s (serial %0d) delivered after serial %0d that the switch sent in its place",
                        port, match.sprint(), match.serial, match.alternative.serial));
      end else if (match.forbidden) begin
        error($sformatf("port %0d: %s (serial %0d) was delivered although it must have been flushed%s%s",
                        port, match.sprint(), match.serial, match.note == "" ? "" : ", ",
                        match.note));
      end
      match.delivered = 1'b1;
      if (match.src >= 0 && match.src < NUM_PORTS && match.is_posted()) begin
        last_posted[port][match.src][match.ingress_vc][match.egress_vc] = match.serial;
      end
      if (match.alternative != null) begin
        match.alternative.forbidden = 1'b1;
      end

      // Ordering against earlier posted requests of the same source and VCs. A
      // broadcast copy counts as a posted request of port 0 towards its port.
      if (check_order && match.src != SRC_INTERNAL) begin
        for (int i = 0; i < found; i++) begin
          gsw_ref_tlp earlier;
          earlier = pending[port][i];
          if (earlier.src == match.src && earlier.is_posted() &&
              earlier.ingress_vc == match.ingress_vc && earlier.egress_vc == match.egress_vc &&
              earlier.serial < match.serial && !may_pass(match, earlier)) begin
            if (earlier.optional) begin
              earlier.forbidden = 1'b1;
              earlier.note      = "passed by a later TLP of its stream";
            end else begin
              error($sformatf("port %0d: %s (serial %0d) passed posted %s (serial %0d)", port,
                              match.sprint(), match.serial, earlier.sprint(), earlier.serial));
              break;
            end
          end
        end
      end
      if (verbose) begin
        $display("[SB] port %0d delivered %s (serial %0d)", port, match.sprint(), match.serial);
      end
      pending[port].delete(found);
      delivered[port]++;
    endfunction

    function void final_check();
      gsw_ref_tlp lost[$];
      int         lost_beats[$];

      // Requests that the transmit path may have taken at a link-down
      foreach (path_port[group]) begin
        lost_beats.push_back(0);
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int i = 0; i < pending[port].size(); i++) begin
          if (pending[port][i].optional && unresolved(pending[port][i]) &&
              pending[port][i].path_group >= 0) begin
            lost.push_back(pending[port][i]);
            lost_beats[pending[port][i].path_group] += pending[port][i].beats();
          end
        end
      end
      foreach (lost[i]) begin
        int group;
        group = lost[i].path_group;
        if (lost_beats[group] > path_budget[group]) begin
          error($sformatf("port %0d: %s (serial %0d, %0d beats) neither delivered nor completed by the switch, with %0d beats lost at the link-down at cycle %0d where the transmit path held at most %0d",
                          lost[i].dest, lost[i].sprint(), lost[i].serial, lost[i].beats(),
                          lost_beats[group], path_cycle[group], path_budget[group]));
        end else begin
          $display("NOTE  port %0d: %s (serial %0d, %0d beats) taken by the transmit path at the link-down at cycle %0d and lost",
                   lost[i].dest, lost[i].sprint(), lost[i].serial, lost[i].beats(),
                   path_cycle[group]);
        end
      end

      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int i = 0; i < pending[port].size(); i++) begin
          if (!pending[port][i].optional) begin
            error($sformatf("port %0d: never delivered %s (serial %0d%s%s)", port,
                            pending[port][i].sprint(), pending[port][i].serial,
                            pending[port][i].note == "" ? "" : ", ", pending[port][i].note));
          end else if (unresolved(pending[port][i]) && pending[port][i].path_group < 0) begin
            error($sformatf("port %0d: %s (serial %0d) neither delivered nor completed by the switch (serial %0d owed at port %0d)",
                            port, pending[port][i].sprint(), pending[port][i].serial,
                            pending[port][i].alternative.serial, pending[port][i].alternative.dest));
          end
        end
      end
    endfunction
  endclass

  // ==========================================================================
  // Lane stream to TLP extraction
  // ==========================================================================
  class gsw_tlp_parser;
    bit        busy;
    bit        ignoring;
    dword_t    words[$];

    // Results of the beat just taken
    bit        done;
    bit        started;
    bit        good;
    bit        nullified;
    bit        bad_crc;
    seq_num_t  seq;
    dword_t    tlp_words[$];

    function new();
      busy = 1'b0;
    endfunction

    function void clear();
      busy     = 1'b0;
      ignoring = 1'b0;
      words.delete();
    endfunction

    function void take(phy_beat_t beat);
      int                first_lane;
      int                last_lane;
      logic [31:0]       crc;
      gsw_tb_pkg::dw_q_t covered;
      done    = 1'b0;
      started = 1'b0;
      if (!beat.valid) begin
        return;
      end
      // A start inside an open TLP drops it, and the new TLP is ignored to its end
      if (beat.tlp_start && busy) begin
        ignoring = 1'b1;
      end else if (beat.tlp_start) begin
        busy    = 1'b1;
        started = 1'b1;
        words.delete();
        seq     = beat.data[0][SEQ_W-1:0];
      end
      if (!busy) begin
        return;
      end
      if (ignoring) begin
        if (beat.tlp_end) begin
          busy     = 1'b0;
          ignoring = 1'b0;
        end
        return;
      end
      first_lane = 0;
      last_lane  = beat.tlp_end ? int'(beat.end_lane) : LANES - 1;
      for (int lane = first_lane; lane <= last_lane; lane++) begin
        if (beat.tlp_end && lane == last_lane) begin
          covered.delete();
          foreach (words[index]) covered.push_back(words[index]);
          crc       = gsw_tb_pkg::lcrc_register(covered, covered.size());
          nullified = beat.nullify;
          good      = beat.nullify ? (beat.data[lane] == crc) : (beat.data[lane] == ~crc);
          bad_crc   = !good;
        end else begin
          words.push_back(beat.data[lane]);
        end
      end
      if (beat.tlp_end) begin
        busy = 1'b0;
        done = 1'b1;
        tlp_words.delete();
        for (int i = 1; i < words.size(); i++) begin
          tlp_words.push_back(words[i]);
        end
      end
    endfunction
  endclass

  `include "gsw_model_irq.svh"

  // ==========================================================================
  // Environment: link checkers, model, scoreboard and figures
  // ==========================================================================
  class gsw_env;
    gsw_ref_model  model;
    gsw_scoreboard sb;
    gsw_irq_model  irq;
    gsw_tlp_parser rx_parser[NUM_PORTS];
    gsw_tlp_parser tx_parser[NUM_PORTS];
    seq_num_t      rx_next[NUM_PORTS];
    seq_num_t      tx_next[NUM_PORTS];
    bit            link_was_up[NUM_PORTS];
    longint        serial;
    longint        cycle;
    gsw_ref_tlp    current;
    int            errors;
    int            reports;
    bit            verbose;

    // Partner credits as advertised on the receive stream
    bit            fc_init[NUM_PORTS][NUM_VCS][NUM_CLASSES];
    bit            hdr_infinite[NUM_PORTS][NUM_VCS][NUM_CLASSES];
    bit            data_infinite[NUM_PORTS][NUM_VCS][NUM_CLASSES];
    logic [7:0]    hdr_limit[NUM_PORTS][NUM_VCS][NUM_CLASSES];
    logic [11:0]   data_limit[NUM_PORTS][NUM_VCS][NUM_CLASSES];
    logic [7:0]    hdr_consumed[NUM_PORTS][NUM_VCS][NUM_CLASSES];
    logic [11:0]   data_consumed[NUM_PORTS][NUM_VCS][NUM_CLASSES];
    int            tx_vc[NUM_PORTS];
    tlp_class_e    tx_class[NUM_PORTS];
    int            tx_data_credits[NUM_PORTS];
    bit            tx_new[NUM_PORTS];
    bit            switch_sent_init2[NUM_PORTS];
    bit            link_disable_seen[NUM_PORTS];
    bit            partner_sent_init2[NUM_PORTS];
    bit            vc1_enabled[NUM_PORTS];

    // VC1 leaving the ready state on a cleared enable. The leave is due a few cycles
    // after the write handshake of a management write, or by the first beat of the
    // completion of a configuration write. From then on the PHY may take only the TLP
    // beats that the transmit path held, and a VC1 TLP may start only among them.
    localparam int VC1_LEAVE_LAG = 8;
    bit            vc1_leaving[NUM_PORTS];
    longint        vc1_left_at[NUM_PORTS];
    logic [7:0]    vc1_left_tcs[NUM_PORTS];
    int            vc1_leave_beats[NUM_PORTS];
    bit            tx_first_send[NUM_PORTS];
    logic [2:0]    tx_tc[NUM_PORTS];

    // Containment: requests routed to a contained port stay ambiguous for a while,
    // because the switch triggers a few cycles after the model
    localparam int CONTAIN_SETTLE = 100;
    longint        contained_cycle[NUM_PORTS];
    bit            disable_since_up[NUM_PORTS];

    // DL_Active as the link shows it; containment leaves it set until link_disable_o
    // rises, because the switch contains a port a few cycles after the model
    bit            dl_active[NUM_PORTS];
    bit            loose;

    // Port states when the TLP now being received started; a TLP may be routed by them
    bit            active_at_start[NUM_PORTS][NUM_PORTS];

    // A TLP whose last beat came this many cycles or more before a release was taken,
    // or before LinkUp fell, is routed before it
    localparam int ROUTED_LEAD = 48;

    // Cycles of the last write and read handshakes of the management slave
    longint        axi_write_taken;
    longint        axi_write_answered;
    longint        axi_read_taken;

    // First beat of the TLP being received on each port
    longint        rx_start_cycle[NUM_PORTS];

    // DL state of each port inside the switch, from the testbench probe
    dl_state_e     switch_dl[NUM_PORTS];
    longint        switch_active_cycle[NUM_PORTS];

    // Replays seen on the transmit stream. A replay that starts within NAK_REPLAY_WINDOW
    // cycles of an accepted Nak is taken as that Nak's replay, and any other as a replay
    // timer expiry. The window lies below the smallest replay timer limit that a test
    // sets (150 cycles).
    localparam int NAK_REPLAY_WINDOW = 100;
    bit            nak_seen[NUM_PORTS];
    longint        nak_cycle[NUM_PORTS];
    bit            tx_resending[NUM_PORTS];
    seq_num_t      last_resend_seq[NUM_PORTS];
    longint        tx_start_cycle[NUM_PORTS];
    int            timer_replays[NUM_PORTS];
    int            nak_replays[NUM_PORTS];

    // Headers of TLPs that a partner sends beyond the switch's advertisement
    dword_t        overflow_headers[NUM_PORTS][$];

    // Accepted and delivered TLPs for the tests
    gsw_ref_tlp        ingress_log[NUM_PORTS][$];
    gsw_ref_tlp        egress_log[NUM_PORTS][$];
    bit            keep_egress;

    // Beat figures
    bit            measuring;
    longint        offered_beats[NUM_PORTS];
    longint        tlp_beats[NUM_PORTS];
    longint        tlp_dws_sent[NUM_PORTS];
    longint        tlps_sent[NUM_PORTS];
    longint        tlps_received[NUM_PORTS];
    longint        first_rx_cycle[NUM_PORTS];
    longint        first_tx_cycle[NUM_PORTS];
    bit            tx_in_tlp[NUM_PORTS];
    longint        tx_tlp_beats[NUM_PORTS];

    // Traffic counters. Each reads count_low plus up to count_open more, for the events
    // that may or may not be counted. The switch flags an event some cycles before or
    // after its beat at the PHY, so the events within CLEAR_WINDOW cycles of a
    // COUNTER_CLEAR, and the receive verdicts within FALL_WINDOW cycles before a LinkUp
    // fall, are left open as well.
    localparam int CLEAR_WINDOW = 128;
    localparam int FALL_WINDOW  = 16;
    port_counts_t  count_low;
    longint        count_open[NUM_PORTS][NUM_PORT_COUNTS];
    count_event_t  count_recent[NUM_PORTS][$];
    longint        count_clear_cycle;
    dword_t        tx_cut_words[$];

    function new();
      model = new();
      sb    = new();
      irq   = new(model, sb);
      for (int port = 0; port < NUM_PORTS; port++) begin
        rx_parser[port] = new();
        tx_parser[port] = new();
      end
      verbose     = 1'b0;
      keep_egress = 1'b1;
      reset();
      counters_reset();
    endfunction

    function void reset();
      model.reset();
      sb.reset();
      irq.reset();
      serial  = 0;
      errors  = 0;
      reports = 0;
      loose   = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        ingress_log[port].delete();
        egress_log[port].delete();
        overflow_headers[port].delete();
        link_down(port);
        disable_since_up[port] = 1'b0;
        contained_cycle[port]  = 0;
        timer_replays[port]    = 0;
        nak_replays[port]      = 0;
        switch_dl[port]           = DL_INACTIVE;
        switch_active_cycle[port] = -1;
        vc1_leaving[port]         = 1'b0;
      end
      axi_write_taken    = -1;
      axi_write_answered = -1;
      axi_read_taken     = -1;
      clear_figures();
    endfunction

    // A write that clears VC1 Enable of a bridge whose VC1 was enabled starts the watch
    // of its port
    function bit note_vc1_leave(int bridge, bit was_enabled, logic [7:0] tcs, longint due);
      if (!was_enabled || model.bridges[bridge].vc1_enable()) begin
        return 1'b0;
      end
      vc1_leaving[bridge]     = 1'b1;
      vc1_left_at[bridge]     = due;
      vc1_left_tcs[bridge]    = tcs;
      vc1_leave_beats[bridge] = 0;
      if (verbose) $display("[MODEL] @%0d port %0d VC1 disabled, leave due at %0d", cycle, bridge, due);
      return 1'b1;
    endfunction

    function void mgmt_write(int bridge, int index, logic [3:0] byte_enable, logic [31:0] data,
                             longint taken);
      bit         was_enabled;
      logic [7:0] tcs;
      was_enabled = model.bridges[bridge].vc1_enable();
      tcs         = model.bridges[bridge].vc1_tc_map();
      model.mgmt_write(bridge, index, byte_enable, data, taken);
      void'(note_vc1_leave(bridge, was_enabled, tcs, taken + VC1_LEAVE_LAG));
    endfunction

    // Management handshakes, sampled with the streams
    function void axi_handshakes(bit write_taken, bit write_answered, bit read_taken);
      if (write_taken) axi_write_taken = cycle;
      if (write_answered) axi_write_answered = cycle;
      if (read_taken) axi_read_taken = cycle;
    endfunction

    function void error(string text);
      errors++;
      if (reports < 40) begin
        $error("[ENV] %s", text);
        reports++;
      end
    endfunction

    function int total_errors();
      return errors + sb.errors;
    endfunction

    function void clear_figures();
      measuring = 1'b0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        offered_beats[port]  = 0;
        tlp_beats[port]      = 0;
        tlp_dws_sent[port]   = 0;
        tlps_sent[port]      = 0;
        tlps_received[port]  = 0;
        first_rx_cycle[port] = -1;
        first_tx_cycle[port] = -1;
        tx_tlp_beats[port]   = 0;
      end
    endfunction

    // Nothing routed to a port well before its link fell can leave any more: the port
    // stays in DL_Inactive until the buffer slice holds none of it.
    function void port_went_down(int port);
      flush_port(port, 1'b1);
      if (model.port_active[port]) irq.dl_changed(port, 1'b0);
      model.port_active[port] = 1'b0;
      if (port == UPSTREAM_PORT) begin
        model.reset_bridges(0, NUM_PORTS - 1);
      end
    endfunction

    // Everything owed at a port is dropped, or answered by the switch for a non-posted
    // request. Containment takes effect a few cycles after the model sees its trigger,
    // so until the link falls a flushed TLP may still leave in place of its completion.
    function void flush_port(int port, bit link_fell);
      gsw_ref_tlp cpl;
      int         cut_index;
      int         group;
      cut_index = link_fell ? tlp_being_sent(port) : -1;
      group     = link_fell ? sb.open_path(port, PATH_BEATS - beats_unsent(port, cut_index)) : -1;
      for (int i = 0; i < sb.pending[port].size(); i++) begin
        gsw_ref_tlp owed;
        owed = sb.pending[port][i];
        if (link_fell && i != cut_index && !owed.forbidden &&
            (owed.flushed_epoch < 0 || owed.flushed_epoch == sb.epoch[port])) begin
          owed.path_group = group;
        end
        if (link_fell && !owed.forbidden &&
            (i == cut_index || owed.routed_cycle + ROUTED_LEAD <= cycle)) begin
          owed.forbidden = 1'b1;
          owed.note      = "routed before the LinkUp fall";
        end
        if (i == cut_index) begin
          owed.cut = 1'b1;
          if (owed.alternative != null) begin
            owed.alternative.alternative = null;
            owed.alternative             = null;
          end
          if (verbose) $display("[MODEL] port %0d: %s (serial %0d) cut by the link-down", port,
                                owed.sprint(), owed.serial);
        end
        if (i == cut_index && !owed.optional && owed.src != SRC_INTERNAL && !owed.is_posted() &&
            !owed.is_cpl()) begin
          cpl = model.flush_completion(owed.src, owed, port);
          expect_switch_tlp(owed.src, cpl, 1'b1);
        end else if (!owed.optional && owed.src != SRC_INTERNAL && !owed.is_posted() && !owed.is_cpl()) begin
          cpl = model.flush_completion(owed.src, owed, port);
          expect_switch_tlp(owed.src, cpl, 1'b0);
          pair(owed, cpl);
        end
      end
      sb.release_port(port, link_fell ? cycle - ROUTED_LEAD : -1);
      if (link_fell) begin
        sb.open_path_drops(port, group);
      end
    endfunction

    // Beats of the TLP on the link that the PHY had not taken when the link fell
    function int beats_unsent(int port, int cut_index);
      int taken;
      if (cut_index < 0) begin
        return 0;
      end
      taken = (tx_parser[port].words.size() + int'(LANES) - 1) / int'(LANES);
      return sb.pending[port][cut_index].beats() > taken ?
             sb.pending[port][cut_index].beats() - taken : 0;
    endfunction

    // The owed TLP whose first beats were on the link when it fell. It is discarded with
    // the replay store, and its completion and its count are left open.
    function int tlp_being_sent(int port);
      gsw_ref_tlp partial;
      if (!tx_parser[port].busy || tx_parser[port].words.size() < 4) begin
        return -1;
      end
      partial = new();
      for (int i = 1; i < tx_parser[port].words.size(); i++) begin
        partial.dws.push_back(tx_parser[port].words[i]);
      end
      for (int i = 0; i < sb.pending[port].size(); i++) begin
        gsw_ref_tlp owed;
        bit         same;
        owed = sb.pending[port][i];
        same = !owed.forbidden && owed.dws.size() >= partial.hdr_dws() &&
               partial.dws.size() >= partial.hdr_dws();
        for (int word = 0; same && word < partial.hdr_dws(); word++) begin
          same = ((owed.dws[word] ^ partial.dws[word]) & owed.mask[word]) == 0;
        end
        if (same) begin
          return i;
        end
      end
      return -1;
    endfunction

    // A request and the completion that the switch sends in its place: exactly one of
    // them arrives, unless the completion's own port is down
    function void pair(gsw_ref_tlp request, gsw_ref_tlp answer);
      request.optional = 1'b1;
      if (answer.optional) begin
        return;
      end
      answer.optional     = 1'b1;
      request.alternative = answer;
      answer.alternative  = request;
    endfunction

    // DPC has triggered on a port, so its queues are flushed and its link held down
    function void contain_port(int port);
      if (verbose) $display("[MODEL] port %0d contained", port);
      contained_cycle[port] = cycle;
      flush_port(port, 1'b0);
      if (model.port_active[port]) irq.dl_changed(port, 1'b0);
      model.port_active[port] = 1'b0;
    endfunction

    function bit contain_settled(int port);
      return model.contained[port] && cycle - contained_cycle[port] > CONTAIN_SETTLE;
    endfunction

    // Messages and containments raised by the last model step
    function void take_model_events();
      while (model.contain_requests.size() != 0) begin
        contain_port(model.contain_requests.pop_front());
      end
      while (model.release_requests.size() != 0) begin
        sb.hold_back(model.release_requests.pop_front(), model.release_taken.pop_front(),
                     ROUTED_LEAD);
      end
      while (model.messages.size() != 0) begin
        gsw_ref_tlp message;
        bit         merged;
        message = model.messages.pop_front();
        merged  = 1'b0;
        for (int index = 0; index < sb.pending[UPSTREAM_PORT].size(); index++) begin
          if (sb.pending[UPSTREAM_PORT][index].src == SRC_INTERNAL &&
              model.same_message(sb.pending[UPSTREAM_PORT][index], message)) begin
            merged = 1'b1;
          end
        end
        if (verbose) begin
          $display("[MODEL] error message %s%s", message.sprint(),
                   merged ? " (may merge)" : (message.optional ? " (may be absent)" : ""));
        end
        expect_switch_tlp(UPSTREAM_PORT, message, merged || message.optional);
      end
    endfunction

    function void log_tlp_error(int port, int bit_num, bit advisory, gsw_ref_tlp tlp);
      dword_t header[$];
      for (int index = 0; index < tlp.logged_dws() && index < tlp.dws.size(); index++) begin
        header.push_back(tlp.dws[index]);
      end
      model.log_error(port, 1'b1, bit_num, advisory, header);
      take_model_events();
    endfunction

    function void log_link_error(int port, bit uncorrectable, int bit_num);
      dword_t none[$];
      model.log_error(port, uncorrectable, bit_num, 1'b0, none);
      take_model_events();
    endfunction

    function void note_link_disable(int port, bit disable_now);
      if (disable_now) begin
        disable_since_up[port] = 1'b1;
      end
    endfunction

    function void link_down(int port);
      rx_parser[port].clear();
      tx_parser[port].clear();
      switch_sent_init2[port]  = 1'b0;
      partner_sent_init2[port] = 1'b0;
      rx_next[port]            = '0;
      tx_next[port]            = '0;
      tx_in_tlp[port]          = 1'b0;
      tx_tlp_beats[port]       = 0;
      tx_new[port]             = 1'b0;
      tx_first_send[port]      = 1'b0;
      nak_seen[port]           = 1'b0;
      tx_resending[port]       = 1'b0;
      link_was_up[port]        = 1'b0;
      dl_active[port]          = 1'b0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          fc_init[port][vc][cls]       = 1'b0;
          hdr_consumed[port][vc][cls]  = '0;
          data_consumed[port][vc][cls] = '0;
        end
      end
    endfunction

    // ------------------------------------------------------------------------
    // Prediction of one accepted ingress TLP
    // ------------------------------------------------------------------------
    function void predict(int src, gsw_ref_tlp tlp);
      route_t route;
      string  reason;
      string  acs_reason;
      bit     malformed;
      bit     violation;
      int     route_vc;
      gsw_ref_tlp expected;

      current        = tlp;
      tlp.src        = src;
      tlp.serial     = serial++;
      // A port that holds its link disabled is in DL_Inactive and may drop what it
      // receives before LinkUp falls
      loose          = model.contained[src] || disable_since_up[src];

      if (overflow_headers[src].size() != 0 && tlp.dws[0] == overflow_headers[src][0] &&
          tlp.dws[1] == overflow_headers[src][1]) begin
        if (verbose) $display("[MODEL] port %0d receiver overflow: %s", src, tlp.sprint());
        overflow_headers[src].delete();
        log_tlp_error(src, UNC_RX_OVERFLOW, 1'b0, tlp);
        return;
      end

      // Checks, route and VCs on the table of the first beat
      model.use_table_at(sb.ingress_start);
      tlp.ingress_vc = model.bridges[src].tc_vc(tlp.tc());
      malformed      = model.is_malformed(src, tlp, reason);
      violation      = !malformed && model.acs_violation(src, tlp, acs_reason);
      route_vc       = 0;
      if (!malformed && !violation) begin
        route = model.route(src, tlp);
        if (route.dest >= 0 && route.dest < NUM_PORTS) begin
          route_vc = model.egress_vc(route.dest, tlp.tc());
        end
      end
      model.use_live_table();

      if (malformed) begin
        model.malformed[src]++;
        if (verbose) $display("[MODEL] port %0d malformed (%s): %s", src, reason, tlp.sprint());
        log_tlp_error(src, UNC_MALFORMED, 1'b0, tlp);
        return;
      end

      if (violation) begin
        if (verbose) $display("[MODEL] port %0d %s: %s", src, acs_reason, tlp.sprint());
        log_tlp_error(src, UNC_ACS_VIOLATION, !tlp.is_posted(), tlp);
        if (tlp.is_posted()) begin
          model.acs_drops[src]++;
        end else begin
          expect_switch_tlp(src, model.abort_completion(src, tlp), 1'b0);
        end
        return;
      end

      if (verbose) begin
        $display("[MODEL] @%0d port %0d %s -> %s dest %0d %s", cycle, src, tlp.sprint(),
                 route.kind.name(), route.dest, route.reason);
      end

      // A poisoned TLP is logged at its ingress whether it is forwarded or taken by the
      // internal function, and is then not logged again as a message of the last row
      if (tlp.dw0().ep && (route.kind == ROUTE_FORWARD || route.kind == ROUTE_CONVERT ||
                           route.kind == ROUTE_INTERNAL || route.kind == ROUTE_BROADCAST)) begin
        log_tlp_error(src, UNC_POISONED, 1'b1, tlp);
      end

      unique case (route.kind)
        ROUTE_FORWARD, ROUTE_CONVERT: begin
          expected = tlp.clone();
          if (route.kind == ROUTE_CONVERT) begin
            expected.dws[0][28:24] = TYPE_CFG0;
          end
          expected.egress_vc = route_vc;
          if (contain_settled(route.dest)) begin
            expected.optional    = 1'b1;
            expected.forbidden   = 1'b1;
            expected.egress_drop = 1'b1;
            expected.note        = "egress contained";
            owe(route.dest, expected);
            if (!tlp.is_posted() && !tlp.is_cpl()) begin
              expect_switch_tlp(src, model.flush_completion(src, tlp, route.dest), 1'b0);
            end
            return;
          end
          if (!model.port_active[route.dest] || !active_at_start[src][route.dest]) begin
            expected.optional     = 1'b1;
            expected.egress_drop  = 1'b1;
            expected.note         = "egress not active";
            owe(route.dest, expected);
            if (!tlp.is_posted() && !tlp.is_cpl()) begin
              gsw_ref_tlp cpl;
              cpl = model.flush_completion(src, tlp, route.dest);
              expect_switch_tlp(src, cpl, 1'b0);
              pair(expected, cpl);
            end
            return;
          end
          owe(route.dest, expected);
        end
        ROUTE_CONFIG: begin
          bit         was_enabled;
          logic [7:0] tcs;
          gsw_ref_tlp cpl;
          was_enabled = model.bridges[route.bridge].vc1_enable();
          tcs         = model.bridges[route.bridge].vc1_tc_map();
          cpl         = model.config_access(route.bridge, tlp);
          if (note_vc1_leave(route.bridge, was_enabled, tcs, -1)) begin
            cpl.vc1_leave_port = route.bridge;
          end
          expect_switch_tlp(src, cpl, 1'b0);
          take_model_events();
        end
        ROUTE_UR: begin
          log_tlp_error(src, UNC_UNSUPPORTED, !tlp.is_posted(), tlp);
          if (tlp.is_posted()) begin
            if (!tlp.is_msg()) begin
              model.posted_ur_drops[src]++;
            end
          end else begin
            expect_switch_tlp(src, model.ur_completion(src, tlp), 1'b0);
          end
        end
        ROUTE_INTERNAL: begin
          unique case (model.message_row(src, tlp))
            MSG_ROW_ERR: begin
              model.receive_err_message(src, tlp);
              take_model_events();
            end
            MSG_ROW_INTX, MSG_ROW_PME_TO_ACK: irq.message_in(src, tlp);
            default: begin
            end
          endcase
        end
        ROUTE_BROADCAST: begin
          if (model.message_row(src, tlp) == MSG_ROW_COPY) begin
            irq.broadcast_in(tlp);
            for (int port = 1; port < NUM_PORTS; port++) begin
              if (model.port_active[port]) begin
                // Copies carry port 0 as source, so they keep the order of its posted
                // requests both ways, and later requests and completions never pass them.
                expected                = tlp.clone();
                expected.egress_vc      = model.egress_vc(port, tlp.tc());
                expected.broadcast_copy = 1'b1;
                owe(port, expected);
              end
            end
          end
        end
        ROUTE_DISCARD: begin
          model.cpl_drops[src]++;
          if (tlp.is_cpl()) begin
            log_tlp_error(src, UNC_UNEXPECTED_CPL, 1'b1, tlp);
          end
        end
        ROUTE_MALFORMED: begin
          model.malformed[src]++;
          log_tlp_error(src, UNC_MALFORMED, 1'b0, tlp);
        end
        default: begin
        end
      endcase
    endfunction

    // Everything predicted for the TLP being handled is also listed on it
    function void owe(int port, gsw_ref_tlp expected);
      if (loose) begin
        expected.optional = 1'b1;
      end
      sb.add(port, expected);
      if (current != null) begin
        current.outputs.push_back(expected);
      end
    endfunction

    function void expect_switch_tlp(int port, gsw_ref_tlp cpl, bit optional);
      cpl.src       = SRC_INTERNAL;
      cpl.serial    = serial++;
      cpl.egress_vc = model.egress_vc(port, cpl.tc());
      cpl.optional  = optional;
      if (!model.port_active[port]) begin
        cpl.optional = 1'b1;
      end
      owe(port, cpl);
    endfunction

    // ------------------------------------------------------------------------
    // Traffic counters
    // ------------------------------------------------------------------------
    function void counters_reset();
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int counter = 0; counter < NUM_PORT_COUNTS; counter++) begin
          count_low[port][counter]  = '0;
          count_open[port][counter] = 0;
        end
        count_recent[port].delete();
      end
      count_clear_cycle = -1;
    endfunction

    function void count_event(int port, int counter, longint amount, bit certain);
      count_event_t item;
      if (amount <= 0) return;
      if (count_clear_cycle >= 0 && cycle - count_clear_cycle <= CLEAR_WINDOW) certain = 1'b0;
      if (certain) count_low[port][counter] += 32'(amount);
      else count_open[port][counter] += amount;
      item.cycle   = cycle;
      item.amount  = amount;
      item.counter = counter;
      item.certain = certain;
      count_recent[port].push_back(item);
      while (cycle - count_recent[port][0].cycle > CLEAR_WINDOW) begin
        void'(count_recent[port].pop_front());
      end
    endfunction

    // COUNTER_CLEAR, at its write handshake
    function void counters_clear();
      count_clear_cycle = cycle;
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int counter = 0; counter < NUM_PORT_COUNTS; counter++) begin
          count_low[port][counter]  = '0;
          count_open[port][counter] = 0;
        end
        foreach (count_recent[port][index]) begin
          if (cycle - count_recent[port][index].cycle <= CLEAR_WINDOW) begin
            count_open[port][count_recent[port][index].counter] += count_recent[port][index].amount;
          end
          count_recent[port][index].certain = 1'b0;
        end
      end
    endfunction

    // A TLP whose end came just before a LinkUp fall still gets its verdict, and
    // whether it is counted is left open, as for a transmit TLP that the fall cut off
    function void counters_link_fell(int port);
      foreach (count_recent[port][index]) begin
        if (count_recent[port][index].certain &&
            cycle - count_recent[port][index].cycle <= FALL_WINDOW &&
            (count_recent[port][index].counter == COUNT_TLP_RX ||
             count_recent[port][index].counter == COUNT_BYTES_RX)) begin
          count_low[port][count_recent[port][index].counter] -= 32'(count_recent[port][index].amount);
          count_open[port][count_recent[port][index].counter] += count_recent[port][index].amount;
          count_recent[port][index].certain = 1'b0;
        end
      end
      if (tx_parser[port].busy) begin
        tx_cut_words = tx_parser[port].words[1:$];
        count_cut_off(port, tx_cut_words);
      end
    endfunction

    // A port receives TLPs in DL_Init and DL_Active. One that holds its link disabled,
    // or is contained, may have left them while LinkUp is still high.
    function bit rx_counted(int port);
      return dl_active[port] && !disable_since_up[port] && !model.contained[port];
    endfunction

    // Bytes that BYTES_TX adds for a whole TLP whose first words are given: prefixes,
    // header, payload and digest. Without the header the largest TLP is taken.
    localparam longint MAX_TLP_BYTES = 4 * (4 + 4 + 1024 + 1);

    function longint full_tlp_bytes(const ref dword_t words[$]);
      int     index;
      longint dws;
      index = 0;
      while (index < words.size() && words[index][31:29] == 3'b100) index++;
      if (index >= words.size()) return MAX_TLP_BYTES;
      dws = index + (words[index][29] ? 4 : 3);
      if (words[index][30]) dws += (words[index][9:0] == '0) ? 1024 : longint'(words[index][9:0]);
      if (words[index][15]) dws += 1;
      return 4 * dws;
    endfunction

    // A TLP that a hold or the loss of the link ends early may have been counted whole
    // when the data link layer took its last beat, or not at all
    function void count_cut_off(int port, const ref dword_t words[$]);
      if (verbose) $display("[MODEL] @%0d port %0d TLP seq %0d cut off, counted whole or not",
                            cycle, port, tx_parser[port].seq);
      count_event(port, COUNT_TLP_TX, 1, 1'b0);
      count_event(port, COUNT_BYTES_TX, full_tlp_bytes(words), 1'b0);
    endfunction

    function bit tx_held(int port);
      return disable_since_up[port] || model.contained[port] || switch_dl[port] != DL_ACTIVE ||
             (vc1_leaving[port] && vc1_left_at[port] >= 0 && cycle >= vc1_left_at[port] &&
              vc1_left_tcs[port][tx_tc[port]]);
    endfunction

    function void axi_write_seen(logic [15:0] address, logic [31:0] data, logic [3:0] strobe);
      if (address[15:2] == MGMT_COUNTER_CLEAR[15:2] && strobe[0] && data[0]) begin
        if (verbose) $display("[MODEL] @%0d COUNTER_CLEAR", cycle);
        counters_clear();
      end
    endfunction

    // A read over AXI between two states of the prediction, the first given and the
    // second the current one
    function void check_port_count(int port, int counter, logic [31:0] value,
                                   logic [31:0] low_before);
      logic [31:0] above;
      logic [31:0] grown;
      longint      span;
      above = value - low_before;
      grown = count_low[port][counter] - low_before;
      span  = longint'(grown) + count_open[port][counter];
      if (longint'(above) <= span) begin
        return;
      end
      if (span == 0) begin
        error($sformatf("port %0d: %s reads %0d, predicted %0d", port, count_name(counter), value,
                        low_before));
      end else begin
        error($sformatf("port %0d: %s reads %0d, predicted %0d to %0d", port, count_name(counter),
                        value, low_before, 32'(longint'(low_before) + span)));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Receive stream of port p (partner to switch)
    // ------------------------------------------------------------------------
    function void rx_beat(int port, phy_beat_t beat, bit link_up);
      gsw_ref_tlp tlp;
      int         last_tlp_lane;
      bit         framing;
      model.now        = cycle;
      sb.now           = cycle;
      sb.ingress_start = cycle;

      // VC1 enabled again initializes its flow control afresh
      if (model.bridges[port].vc1_enable() && !vc1_enabled[port]) begin
        vc1_leaving[port] = 1'b0;
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          fc_init[port][1][cls]       = 1'b0;
          hdr_consumed[port][1][cls]  = '0;
          data_consumed[port][1][cls] = '0;
        end
      end
      vc1_enabled[port] = model.bridges[port].vc1_enable();

      if (!link_up) begin
        if (link_was_up[port]) begin
          if (verbose) $display("[MODEL] @%0d port %0d LinkUp fell", cycle, port);
          if (port != UPSTREAM_PORT && !disable_since_up[port] && dl_active[port]) begin
            log_link_error(port, 1'b1, UNC_SURPRISE_DOWN);
          end
          counters_link_fell(port);
          port_went_down(port);
          link_down(port);
        end
        return;
      end
      if (!link_was_up[port]) begin
        disable_since_up[port] = 1'b0;
        sb.epoch[port]++;
      end
      link_was_up[port] = 1'b1;
      if (!beat.valid) begin
        return;
      end
      if (beat.tlp_start) begin
        partner_sent_init2[port] = 1'b1;
        note_link_state(port);
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          active_at_start[port][dest] = model.port_active[dest];
        end
      end

      // Framing: an end outside a TLP, a start inside one, or a DLLP slot on
      // its lanes makes one Receiver Error for the beat
      last_tlp_lane = -1;
      if (beat.tlp_start || rx_parser[port].busy) begin
        last_tlp_lane = beat.tlp_end ? int'(beat.end_lane) : LANES - 1;
      end
      framing = (beat.tlp_end && !beat.tlp_start && !rx_parser[port].busy) ||
                (beat.tlp_start && rx_parser[port].busy);

      // Partner credit advertisements, except in slots on TLP lanes
      for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
        if (beat.dllp_valid[slot] && 2 * slot <= last_tlp_lane) begin
          framing = 1'b1;
        end else if (beat.dllp_valid[slot]) begin
          partner_dllp(port, beat.data[2*slot], beat.data[2*slot+1]);
        end
      end

      if (framing) begin
        log_link_error(port, 1'b0, COR_RECEIVER);
      end
      rx_parser[port].take(beat);
      if (rx_parser[port].started) begin
        rx_start_cycle[port] = cycle;
      end
      if (rx_parser[port].started && measuring && first_rx_cycle[port] < 0) begin
        first_rx_cycle[port] = cycle;
      end
      if (rx_parser[port].done && !rx_parser[port].good) begin
        log_link_error(port, 1'b0, COR_BAD_TLP);
      end
      if (!rx_parser[port].done || !rx_parser[port].good || rx_parser[port].nullified) begin
        return;
      end
      if (rx_parser[port].seq != rx_next[port]) begin
        if (12'(rx_next[port] - rx_parser[port].seq) > 12'd2048) begin
          if (verbose) begin
            $display("[MODEL] @%0d port %0d seq %0d later than %0d", cycle, port,
                     rx_parser[port].seq, rx_next[port]);
          end
          log_link_error(port, 1'b0, COR_BAD_TLP);
        end
        return;
      end
      rx_next[port]++;
      count_event(port, COUNT_TLP_RX, 1, rx_counted(port));
      count_event(port, COUNT_BYTES_RX, 4 * longint'(rx_parser[port].tlp_words.size()),
                  rx_counted(port));
      if (rx_parser[port].tlp_words.size() < 3) begin
        error($sformatf("port %0d: partner TLP of %0d DWs", port,
                        rx_parser[port].tlp_words.size()));
        return;
      end
      tlp = tlp_from_dws(rx_parser[port].tlp_words);
      if (measuring) begin
        tlps_received[port]++;
      end
      tlp.start_cycle  = rx_start_cycle[port];
      tlp.routed_cycle = cycle;
      ingress_log[port].push_back(tlp);
      sb.ingress_start = rx_start_cycle[port];
      predict(port, tlp);
      sb.ingress_start = cycle;
      current          = null;
      loose            = 1'b0;
    endfunction

    function void partner_dllp(int port, dword_t body, dword_t crc_word);
      dllp_t dllp;
      int    vc;
      int    cls;
      if (crc_word[15:0] != gsw_tb_pkg::dllp_crc16(body)) begin
        log_link_error(port, 1'b0, COR_BAD_DLLP);
        return;
      end
      dllp = dllp_decode(body);
      if (dllp.kind == DLLP_KIND_NAK) begin
        nak_seen[port]  = 1'b1;
        nak_cycle[port] = cycle;
        return;
      end
      if (dllp.kind != DLLP_KIND_INITFC1 && dllp.kind != DLLP_KIND_INITFC2 &&
          dllp.kind != DLLP_KIND_UPDATEFC) begin
        return;
      end
      vc  = int'(dllp.vc);
      cls = int'(dllp.cls);
      if (vc >= NUM_VCS || cls >= NUM_CLASSES) begin
        return;
      end
      if (dllp.kind == DLLP_KIND_INITFC2) begin
        partner_sent_init2[port] = 1'b1;
        note_link_state(port);
      end
      if (dllp.kind == DLLP_KIND_UPDATEFC) begin
        // A limit that moves back or more than half the field ahead is ignored whole
        if (fc_init[port][vc][cls] &&
            (hdr_infinite[port][vc][cls] ||
             8'(dllp.hdr_fc - hdr_limit[port][vc][cls]) <= 8'd128) &&
            (data_infinite[port][vc][cls] ||
             12'(dllp.data_fc - data_limit[port][vc][cls]) <= 12'd2048)) begin
          if (!hdr_infinite[port][vc][cls]) hdr_limit[port][vc][cls] = dllp.hdr_fc;
          if (!data_infinite[port][vc][cls]) data_limit[port][vc][cls] = dllp.data_fc;
        end
        return;
      end
      if (!fc_init[port][vc][cls]) begin
        fc_init[port][vc][cls]       = 1'b1;
        hdr_infinite[port][vc][cls]  = dllp.hdr_fc == 0;
        data_infinite[port][vc][cls] = dllp.data_fc == 0;
        hdr_limit[port][vc][cls]     = dllp.hdr_fc;
        data_limit[port][vc][cls]    = dllp.data_fc;
      end
    endfunction

    // A contained port or one that holds its link disabled is not made active again by
    // what its partner still sends before LinkUp falls
    function void note_link_state(int port);
      if (switch_sent_init2[port] && partner_sent_init2[port] && !model.contained[port] &&
          !disable_since_up[port]) begin
        if (!model.port_active[port]) irq.dl_changed(port, 1'b1);
        if (verbose && !model.port_active[port]) $display("[MODEL] @%0d port %0d active", cycle, port);
        dl_active[port] = 1'b1;
        model.port_active[port] = 1'b1;
      end
    endfunction

    // The switch's own port state, sampled with the streams
    function void switch_state(int port, dl_state_e state);
      if (state != DL_ACTIVE && switch_dl[port] == DL_ACTIVE && tx_parser[port].busy) begin
        tx_cut_words = tx_parser[port].words[1:$];
        count_cut_off(port, tx_cut_words);
      end
      if (state == DL_ACTIVE && switch_dl[port] != DL_ACTIVE) begin
        switch_active_cycle[port] = cycle;
        if (verbose) $display("[MODEL] @%0d port %0d in DL_Active inside the switch", cycle, port);
      end
      switch_dl[port] = state;
    endfunction

    function bit credits_cover(int port, int vc, int cls, int data_needed);
      logic [7:0]  hdr_room;
      logic [11:0] data_room;
      if (!fc_init[port][vc][cls]) begin
        return 1'b0;
      end
      hdr_room  = hdr_limit[port][vc][cls] - (hdr_consumed[port][vc][cls] + 8'd1);
      data_room = data_limit[port][vc][cls] - (data_consumed[port][vc][cls] + 12'(data_needed));
      if (!hdr_infinite[port][vc][cls] && hdr_room > 8'd128) begin
        return 1'b0;
      end
      if (!data_infinite[port][vc][cls] && data_needed > 0 && data_room > 12'd2048) begin
        return 1'b0;
      end
      return 1'b1;
    endfunction

    // A resent TLP that does not follow the previous one in order begins a replay.
    // Without a Nak just before it, the replay timer expired, which is logged.
    function void note_resend(int port, seq_num_t seq);
      bit by_nak;
      if (tx_resending[port] && seq == last_resend_seq[port] + 12'd1) begin
        last_resend_seq[port] = seq;
        return;
      end
      tx_resending[port]    = 1'b1;
      last_resend_seq[port] = seq;
      by_nak = nak_seen[port] && nak_cycle[port] <= tx_start_cycle[port] &&
               tx_start_cycle[port] - nak_cycle[port] <= NAK_REPLAY_WINDOW;
      if (verbose) begin
        $display("[MODEL] @%0d port %0d replay from seq %0d on %s", cycle, port, seq,
                 by_nak ? "a Nak" : "the replay timer");
      end
      if (by_nak) begin
        nak_replays[port]++;
        nak_seen[port] = 1'b0;
        return;
      end
      timer_replays[port]++;
      log_link_error(port, 1'b0, COR_REPLAY_TIMEOUT);
    endfunction

    // Once VC1 has left the ready state, a first send of a TLP of a TC that VC1 carried
    // must start among the TLP beats that the transmit path held, and one that has a
    // beat after them must end nullified
    function bit vc1_gone(int port);
      return vc1_leaving[port] && vc1_left_at[port] >= 0 && cycle >= vc1_left_at[port] &&
             tx_first_send[port] && vc1_left_tcs[port][tx_tc[port]];
    endfunction

    function void check_vc1_start(int port, phy_beat_t beat);
      gsw_ref_tlp header_only;
      header_only = new();
      header_only.dws.push_back(beat.data[1]);
      tx_tc[port]         = header_only.tc();
      tx_first_send[port] = tx_parser[port].seq == tx_next[port];
      if (!vc1_gone(port)) begin
        return;
      end
      if (vc1_leave_beats[port] > PATH_BEATS) begin
        error($sformatf("port %0d: VC1 TLP seq %0d started in TLP beat %0d after VC1 left the ready state at cycle %0d",
                        port, tx_parser[port].seq, vc1_leave_beats[port], vc1_left_at[port]));
      end
    endfunction

    // ------------------------------------------------------------------------
    // Transmit stream of port p (switch to partner)
    // ------------------------------------------------------------------------
    function void tx_beat(int port, phy_beat_t beat, bit ready, bit link_up);
      gsw_ref_tlp tlp;
      gsw_ref_tlp header_only;
      seq_num_t distance;
      bit       tlp_beat;
      bit       first_send;
      bit       held;

      // The PHY discards a beat taken while LinkUp is low, which the switch may count
      if (!link_up) begin
        if (beat.valid && ready) begin
          if (beat.tlp_start) count_event(port, COUNT_TLP_TX, 1, 1'b0);
          count_event(port, COUNT_BYTES_TX, 4 * LANES, 1'b0);
        end
        return;
      end
      if (measuring && ready) begin
        offered_beats[port]++;
      end
      if (!(beat.valid && ready)) begin
        return;
      end
      for (int slot = 0; slot < DLLP_SLOTS; slot++) begin
        if (beat.dllp_valid[slot] && beat.data[2*slot][31:24] == DLLP_INITFC2_P) begin
          switch_sent_init2[port] = 1'b1;
          note_link_state(port);
        end
      end

      // Beats count as carrying TLP bytes once their TLP has ended good
      if (measuring && (beat.tlp_start || tx_in_tlp[port])) begin
        tx_tlp_beats[port]++;
        if (first_tx_cycle[port] < 0 && beat.tlp_start) begin
          first_tx_cycle[port] = cycle;
        end
      end
      tlp_beat = beat.tlp_start || tx_in_tlp[port];
      if (beat.tlp_start) begin
        tx_in_tlp[port] = 1'b1;
      end
      if (beat.tlp_end) begin
        tx_in_tlp[port] = 1'b0;
      end

      tx_parser[port].take(beat);

      // Beats held after VC1 left. A beat that carries only the LCRC (the last DW of
      // its TLP was in lane 7) and the beats of a replay are not counted, because the
      // data link layer adds them on top of the beats that the transmit path held.
      if (vc1_leaving[port] && vc1_left_at[port] >= 0 && cycle >= vc1_left_at[port] &&
          tlp_beat && !(beat.tlp_end && !beat.tlp_start && beat.end_lane == '0) &&
          tx_parser[port].seq == tx_next[port]) begin
        vc1_leave_beats[port]++;
      end

      // Credit gate check on the first beat of a new TLP
      if (tx_parser[port].started && verbose) begin
        $display("[MODEL] @%0d port %0d sends seq %0d hdr %08h %08h %08h", cycle, port,
                 tx_parser[port].seq, beat.data[1], beat.data[2], beat.data[3]);
      end
      if (beat.tlp_start && switch_dl[port] != DL_ACTIVE) begin
        error($sformatf("port %0d: TLP start sent in %s", port, switch_dl[port].name()));
      end
      if (tx_parser[port].started) begin
        tx_start_cycle[port] = cycle;
        tx_new[port] = tx_parser[port].seq == tx_next[port];
        if (tx_new[port] && beat.data[1] != 32'h0) begin
          header_only     = new();
          header_only.dws.push_back(beat.data[1]);
          tx_class[port]        = header_only.klass();
          tx_vc[port]           = model.egress_vc(port, header_only.tc());
          tx_data_credits[port] = header_only.has_data() ?
                                  (header_only.length_dws() + 3) / 4 : 0;
          if (!credits_cover(port, tx_vc[port], int'(tx_class[port]), tx_data_credits[port])) begin
            error($sformatf("port %0d: TLP seq %0d sent beyond the partner's credit limit (VC%0d %s)",
                            port, tx_parser[port].seq, tx_vc[port], tx_class[port].name()));
          end
          hdr_consumed[port][tx_vc[port]][tx_class[port]] += 8'd1;
          data_consumed[port][tx_vc[port]][tx_class[port]] += 12'(tx_data_credits[port]);
        end
        check_vc1_start(port, beat);
      end

      if (!tx_parser[port].done) begin
        return;
      end
      if (vc1_gone(port) && !tx_parser[port].nullified && vc1_leave_beats[port] > PATH_BEATS) begin
        error($sformatf("port %0d: VC1 TLP seq %0d ended good in TLP beat %0d after VC1 left the ready state at cycle %0d",
                        port, tx_parser[port].seq, vc1_leave_beats[port], vc1_left_at[port]));
      end
      held = tx_held(port);
      tx_first_send[port] = 1'b0;
      if (tx_parser[port].good && !tx_parser[port].nullified) begin
        tlp_beats[port] += tx_tlp_beats[port];
      end
      tx_tlp_beats[port] = 0;

      // Counters of a first send. A replay and a nullified send add nothing, unless a
      // hold closed the send, which may then have been counted whole.
      first_send = tx_parser[port].seq == tx_next[port];
      if (tx_parser[port].nullified) begin
        if (first_send && held) count_cut_off(port, tx_parser[port].tlp_words);
      end else if (tx_parser[port].good && first_send) begin
        count_event(port, COUNT_TLP_TX, 1, 1'b1);
        count_event(port, COUNT_BYTES_TX, 4 * longint'(tx_parser[port].tlp_words.size()), 1'b1);
      end

      if (tx_parser[port].nullified) begin
        if (tx_new[port]) begin
          hdr_consumed[port][tx_vc[port]][tx_class[port]] -= 8'd1;
          data_consumed[port][tx_vc[port]][tx_class[port]] -= 12'(tx_data_credits[port]);
        end
        tx_new[port] = 1'b0;
        if (!tx_parser[port].good) begin
          error($sformatf("port %0d: nullified TLP seq %0d without the inverted LCRC", port,
                          tx_parser[port].seq));
        end
        return;
      end
      if (!tx_parser[port].good) begin
        error($sformatf("port %0d: switch sent TLP seq %0d with a bad LCRC", port,
                        tx_parser[port].seq));
        return;
      end
      distance = tx_next[port] - tx_parser[port].seq;
      if (tx_parser[port].seq != tx_next[port]) begin
        if (distance == 0 || distance > 12'd2048) begin
          error($sformatf("port %0d: TLP seq %0d sent while %0d was expected", port,
                          tx_parser[port].seq, tx_next[port]));
        end else begin
          note_resend(port, tx_parser[port].seq);
        end
        return;
      end
      tx_resending[port] = 1'b0;
      tx_next[port]++;
      tx_new[port] = 1'b0;
      tlp = tlp_from_dws(tx_parser[port].tlp_words);
      if (measuring) begin
        tlps_sent[port]++;
        tlp_dws_sent[port] += longint'(tlp.dws.size());
      end
      if (keep_egress) begin
        egress_log[port].push_back(tlp);
      end
      sb.observe(port, tlp);
      if (sb.last_match != null && sb.last_match.vc1_leave_port != NO_PORT &&
          vc1_leaving[sb.last_match.vc1_leave_port] &&
          vc1_left_at[sb.last_match.vc1_leave_port] < 0) begin
        vc1_left_at[sb.last_match.vc1_leave_port] = tx_start_cycle[port];
        if (verbose) $display("[MODEL] @%0d port %0d VC1 leave due at %0d", cycle,
                              sb.last_match.vc1_leave_port, tx_start_cycle[port]);
      end
    endfunction
  endclass

  // Single environment shared by the bound monitor and the tests
  gsw_env env_handle;

  function automatic gsw_env get_env();
    if (env_handle == null) begin
      env_handle = new();
    end
    return env_handle;
  endfunction

endpackage
