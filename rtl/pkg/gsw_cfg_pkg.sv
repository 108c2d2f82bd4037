// ============================================================================
// gsw_cfg_pkg.sv : route table, port settings and event records
// ============================================================================

package gsw_cfg_pkg;

  import gsw_pkg::*;

  // --------------------------------------------------------------------------
  // Route table, one entry per bridge
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [7:0]  pri_bus;
    logic [7:0]  sec_bus;
    logic [7:0]  sub_bus;
    logic [11:0] mem_base;
    logic [11:0] mem_limit;
    logic [43:0] pref_base;
    logic [43:0] pref_limit;
    logic        mem_enable;
    logic        bus_master;
    logic        acs_src_valid;
    logic        acs_req_redirect;
    logic        acs_cpl_redirect;
    logic        acs_upstream_fwd;
    logic        acs_trans_block;
    logic        vc1_enable;
    logic [7:0]  vc0_tc_map;
    logic [7:0]  vc1_tc_map;
  } bridge_route_t;

  typedef bridge_route_t [NUM_PORTS-1:0] route_table_t;

  // --------------------------------------------------------------------------
  // Per-port settings from the control slice
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [15:0] acknak_limit;
    logic [15:0] replay_limit;
    logic [15:0] updatefc_limit;
    logic        link_disable;
    logic        contained;
  } port_cfg_t;

  // Egress arbitration of one port
  typedef struct packed {
    logic                           vc_wrr;
    logic [NUM_VCS-1:0][3:0]        vc_weight;
    logic [NUM_PORTS-1:0][3:0]      port_weight;
  } arb_cfg_t;

  // --------------------------------------------------------------------------
  // Port status and events
  // --------------------------------------------------------------------------
  typedef struct packed {
    dl_state_e          dl_state;
    logic               link_up;
    logic [NUM_VCS-1:0] vc_ready;
  } port_status_t;

  typedef struct packed {
    logic             bad_tlp;
    logic             bad_dllp;
    logic             replay_timeout;
    logic             replay_rollover;
    logic             dl_protocol;
    logic             rx_overflow;
    logic             malformed;
    logic             poisoned;
    logic             unsupported;
    logic             surprise_down;
    logic             receiver_error;
    logic             fc_protocol;
    logic             acs_violation;
    logic             unexpected_cpl;
    logic             hdr_log_valid;
    logic [3:0][31:0] hdr_log;
  } port_err_t;

  // Bytes of one TLP, reported in the cycle in which the TLP is counted.
  // 13 bits hold the content of 256 beats.
  localparam int unsigned TLP_BYTES_W = 13;

  typedef logic [TLP_BYTES_W-1:0] tlp_bytes_t;

  typedef struct packed {
    logic       tlp_rx;
    logic       tlp_tx;
    tlp_bytes_t bytes_rx;
    tlp_bytes_t bytes_tx;
    logic       nak_rx;
    logic       nak_tx;
    logic       replay;
  } port_count_t;

  // Credit stall flags: PH, PD, NPH, NPD, CplH, CplD
  typedef struct packed {
    logic [5:0] credit_stall;
    logic       posted_drop;
    logic       cpl_drop;
    logic       write_wait;
  } core_count_t;

endpackage
