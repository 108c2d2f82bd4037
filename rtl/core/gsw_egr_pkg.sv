// ============================================================================
// gsw_egr_pkg.sv : queue manager and egress engine records
// ============================================================================

package gsw_egr_pkg;

  import gsw_pkg::*;
  import gsw_core_pkg::*;

  // --------------------------------------------------------------------------
  // Queue geometry of one egress engine
  // --------------------------------------------------------------------------
  localparam int unsigned NUM_SLOTS   = NUM_PORTS;
  localparam int unsigned NUM_QUEUES  = NUM_SLOTS * NUM_VCS * NUM_CLASSES;
  localparam int unsigned QUEUE_W     = $clog2(NUM_QUEUES);
  localparam int unsigned QCOUNT_W    = HDR_IDX_W + 1;
  localparam int unsigned MAX_INFLIGHT = 8;
  localparam int unsigned INFLIGHT_W  = $clog2(MAX_INFLIGHT);
  localparam int unsigned ISSUED_W    = INFLIGHT_W + 1;

  // Cycles the stream may lack its next cell before the TLP is nullified
  localparam int unsigned UNDERRUN_WAIT = 8;

  // --------------------------------------------------------------------------
  // Queue entry as seen by the scheduler
  // --------------------------------------------------------------------------
  typedef struct packed {
    hdr_idx_t    idx;
    tlp_credit_t data_credits;
    order_cnt_t  barrier;
    logic        relaxed;
    logic        id_ordered;
    logic [15:0] order_id;
  } qm_entry_t;

  localparam int unsigned QM_ENTRY_W = $bits(qm_entry_t);

  // Ordering of a queue candidate against the posted counts of its source
  // and VC. Relaxed completions and ID-ordered entries behind posted
  // requests of other IDs only are lifted.
  /* verilator lint_off UNUSEDSIGNAL */
  // The index and credits of the entry are not judged
  function automatic logic order_met(input qm_entry_t entry, input tlp_class_e cls,
                                     input order_cnt_t retired, input order_cnt_t enqueued,
                                     input logic id_uniform, input logic [15:0] id_value);
    return (cls == CLASS_P)
        || ((cls == CLASS_CPL) && entry.relaxed)
        || !barrier_unmet(entry.barrier, retired, enqueued)
        || (entry.id_ordered && id_uniform && (id_value != entry.order_id));
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  typedef struct packed {
    logic      valid;
    qm_entry_t entry;
  } qm_cand_t;

  typedef qm_cand_t [NUM_SLOTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0] qm_cand_array_t;

  // Queue of one engine named by source slot, VC and class
  typedef struct packed {
    logic       valid;
    port_id_t   src;
    vc_id_t     vc;
    tlp_class_e cls;
  } qm_sel_t;

  typedef struct packed {
    logic       valid;
    port_id_t   src;
    vc_id_t     vc;
    tlp_class_e cls;
    qm_entry_t  entry;
  } qm_rewind_t;

  // Queue number to source, VC and class, as constant tables
  typedef logic [NUM_QUEUES-1:0][PORT_W-1:0] queue_src_table_t;
  typedef logic [NUM_QUEUES-1:0][VC_W-1:0]   queue_vc_table_t;
  typedef logic [NUM_QUEUES-1:0][1:0]        queue_cls_table_t;

  function automatic queue_src_table_t build_queue_src();
    queue_src_table_t table_value;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      table_value[queue] = PORT_W'(queue / (NUM_VCS * NUM_CLASSES));
    end
    return table_value;
  endfunction

  function automatic queue_vc_table_t build_queue_vc();
    queue_vc_table_t table_value;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      table_value[queue] = VC_W'((queue / NUM_CLASSES) % NUM_VCS);
    end
    return table_value;
  endfunction

  function automatic queue_cls_table_t build_queue_cls();
    queue_cls_table_t table_value;
    for (int queue = 0; queue < NUM_QUEUES; queue++) begin
      table_value[queue] = 2'(queue % NUM_CLASSES);
    end
    return table_value;
  endfunction

  localparam queue_src_table_t QUEUE_SRC = build_queue_src();
  localparam queue_vc_table_t  QUEUE_VC  = build_queue_vc();
  localparam queue_cls_table_t QUEUE_CLS = build_queue_cls();

  // --------------------------------------------------------------------------
  // Link store access
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic      valid;
    hdr_idx_t  addr;
    qm_entry_t next;
  } link_wr_t;

  typedef struct packed {
    logic     valid;
    port_id_t src;
    hdr_idx_t addr;
  } link_fetch_t;

  // --------------------------------------------------------------------------
  // Ingress end status per header entry
  // --------------------------------------------------------------------------
  typedef struct packed {
    logic     valid;
    port_id_t src;
    hdr_idx_t idx;
  } fin_query_t;

  typedef struct packed {
    logic done;
    logic bad;
  } fin_state_t;

  // Cells a descriptor declares
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the length fields of the descriptor count here
  function automatic cell_cnt_t cells_of(input tlp_desc_t desc);
    if (desc.inline_data) begin
      return '0;
    end
    return CELL_CNT_W'((int'(desc.pay_dw) + LANES - 1) >> LANE_W);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Written count of an entry, from the progress while it names the entry and
  // from the count held for it after that
  /* verilator lint_off UNUSEDSIGNAL */
  // The active flag of the progress is not judged here
  function automatic cell_cnt_t count_of(input ing_prog_t prog, input hdr_idx_t idx,
                                         input cell_cnt_t held);
    return (prog.idx == idx) ? prog.cells_written : held;
  endfunction

  // Cell that the chase has listed and its source may have written. The chase
  // lists a cell past the progress only while the list is still open.
  function automatic logic cell_written(input ing_prog_t prog, input hdr_idx_t idx,
                                        input cell_cnt_t number);
    return (prog.idx != idx) || (prog.cells_written > number);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Candidate between the pick and the issue
  typedef struct packed {
    logic       valid;
    logic       flush;
    logic       internal;
    port_id_t   src;
    vc_id_t     vc;
    tlp_class_e cls;
    qm_entry_t  entry;
  } issue_stage_t;

  // --------------------------------------------------------------------------
  // Issued TLP record of one egress engine
  // --------------------------------------------------------------------------
  typedef logic [INFLIGHT_W-1:0] rec_ptr_t;

  typedef struct packed {
    logic       internal;
    logic       flush;
    logic       consumed;
    logic       epoch;
    port_id_t   src;
    vc_id_t     vc;
    tlp_class_e cls;
    qm_entry_t  entry;
  } egr_rec_t;

  typedef enum logic [2:0] {
    REC_ISSUED     = 3'd0,
    REC_SENT       = 3'd1,
    REC_SENT_RETRY = 3'd2,
    REC_SENT_BAD   = 3'd3,
    REC_REMOVED    = 3'd4
  } rec_state_e;

  // Header read of an issued TLP, in issue order
  typedef struct packed {
    rec_ptr_t                                rec;
    logic                                    noread;
    logic                                    skip;
    vc_id_t                                  vc;
    port_id_t                                src;
    hdr_idx_t                                idx;
    cell_cnt_t                               cells;
    tlp_desc_t                               desc;
    logic [GROUP_CELLS-1:0][CELL_ADDR_W-1:0] group0;
  } egr_ctx_t;

  // Cell read for the stream, with its address for the later free
  typedef struct packed {
    cell_addr_t addr;
    beat_data_t data;
  } egr_data_t;

  // Credits handed back to the gate
  typedef struct packed {
    logic        valid;
    logic        epoch;
    vc_id_t      vc;
    tlp_class_e  cls;
    tlp_credit_t data_credits;
  } credit_ret_t;

  // Posted removal that advances the ordering count
  typedef struct packed {
    logic     valid;
    port_id_t src;
    vc_id_t   vc;
  } posted_ret_t;

  // Non-posted request moved to the internal drain by a flush
  typedef struct packed {
    logic        valid;
    port_id_t    src;
    hdr_idx_t    idx;
    int_reason_e reason;
  } handoff_t;

endpackage
