// ============================================================================
// gsw_acs.sv : access control services of one downstream bridge
// ============================================================================

`include "gsw_assert.svh"

module gsw_acs
  import gsw_pkg::*;
  import gsw_ctrl_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,
  input  logic        hot_reset_i,

  // Configuration access
  input  cfg_access_t access_i,
  output cap_rd_t     rd_o,

  output acs_ctl_t    acs_o
);

  // V, B, R, C and U supported, no egress control
  localparam logic [31:0] ACS_HEADER = {DPC_OFFSET, 4'h1, 16'h000D};
  localparam logic [15:0] ACS_CAP    = 16'h001F;

  localparam int unsigned CTL_SHIFT = 16;

  acs_ctl_t ctl_q;
  acs_ctl_t ctl_d;

  // --------------------------------------------------------------------------
  // Reads
  // --------------------------------------------------------------------------
  logic [31:0] cap_ctl_dw;

  assign cap_ctl_dw = {11'h0, ctl_q.upstream_fwd, ctl_q.cpl_redirect, ctl_q.req_redirect,
                       ctl_q.trans_block, ctl_q.src_valid, ACS_CAP};

  function automatic logic [31:0] read_dw(input cfg_addr_t addr, input logic [31:0] cap_ctl);
    unique case (addr)
      CFG_ACS_HDR:     return ACS_HEADER;
      CFG_ACS_CAP_CTL: return cap_ctl;
      default:         return '0;
    endcase
  endfunction

  assign rd_o.cfg  = read_dw(access_i.cfg_rd_addr, cap_ctl_dw);
  assign rd_o.mgmt = read_dw(access_i.mgmt_rd_addr, cap_ctl_dw);

  // --------------------------------------------------------------------------
  // Writes
  // --------------------------------------------------------------------------
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the five enables of the merged image are taken.
  logic [31:0] new_cap_ctl;
  /* verilator lint_on UNUSEDSIGNAL */

  assign new_cap_ctl = write_dw(cap_ctl_dw, CFG_ACS_CAP_CTL, access_i);

  always_comb begin
    ctl_d.src_valid    = new_cap_ctl[CTL_SHIFT + 0];
    ctl_d.trans_block  = new_cap_ctl[CTL_SHIFT + 1];
    ctl_d.req_redirect = new_cap_ctl[CTL_SHIFT + 2];
    ctl_d.cpl_redirect = new_cap_ctl[CTL_SHIFT + 3];
    ctl_d.upstream_fwd = new_cap_ctl[CTL_SHIFT + 4];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctl_q <= '0;
    end else if (hot_reset_i) begin
      ctl_q <= '0;
    end else begin
      ctl_q <= ctl_d;
    end
  end

  assign acs_o = ctl_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(acs_ctl_known, acs_o)
  `GSW_COVER(acs_redirect_on, acs_o.req_redirect && acs_o.cpl_redirect)

endmodule
