// ============================================================================
// gsw_gate_core_known.sv : core slice control outputs known after reset
// ============================================================================

module gsw_gate_core_known
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
(
  input logic                        clk_i,
  input logic                        rst_ni,
  input fc_release_t [NUM_PORTS-1:0] fc_release_i,
  input egr_xfer_t   [NUM_PORTS-1:0] egr_xfer_i,
  input logic        [NUM_PORTS-1:0] port_empty_i,
  input int_rx_t                     int_rx_i,
  input logic        [NUM_PORTS-1:0] int_tx_pop_i,
  input core_count_t [NUM_PORTS-1:0] core_count_i
);

  control_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({int_rx_i.valid, port_empty_i, int_tx_pop_i}))
  else $error("%m: a shared control output of the core is unknown after reset");

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    port_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({fc_release_i[port], egr_xfer_i[port].valid, egr_xfer_i[port].hdr,
                   egr_xfer_i[port].last, egr_xfer_i[port].nullify, core_count_i[port]}))
    else $error("%m: a control output of the core to port %0d is unknown after reset", port);
  end

endmodule

bind gsw_top gsw_gate_core_known u_gate_core_known (
  .clk_i       (clk_i),
  .rst_ni      (rst_sync_n),
  .fc_release_i(fc_release),
  .egr_xfer_i  (egr_xfer),
  .port_empty_i(port_empty),
  .int_rx_i    (int_rx),
  .int_tx_pop_i(int_tx_pop),
  .core_count_i(core_count)
);
