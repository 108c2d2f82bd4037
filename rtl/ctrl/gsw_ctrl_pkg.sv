// ============================================================================
// gsw_ctrl_pkg.sv : control slice register layout and records
// ============================================================================

package gsw_ctrl_pkg;

  import gsw_pkg::*;

  // --------------------------------------------------------------------------
  // Identification
  // --------------------------------------------------------------------------
  localparam logic [15:0] DEFAULT_VENDOR_ID   = 16'h5357;
  localparam logic [15:0] DEFAULT_DEVICE_ID   = 16'h0808;
  localparam logic [7:0]  DEFAULT_REVISION_ID = 8'h01;

  localparam logic [31:0] MGMT_ID      = 32'h4753_5750;
  localparam logic [31:0] MGMT_VERSION = 32'h0001_0000;

  // --------------------------------------------------------------------------
  // Configuration space DW offsets
  // --------------------------------------------------------------------------
  localparam int unsigned CFG_ADDR_W = 10;

  typedef logic [CFG_ADDR_W-1:0] cfg_addr_t;

  localparam cfg_addr_t CFG_ID            = 10'h000;
  localparam cfg_addr_t CFG_CMD           = 10'h001;
  localparam cfg_addr_t CFG_CLASS         = 10'h002;
  localparam cfg_addr_t CFG_HDR_TYPE      = 10'h003;
  localparam cfg_addr_t CFG_BUS           = 10'h006;
  localparam cfg_addr_t CFG_MEM           = 10'h008;
  localparam cfg_addr_t CFG_PREF          = 10'h009;
  localparam cfg_addr_t CFG_PREF_BASE_HI  = 10'h00A;
  localparam cfg_addr_t CFG_PREF_LIMIT_HI = 10'h00B;
  localparam cfg_addr_t CFG_CAP_PTR       = 10'h00D;
  localparam cfg_addr_t CFG_INTR          = 10'h00F;
  localparam cfg_addr_t CFG_PCIE_CAP      = 10'h010;
  localparam cfg_addr_t CFG_DEV_CAP       = 10'h011;
  localparam cfg_addr_t CFG_DEV_CTL       = 10'h012;
  localparam cfg_addr_t CFG_LNK_CAP       = 10'h013;
  localparam cfg_addr_t CFG_LNK_CTL       = 10'h014;
  localparam cfg_addr_t CFG_SLOT_CAP      = 10'h015;
  localparam cfg_addr_t CFG_SLOT_CTL      = 10'h016;
  localparam cfg_addr_t CFG_LNK_CAP2      = 10'h01B;
  localparam cfg_addr_t CFG_LNK_CTL2      = 10'h01C;
  localparam cfg_addr_t CFG_MSI_CTL       = 10'h020;
  localparam cfg_addr_t CFG_MSI_ADDR      = 10'h021;
  localparam cfg_addr_t CFG_MSI_ADDR_HI   = 10'h022;
  localparam cfg_addr_t CFG_MSI_DATA      = 10'h023;
  localparam cfg_addr_t CFG_MSI_MASK      = 10'h024;
  localparam cfg_addr_t CFG_MSI_PENDING   = 10'h025;
  localparam cfg_addr_t CFG_VC_HDR        = 10'h040;
  localparam cfg_addr_t CFG_VC_CAP1       = 10'h041;
  localparam cfg_addr_t CFG_VC0_CAP       = 10'h044;
  localparam cfg_addr_t CFG_VC0_CTL       = 10'h045;
  localparam cfg_addr_t CFG_VC0_STS       = 10'h046;
  localparam cfg_addr_t CFG_VC1_CAP       = 10'h047;
  localparam cfg_addr_t CFG_VC1_CTL       = 10'h048;
  localparam cfg_addr_t CFG_VC1_STS       = 10'h049;

  // Advanced Error Reporting
  localparam cfg_addr_t CFG_AER_HDR       = 10'h050;
  localparam cfg_addr_t CFG_AER_UNC_STS   = 10'h051;
  localparam cfg_addr_t CFG_AER_UNC_MASK  = 10'h052;
  localparam cfg_addr_t CFG_AER_UNC_SEV   = 10'h053;
  localparam cfg_addr_t CFG_AER_COR_STS   = 10'h054;
  localparam cfg_addr_t CFG_AER_COR_MASK  = 10'h055;
  localparam cfg_addr_t CFG_AER_CAP_CTL   = 10'h056;
  localparam cfg_addr_t CFG_AER_HDR_LOG0  = 10'h057;
  localparam cfg_addr_t CFG_AER_HDR_LOG3  = 10'h05A;

  // Access Control Services, downstream bridges only
  localparam cfg_addr_t CFG_ACS_HDR       = 10'h060;
  localparam cfg_addr_t CFG_ACS_CAP_CTL   = 10'h061;

  // Downstream Port Containment, downstream bridges only
  localparam cfg_addr_t CFG_DPC_HDR       = 10'h068;
  localparam cfg_addr_t CFG_DPC_CAP_CTL   = 10'h069;
  localparam cfg_addr_t CFG_DPC_STS_SRC   = 10'h06A;

  // Capability placement, byte offsets
  localparam logic [7:0]  PCIE_CAP_OFFSET = 8'h40;
  localparam logic [7:0]  MSI_CAP_OFFSET  = 8'h80;
  localparam logic [11:0] AER_OFFSET      = 12'h140;
  localparam logic [11:0] VC_NEXT_OFFSET  = AER_OFFSET;
  localparam logic [11:0] ACS_OFFSET      = 12'h180;
  localparam logic [11:0] DPC_OFFSET      = 12'h1A0;

  // --------------------------------------------------------------------------
  // Configuration write from the completer or the management window
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic        valid;
    cfg_addr_t   addr;
    logic [3:0]  be;
    logic [31:0] data;
  } cfg_wr_t;

  // Both writes of a cycle and both read addresses, as every bridge unit sees them
  typedef struct packed {
    cfg_wr_t   cfg_wr;
    cfg_wr_t   mgmt_wr;
    cfg_addr_t cfg_rd_addr;
    cfg_addr_t mgmt_rd_addr;
  } cfg_access_t;

  // Read data of a capability outside the base image, zero off its addresses
  typedef struct packed {
    logic [31:0] cfg;
    logic [31:0] mgmt;
  } cap_rd_t;

  // --------------------------------------------------------------------------
  // Bridge settings used by the error, interrupt and message units
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic        bus_master;
    logic        serr_en;
    logic        int_disable;
    logic        bctl_serr;
    logic        cor_en;
    logic        nonfatal_en;
    logic        fatal_en;
    logic        ur_en;
    logic [15:0] bridge_id;
  } bridge_ctl_t;

  // --------------------------------------------------------------------------
  // Messages between the control units
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    SEV_COR      = 2'd0,
    SEV_NONFATAL = 2'd1,
    SEV_FATAL    = 2'd2
  } err_sev_e;

  // ERR_COR, ERR_NONFATAL or ERR_FATAL received on a port
  typedef struct packed {
    logic        valid;
    port_id_t    src;
    err_sev_e    severity;
    logic [15:0] requester_id;
  } err_msg_t;

  // Assert_INTx or Deassert_INTx received on a port
  typedef struct packed {
    logic       valid;
    port_id_t   src;
    logic [1:0] wire_num;
    logic       level;
  } intx_msg_t;

  // Unsupported Request of a message that the internal function refused
  typedef struct packed {
    logic             valid;
    port_id_t         src;
    logic [3:0][31:0] hdr;
  } msg_ur_t;

  // A TLP that a control unit asks the internal TLP source to send upstream
  typedef struct packed {
    logic      valid;
    tlp_desc_t desc;
  } msg_req_t;

  // Upstream requesters of the internal TLP source, one MSI writer a bridge
  localparam int unsigned UP_SRC_ERR     = 0;
  localparam int unsigned UP_SRC_PME     = 1;
  localparam int unsigned UP_SRC_INTX    = 2;
  localparam int unsigned UP_SRC_MSI0    = 3;
  localparam int unsigned NUM_UP_SOURCES = UP_SRC_MSI0 + NUM_PORTS;

  // ACS controls of one downstream bridge
  typedef struct packed {
    logic src_valid;
    logic trans_block;
    logic req_redirect;
    logic cpl_redirect;
    logic upstream_fwd;
  } acs_ctl_t;

  // Interrupt sources of one bridge, each a level
  localparam int unsigned NUM_IRQ_SOURCES = 2;
  localparam int unsigned IRQ_HOTPLUG     = 0;
  localparam int unsigned IRQ_DPC         = 1;

  // --------------------------------------------------------------------------
  // Writable state of one bridge
  // --------------------------------------------------------------------------
  typedef struct packed {
    // Command
    logic        mem_enable;
    logic        bus_master;
    logic        cmd_parity;
    logic        cmd_serr;
    logic        int_disable;
    logic [7:0]  cache_line;

    // Bus numbers and windows
    logic [7:0]  pri_bus;
    logic [7:0]  sec_bus;
    logic [7:0]  sub_bus;
    logic [11:0] mem_base;
    logic [11:0] mem_limit;
    logic [11:0] pref_base;
    logic [11:0] pref_limit;
    logic [31:0] pref_base_hi;
    logic [31:0] pref_limit_hi;

    // Interrupt line and bridge control
    logic [7:0]  int_line;
    logic        bctl_parity;
    logic        bctl_serr;
    logic        sec_bus_reset;

    // Device control
    logic        dev_cor_en;
    logic        dev_nonfatal_en;
    logic        dev_fatal_en;
    logic        dev_ur_en;
    logic        dev_relaxed_en;
    logic [2:0]  dev_mps;
    logic        dev_no_snoop_en;
    logic [2:0]  dev_mrrs;

    // Link control
    logic        link_disable;
    logic        common_clock;
    logic        extended_synch;
    logic [3:0]  target_speed;

    // VC resources, TC7..TC1
    logic [6:0]  vc0_tc_map;
    logic [6:0]  vc1_tc_map;
    logic        vc1_enable;
  } cfg_regs_t;

  localparam cfg_regs_t CFG_REGS_RESET = '{
    mem_base:        12'hFFF,
    pref_base:       12'hFFF,
    dev_relaxed_en:  1'b1,
    dev_no_snoop_en: 1'b1,
    dev_mrrs:        3'd2,
    target_speed:    4'd4,
    vc0_tc_map:      7'h7F,
    default:         '0
  };

  // --------------------------------------------------------------------------
  // Management register offsets, word index within a region
  // --------------------------------------------------------------------------
  localparam int unsigned MGMT_WORD_W = 6;

  typedef logic [MGMT_WORD_W-1:0] mgmt_word_t;

  localparam mgmt_word_t REG_ID             = 6'h00;
  localparam mgmt_word_t REG_VERSION        = 6'h01;
  localparam mgmt_word_t REG_SCRATCH        = 6'h02;
  localparam mgmt_word_t REG_LINK_SUMMARY   = 6'h03;
  localparam mgmt_word_t REG_ACKNAK_LIMIT   = 6'h04;
  localparam mgmt_word_t REG_REPLAY_LIMIT   = 6'h05;
  localparam mgmt_word_t REG_UPDATEFC_LIMIT = 6'h06;
  localparam mgmt_word_t REG_COUNTER_CLEAR  = 6'h07;
  localparam mgmt_word_t REG_INT_COUNTER0   = 6'h08;

  localparam mgmt_word_t REG_PORT_STATUS    = 6'h00;
  localparam mgmt_word_t REG_VC_ARB         = 6'h01;
  localparam mgmt_word_t REG_PORT_ARB       = 6'h02;
  localparam mgmt_word_t REG_PORT_COUNTER0  = 6'h10;

  localparam logic [15:0] DEFAULT_ACKNAK_LIMIT   = 16'd100;
  localparam logic [15:0] DEFAULT_REPLAY_LIMIT   = 16'd300;
  localparam logic [15:0] DEFAULT_UPDATEFC_LIMIT = 16'd200;
  localparam logic [3:0]  DEFAULT_WEIGHT         = 4'd1;

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  localparam int unsigned COUNTER_W     = 32;
  // Wide enough for the bytes of one TLP
  localparam int unsigned COUNTER_INC_W = gsw_cfg_pkg::TLP_BYTES_W;

  // Port counters in register order from REG_PORT_COUNTER0, with a hole at 7
  localparam int unsigned NUM_PORT_COUNTERS = 17;
  localparam int unsigned PCNT_TLP_RX      = 0;
  localparam int unsigned PCNT_TLP_TX      = 1;
  localparam int unsigned PCNT_BYTES_RX    = 2;
  localparam int unsigned PCNT_BYTES_TX    = 3;
  localparam int unsigned PCNT_NAK_RX      = 4;
  localparam int unsigned PCNT_NAK_TX      = 5;
  localparam int unsigned PCNT_REPLAY      = 6;
  localparam int unsigned PCNT_STALL0      = 8;
  localparam int unsigned PCNT_POSTED_DROP = 14;
  localparam int unsigned PCNT_CPL_DROP    = 15;
  localparam int unsigned PCNT_WRITE_WAIT  = 16;

  localparam int unsigned NUM_INT_COUNTERS  = 13;
  localparam int unsigned ICNT_CFG_CPL      = 0;
  localparam int unsigned ICNT_UR_CPL       = 1;
  localparam int unsigned ICNT_POSTED_DROP  = 2;
  localparam int unsigned ICNT_CPL_DROP     = 3;
  localparam int unsigned ICNT_MSG_BCAST    = 4;
  localparam int unsigned ICNT_MSG_INTX     = 5;
  localparam int unsigned ICNT_MSG_ERR      = 6;
  localparam int unsigned ICNT_MSG_OTHER    = 7;
  localparam int unsigned ICNT_CA_CPL       = 8;
  localparam int unsigned ICNT_MSG_DROP     = 9;
  localparam int unsigned ICNT_BCAST_DROP   = 10;
  localparam int unsigned ICNT_ERR_FWD_DROP = 11;
  localparam int unsigned ICNT_UP_DROP      = 12;

  typedef logic [COUNTER_W-1:0]     counter_t;
  typedef logic [COUNTER_INC_W-1:0] counter_inc_t;

  // Internal completer events of one cycle
  typedef struct packed {
    logic cfg_cpl;
    logic ur_cpl;
    logic posted_drop;
    logic cpl_drop;
    logic msg_bcast;
    logic msg_intx;
    logic msg_err;
    logic msg_other;
    logic err_fwd_drop;
    logic ca_cpl;
    logic msg_drop;
    logic [PORT_W-1:0] bcast_skip;
  } int_event_t;

  // --------------------------------------------------------------------------
  // Helpers
  // --------------------------------------------------------------------------
  // Byte-enabled merge of one write into a register image
  function automatic logic [31:0] merge_bytes(input logic [31:0] current,
                                              input logic [3:0]  be,
                                              input logic [31:0] data);
    logic [31:0] result;
    for (int b = 0; b < 4; b++) begin
      result[8*b+:8] = be[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return result;
  endfunction

  // One write merged into the image of one register when it names it
  function automatic logic [31:0] write_one(input logic [31:0] current,
                                            input cfg_addr_t   addr,
                                            input cfg_wr_t     wr);
    return (wr.valid && wr.addr == addr) ? merge_bytes(current, wr.be, wr.data) : current;
  endfunction

  // Both writes of a cycle merged in order, the management write last. The
  // read addresses of the bundle are left unused on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [31:0] write_dw(input logic [31:0] current,
                                           input cfg_addr_t   addr,
                                           input cfg_access_t access);
    return write_one(write_one(current, addr, access.cfg_wr), addr, access.mgmt_wr);
  endfunction

  // Bits that either write sets, for write-one-to-clear fields
  function automatic logic [31:0] ones_written(input cfg_addr_t   addr,
                                               input cfg_access_t access);
    return write_one('0, addr, access.cfg_wr) | write_one('0, addr, access.mgmt_wr);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Wire order of a DW to register order and back
  function automatic logic [31:0] swap_bytes(input logic [31:0] value);
    return {value[7:0], value[15:8], value[23:16], value[31:24]};
  endfunction

endpackage
