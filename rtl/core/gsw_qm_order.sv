// ============================================================================
// gsw_qm_order.sv : posted counts for the ordering barriers
// ============================================================================

`include "gsw_assert.svh"

module gsw_qm_order
  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                                                      clk_i,
  input  logic                                                      rst_ni,

  // Enqueues per source
  input  enq_t        [NUM_PORTS-1:0]                               enq_i,
  output order_cnt_t  [NUM_PORTS-1:0]                               enq_barrier_o,

  // Posted removals per engine, and broadcast copies settled per port
  input  posted_ret_t [NUM_ENGINES-1:0]                             posted_ret_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  logic        [NUM_PORTS-1:0]                               settle_i,  // port 0 gets no copy
  /* verilator lint_on UNUSEDSIGNAL */
  output order_cnt_t                                                bcast_cnt_o,

  // Counts per source, destination and VC
  output order_cnt_t  [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]   enq_cnt_o,
  output order_cnt_t  [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]   ret_cnt_o,
  output logic        [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]   id_uniform_o,
  output logic        [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0][15:0] id_value_o
);

  // --------------------------------------------------------------------------
  // Counters
  // --------------------------------------------------------------------------
  order_cnt_t [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]        enq_cnt_q;
  order_cnt_t [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]        ret_cnt_q;
  logic       [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0]        uniform_q;
  logic       [NUM_PORTS-1:0][NUM_DESTS-1:0][NUM_VCS-1:0][15:0]  id_q;

  // Broadcasts from port 0 that will be copied downstream
  order_cnt_t bcast_enq_q;
  logic       bcast_enq;

  assign bcast_enq = enq_i[UPSTREAM_PORT].valid
                  && (enq_i[UPSTREAM_PORT].desc.dest == DEST_W'(INTERNAL_DEST))
                  && copied_broadcast(enq_i[UPSTREAM_PORT].desc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bcast_enq_q <= '0;
    end else if (bcast_enq) begin
      bcast_enq_q <= bcast_enq_q + 1'b1;
    end
  end

  // Each copy counts as a posted request of port 0 to its port on VC0, from
  // the broadcast's enqueue until it settles there. Reads and completions
  // from port 0 then wait for the copies queued before them.
  localparam int unsigned COPY_VC   = 0;
  localparam int unsigned MAX_AHEAD = HDR_ENTRIES + BCAST_SETTLE_DEPTH;

  for (genvar src = 0; src < NUM_PORTS; src++) begin : g_src
    dest_id_t enq_dest;
    vc_id_t   enq_vc;
    logic     enq_posted;

    assign enq_dest   = enq_i[src].desc.dest;
    assign enq_vc     = enq_i[src].desc.egr_vc;
    assign enq_posted = enq_i[src].valid && (enq_i[src].desc.cls == CLASS_P);

    // A posted request from port 0 records the broadcasts enqueued before it,
    // which fence it at its egress; every other request records posted ones
    if (src == UPSTREAM_PORT) begin : g_bcast_tag
      assign enq_barrier_o[src] = (enq_i[src].desc.cls == CLASS_P)
                                  ? bcast_enq_q : enq_cnt_q[src][enq_dest][enq_vc];
    end else begin : g_posted_tag
      assign enq_barrier_o[src] = enq_cnt_q[src][enq_dest][enq_vc];
    end

    for (genvar dest = 0; dest < NUM_DESTS; dest++) begin : g_dest
      for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
        logic       bump_enq;
        logic       bump_ret;
        logic       bump_copy;
        logic       bump_settle;
        order_cnt_t outstanding;

        if ((src == UPSTREAM_PORT) && (dest < NUM_PORTS) && (dest != UPSTREAM_PORT)
            && (vc == COPY_VC)) begin : g_copy
          assign bump_copy   = bcast_enq;
          assign bump_settle = settle_i[dest];
        end else begin : g_no_copy
          assign bump_copy   = 1'b0;
          assign bump_settle = 1'b0;
        end

        assign bump_enq    = (enq_posted && (enq_dest == DEST_W'(dest)) && (enq_vc == VC_W'(vc)))
                          || bump_copy;
        assign outstanding = enq_cnt_q[src][dest][vc] - ret_cnt_q[src][dest][vc];

        if (dest < NUM_ENGINES) begin : g_ret
          assign bump_ret = posted_ret_i[dest].valid
                         && (posted_ret_i[dest].src == PORT_W'(src))
                         && (posted_ret_i[dest].vc == VC_W'(vc));
        end else begin : g_no_ret
          assign bump_ret = 1'b0;
        end

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            enq_cnt_q[src][dest][vc] <= '0;
            ret_cnt_q[src][dest][vc] <= '0;
            uniform_q[src][dest][vc] <= 1'b1;
            id_q[src][dest][vc]      <= '0;
          end else begin
            if (bump_enq) begin
              enq_cnt_q[src][dest][vc] <= enq_cnt_q[src][dest][vc] + 1'b1;
              if (outstanding == '0) begin
                uniform_q[src][dest][vc] <= 1'b1;
                id_q[src][dest][vc]      <= enq_i[src].desc.order_id;
              end else if (id_q[src][dest][vc] != enq_i[src].desc.order_id) begin
                uniform_q[src][dest][vc] <= 1'b0;
              end
            end
            if (bump_ret && bump_settle) begin
              ret_cnt_q[src][dest][vc] <= ret_cnt_q[src][dest][vc] + ORDER_CNT_W'(2);
            end else if (bump_ret || bump_settle) begin
              ret_cnt_q[src][dest][vc] <= ret_cnt_q[src][dest][vc] + 1'b1;
            end
          end
        end

        // Retired never passes enqueued. A partition holds at most 256 entries,
        // and the settle table at most eight broadcasts whose copies are owed.
        `GSW_ASSERT(retire_behind_enqueue,
                    outstanding >= (ORDER_CNT_W'(bump_ret) + ORDER_CNT_W'(bump_settle)))
        `GSW_ASSERT(outstanding_in_range, outstanding <= ORDER_CNT_W'(MAX_AHEAD))
      end
    end
  end

  assign bcast_cnt_o  = bcast_enq_q;
  assign enq_cnt_o    = enq_cnt_q;
  assign ret_cnt_o    = ret_cnt_q;
  assign id_uniform_o = uniform_q;
  assign id_value_o   = id_q;

endmodule
