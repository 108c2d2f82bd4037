// ============================================================================
// gsw_err_msg.sv : error messages sent and forwarded upstream
// ============================================================================

`include "gsw_assert.svh"

module gsw_err_msg
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_ctrl_pkg::*;
  import gsw_tlp_pkg::*;
(
  input  logic                          clk_i,
  input  logic                          rst_ni,

  // Requests of the bridges by severity
  input  logic        [NUM_PORTS-1:0][2:0] report_i,
  input  bridge_ctl_t [NUM_PORTS-1:0]   ctl_i,

  // Messages received from the ports, and those that contain their port
  input  err_msg_t                      rx_msg_i,
  input  logic        [NUM_PORTS-1:0]   msg_trigger_i,

  // To the internal TLP source
  output msg_req_t                      req_o,
  input  logic                          ready_i,

  // A received message dropped for a clear SERR# Enable or a full queue
  output logic                          fwd_drop_o
);

  localparam int unsigned NUM_SEVS      = 3;
  localparam int unsigned FWD_DEPTH     = 8;

  localparam logic [7:0] CODE_ERR_COR      = 8'h30;
  localparam logic [7:0] CODE_ERR_NONFATAL = 8'h31;
  localparam logic [7:0] CODE_ERR_FATAL    = 8'h33;

  typedef struct packed {
    err_sev_e    severity;
    logic [15:0] requester_id;
  } err_entry_t;

  // --------------------------------------------------------------------------
  // Pending requests of the bridges
  // --------------------------------------------------------------------------
  // Row 0 holds ERR_FATAL, row 1 ERR_NONFATAL and row 2 ERR_COR, in the order
  // in which they are sent.
  typedef logic [NUM_SEVS-1:0][NUM_PORTS-1:0] pending_t;

  localparam int unsigned SEV_ROW_W = $clog2(NUM_SEVS);

  localparam err_sev_e ROW_SEVERITY [NUM_SEVS] = '{SEV_FATAL, SEV_NONFATAL, SEV_COR};

  pending_t pending_q;
  pending_t pending_set;
  pending_t pending_clear;
  pending_t pending_free;

  always_comb begin
    for (int r = 0; r < NUM_SEVS; r++) begin
      for (int b = 0; b < NUM_PORTS; b++) begin
        pending_set[r][b] = report_i[b][ROW_SEVERITY[r]];
      end
    end
  end

  // --------------------------------------------------------------------------
  // Forwarding queue
  // --------------------------------------------------------------------------
  err_entry_t fwd_entry;
  err_entry_t fwd_head;
  logic       fwd_full;
  logic       fwd_empty;
  logic       rx_valid;
  logic       fwd_allowed;
  logic       fwd_push;
  logic       fwd_pop;

  // Messages from port 0, of unknown severity or that trigger containment of
  // their port are neither forwarded nor counted
  assign rx_valid    = rx_msg_i.valid && rx_msg_i.src != port_id_t'(UPSTREAM_PORT)
                       && rx_msg_i.severity != err_sev_e'(2'd3)
                       && !msg_trigger_i[rx_msg_i.src];
  // A message from below port p crosses bridge p and then bridge 0
  assign fwd_allowed = ctl_i[rx_msg_i.src].bctl_serr && ctl_i[UPSTREAM_PORT].bctl_serr
                       && !fwd_full;
  assign fwd_push    = rx_valid && fwd_allowed;
  assign fwd_drop_o  = rx_valid && !fwd_allowed;
  assign fwd_entry   = '{severity: rx_msg_i.severity, requester_id: rx_msg_i.requester_id};

  // The occupancy of the queue is not needed, so count_o stays open.
  /* verilator lint_off PINCONNECTEMPTY */
  gsw_fifo #(
    .DEPTH(FWD_DEPTH),
    .T    (err_entry_t)
  ) u_fwd_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (fwd_push),
    .data_i (fwd_entry),
    .full_o (fwd_full),
    .pop_i  (fwd_pop),
    .data_o (fwd_head),
    .empty_o(fwd_empty),
    .count_o()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // --------------------------------------------------------------------------
  // Selection into the output register
  // --------------------------------------------------------------------------
  logic                   out_valid_q;
  logic                   out_own_q;
  logic [SEV_ROW_W-1:0]   out_row_q;
  port_id_t               out_bridge_q;
  err_entry_t             out_entry_q;
  logic                   last_fwd_q;

  logic                   out_free;
  logic                   own_waiting;
  logic                   take_own;
  logic                   take_fwd;
  logic [SEV_ROW_W-1:0]   own_row;
  port_id_t               own_bridge;
  err_entry_t             own_entry;

  // The flag in the output register stays set until accepted, so that a
  // repeat request merges into it, and is left out of the selection.
  always_comb begin
    pending_free = pending_q;
    if (out_valid_q && out_own_q) begin
      pending_free[out_row_q][out_bridge_q] = 1'b0;
    end
  end

  // Most severe row first, then the lowest bridge
  always_comb begin
    own_row    = '0;
    own_bridge = '0;
    for (int r = NUM_SEVS - 1; r >= 0; r--) begin
      if (|pending_free[r]) begin
        own_row = SEV_ROW_W'(r);
      end
    end
    for (int b = NUM_PORTS - 1; b >= 0; b--) begin
      if (pending_free[own_row][b]) begin
        own_bridge = port_id_t'(b);
      end
    end
  end

  assign own_entry   = '{severity: ROW_SEVERITY[own_row],
                         requester_id: ctl_i[own_bridge].bridge_id};
  assign out_free    = !out_valid_q || ready_i;
  assign own_waiting = |pending_free;
  assign take_own    = out_free && own_waiting && (fwd_empty || last_fwd_q);
  assign take_fwd    = out_free && !fwd_empty && (!own_waiting || !last_fwd_q);
  assign fwd_pop     = take_fwd;

  always_comb begin
    pending_clear = '0;
    if (out_valid_q && out_own_q && ready_i) begin
      pending_clear[out_row_q][out_bridge_q] = 1'b1;
    end
  end

  // A request in the cycle of acceptance merges into the message leaving
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q    <= '0;
      out_valid_q  <= 1'b0;
      out_own_q    <= 1'b0;
      out_row_q    <= '0;
      out_bridge_q <= '0;
      last_fwd_q   <= 1'b0;
    end else begin
      pending_q <= (pending_q | pending_set) & ~pending_clear;
      if (out_free) begin
        out_valid_q  <= take_own || take_fwd;
        out_own_q    <= take_own;
        out_row_q    <= own_row;
        out_bridge_q <= own_bridge;
      end
      if (take_own || take_fwd) begin
        last_fwd_q <= take_fwd;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_entry_q <= '0;
    end else if (take_own) begin
      out_entry_q <= own_entry;
    end else if (take_fwd) begin
      out_entry_q <= fwd_head;
    end
  end

  // --------------------------------------------------------------------------
  // Message TLP
  // --------------------------------------------------------------------------
  hdr_dw0_t   msg_dw0;
  logic [7:0] msg_code;

  always_comb begin
    msg_dw0          = '0;
    msg_dw0.fmt      = FMT_4DW_NODATA;
    msg_dw0.tlp_type = {TYPE_MSG_PREFIX, MSG_ROUTE_RC};

    unique case (out_entry_q.severity)
      SEV_FATAL:    msg_code = CODE_ERR_FATAL;
      SEV_NONFATAL: msg_code = CODE_ERR_NONFATAL;
      default:      msg_code = CODE_ERR_COR;
    endcase
  end

  always_comb begin
    req_o                   = '0;
    req_o.valid             = out_valid_q;
    req_o.desc.dws[0]       = msg_dw0;
    req_o.desc.dws[1]       = {out_entry_q.requester_id, 8'h00, msg_code};
    req_o.desc.dest         = dest_id_t'(UPSTREAM_PORT);
    req_o.desc.vc           = '0;
    req_o.desc.egr_vc       = '0;
    req_o.desc.cls          = CLASS_P;
    req_o.desc.order_id     = out_entry_q.requester_id;
  end

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(err_msg_valid_known, req_o.valid)
  `GSW_ASSERT(err_msg_stable, req_o.valid && !ready_i |=> req_o.valid && $stable(req_o.desc))
  `GSW_ASSERT(err_msg_pending_held, out_valid_q && out_own_q |-> pending_q[out_row_q][out_bridge_q])
  `GSW_ASSERT(err_msg_one_take, !(take_own && take_fwd))
  `GSW_COVER(err_msg_merge, (pending_q & pending_set) != '0)
  `GSW_COVER(err_msg_fwd_full_drop, rx_valid && fwd_full)

endmodule
