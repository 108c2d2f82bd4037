// ============================================================================
// gsw_tlp_gen.sv : internal TLP source queues
// ============================================================================

`include "gsw_assert.svh"

module gsw_tlp_gen
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
#(
  parameter int unsigned QUEUE_DEPTH = 4,
  localparam int unsigned DROP_W     = $clog2(NUM_PORTS * (QUEUE_DEPTH + 1) + 1)
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,

  // Completions and broadcast copies from the internal completer
  input  logic [NUM_PORTS-1:0]               push_i,
  input  tlp_desc_t                          push_desc_i,
  input  logic                               push_barrier_valid_i,
  input  order_cnt_t [NUM_PORTS-1:0]         push_barrier_i,
  output logic [NUM_PORTS-1:0]               full_o,
  output logic [NUM_PORTS-1:0]               active_o,

  // Requests to send upstream
  input  msg_req_t [NUM_UP_SOURCES-1:0]      up_req_i,
  output logic [NUM_UP_SOURCES-1:0]          up_ready_o,

  // Port state
  input  port_status_t [NUM_PORTS-1:0]       port_status_i,

  // To the egress schedulers
  output int_tx_t [NUM_PORTS-1:0]            int_tx_o,
  input  logic [NUM_PORTS-1:0]               int_tx_pop_i,

  // Entries discarded in the previous cycle
  output logic [DROP_W-1:0]                  cpl_drop_o,
  output logic [DROP_W-1:0]                  copy_drop_o,
  output logic [DROP_W-1:0]                  up_drop_o
);

  localparam int unsigned CNT_W    = $clog2(QUEUE_DEPTH + 1);
  localparam int unsigned UP_IDX_W = $clog2(NUM_UP_SOURCES);

  typedef struct packed {
    tlp_desc_t  desc;
    logic       barrier_valid;
    order_cnt_t barrier;
  } entry_t;

  logic [NUM_PORTS-1:0]            flush_q;
  logic [NUM_PORTS-1:0]            fifo_full;
  logic [NUM_PORTS-1:0]            fifo_empty;
  logic [NUM_PORTS-1:0]            fifo_pop;
  logic [NUM_PORTS-1:0][CNT_W-1:0] fifo_count;
  logic [NUM_PORTS-1:0][CNT_W-1:0] copy_count_q;
  entry_t [NUM_PORTS-1:0]          push_entry;
  entry_t [NUM_PORTS-1:0]          fifo_head;

  // Entries for a port outside DL_Active are discarded, so a completion
  // never reaches a link that retrained after its request.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q <= '1;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        flush_q[p] <= port_status_i[p].dl_state != DL_ACTIVE;
      end
    end
  end

  assign active_o = ~flush_q;

  // --------------------------------------------------------------------------
  // Completion and copy queues, one a port
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
    always_comb begin
      push_entry[p]               = '0;
      push_entry[p].desc          = push_desc_i;
      push_entry[p].desc.dest     = dest_id_t'(p);
      push_entry[p].barrier_valid = push_barrier_valid_i;
      push_entry[p].barrier       = push_barrier_i[p];
    end

    gsw_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .T    (entry_t)
    ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush_q[p]),
      .push_i (push_i[p]),
      .data_i (push_entry[p]),
      .full_o (fifo_full[p]),
      .pop_i  (fifo_pop[p]),
      .data_o (fifo_head[p]),
      .empty_o(fifo_empty[p]),
      .count_o(fifo_count[p])
    );

    assign full_o[p] = fifo_full[p] && !flush_q[p];

    // Copies queued, so that a flush can count them apart from completions
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        copy_count_q[p] <= '0;
      end else if (flush_q[p]) begin
        copy_count_q[p] <= '0;
      end else begin
        copy_count_q[p] <= copy_count_q[p]
                           + CNT_W'(push_i[p] && !fifo_full[p] && push_barrier_valid_i)
                           - CNT_W'(fifo_pop[p] && fifo_head[p].barrier_valid);
      end
    end

    `GSW_ASSERT(copy_count_bound, copy_count_q[p] <= fifo_count[p])
    `GSW_COVER(cover_full, fifo_full[p])
    `GSW_COVER(cover_flush_drop, flush_q[p] && !fifo_empty[p])
  end

  // --------------------------------------------------------------------------
  // Upstream message queue
  // --------------------------------------------------------------------------
  logic [NUM_UP_SOURCES-1:0] up_valid;
  logic [NUM_UP_SOURCES-1:0] up_gnt;
  /* verilator lint_off UNUSEDSIGNAL */
  logic [UP_IDX_W-1:0]       up_idx;  // the one-hot grant selects instead
  /* verilator lint_on UNUSEDSIGNAL */
  logic                      up_any;
  logic                      up_take;
  logic                      msg_full;
  logic                      msg_empty;
  logic                      msg_pop;
  logic [CNT_W-1:0]          msg_count;
  tlp_desc_t                 up_desc;
  tlp_desc_t                 msg_head;

  always_comb begin
    for (int i = 0; i < NUM_UP_SOURCES; i++) begin
      up_valid[i] = up_req_i[i].valid;
    end
  end

  gsw_rr_arb #(
    .N(NUM_UP_SOURCES)
  ) u_up_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (up_valid),
    .advance_i  (up_take),
    .gnt_o      (up_gnt),
    .gnt_idx_o  (up_idx),
    .gnt_valid_o(up_any)
  );

  assign up_take = up_any && !msg_full && !flush_q[UPSTREAM_PORT];

  always_comb begin
    up_desc = '0;
    for (int i = 0; i < NUM_UP_SOURCES; i++) begin
      up_desc |= up_gnt[i] ? up_req_i[i].desc : '0;
    end
    up_desc.dest = dest_id_t'(UPSTREAM_PORT);
  end

  // A down upstream link takes every request at once and drops it
  assign up_ready_o = flush_q[UPSTREAM_PORT] ? up_valid : (up_take ? up_gnt : '0);

  gsw_fifo #(
    .DEPTH(QUEUE_DEPTH),
    .T    (tlp_desc_t)
  ) u_msg_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(flush_q[UPSTREAM_PORT]),
    .push_i (up_take),
    .data_i (up_desc),
    .full_o (msg_full),
    .pop_i  (msg_pop),
    .data_o (msg_head),
    .empty_o(msg_empty),
    .count_o(msg_count)
  );

  // --------------------------------------------------------------------------
  // Egress side
  // --------------------------------------------------------------------------
  // Port 0 takes the two queues in turn. A presented TLP stays until it is
  // popped, because the scheduler may have issued it already.
  logic up_hold_q;
  logic up_sel_q;
  logic up_last_q;
  logic up_sel;

  always_comb begin
    if (up_hold_q) begin
      up_sel = up_sel_q;
    end else if (!msg_empty && !fifo_empty[UPSTREAM_PORT]) begin
      up_sel = !up_last_q;
    end else begin
      up_sel = !msg_empty;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      up_hold_q <= 1'b0;
      up_sel_q  <= 1'b0;
      up_last_q <= 1'b0;
    end else begin
      up_hold_q <= int_tx_o[UPSTREAM_PORT].valid && !int_tx_pop_i[UPSTREAM_PORT];
      up_sel_q  <= up_sel;
      if (int_tx_pop_i[UPSTREAM_PORT]) begin
        up_last_q <= up_sel;
      end
    end
  end

  assign msg_pop = int_tx_pop_i[UPSTREAM_PORT] && up_sel && !flush_q[UPSTREAM_PORT];

  always_comb begin
    for (int p = 0; p < NUM_PORTS; p++) begin
      fifo_pop[p]               = int_tx_pop_i[p] && !flush_q[p];
      int_tx_o[p]               = '0;
      int_tx_o[p].valid         = !fifo_empty[p] && !flush_q[p];
      int_tx_o[p].desc          = fifo_head[p].desc;
      int_tx_o[p].barrier_valid = fifo_head[p].barrier_valid;
      int_tx_o[p].barrier       = fifo_head[p].barrier;
    end

    fifo_pop[UPSTREAM_PORT] = int_tx_pop_i[UPSTREAM_PORT] && !up_sel && !flush_q[UPSTREAM_PORT];
    if (up_sel) begin
      int_tx_o[UPSTREAM_PORT].valid         = !msg_empty && !flush_q[UPSTREAM_PORT];
      int_tx_o[UPSTREAM_PORT].desc          = msg_head;
      int_tx_o[UPSTREAM_PORT].barrier_valid = 1'b0;
      int_tx_o[UPSTREAM_PORT].barrier       = '0;
    end
  end

  // --------------------------------------------------------------------------
  // Discard counts
  // --------------------------------------------------------------------------
  logic [DROP_W-1:0] cpl_sum;
  logic [DROP_W-1:0] copy_sum;
  logic [DROP_W-1:0] up_sum;

  always_comb begin
    cpl_sum  = '0;
    copy_sum = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (flush_q[p]) begin
        cpl_sum  += DROP_W'(fifo_count[p]) - DROP_W'(copy_count_q[p])
                    + DROP_W'(push_i[p] && !push_barrier_valid_i);
        copy_sum += DROP_W'(copy_count_q[p]) + DROP_W'(push_i[p] && push_barrier_valid_i);
      end
    end

    up_sum = '0;
    if (flush_q[UPSTREAM_PORT]) begin
      up_sum = DROP_W'(msg_count) + DROP_W'($countones(up_valid));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cpl_drop_o  <= '0;
      copy_drop_o <= '0;
      up_drop_o   <= '0;
    end else begin
      cpl_drop_o  <= cpl_sum;
      copy_drop_o <= copy_sum;
      up_drop_o   <= up_sum;
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
`ifndef SYNTHESIS
  // The scheduler may pop a TLP that it issued before it saw the flush, once
  // the flush already hides the entry. Such a pop is ignored. It can come only
  // during that flush, and only once for the entry that was presented.
  logic [NUM_PORTS-1:0] presented_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      presented_q <= '0;
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        presented_q[p] <= (int_tx_o[p].valid || (presented_q[p] && flush_q[p]))
                          && !int_tx_pop_i[p];
      end
    end
  end

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_pop_check
    `GSW_ASSERT(pop_when_valid, int_tx_pop_i[p] |->
                int_tx_o[p].valid || (flush_q[p] && presented_q[p]))
  end
