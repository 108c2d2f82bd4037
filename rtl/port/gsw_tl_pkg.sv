// ============================================================================
// gsw_tl_pkg.sv : transaction layer routing records
// ============================================================================

package gsw_tl_pkg;

  import gsw_pkg::*;

  // --------------------------------------------------------------------------
  // Routing method of a parsed header
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    ROUTE_ADDR     = 3'd0,
    ROUTE_ID       = 3'd1,
    ROUTE_CFG0     = 3'd2,
    ROUTE_CFG1     = 3'd3,
    ROUTE_UP       = 3'd4,
    ROUTE_LOCAL    = 3'd5,
    ROUTE_BCAST    = 3'd6,
    ROUTE_UNSUPP   = 3'd7
  } route_kind_e;

  typedef struct packed {
    logic        valid;
    route_kind_e kind;
    logic [63:0] addr;
    logic [7:0]  bus;
    logic [4:0]  device_num;
    logic [2:0]  function_num;
    logic [7:0]  source_bus;
    logic        memory;
    logic        completion;
    logic        translated;
    logic        relaxed;
    logic [2:0]  tc;
  } route_req_t;

  typedef struct packed {
    logic     valid;
    dest_id_t dest;
    logic     convert;
    logic     unsupported;
    logic     unexpected;
    logic     acs_violation;
    vc_id_t   egr_vc;
    logic     egr_mapped;
  } route_rsp_t;

  // Error messages taken by the internal function
  localparam logic [7:0] MSG_CODE_ERR_COR      = 8'h30;
  localparam logic [7:0] MSG_CODE_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] MSG_CODE_ERR_FATAL    = 8'h33;

endpackage
