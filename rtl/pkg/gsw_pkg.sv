// ============================================================================
// gsw_pkg.sv : switch geometry, shared types and slice interfaces
// ============================================================================

package gsw_pkg;

  // --------------------------------------------------------------------------
  // Switch geometry
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_PORTS     = 8;
  localparam int unsigned NUM_DS_PORTS  = 7;
  localparam int unsigned UPSTREAM_PORT = 0;
  localparam int unsigned NUM_VCS       = 2;
  localparam int unsigned NUM_CLASSES   = 3;
  localparam int unsigned NUM_DESTS     = 9;
  localparam int unsigned INTERNAL_DEST = 8;

  localparam int unsigned PORT_W  = 3;
  localparam int unsigned DEST_W  = 4;
  localparam int unsigned VC_W    = 1;

  // --------------------------------------------------------------------------
  // Data path
  // --------------------------------------------------------------------------
  localparam int unsigned DW_BITS    = 32;
  localparam int unsigned LANES      = 8;
  localparam int unsigned LANE_W     = 3;
  localparam int unsigned BEAT_BITS  = LANES * DW_BITS;
  localparam int unsigned DLLP_SLOTS = 4;

  typedef logic [DW_BITS-1:0]            dword_t;
  typedef logic [LANES-1:0][DW_BITS-1:0] beat_data_t;
  typedef logic [LANE_W-1:0]             lane_t;
  typedef logic [PORT_W-1:0]             port_id_t;
  typedef logic [DEST_W-1:0]             dest_id_t;
  typedef logic [VC_W-1:0]               vc_id_t;

  // --------------------------------------------------------------------------
  // Link layer widths
  // --------------------------------------------------------------------------
  localparam int unsigned SEQ_W         = 12;
  localparam int unsigned HDR_CREDIT_W  = 8;
  localparam int unsigned DATA_CREDIT_W = 12;

  typedef logic [SEQ_W-1:0]         seq_num_t;
  typedef logic [HDR_CREDIT_W-1:0]  hdr_credit_t;
  typedef logic [DATA_CREDIT_W-1:0] data_credit_t;

  // --------------------------------------------------------------------------
  // TLP limits
  // --------------------------------------------------------------------------
  localparam int unsigned MAX_PAYLOAD_BYTES = 512;
  localparam int unsigned MAX_PAYLOAD_DW    = MAX_PAYLOAD_BYTES / 4;
  localparam int unsigned MAX_DATA_CREDITS  = MAX_PAYLOAD_BYTES / 16;
  localparam int unsigned PAY_DW_W          = 8;
  localparam int unsigned TLP_CREDIT_W      = 6;
  localparam int unsigned LEN_CREDIT_W      = 9;
  localparam int unsigned ENTRY_DWS         = 5;

  typedef logic [PAY_DW_W-1:0]     pay_dw_t;
  typedef logic [TLP_CREDIT_W-1:0] tlp_credit_t;
  typedef logic [ENTRY_DWS-1:0][DW_BITS-1:0] entry_dws_t;

  // Credits of any Length field (up to 256), charged for a TLP that fails a check
  typedef logic [LEN_CREDIT_W-1:0] len_credit_t;

  // --------------------------------------------------------------------------
  // Shared buffer geometry
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_BANKS     = 16;
  localparam int unsigned BANK_W        = 4;
  localparam int unsigned BANK_ROWS     = 512;
  localparam int unsigned ROW_W         = 9;
  localparam int unsigned NUM_CELLS     = NUM_BANKS * BANK_ROWS;
  localparam int unsigned CELL_ADDR_W   = BANK_W + ROW_W;
  localparam int unsigned GROUP_CELLS   = 4;
  localparam int unsigned MAX_TLP_CELLS = MAX_PAYLOAD_DW / LANES;
  localparam int unsigned RESERVE_CELLS = 512;
  localparam int unsigned SHARED_CELLS  = 4096;
  localparam int unsigned HDR_ENTRIES   = 256;
  localparam int unsigned HDR_IDX_W     = 8;
  localparam int unsigned ORDER_CNT_W   = 12;

  typedef struct packed {
    logic [BANK_W-1:0] bank;
    logic [ROW_W-1:0]  row;
  } cell_addr_t;

  typedef logic [HDR_IDX_W-1:0]   hdr_idx_t;
  typedef logic [ORDER_CNT_W-1:0] order_cnt_t;

  // Ordering barrier against the posted counts of its source, destination
  // and VC. The enqueue count bounds the range, so a barrier that went stale
  // while posted requests passed it is judged met once those outstanding now
  // have retired, however far the retired count has run.
  function automatic logic barrier_unmet(input order_cnt_t barrier, input order_cnt_t retired,
                                         input order_cnt_t enqueued);
    order_cnt_t ahead;
    order_cnt_t outstanding;
    ahead       = barrier - retired;
    outstanding = enqueued - retired;
    return (ahead != '0) && (ahead <= outstanding);
  endfunction

  // --------------------------------------------------------------------------
  // Traffic classes and flow control types
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    CLASS_P   = 2'd0,
    CLASS_NP  = 2'd1,
    CLASS_CPL = 2'd2
  } tlp_class_e;

  // Initial advertisement per VC and class: header, data (0 means infinite)
  localparam int unsigned INIT_HDR_CREDITS  [NUM_VCS][NUM_CLASSES] = '{
    '{64, 32, 64},
    '{16,  8, 16}
  };
  localparam int unsigned INIT_DATA_CREDITS [NUM_VCS][NUM_CLASSES] = '{
    '{512, 32, 224},
    '{ 32,  0,  32}
  };

  // --------------------------------------------------------------------------
  // PHY beat
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic                  valid;
    logic                  tlp_start;
    logic                  tlp_end;
    lane_t                 end_lane;
    logic                  nullify;
    logic [DLLP_SLOTS-1:0] dllp_valid;
    beat_data_t            data;
  } phy_beat_t;

  typedef enum logic [1:0] {
    DL_INACTIVE = 2'd0,
    DL_INIT     = 2'd1,
    DL_ACTIVE   = 2'd2
  } dl_state_e;

  // --------------------------------------------------------------------------
  // End status of a received TLP
  // --------------------------------------------------------------------------
  typedef enum logic [2:0] {
    END_GOOD      = 3'd0,
    END_MALFORMED = 3'd1,
    END_BAD       = 3'd2,
    END_NULLIFIED = 3'd3,
    END_SQUASHED  = 3'd4
  } end_status_e;

  // --------------------------------------------------------------------------
  // Port to core: ingress
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    logic       first;
    logic       last;
    beat_data_t data;
  } ing_cell_t;

  typedef struct packed {
    entry_dws_t  dws;
    dest_id_t    dest;
    vc_id_t      vc;
    vc_id_t      egr_vc;
    tlp_class_e  cls;
    pay_dw_t     pay_dw;
    tlp_credit_t data_credits;
    logic        inline_data;
    logic        relaxed;
    logic        id_ordered;
    logic [15:0] order_id;
    logic        poisoned;
    logic        acs_abort;
    // Unsupported Request that routing logged at the ingress
    logic        unsupported;
  } tlp_desc_t;

  typedef struct packed {
    logic      valid;
    tlp_desc_t desc;
  } ing_desc_t;

  typedef struct packed {
    logic        valid;
    end_status_e status;
  } ing_end_t;

  // --------------------------------------------------------------------------
  // Core to port: egress
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    logic       hdr;
    logic       last;
    logic       nullify;
    tlp_desc_t  desc;
    beat_data_t data;
  } egr_xfer_t;

  typedef struct packed {
    logic valid;
    logic nullified;
  } egr_done_t;

  // --------------------------------------------------------------------------
  // Flow control between slices
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic [NUM_VCS-1:0]                                      vc_ready;
    logic [NUM_VCS-1:0][NUM_CLASSES-1:0]                     hdr_infinite;
    logic [NUM_VCS-1:0][NUM_CLASSES-1:0]                     data_infinite;
    logic [NUM_VCS-1:0][NUM_CLASSES-1:0][HDR_CREDIT_W-1:0]   hdr_limit;
    logic [NUM_VCS-1:0][NUM_CLASSES-1:0][DATA_CREDIT_W-1:0]  data_limit;
  } fc_limit_t;

  localparam int unsigned REL_HDR_W  = 4;
  localparam int unsigned REL_DATA_W = 9;

  typedef struct packed {
    logic [NUM_VCS-1:0][NUM_CLASSES-1:0][REL_HDR_W-1:0]  hdr;
    logic [NUM_VCS-1:0][NUM_CLASSES-1:0][REL_DATA_W-1:0] data;
  } fc_release_t;

  // --------------------------------------------------------------------------
  // Core and control: internal function
  // --------------------------------------------------------------------------
  typedef enum logic [1:0] {
    INT_REQUEST = 2'd0,
    INT_FLUSHED = 2'd1,
    INT_DOWN    = 2'd2
  } int_reason_e;

  typedef struct packed {
    logic                                 valid;
    tlp_desc_t                            desc;
    port_id_t                             src;
    int_reason_e                          reason;
    logic [NUM_PORTS-1:0][ORDER_CNT_W-1:0] bcast_barrier;
  } int_rx_t;

  // copy_settle marks the cycle in which the copies of a broadcast are queued
  // (the same on every port), copy_queued whether this port received one
  typedef struct packed {
    logic       valid;
    tlp_desc_t  desc;
    logic       barrier_valid;
    order_cnt_t barrier;
    logic       copy_settle;
    logic       copy_queued;
  } int_tx_t;

  // --------------------------------------------------------------------------
  // Intra-port streams
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    logic       sop;
    logic       eop;
    lane_t      eop_lane;
    logic       nullify;
    beat_data_t data;
  } tlp_beat_t;

  typedef struct packed {
    logic        valid;
    end_status_e status;
  } tlp_verdict_t;

  typedef struct packed {
    logic        valid;
    vc_id_t      vc;
    tlp_class_e  cls;
    len_credit_t data_credits;
  } fc_charge_t;

endpackage
