// ============================================================================
// gsw_fv_fc_gate.sv : proof harness of the transmit credit gate
// ============================================================================

`include "gsw_fv.svh"

module gsw_fv_fc_gate
  import gsw_pkg::*;
  import gsw_egr_pkg::*;
(
  input logic        clk_i,
  input logic        rst_ni,
  input fc_limit_t   limit_i,
  input logic        check_valid_i,
  input vc_id_t      check_vc_i,
  input tlp_class_e  check_cls_i,
  input tlp_credit_t check_data_i,
  input logic        hold_i,
  input logic        deliver_i,
  input credit_ret_t stale_ret_i
);

  // Reset first
  `GSW_FV_RESET_FIRST()

  // --------------------------------------------------------------------------
  // Scheduler stand-in
  // --------------------------------------------------------------------------
  // A passed check enters the issue stage unless it is held (a freeze
  // decided in that cycle). The issue stage consumes unless its VC went down.
  logic        check_ok;
  logic        advance;
  logic        enter;
  logic        issue_q;
  vc_id_t      issue_vc_q;
  tlp_class_e  issue_cls_q;
  tlp_credit_t issue_data_q;
  logic        consume;
  logic [NUM_VCS-1:0] epoch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_q      <= 1'b0;
      issue_vc_q   <= '0;
      issue_cls_q  <= CLASS_P;
      issue_data_q <= '0;
    end else begin
      issue_q      <= enter;
      issue_vc_q   <= check_vc_i;
      issue_cls_q  <= check_cls_i;
      issue_data_q <= check_data_i;
    end
  end

  always_comb begin
    assume (check_cls_i != tlp_class_e'(2'd3));
  end

  assign advance = !hold_i;
  assign enter   = check_ok && advance;
  assign consume = issue_q && limit_i.vc_ready[issue_vc_q];

  // --------------------------------------------------------------------------
  // Returned credits
  // --------------------------------------------------------------------------
  // One consumed TLP is remembered and can be handed back later, as a
  // nullified TLP is. It is forgotten once delivered, or at the second
  // link-down of its VC. Returns of other links may name anything.
  logic        held_q;
  logic        held_downs_q;
  vc_id_t      held_vc_q;
  tlp_class_e  held_cls_q;
  tlp_credit_t held_data_q;
  logic        held_epoch_q;
  logic [NUM_VCS-1:0] ready_q;
  logic        give_back;
  logic        held_down;
  credit_ret_t ret;

  assign held_down = held_q && ready_q[held_vc_q] && !limit_i.vc_ready[held_vc_q];
  assign give_back = held_q && deliver_i;

  always_comb begin
    ret = stale_ret_i;
    if (give_back) begin
      ret.valid        = 1'b1;
      ret.epoch        = held_epoch_q;
      ret.vc           = held_vc_q;
      ret.cls          = held_cls_q;
      ret.data_credits = held_data_q;
    end else begin
      assume (!stale_ret_i.valid || (stale_ret_i.epoch != epoch[stale_ret_i.vc]));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      held_q       <= 1'b0;
      held_downs_q <= 1'b0;
      held_vc_q    <= '0;
      held_cls_q   <= CLASS_P;
      held_data_q  <= '0;
      held_epoch_q <= 1'b0;
      ready_q      <= '0;
    end else begin
      ready_q <= limit_i.vc_ready;
      if (consume && !held_q) begin
        held_q       <= 1'b1;
        held_downs_q <= 1'b0;
        held_vc_q    <= issue_vc_q;
        held_cls_q   <= issue_cls_q;
        held_data_q  <= issue_data_q;
        held_epoch_q <= epoch[issue_vc_q];
      end else if (give_back || (held_down && held_downs_q)) begin
        held_q <= 1'b0;
      end else if (held_down) begin
        held_downs_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Unit and properties
  // --------------------------------------------------------------------------
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0]                 hdr_avail;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0][TLP_CREDIT_W:0] data_avail;

  // Connections the unit and its properties share
  `define FV_FC_GATE_PORTS \
    .clk_i         (clk_i), \
    .rst_ni        (rst_ni), \
    .limit_i       (limit_i), \
    .check_valid_i (check_valid_i), \
    .check_vc_i    (check_vc_i), \
    .check_cls_i   (check_cls_i), \
    .check_data_i  (check_data_i), \
    .check_ok_o    (check_ok), \
    .advance_i     (advance), \
    .consume_i     (consume), \
    .consume_vc_i  (issue_vc_q), \
    .consume_cls_i (issue_cls_q), \
    .consume_data_i(issue_data_q), \
    .epoch_o       (epoch), \
    .ret_i         (ret)

  gsw_fc_gate u_dut (
    `FV_FC_GATE_PORTS,
    .hdr_avail_o   (hdr_avail),
    .data_avail_o  (data_avail)
  );

  gsw_fc_gate_props u_props (
    `FV_FC_GATE_PORTS,
    .hdr_left_i    (u_dut.hdr_left_q),
    .data_left_i   (u_dut.data_left_q)
  );

  // --------------------------------------------------------------------------
  // Induction helpers
  // --------------------------------------------------------------------------
  // The unit's counters equal the reference counts, which closes the
  // induction at a small depth.
  `GSW_FV_ASSERT(helper_ready, (u_dut.ready_q == ready_q) && (u_props.ready_q == ready_q))
  `GSW_FV_ASSERT(helper_enter,
                 (u_props.entered_q == issue_q) && (u_props.entered_vc_q == issue_vc_q)
                 && (u_props.entered_cls_q == issue_cls_q)
                 && (u_props.entered_data_q == issue_data_q))

  // The room under the limit of the cycle before is no more than the room
  // under the present limit and covers the TLP charged to it, which makes
  // every step of the induction local
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_cls
      `GSW_FV_ASSERT(helper_hdr,
                     u_dut.hdr_used_q[vc][cls] == u_props.g_vc[vc].g_cls[cls].hdr_used_q)
      `GSW_FV_ASSERT(helper_data,
                     u_dut.data_used_q[vc][cls] == u_props.g_vc[vc].g_cls[cls].data_used_q)
`ifndef GSW_FV_FC_LOCAL
      `GSW_FV_ASSERT(helper_hdr_room,
                     !limit_i.vc_ready[vc] || limit_i.hdr_infinite[vc][cls]
                     || ((u_props.g_vc[vc].g_cls[cls].hdr_check_room
                          <= u_props.g_vc[vc].g_cls[cls].hdr_room)
                         && (u_props.g_vc[vc].g_cls[cls].hdr_check_room
                             >= u_props.g_vc[vc].g_cls[cls].hdr_charge)))
      `GSW_FV_ASSERT(helper_data_room,
                     !limit_i.vc_ready[vc] || limit_i.data_infinite[vc][cls]
                     || ((u_props.g_vc[vc].g_cls[cls].data_check_room
                          <= u_props.g_vc[vc].g_cls[cls].data_room)
                         && (u_props.g_vc[vc].g_cls[cls].data_check_room
                             >= u_props.g_vc[vc].g_cls[cls].data_charge)))
`endif
    end
  end

  `undef FV_FC_GATE_PORTS

endmodule
