// ============================================================================
// gsw_fv_arb_ports.svh : connections shared by an arbiter and its properties
// ============================================================================

`ifndef GSW_FV_ARB_PORTS_SVH
`define GSW_FV_ARB_PORTS_SVH

`define GSW_FV_ARB_PORTS \
  .clk_i      (clk_i), \
  .rst_ni     (rst_ni), \
  .req_i      (req_i), \
  .advance_i  (advance_i), \
  .gnt_o      (gnt), \
  .gnt_idx_o  (gnt_idx), \
  .gnt_valid_o(gnt_valid)

`endif
