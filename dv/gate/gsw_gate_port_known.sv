// ============================================================================
// gsw_gate_port_known.sv : port slice control outputs known after reset
// ============================================================================

module gsw_gate_port_known
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
(
  input logic                         clk_i,
  input logic                         rst_ni,
  input phy_beat_t    [NUM_PORTS-1:0] port_tx_i,
  input logic         [NUM_PORTS-1:0] retrain_req_i,
  input logic         [NUM_PORTS-1:0] link_disable_i,
  input ing_cell_t    [NUM_PORTS-1:0] ing_cell_i,
  input ing_desc_t    [NUM_PORTS-1:0] ing_desc_i,
  input ing_end_t     [NUM_PORTS-1:0] ing_end_i,
  input logic         [NUM_PORTS-1:0] egr_ready_i,
  input egr_done_t    [NUM_PORTS-1:0] egr_done_i,
  input fc_limit_t    [NUM_PORTS-1:0] fc_limit_i,
  input port_status_t [NUM_PORTS-1:0] port_status_i,
  input port_err_t    [NUM_PORTS-1:0] port_err_i,
  input port_count_t  [NUM_PORTS-1:0] port_count_i
);

  // The header log is data and the last field of the error struct
  localparam int unsigned LOG_W = $bits(port_err_i[0].hdr_log);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic [$bits(port_err_t)-LOG_W-1:0] err_flags;

    assign err_flags = port_err_i[port] >> LOG_W;

    control_known: assert property (@(posedge clk_i) disable iff (!rst_ni)
      !$isunknown({port_tx_i[port].valid, port_tx_i[port].tlp_start, port_tx_i[port].tlp_end,
                   port_tx_i[port].nullify, port_tx_i[port].dllp_valid, retrain_req_i[port],
                   link_disable_i[port], ing_cell_i[port].valid, ing_cell_i[port].first,
                   ing_cell_i[port].last, ing_desc_i[port].valid, ing_end_i[port].valid,
                   egr_ready_i[port], egr_done_i[port], fc_limit_i[port], port_status_i[port],
                   err_flags, port_count_i[port]}))
    else $error("%m: a control output of port %0d is unknown after reset", port);
  end

endmodule

bind gsw_top gsw_gate_port_known u_gate_port_known (
  .clk_i         (clk_i),
  .rst_ni        (rst_sync_n),
  .port_tx_i     (port_tx),
  .retrain_req_i (retrain_req_o),
  .link_disable_i(link_disable_o),
  .ing_cell_i    (ing_cell),
  .ing_desc_i    (ing_desc),
  .ing_end_i     (ing_end),
  .egr_ready_i   (egr_ready),
  .egr_done_i    (egr_done),
  .fc_limit_i    (fc_limit),
  .port_status_i (port_status),
  .port_err_i    (port_err),
  .port_count_i  (port_count)
);
