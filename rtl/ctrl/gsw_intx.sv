// ============================================================================
// gsw_intx.sv : aggregation of INTx virtual wires
// ============================================================================

`include "gsw_assert.svh"

module gsw_intx
  import gsw_pkg::*;
  import gsw_tlp_pkg::*;
  import gsw_ctrl_pkg::*;
(
  input  logic                 clk_i,
  input  logic                 rst_ni,

  // Assert_INTx and Deassert_INTx received on the ports
  input  intx_msg_t            msg_i,

  // Each bridge's own wire, and the ports whose wires are cleared
  input  logic [NUM_PORTS-1:0] bridge_intx_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // Port 0 holds no wires, and its link state comes in separately.
  input  logic [NUM_PORTS-1:0] clear_i,
  /* verilator lint_on UNUSEDSIGNAL */

  input  logic [15:0]          requester_id_i,
  input  logic                 upstream_active_i,

  // To the internal TLP source
  output msg_req_t             req_o,
  input  logic                 ready_i
);

  localparam int unsigned NUM_WIRES = 4;
  localparam int unsigned WIRE_W    = 2;

  localparam logic [7:0]  MSG_ASSERT_INTA   = 8'h20;
  localparam logic [7:0]  MSG_DEASSERT_INTA = 8'h24;

  typedef logic [NUM_WIRES-1:0] wires_t;

  // --------------------------------------------------------------------------
  // Virtual wires of the downstream ports
  // --------------------------------------------------------------------------
  wires_t port_wires_q[NUM_DS_PORTS];

  for (genvar p = 1; p < NUM_PORTS; p++) begin : g_port
    logic   hit;
    wires_t wires_d;

    assign hit = msg_i.valid && msg_i.src == port_id_t'(p);

    always_comb begin
      wires_d = port_wires_q[p-1];
      if (clear_i[p]) begin
        wires_d = '0;
      end else if (hit) begin
        wires_d[msg_i.wire_num] = msg_i.level;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        port_wires_q[p-1] <= '0;
      end else begin
        port_wires_q[p-1] <= wires_d;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Swizzle and aggregate
  // --------------------------------------------------------------------------
  // Port p is device p-1 on the internal bus, so its wire w lands on upstream
  // wire (w + p - 1) mod 4. The upstream bridge's own INTA is not swizzled.
  wires_t aggregate;

  always_comb begin
    aggregate    = '0;
    aggregate[0] = bridge_intx_i[UPSTREAM_PORT];
    for (int p = 1; p < NUM_PORTS; p++) begin
      for (int w = 0; w < NUM_WIRES; w++) begin
        aggregate[(w + p - 1) % NUM_WIRES] |= port_wires_q[p-1][w];
      end
      aggregate[(p - 1) % NUM_WIRES] |= bridge_intx_i[p];
    end
  end

  // --------------------------------------------------------------------------
  // Changes to send
  // --------------------------------------------------------------------------
  wires_t              sent_q;
  wires_t              sent_d;
  wires_t              changed;
  logic [WIRE_W-1:0]   pick;
  logic                slot_free;
  logic                send;

  assign changed   = aggregate ^ sent_q;
  assign slot_free = !req_o.valid || ready_i;
  assign send      = upstream_active_i && slot_free && |changed;

  always_comb begin
    pick = '0;
    for (int w = NUM_WIRES - 1; w >= 0; w--) begin
      if (changed[w]) begin
        pick = WIRE_W'(w);
      end
    end
  end

  // The partner drops every wire of a link that goes down, so nothing counts
  // as sent until port 0 is back and asserted wires are sent again.
  always_comb begin
    sent_d = sent_q;
    if (!upstream_active_i) begin
      sent_d = '0;
    end else if (send) begin
      sent_d[pick] = aggregate[pick];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sent_q <= '0;
    end else begin
      sent_q <= sent_d;
    end
  end

  // --------------------------------------------------------------------------
  // Message
  // --------------------------------------------------------------------------
  tlp_desc_t  msg_desc;
  hdr_dw0_t   msg_dw0;
  logic [7:0] msg_code;

  assign msg_code = (aggregate[pick] ? MSG_ASSERT_INTA : MSG_DEASSERT_INTA) + 8'(pick);

  always_comb begin
    msg_dw0          = '0;
    msg_dw0.fmt      = FMT_4DW_NODATA;
    msg_dw0.tlp_type = {TYPE_MSG_PREFIX, MSG_ROUTE_LOCAL};

    msg_desc          = '0;
    msg_desc.dws[0]   = msg_dw0;
    msg_desc.dws[1]   = {requester_id_i, 8'h00, msg_code};
    msg_desc.dest     = dest_id_t'(UPSTREAM_PORT);
    msg_desc.cls      = CLASS_P;
    msg_desc.order_id = requester_id_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_o <= '0;
    end else if (slot_free) begin
      req_o.valid <= send;
      if (send) begin
        req_o.desc <= msg_desc;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(req_valid_known, req_o.valid)
  `GSW_ASSERT_KNOWN(aggregate_known, aggregate)
  `GSW_ASSERT(req_hold, req_o.valid && !ready_i |=> req_o.valid && $stable(req_o.desc))
  `GSW_ASSERT(one_wire_a_message, $countones(sent_d ^ sent_q) <= 1 || !upstream_active_i)
  `GSW_ASSERT(cleared_port_quiet, msg_i.valid && clear_i[msg_i.src] && msg_i.src != '0
              |=> port_wires_q[$past(msg_i.src) - 1] == '0)
  `GSW_ASSERT(no_wires_from_upstream, !msg_i.valid || msg_i.src != port_id_t'(UPSTREAM_PORT))
  `GSW_COVER(cover_two_changes, $countones(changed) > 1 && upstream_active_i)
  `GSW_COVER(cover_busy, |changed && req_o.valid && !ready_i)

endmodule
