// ============================================================================
// gsw_buf_pkg.sv : shared buffer internal records
// ============================================================================

package gsw_buf_pkg;

  import gsw_pkg::*;
  import gsw_core_pkg::*;

  // --------------------------------------------------------------------------
  // Sizes
  // --------------------------------------------------------------------------
  localparam int unsigned CELL_IDX_W      = 4;
  localparam int unsigned FREE_PORTS      = NUM_ENGINES + 1;
  localparam int unsigned WALK_PORT       = NUM_ENGINES;
  localparam int unsigned DRAIN_PER_CYCLE = 1;
  localparam int unsigned NUM_FREES       = NUM_PORTS * DRAIN_PER_CYCLE;
  localparam int unsigned NUM_GROUPS      = MAX_TLP_CELLS / GROUP_CELLS;
  localparam int unsigned GROUP_IDX_W     = $clog2(NUM_GROUPS);
  localparam int unsigned ROW_CNT_W       = ROW_W + 1;
  localparam int unsigned ENTRY_CNT_W     = HDR_IDX_W + 1;
  localparam int unsigned RESERVE_W       = 11;
  localparam int unsigned SHARED_W        = 13;
  localparam int unsigned FREE_GROUP_ROWS = 32;
  localparam int unsigned FREE_PREFETCH   = 3;

  typedef logic [CELL_IDX_W-1:0]                   cell_idx_t;
  typedef logic [GROUP_CELLS-1:0][CELL_ADDR_W-1:0] group_t;
  typedef logic [ROW_CNT_W-1:0]                    row_cnt_t;
  typedef logic [ENTRY_CNT_W-1:0]                  entry_cnt_t;

  // --------------------------------------------------------------------------
  // Ingress records
  // --------------------------------------------------------------------------
  typedef struct packed {
    beat_data_t data;
    logic       last;
    cell_idx_t  index;
    hdr_idx_t   idx;
  } wr_cell_t;

  typedef struct packed {
    hdr_idx_t  idx;
    logic      has_cells;
    tlp_desc_t desc;
  } desc_rec_t;

  typedef struct packed {
    hdr_idx_t idx;
    group_t   group0;
  } group0_rec_t;

  typedef struct packed {
    hdr_idx_t  idx;
    cell_cnt_t cells;
  } cells_rec_t;

  typedef struct packed {
    hdr_idx_t    idx;
    logic        has_cells;
    vc_id_t      vc;
    tlp_class_e  cls;
    tlp_credit_t data_credits;
  } entry_rec_t;

  typedef struct packed {
    hdr_idx_t    idx;
    cell_cnt_t   cells;
    vc_id_t      vc;
    tlp_class_e  cls;
    tlp_credit_t data_credits;
  } written_rec_t;

  // --------------------------------------------------------------------------
  // Between buffer blocks
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic       valid;
    cell_addr_t addr;
    group_t     next;
  } link_wr_t;

  typedef struct packed {
    logic      valid;
    hdr_idx_t  idx;
    tlp_desc_t desc;
    group_t    group0;
  } hdr_wr_t;

  // One group of a TLP's cell list, kept per entry for the drain
  typedef struct packed {
    logic                   valid;
    hdr_idx_t               idx;
    logic [GROUP_IDX_W-1:0] group;
    group_t                 cells;
  } list_wr_t;

  typedef struct packed {
    logic        valid;
    hdr_idx_t    idx;
    end_status_e status;
    cell_cnt_t   cells;
    vc_id_t      vc;
    tlp_class_e  cls;
    tlp_credit_t data_credits;
  } tlp_end_t;

  typedef struct packed {
    logic     valid;
    hdr_idx_t idx;
  } entry_free_t;

  typedef struct packed {
    logic     valid;
    port_id_t src;
    hdr_idx_t idx;
  } acct_rd_req_t;

  typedef struct packed {
    logic      valid;
    cell_cnt_t cells;
  } acct_rd_rsp_t;

  // Accounting record of an ended TLP, one per header entry
  typedef struct packed {
    cell_cnt_t   cells;
    logic        in_shared;
    logic        dead;
    vc_id_t      vc;
    tlp_class_e  cls;
    tlp_credit_t data_credits;
    logic        hdr_due;
    logic        data_due;
  } acct_rec_t;

  // --------------------------------------------------------------------------
  // Credit arithmetic
  // --------------------------------------------------------------------------
  function automatic int unsigned total_hdr_credits();
    int unsigned sum;
    sum = 0;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        sum += INIT_HDR_CREDITS[vc][cls];
      end
    end
    return sum;
  endfunction

  function automatic logic [NUM_VCS-1:0][NUM_CLASSES-1:0] finite_data_types();
    logic [NUM_VCS-1:0][NUM_CLASSES-1:0] finite;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        finite[vc][cls] = INIT_DATA_CREDITS[vc][cls] != 0;
      end
    end
    return finite;
  endfunction

  localparam logic [NUM_VCS-1:0][NUM_CLASSES-1:0] DATA_FINITE = finite_data_types();

endpackage
