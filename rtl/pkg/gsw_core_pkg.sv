// ============================================================================
// gsw_core_pkg.sv : buffer and queue manager records
// ============================================================================

package gsw_core_pkg;

  import gsw_pkg::*;

  // Egress engines: eight ports and the internal drain
  localparam int unsigned NUM_ENGINES = NUM_PORTS + 1;
  localparam int unsigned CELL_CNT_W  = 5;

  // Cycles from a granted read request to its response
  localparam int unsigned BUF_RD_LATENCY = 2;

  // Broadcasts handed on by the drain and not yet settled on every port
  localparam int unsigned BCAST_SETTLE_DEPTH = 8;

  typedef logic [CELL_CNT_W-1:0] cell_cnt_t;

  // --------------------------------------------------------------------------
  // Buffer to queue manager
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic      valid;
    hdr_idx_t  idx;
    tlp_desc_t desc;
  } enq_t;

  // Ingress progress of the TLP being written by one source
  typedef struct packed {
    logic      active;
    hdr_idx_t  idx;
    cell_cnt_t cells_written;
  } ing_prog_t;

  typedef struct packed {
    logic        valid;
    hdr_idx_t    idx;
    end_status_e status;
  } ing_fin_t;

  // --------------------------------------------------------------------------
  // Engine requests, each granted or refused in the cycle it is presented
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic     valid;
    port_id_t src;
    hdr_idx_t idx;
  } hdr_rd_req_t;

  typedef struct packed {
    logic                              valid;
    tlp_desc_t                         desc;
    logic [GROUP_CELLS-1:0][CELL_ADDR_W-1:0] group0;
  } hdr_rd_rsp_t;

  typedef struct packed {
    logic       valid;
    cell_addr_t addr;
  } cell_req_t;

  typedef struct packed {
    logic                                    valid;
    logic [GROUP_CELLS-1:0][CELL_ADDR_W-1:0] next;
  } link_rd_rsp_t;

  typedef struct packed {
    logic       valid;
    beat_data_t data;
  } cell_rd_rsp_t;

  // Release of a sent or dropped TLP: its entry and the cells the engine holds
  typedef struct packed {
    logic                                      valid;
    port_id_t                                  src;
    hdr_idx_t                                  idx;
    logic [MAX_TLP_CELLS-1:0]                  cell_valid;
    logic [MAX_TLP_CELLS-1:0][CELL_ADDR_W-1:0] cells;
  } free_req_t;

  // Drop of a TLP whose cells the engine does not hold: the buffer walks its list
  typedef struct packed {
    logic     valid;
    port_id_t src;
    hdr_idx_t idx;
  } discard_req_t;

endpackage
