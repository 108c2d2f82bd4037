// ============================================================================
// gsw_msi.sv : message signalled interrupts of one bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_msi
  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned BRIDGE = 0
) (
  input  logic                       clk_i,
  input  logic                       rst_ni,
  input  logic                       hot_reset_i,

  // Configuration access
  input  cfg_access_t                access_i,
  output cap_rd_t                    rd_o,

  /* verilator lint_off UNUSEDSIGNAL */
  // Only Bus Master Enable, Interrupt Disable and the ID are used here.
  input  bridge_ctl_t                ctl_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic [NUM_IRQ_SOURCES-1:0] irq_i,

  // Memory write to the internal TLP source
  output msg_req_t                   req_o,
  input  logic                       ready_i,

  // The bridge's own INTx wire while MSI is disabled
  output logic                       intx_o
);

  localparam int unsigned MSI_DATA_W = 16;

  typedef struct packed {
    logic                  enable;
    logic [2:0]            mme;
    logic [29:0]           addr;
    logic [31:0]           addr_hi;
    logic [MSI_DATA_W-1:0] data;
    logic                  mask;
    logic                  pending;
  } msi_regs_t;

  msi_regs_t regs_q;
  msi_regs_t regs_d;

  // --------------------------------------------------------------------------
  // Register image
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [31:0] ctl;
    logic [31:0] addr;
    logic [31:0] addr_hi;
    logic [31:0] data;
    logic [31:0] mask;
    logic [31:0] pending;
  } msi_image_t;

  msi_image_t image;

  assign image.ctl     = {7'h0, 1'b1, 1'b1, regs_q.mme, 3'h0, regs_q.enable, 8'h00, 8'h05};
  assign image.addr    = {regs_q.addr, 2'b00};
  assign image.addr_hi = regs_q.addr_hi;
  assign image.data    = {16'h0, regs_q.data};
  assign image.mask    = {31'h0, regs_q.mask};
  assign image.pending = {31'h0, regs_q.pending};

  function automatic logic [31:0] read_dw(input cfg_addr_t addr, input msi_image_t img);
    unique case (addr)
      CFG_MSI_CTL:     return img.ctl;
      CFG_MSI_ADDR:    return img.addr;
      CFG_MSI_ADDR_HI: return img.addr_hi;
      CFG_MSI_DATA:    return img.data;
      CFG_MSI_MASK:    return img.mask;
      CFG_MSI_PENDING: return img.pending;
      default:         return '0;
    endcase
  endfunction

  assign rd_o.cfg  = read_dw(access_i.cfg_rd_addr, image);
  assign rd_o.mgmt = read_dw(access_i.mgmt_rd_addr, image);

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  // Read-only bits of each merged image are dropped on purpose.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] new_ctl;
  logic [31:0] new_addr;
  logic [31:0] new_addr_hi;
  logic [31:0] new_data;
  logic [31:0] new_mask;
  /* verilator lint_on UNUSEDSIGNAL */

  assign new_ctl     = write_dw(image.ctl, CFG_MSI_CTL, access_i);
  assign new_addr    = write_dw(image.addr, CFG_MSI_ADDR, access_i);
  assign new_addr_hi = write_dw(image.addr_hi, CFG_MSI_ADDR_HI, access_i);
  assign new_data    = write_dw(image.data, CFG_MSI_DATA, access_i);
  assign new_mask    = write_dw(image.mask, CFG_MSI_MASK, access_i);

  // --------------------------------------------------------------------------
  // Interrupt level and message trigger
  // --------------------------------------------------------------------------
  logic level;
  logic level_q;
  logic staying_enabled;
  logic wanted;
  logic allowed;
  logic slot_free;
  logic send;

  assign level     = |irq_i;
  assign slot_free = !req_o.valid || ready_i;

  // A rising level while MSI is enabled asks for a message. The Pending Bit
  // keeps that request while the level stays high and the message cannot leave.
  assign staying_enabled = new_ctl[16];
  assign wanted          = regs_q.enable && level && (regs_q.pending || !level_q);
  assign allowed         = ctl_i.bus_master && !regs_q.mask && staying_enabled && !hot_reset_i;
  assign send            = wanted && allowed && slot_free;

  always_comb begin
    regs_d         = regs_q;
    regs_d.enable  = new_ctl[16];
    regs_d.mme     = new_ctl[22:20];
    regs_d.addr    = new_addr[31:2];
    regs_d.addr_hi = new_addr_hi;
    regs_d.data    = new_data[MSI_DATA_W-1:0];
    regs_d.mask    = new_mask[0];
    regs_d.pending = wanted && !send && staying_enabled;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      regs_q  <= '0;
      level_q <= 1'b0;
    end else if (hot_reset_i) begin
      regs_q  <= '0;
      level_q <= level;
    end else begin
      regs_q  <= regs_d;
      level_q <= level;
    end
  end

  // --------------------------------------------------------------------------
  // Message
  // --------------------------------------------------------------------------
  tlp_desc_t   msg_desc;
  hdr_dw0_t    msg_dw0;
  req_dw1_t    msg_dw1;
  logic        long_addr;
  logic [31:0] payload;

  assign long_addr = regs_q.addr_hi != '0;

  // Message Data is bytes 0 and 1 of the payload, carried in wire order
  assign payload = swap_bytes({16'h0, regs_q.data});

  always_comb begin
    msg_dw0          = '0;
    msg_dw0.fmt      = long_addr ? FMT_4DW_DATA : FMT_3DW_DATA;
    msg_dw0.tlp_type = TYPE_MEM;
    msg_dw0.length   = 10'd1;

    msg_dw1              = '0;
    msg_dw1.requester_id = ctl_i.bridge_id;
    msg_dw1.first_be     = 4'hF;

    msg_desc              = '0;
    msg_desc.dws[0]       = msg_dw0;
    msg_desc.dws[1]       = msg_dw1;
    if (long_addr) begin
      msg_desc.dws[2] = regs_q.addr_hi;
      msg_desc.dws[3] = {regs_q.addr, 2'b00};
      msg_desc.dws[4] = payload;
    end else begin
      msg_desc.dws[2] = {regs_q.addr, 2'b00};
      msg_desc.dws[3] = payload;
    end
    msg_desc.dest         = dest_id_t'(UPSTREAM_PORT);
    msg_desc.cls          = CLASS_P;
    msg_desc.pay_dw       = pay_dw_t'(1);
    msg_desc.data_credits = tlp_credit_t'(1);
    msg_desc.inline_data  = 1'b1;
    msg_desc.order_id     = ctl_i.bridge_id;
  end

  // The request holds its descriptor until taken, whatever the registers do
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
    end else if (slot_free) begin
      req_o.valid <= send;
      if (send) begin
        req_o.desc <= msg_desc;
      end
    end
  end

  // --------------------------------------------------------------------------
  // INTx wire
  // --------------------------------------------------------------------------
  assign intx_o = level && !regs_q.enable && !ctl_i.int_disable;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(req_valid_known, req_o.valid)
  `GSW_ASSERT_KNOWN(intx_known, intx_o)
  `GSW_ASSERT(req_hold, req_o.valid && !ready_i |=> req_o.valid && $stable(req_o.desc))
  `GSW_ASSERT(pending_needs_level, !regs_q.pending || (regs_q.enable && level_q))
  `GSW_ASSERT(no_intx_with_msi, !(regs_q.enable && intx_o))
  `GSW_ASSERT(upstream_bridge_quiet, BRIDGE != UPSTREAM_PORT || irq_i == '0)
  `GSW_ASSERT(upstream_only, !req_o.valid || req_o.desc.dest == dest_id_t'(UPSTREAM_PORT))
  `GSW_COVER(cover_masked_pending, regs_q.pending && regs_q.mask)
  `GSW_COVER(cover_send_4dw, send && long_addr)
  `GSW_COVER(cover_send_while_busy, wanted && req_o.valid && !ready_i)

endmodule