`endif

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_tx_check
    `GSW_ASSERT(tx_hold, int_tx_o[p].valid && !int_tx_pop_i[p] |=>
                flush_q[p] || (int_tx_o[p].valid && $stable(int_tx_o[p].desc)
                               && $stable(int_tx_o[p].barrier_valid)
                               && $stable(int_tx_o[p].barrier)))
    `GSW_ASSERT(tx_dest, !int_tx_o[p].valid || int_tx_o[p].desc.dest == dest_id_t'(p))
  end

  for (genvar i = 0; i < NUM_UP_SOURCES; i++) begin : g_up_check
    `GSW_ASSERT_KNOWN(up_valid_known, up_req_i[i].valid)
    `GSW_ASSERT(up_req_hold, up_req_i[i].valid && !up_ready_o[i] |=>
                up_req_i[i].valid && $stable(up_req_i[i].desc))
    `GSW_ASSERT(up_ready_when_valid, !up_ready_o[i] || up_req_i[i].valid)
    `GSW_COVER(cover_up_wait, up_req_i[i].valid && !up_ready_o[i])
  end

  `GSW_ASSERT(push_has_room, (push_i & full_o) == '0)
  `GSW_ASSERT(one_up_taken, flush_q[UPSTREAM_PORT] || $onehot0(up_ready_o))
  `GSW_ASSERT(copies_downstream, !push_barrier_valid_i || !push_i[UPSTREAM_PORT])
  `GSW_COVER(cover_up_both_queues, !msg_empty && !fifo_empty[UPSTREAM_PORT])
  `GSW_COVER(cover_up_drop, flush_q[UPSTREAM_PORT] && |up_valid)

endmodule
