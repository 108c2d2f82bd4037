// ============================================================================
// gsw_cfg_space.sv : Type 1 configuration space of one bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_cfg_space
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned BRIDGE      = 0,
  parameter logic [15:0] VENDOR_ID   = DEFAULT_VENDOR_ID,
  parameter logic [15:0] DEVICE_ID   = DEFAULT_DEVICE_ID,
  parameter logic [7:0]  REVISION_ID = DEFAULT_REVISION_ID
) (
  input  logic          clk_i,
  input  logic          rst_ni,
  input  logic          hot_reset_i,

  // Writes and read addresses, the management write lands last
  input  cfg_access_t   access_i,
  output logic [31:0]   cfg_rd_data_o,
  output logic [31:0]   mgmt_rd_data_o,

  // Capabilities kept in their own units
  input  cap_rd_t       cap_rd_i,

  // Port
  input  port_status_t  port_status_i,

  // Settings
  input  logic [7:0]    internal_bus_i,
  output bridge_route_t route_o,
  output bridge_ctl_t   ctl_o,
  output logic          sec_bus_reset_o,
  output logic          link_disable_o
);

  localparam bit DOWNSTREAM = BRIDGE != UPSTREAM_PORT;

  localparam logic [3:0] PORT_TYPE   = DOWNSTREAM ? 4'h6 : 4'h5;
  localparam logic [3:0] LINK_SPEED  = 4'h4;
  localparam logic [5:0] LINK_WIDTH  = 6'd4;
  localparam logic [7:0] PORT_NUMBER = 8'(BRIDGE);

  // --------------------------------------------------------------------------
  // State
  // --------------------------------------------------------------------------
  cfg_regs_t regs_q;
  cfg_regs_t regs_d;

  logic dl_active;
  logic link_up;

  assign dl_active = port_status_i.dl_state == DL_ACTIVE;
  assign link_up   = port_status_i.link_up;

  // --------------------------------------------------------------------------
  // Register image
  // --------------------------------------------------------------------------
  // One value holds every implemented DW, so that a read follows all of them
  typedef struct packed {
    logic [31:0] id;
    logic [31:0] cmd;
    logic [31:0] class_code;
    logic [31:0] hdr_type;
    logic [31:0] bus;
    logic [31:0] mem;
    logic [31:0] pref;
    logic [31:0] pref_base_hi;
    logic [31:0] pref_limit_hi;
    logic [31:0] cap_ptr;
    logic [31:0] intr;
    logic [31:0] pcie_cap;
    logic [31:0] dev_cap;
    logic [31:0] dev_ctl;
    logic [31:0] lnk_cap;
    logic [31:0] lnk_ctl;
    logic [31:0] lnk_cap2;
    logic [31:0] lnk_ctl2;
    logic [31:0] vc_hdr;
    logic [31:0] vc_cap1;
    logic [31:0] vc0_cap;
    logic [31:0] vc0_ctl;
    logic [31:0] vc0_sts;
    logic [31:0] vc1_cap;
    logic [31:0] vc1_ctl;
    logic [31:0] vc1_sts;
  } image_t;

  image_t image;

  // Type 1 header
  assign image.id            = {DEVICE_ID, VENDOR_ID};
  assign image.cmd           = {11'h0, 1'b1, 4'h0,
                                5'h0, regs_q.int_disable, 1'b0, regs_q.cmd_serr,
                                1'b0, regs_q.cmd_parity, 3'h0,
                                regs_q.bus_master, regs_q.mem_enable, 1'b0};
  assign image.class_code    = {24'h060400, REVISION_ID};
  assign image.hdr_type      = {8'h00, 8'h01, 8'h00, regs_q.cache_line};
  assign image.bus           = {8'h00, regs_q.sub_bus, regs_q.sec_bus, regs_q.pri_bus};
  assign image.mem           = {regs_q.mem_limit, 4'h0, regs_q.mem_base, 4'h0};
  assign image.pref          = {regs_q.pref_limit, 4'h1, regs_q.pref_base, 4'h1};
  assign image.pref_base_hi  = regs_q.pref_base_hi;
  assign image.pref_limit_hi = regs_q.pref_limit_hi;
  assign image.cap_ptr       = {24'h0, PCIE_CAP_OFFSET};
  assign image.intr          = {9'h0, regs_q.sec_bus_reset, 4'h0,
                                regs_q.bctl_serr, regs_q.bctl_parity,
                                8'h01, regs_q.int_line};

  // PCI Express capability
  assign image.pcie_cap = {2'b00, 5'h0, DOWNSTREAM, PORT_TYPE, 4'h2, MSI_CAP_OFFSET, 8'h10};
  assign image.dev_cap  = {16'h0, 1'b1, 12'h0, 3'b010};
  assign image.dev_ctl  = {16'h0,
                           1'b0, regs_q.dev_mrrs, regs_q.dev_no_snoop_en, 3'h0,
                           regs_q.dev_mps, regs_q.dev_relaxed_en,
                           regs_q.dev_ur_en, regs_q.dev_fatal_en,
                           regs_q.dev_nonfatal_en, regs_q.dev_cor_en};
  assign image.lnk_cap  = {PORT_NUMBER, 3'h0, 1'b1, DOWNSTREAM, 7'h0, 2'b00, LINK_WIDTH, LINK_SPEED};
  assign image.lnk_ctl  = {2'b00, dl_active, 3'h0, (link_up ? LINK_WIDTH : 6'd0), LINK_SPEED,
                           8'h00, regs_q.extended_synch, regs_q.common_clock,
                           1'b0, regs_q.link_disable, 4'h0};
  assign image.lnk_cap2 = {24'h0, 7'b0001111, 1'b0};
  assign image.lnk_ctl2 = {28'h0, regs_q.target_speed};

  // VC capability
  assign image.vc_hdr  = {VC_NEXT_OFFSET, 4'h1, 16'h0002};
  assign image.vc_cap1 = 32'h0000_0001;
  assign image.vc0_cap = 32'h0000_0001;
  assign image.vc0_ctl = {1'b1, 4'h0, 3'd0, 16'h0, regs_q.vc0_tc_map, 1'b1};
  assign image.vc0_sts = {14'h0, !port_status_i.vc_ready[0], 1'b0, 16'h0};
  assign image.vc1_cap = 32'h0000_0001;
  assign image.vc1_ctl = {regs_q.vc1_enable, 4'h0, 3'd1, 16'h0, regs_q.vc1_tc_map, 1'b0};
  assign image.vc1_sts = {14'h0, regs_q.vc1_enable && !port_status_i.vc_ready[1], 1'b0, 16'h0};

  // --------------------------------------------------------------------------
  // Read ports
  // --------------------------------------------------------------------------
  function automatic logic [31:0] read_dw(input cfg_addr_t addr, input image_t img);
    unique case (addr)
      CFG_ID:            return img.id;
      CFG_CMD:           return img.cmd;
      CFG_CLASS:         return img.class_code;
      CFG_HDR_TYPE:      return img.hdr_type;
      CFG_BUS:           return img.bus;
      CFG_MEM:           return img.mem;
      CFG_PREF:          return img.pref;
      CFG_PREF_BASE_HI:  return img.pref_base_hi;
      CFG_PREF_LIMIT_HI: return img.pref_limit_hi;
      CFG_CAP_PTR:       return img.cap_ptr;
      CFG_INTR:          return img.intr;
      CFG_PCIE_CAP:      return img.pcie_cap;
      CFG_DEV_CAP:       return img.dev_cap;
      CFG_DEV_CTL:       return img.dev_ctl;
      CFG_LNK_CAP:       return img.lnk_cap;
      CFG_LNK_CTL:       return img.lnk_ctl;
      CFG_LNK_CAP2:      return img.lnk_cap2;
      CFG_LNK_CTL2:      return img.lnk_ctl2;
      CFG_VC_HDR:        return img.vc_hdr;
      CFG_VC_CAP1:       return img.vc_cap1;
      CFG_VC0_CAP:       return img.vc0_cap;
      CFG_VC0_CTL:       return img.vc0_ctl;
      CFG_VC0_STS:       return img.vc0_sts;
      CFG_VC1_CAP:       return img.vc1_cap;
      CFG_VC1_CTL:       return img.vc1_ctl;
      CFG_VC1_STS:       return img.vc1_sts;
      default:           return '0;
    endcase
  endfunction

  assign cfg_rd_data_o  = read_dw(access_i.cfg_rd_addr, image) | cap_rd_i.cfg;
  assign mgmt_rd_data_o = read_dw(access_i.mgmt_rd_addr, image) | cap_rd_i.mgmt;

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  // Each merged image feeds only its writable fields, and the other bits are
  // read-only and left unconnected on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] new_cmd;
  logic [31:0] new_hdr_type;
  logic [31:0] new_bus;
  logic [31:0] new_mem;
  logic [31:0] new_pref;
  logic [31:0] new_pref_base_hi;
  logic [31:0] new_pref_limit_hi;
  logic [31:0] new_intr;
  logic [31:0] new_dev_ctl;
  logic [31:0] new_lnk_ctl;
  logic [31:0] new_lnk_ctl2;
  logic [31:0] new_vc0_ctl;
  logic [31:0] new_vc1_ctl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign new_cmd           = write_dw(image.cmd, CFG_CMD, access_i);
  assign new_hdr_type      = write_dw(image.hdr_type, CFG_HDR_TYPE, access_i);
  assign new_bus           = write_dw(image.bus, CFG_BUS, access_i);
  assign new_mem           = write_dw(image.mem, CFG_MEM, access_i);
  assign new_pref          = write_dw(image.pref, CFG_PREF, access_i);
  assign new_pref_base_hi  = write_dw(image.pref_base_hi, CFG_PREF_BASE_HI, access_i);
  assign new_pref_limit_hi = write_dw(image.pref_limit_hi, CFG_PREF_LIMIT_HI, access_i);
  assign new_intr          = write_dw(image.intr, CFG_INTR, access_i);
  assign new_dev_ctl       = write_dw(image.dev_ctl, CFG_DEV_CTL, access_i);
  assign new_lnk_ctl       = write_dw(image.lnk_ctl, CFG_LNK_CTL, access_i);
  assign new_lnk_ctl2      = write_dw(image.lnk_ctl2, CFG_LNK_CTL2, access_i);
  assign new_vc0_ctl       = write_dw(image.vc0_ctl, CFG_VC0_CTL, access_i);
  assign new_vc1_ctl       = write_dw(image.vc1_ctl, CFG_VC1_CTL, access_i);

  always_comb begin
    regs_d = regs_q;

    // Type 1 header
    regs_d.mem_enable    = new_cmd[1];
    regs_d.bus_master    = new_cmd[2];
    regs_d.cmd_parity    = new_cmd[6];
    regs_d.cmd_serr      = new_cmd[8];
    regs_d.int_disable   = new_cmd[10];
    regs_d.cache_line    = new_hdr_type[7:0];
    regs_d.pri_bus       = new_bus[7:0];
    regs_d.sec_bus       = new_bus[15:8];
    regs_d.sub_bus       = new_bus[23:16];
    regs_d.mem_base      = new_mem[15:4];
    regs_d.mem_limit     = new_mem[31:20];
    regs_d.pref_base     = new_pref[15:4];
    regs_d.pref_limit    = new_pref[31:20];
    regs_d.pref_base_hi  = new_pref_base_hi;
    regs_d.pref_limit_hi = new_pref_limit_hi;
    regs_d.int_line      = new_intr[7:0];
    regs_d.bctl_parity   = new_intr[16];
    regs_d.bctl_serr     = new_intr[17];
    regs_d.sec_bus_reset = new_intr[22];

    // Device and link control
    regs_d.dev_cor_en      = new_dev_ctl[0];
    regs_d.dev_nonfatal_en = new_dev_ctl[1];
    regs_d.dev_fatal_en    = new_dev_ctl[2];
    regs_d.dev_ur_en       = new_dev_ctl[3];
    regs_d.dev_relaxed_en  = new_dev_ctl[4];
    regs_d.dev_mps         = new_dev_ctl[7:5];
    regs_d.dev_no_snoop_en = new_dev_ctl[11];
    regs_d.dev_mrrs        = new_dev_ctl[14:12];
    regs_d.link_disable    = DOWNSTREAM && new_lnk_ctl[4];
    regs_d.common_clock    = new_lnk_ctl[6];
    regs_d.extended_synch  = new_lnk_ctl[7];
    regs_d.target_speed    = new_lnk_ctl2[3:0];

    // VC resources
    regs_d.vc0_tc_map  = new_vc0_ctl[7:1];
    regs_d.vc1_tc_map  = new_vc1_ctl[7:1];
    regs_d.vc1_enable  = new_vc1_ctl[31];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q <= CFG_REGS_RESET;
    end else if (hot_reset_i) begin
      regs_q <= CFG_REGS_RESET;
    end else begin
      regs_q <= regs_d;
    end
  end

  // --------------------------------------------------------------------------
  // Outputs
  // --------------------------------------------------------------------------
  always_comb begin
    route_o                  = '0;
    route_o.pri_bus          = regs_q.pri_bus;
    route_o.sec_bus          = regs_q.sec_bus;
    route_o.sub_bus          = regs_q.sub_bus;
    route_o.mem_base         = regs_q.mem_base;
    route_o.mem_limit        = regs_q.mem_limit;
    route_o.pref_base        = {regs_q.pref_base_hi, regs_q.pref_base};
    route_o.pref_limit       = {regs_q.pref_limit_hi, regs_q.pref_limit};
    route_o.mem_enable       = regs_q.mem_enable;
    route_o.bus_master       = regs_q.bus_master;
    route_o.vc1_enable       = regs_q.vc1_enable;
    route_o.vc0_tc_map       = {regs_q.vc0_tc_map, 1'b1};
    route_o.vc1_tc_map       = {regs_q.vc1_tc_map, 1'b0};
  end

  assign sec_bus_reset_o = regs_q.sec_bus_reset;
  assign link_disable_o  = regs_q.link_disable;

  always_comb begin
    ctl_o             = '0;
    ctl_o.bus_master  = regs_q.bus_master;
    ctl_o.serr_en     = regs_q.cmd_serr;
    ctl_o.int_disable = regs_q.int_disable;
    ctl_o.bctl_serr   = regs_q.bctl_serr;
    ctl_o.cor_en      = regs_q.dev_cor_en;
    ctl_o.nonfatal_en = regs_q.dev_nonfatal_en;
    ctl_o.fatal_en    = regs_q.dev_fatal_en;
    ctl_o.ur_en       = regs_q.dev_ur_en;
    ctl_o.bridge_id   = DOWNSTREAM ? {internal_bus_i, 5'(BRIDGE - 1), 3'd0}
                                   : {regs_q.pri_bus, 5'd0, 3'd0};
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(cfg_wr_known, access_i.cfg_wr.valid)
  `GSW_ASSERT_KNOWN(mgmt_wr_known, access_i.mgmt_wr.valid)
  `GSW_ASSERT_KNOWN(route_known, route_o)
  `GSW_ASSERT(tc0_on_vc0, route_o.vc0_tc_map[0] && !route_o.vc1_tc_map[0])
  `GSW_ASSERT(upstream_never_link_disabled, DOWNSTREAM || !regs_q.link_disable)

endmodule
