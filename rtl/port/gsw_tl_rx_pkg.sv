// ============================================================================
// gsw_tl_rx_pkg.sv : ingress transaction layer records
// ============================================================================

package gsw_tl_rx_pkg;

  import gsw_pkg::*;
  import gsw_cfg_pkg::TLP_BYTES_W;

  localparam int unsigned RX_TAG_W    = 3;
  localparam int unsigned HDR_LOG_DWS = 4;

  // TLP order tag of the queues towards the core
  typedef logic [RX_TAG_W-1:0] rx_tag_t;

  // TLP content in DWs, as the byte counter takes it
  typedef logic [TLP_BYTES_W-3:0] content_dws_t;

  // Outcome of the transaction layer checks, waiting for the LCRC verdict
  typedef struct packed {
    logic        malformed;
    logic        overflow;
    logic        poisoned;
    logic        unsupported;
    logic        unexpected;
    logic        acs_violation;
    logic        early_drop;
    vc_id_t      vc;
    tlp_class_e  cls;
    len_credit_t data_credits;
    content_dws_t content_dws;
    logic [HDR_LOG_DWS-1:0][DW_BITS-1:0] hdr;
  } rx_result_t;

endpackage
