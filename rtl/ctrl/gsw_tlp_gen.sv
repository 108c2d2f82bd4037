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
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // From the internal completer
  input  logic                          push_i,
  input  port_id_t                      push_port_i,
  input  tlp_desc_t                     push_desc_i,
  output logic [NUM_PORTS-1:0]          full_o,

  // Requests to send upstream
  input  msg_req_t [NUM_UP_SOURCES-1:0] up_req_i,
  output logic [NUM_UP_SOURCES-1:0]     up_ready_o,

  // Port state
  input  port_status_t [NUM_PORTS-1:0]  port_status_i,

  // To the egress schedulers
  output int_tx_t [NUM_PORTS-1:0]       int_tx_o,
  input  logic [NUM_PORTS-1:0]          int_tx_pop_i,

  // Entries discarded in the previous cycle
  output logic [DROP_W-1:0]             drop_count_o
);

  localparam int unsigned CNT_W = $clog2(QUEUE_DEPTH + 1);

  assign up_ready_o = '0;

  logic [NUM_PORTS-1:0]            flush;
  logic [NUM_PORTS-1:0]            flush_q;
  logic [NUM_PORTS-1:0]            push;
  logic [NUM_PORTS-1:0]            fifo_full;
  logic [NUM_PORTS-1:0]            fifo_empty;
  logic [NUM_PORTS-1:0][CNT_W-1:0] fifo_count;
  tlp_desc_t [NUM_PORTS-1:0]       fifo_desc;

  // --------------------------------------------------------------------------
  // Queues per destination
  // --------------------------------------------------------------------------
  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_queue
    // Entries for a port outside DL_Active are discarded, so a completion
    // never reaches a link that retrained after its request.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        flush_q[p] <= 1'b1;
      end else begin
        flush_q[p] <= port_status_i[p].dl_state != DL_ACTIVE;
      end
    end

    assign flush[p] = flush_q[p];
    assign push[p]  = push_i && push_port_i == port_id_t'(p);

    gsw_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .T    (tlp_desc_t)
    ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(flush[p]),
      .push_i (push[p]),
      .data_i (push_desc_i),
      .full_o (fifo_full[p]),
      .pop_i  (int_tx_pop_i[p] && !flush[p]),
      .data_o (fifo_desc[p]),
      .empty_o(fifo_empty[p]),
      .count_o(fifo_count[p])
    );

    assign full_o[p] = fifo_full[p] && !flush[p];

    always_comb begin
      int_tx_o[p]               = '0;
      int_tx_o[p].valid         = !fifo_empty[p] && !flush[p];
      int_tx_o[p].desc          = fifo_desc[p];
      int_tx_o[p].barrier_valid = 1'b0;
    end

    `GSW_ASSERT(pop_when_valid, !int_tx_pop_i[p] || int_tx_o[p].valid)
    `GSW_ASSERT(tx_hold, int_tx_o[p].valid && !int_tx_pop_i[p] |=>
                flush[p] || (int_tx_o[p].valid && $stable(int_tx_o[p].desc)))
    `GSW_COVER(cover_full, fifo_full[p])
    `GSW_COVER(cover_flush_drop, flush[p] && !fifo_empty[p])
    `GSW_ASSERT(tx_dest, !int_tx_o[p].valid || int_tx_o[p].desc.dest == dest_id_t'(p))
  end

  // --------------------------------------------------------------------------
  // Discard count
  // --------------------------------------------------------------------------
  logic [DROP_W-1:0] drop_sum;

  always_comb begin
    drop_sum = '0;
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (flush[p]) begin
        drop_sum += DROP_W'(fifo_count[p]) + DROP_W'(push[p]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drop_count_o <= '0;
    end else begin
      drop_count_o <= drop_sum;
    end
  end

  `GSW_ASSERT(push_has_room, !push_i || !full_o[push_port_i])

endmodule
