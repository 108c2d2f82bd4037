// ============================================================================
// gsw_egr_epoch.sv : entries held from before each port's mark
// ============================================================================

`include "gsw_assert.svh"

module gsw_egr_epoch
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  // Entries routed, enqueued and retired
  input  ing_desc_t    [NUM_PORTS-1:0] ing_desc_i,
  input  enq_t         [NUM_PORTS-1:0] enq_i,
  input  qm_sel_t      [NUM_PORTS-1:0] retire_i,
  input  logic         [NUM_PORTS-1:0] queues_empty_i,

  // Mark requests and internal TLPs waiting
  input  port_status_t [NUM_PORTS-1:0] port_status_i,
  input  logic         [NUM_PORTS-1:0] release_i,
  input  logic         [NUM_PORTS-1:0] int_pending_i,

  // Nothing routed to the port before its last mark is held
  output logic         [NUM_PORTS-1:0] drained_o
);

  localparam int unsigned PEND_W = 4;

  typedef logic [PEND_W-1:0]   pend_cnt_t;
  typedef logic [QCOUNT_W-1:0] queue_cnt_t;

  // ==========================================================================
  // Marks
  // ==========================================================================
  // A mark is taken when LinkUp falls or containment release is requested.
  // The request is registered before it loads the counts, because it fans out
  // to every queue of the port.
  logic [NUM_PORTS-1:0] link_up_q;
  logic [NUM_PORTS-1:0] mark_req;
  logic [NUM_PORTS-1:0] mark_q;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      mark_req[port] = (link_up_q[port] && !port_status_i[port].link_up) || release_i[port];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      link_up_q <= '0;
      mark_q    <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        link_up_q[port] <= port_status_i[port].link_up;
      end
      mark_q <= mark_req;
    end
  end

  // ==========================================================================
  // Descriptors between arrival and enqueue
  // ==========================================================================
  // Each ingress enqueues its descriptors in arrival order, so the first
  // pend_old enqueues of a source to a port are the ones held at the mark.
  pend_cnt_t [NUM_PORTS-1:0][NUM_PORTS-1:0] pend_q;
  pend_cnt_t [NUM_PORTS-1:0][NUM_PORTS-1:0] pend_old_q;
  logic      [NUM_PORTS-1:0][NUM_PORTS-1:0] arrive;
  logic      [NUM_PORTS-1:0][NUM_PORTS-1:0] leave;
  logic      [NUM_PORTS-1:0][NUM_PORTS-1:0] leave_old;
  logic      [NUM_PORTS-1:0]                pend_old_any;

  always_comb begin
    pend_old_any = '0;
    for (int src = 0; src < NUM_PORTS; src++) begin
      for (int dest = 0; dest < NUM_PORTS; dest++) begin
        arrive[src][dest]    = ing_desc_i[src].valid && (ing_desc_i[src].desc.dest == DEST_W'(dest));
        leave[src][dest]     = enq_i[src].valid && (enq_i[src].desc.dest == DEST_W'(dest));
        leave_old[src][dest] = leave[src][dest] && (pend_old_q[src][dest] != '0);
        if (pend_old_q[src][dest] != '0) begin
          pend_old_any[dest] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pend_q     <= '0;
      pend_old_q <= '0;
    end else begin
      for (int src = 0; src < NUM_PORTS; src++) begin
        for (int dest = 0; dest < NUM_PORTS; dest++) begin
          pend_cnt_t pend_next;
          pend_next         = pend_q[src][dest] + PEND_W'(arrive[src][dest])
                            - PEND_W'(leave[src][dest]);
          pend_q[src][dest] <= pend_next;
          if (mark_q[dest]) begin
            pend_old_q[src][dest] <= pend_next;
          end else begin
            pend_old_q[src][dest] <= pend_old_q[src][dest] - PEND_W'(leave_old[src][dest]);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Queued entries
  // ==========================================================================
  // Queues are first in, first out, so the first held_old retirements of a
  // queue are its entries from before the mark. Counts are kept per queue
  // because entries of different queues retire in any order.
  logic [NUM_PORTS-1:0] held_any;
  logic [NUM_PORTS-1:0] held_old_any;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0] held_nonzero;
    logic       [NUM_PORTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0] old_nonzero;

    for (genvar src = 0; src < NUM_PORTS; src++) begin : g_src
      for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
        for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_cls
          if (src == port) begin : g_self
            assign held_nonzero[src][vc][cls] = 1'b0;
            assign old_nonzero[src][vc][cls]  = 1'b0;
          end else begin : g_queue
            logic       enq;
            logic       ret;
            queue_cnt_t held_q;
            queue_cnt_t held_old_q;
            queue_cnt_t held_next;

            assign enq = leave[src][port] && (enq_i[src].desc.egr_vc == VC_W'(vc))
                      && (enq_i[src].desc.cls == tlp_class_e'(cls));
            assign ret = retire_i[port].valid && (retire_i[port].src == PORT_W'(src))
                      && (retire_i[port].vc == VC_W'(vc))
                      && (retire_i[port].cls == tlp_class_e'(cls));
            assign held_next = held_q + QCOUNT_W'(enq) - QCOUNT_W'(ret);

            always_ff @(posedge clk_i or negedge rst_ni) begin
              if (!rst_ni) begin
                held_q     <= '0;
                held_old_q <= '0;
              end else begin
                held_q <= held_next;
                if (mark_q[port]) begin
                  held_old_q <= held_next;
                end else begin
                  held_old_q <= held_old_q - QCOUNT_W'(ret && old_nonzero[src][vc][cls])
                              + QCOUNT_W'(enq && leave_old[src][port]);
                end
              end
            end

            assign held_nonzero[src][vc][cls] = held_q != '0;
            assign old_nonzero[src][vc][cls]  = held_old_q != '0;

            `GSW_ASSERT(epoch_held_no_wrap, !(enq && !ret && held_q == '1))
            `GSW_ASSERT(epoch_retire_held, ret |-> held_q != '0)
            `GSW_ASSERT(epoch_old_within_held, held_old_q <= held_q)
          end
        end
      end
    end

    assign held_any[port]     = |held_nonzero;
    assign held_old_any[port] = |old_nonzero;

    // The shadow count agrees with the queue manager's own
    `GSW_ASSERT(epoch_matches_queues, queues_empty_i[port] == !held_any[port])
  end

  // ==========================================================================
  // Drained flag
  // ==========================================================================
  // Held low from the request until the counts loaded at the mark are seen,
  // so no reader takes a flag from before its own mark.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_o <= '0;
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        drained_o[port] <= !mark_req[port] && !mark_q[port] && !held_old_any[port]
                           && !pend_old_any[port] && !int_pending_i[port];
      end
    end
  end

  for (genvar src = 0; src < NUM_PORTS; src++) begin : g_pend_check
    for (genvar dest = 0; dest < NUM_PORTS; dest++) begin : g_dest
      `GSW_ASSERT(pend_no_wrap, pend_q[src][dest] != '1)
      `GSW_ASSERT(pend_no_underflow,
                  !(leave[src][dest] && (pend_q[src][dest] == '0) && !arrive[src][dest]))
      `GSW_ASSERT(pend_old_within_pend, pend_old_q[src][dest] <= pend_q[src][dest])
    end
  end

endmodule
