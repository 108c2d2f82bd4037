// ============================================================================
// gsw_fc_gate_props.sv : transmit credit gate properties
// ============================================================================

`include "gsw_fv.svh"

module gsw_fc_gate_props
  import gsw_pkg::*;
  import gsw_egr_pkg::*;
(
  input logic                                                clk_i,
  input logic                                                rst_ni,
  input fc_limit_t                                           limit_i,
  input logic                                                check_valid_i,
  input vc_id_t                                              check_vc_i,
  input tlp_class_e                                          check_cls_i,
  input tlp_credit_t                                         check_data_i,
  input logic                                                check_ok_o,
  input logic                                                advance_i,
  input logic                                                consume_i,
  input vc_id_t                                              consume_vc_i,
  input tlp_class_e                                          consume_cls_i,
  input tlp_credit_t                                         consume_data_i,
  input logic [NUM_VCS-1:0]                                  epoch_o,
  input credit_ret_t                                         ret_i,
  input hdr_credit_t  [NUM_VCS-1:0][NUM_CLASSES-1:0]         hdr_left_i,
  input data_credit_t [NUM_VCS-1:0][NUM_CLASSES-1:0]         data_left_i
);

  localparam int unsigned HDR_HALF  = 1 << (HDR_CREDIT_W - 1);
  localparam int unsigned DATA_HALF = 1 << (DATA_CREDIT_W - 1);

  // Wide enough to add a need to a room without wrapping
  localparam int unsigned HDR_SUM_W  = HDR_CREDIT_W + 1;
  localparam int unsigned DATA_SUM_W = DATA_CREDIT_W + 1;

  // --------------------------------------------------------------------------
  // Entry to the issue stage in the cycle before
  // --------------------------------------------------------------------------
  logic        entered_q;
  vc_id_t      entered_vc_q;
  tlp_class_e  entered_cls_q;
  tlp_credit_t entered_data_q;
  logic [NUM_VCS-1:0] ready_q;
  logic [NUM_VCS-1:0] epoch_q;
  fc_limit_t   limit_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entered_q      <= 1'b0;
      entered_vc_q   <= '0;
      entered_cls_q  <= CLASS_P;
      entered_data_q <= '0;
      ready_q        <= '0;
      epoch_q        <= '0;
      limit_q        <= '0;
    end else begin
      entered_q      <= advance_i && check_ok_o;
      entered_vc_q   <= check_vc_i;
      entered_cls_q  <= check_cls_i;
      entered_data_q <= check_data_i;
      ready_q        <= limit_i.vc_ready;
      epoch_q        <= epoch_q ^ (ready_q & ~limit_i.vc_ready);
      limit_q        <= limit_i;
    end
  end

  // --------------------------------------------------------------------------
  // Interface rules
  // --------------------------------------------------------------------------
  // A passed check enters the issue stage unless the scheduler drops it,
  // and a consume is the TLP that entered in the cycle before
  `GSW_FV_ASSUME(consume_after_enter,
                 !consume_i || (entered_q && (consume_vc_i == entered_vc_q)
                                && (consume_cls_i == entered_cls_q)
                                && (consume_data_i == entered_data_q)))
  `GSW_FV_ASSUME(consume_on_ready, !consume_i || limit_i.vc_ready[consume_vc_i])

  `GSW_FV_ASSERT(epoch_follows_link, epoch_o == epoch_q)
  `GSW_FV_ASSERT(check_needs_valid, check_valid_i || !check_ok_o)

  // --------------------------------------------------------------------------
  // Credits Consumed per VC and type
  // --------------------------------------------------------------------------
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_cls
      hdr_credit_t  hdr_used_q;
      data_credit_t data_used_q;
      logic         take;
      logic         give;
      logic         checked;
      logic         hdr_inf;
      logic         data_inf;
      hdr_credit_t  hdr_limit;
      data_credit_t data_limit;

      assign take     = consume_i && (consume_vc_i == VC_W'(vc))
                     && (consume_cls_i == tlp_class_e'(cls));
      assign give     = ret_i.valid && (ret_i.vc == VC_W'(vc))
                     && (ret_i.cls == tlp_class_e'(cls)) && (ret_i.epoch == epoch_q[vc]);
      assign checked  = check_valid_i && (check_vc_i == VC_W'(vc))
                     && (check_cls_i == tlp_class_e'(cls));
      assign hdr_inf    = limit_i.hdr_infinite[vc][cls];
      assign data_inf   = limit_i.data_infinite[vc][cls];
      assign hdr_limit  = limit_i.hdr_limit[vc][cls];
      assign data_limit = limit_i.data_limit[vc][cls];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hdr_used_q  <= '0;
          data_used_q <= '0;
        end else if (!limit_i.vc_ready[vc]) begin
          hdr_used_q  <= '0;
          data_used_q <= '0;
        end else begin
          hdr_used_q  <= hdr_used_q + HDR_CREDIT_W'(take) - HDR_CREDIT_W'(give);
          data_used_q <= data_used_q
                       + (take ? DATA_CREDIT_W'(consume_data_i) : '0)
                       - (give ? DATA_CREDIT_W'(ret_i.data_credits) : '0);
        end
      end

      // The partner advertises at most half the field ahead of what was
      // sent, and a Credit Limit only moves forward while the VC is up and
      // in the cycle in which it becomes ready.
      // Forward is judged in wide arithmetic from the room of the cycle
      // before and what was taken and given since, because a modulo step of
      // exactly half the field is ambiguous. Infinite credits hold for the
      // whole life of the link.
      logic                  live;
      logic [HDR_SUM_W-1:0]  hdr_room;
      logic [DATA_SUM_W-1:0] data_room;
      logic [HDR_SUM_W-1:0]  hdr_room_q;
      logic [DATA_SUM_W-1:0] data_room_q;
      logic                  hdr_take_q;
      logic                  hdr_give_q;
      tlp_credit_t           data_take_q;
      tlp_credit_t           data_give_q;

      assign live      = limit_i.vc_ready[vc] && ready_q[vc];
      assign hdr_room  = HDR_SUM_W'(HDR_CREDIT_W'(hdr_limit - hdr_used_q));
      assign data_room = DATA_SUM_W'(DATA_CREDIT_W'(data_limit - data_used_q));

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hdr_room_q  <= '0;
          data_room_q <= '0;
          hdr_take_q  <= 1'b0;
          hdr_give_q  <= 1'b0;
          data_take_q <= '0;
          data_give_q <= '0;
        end else begin
          hdr_room_q  <= hdr_room;
          data_room_q <= data_room;
          hdr_take_q  <= take;
          hdr_give_q  <= give;
          data_take_q <= take ? consume_data_i : '0;
          data_give_q <= give ? ret_i.data_credits : '0;
        end
      end

      `GSW_FV_ASSUME(hdr_limit_in_window,
                     !limit_i.vc_ready[vc] || hdr_inf || (hdr_room <= HDR_SUM_W'(HDR_HALF)))
      `GSW_FV_ASSUME(data_limit_in_window,
                     !limit_i.vc_ready[vc] || data_inf || (data_room <= DATA_SUM_W'(DATA_HALF)))
      `GSW_FV_ASSUME(hdr_limit_forward,
                     !live || hdr_inf
                     || ((hdr_room + HDR_SUM_W'(hdr_take_q)) >= (hdr_room_q + HDR_SUM_W'(hdr_give_q))))
      `GSW_FV_ASSUME(data_limit_forward,
                     !live || data_inf
                     || ((data_room + DATA_SUM_W'(data_take_q))
                         >= (data_room_q + DATA_SUM_W'(data_give_q))))
      `GSW_FV_ASSUME(hdr_limit_forward_at_init,
                     !(limit_i.vc_ready[vc] && !ready_q[vc]) || hdr_inf
                     || (HDR_SUM_W'(HDR_CREDIT_W'(hdr_limit - limit_q.hdr_limit[vc][cls]))
                         <= hdr_room))
      `GSW_FV_ASSUME(data_limit_forward_at_init,
                     !(limit_i.vc_ready[vc] && !ready_q[vc]) || data_inf
                     || (DATA_SUM_W'(DATA_CREDIT_W'(data_limit - limit_q.data_limit[vc][cls]))
                         <= data_room))
      `GSW_FV_ASSUME(infinite_stable,
                     !live || ((hdr_inf == limit_q.hdr_infinite[vc][cls])
                               && (data_inf == limit_q.data_infinite[vc][cls])))

`ifndef GSW_FV_FC_LOCAL
      // Never beyond the Credit Limit: (CL - (CC + need)) mod 2**n <= 2**(n-1)
      `GSW_FV_ASSERT(hdr_within_limit,
                     !take || hdr_inf
                     || (HDR_CREDIT_W'(hdr_limit - (hdr_used_q + 1'b1))
                         <= HDR_CREDIT_W'(HDR_HALF)))
      `GSW_FV_ASSERT(data_within_limit,
                     !take || data_inf || (consume_data_i == '0)
                     || (DATA_CREDIT_W'(data_limit - (data_used_q + DATA_CREDIT_W'(consume_data_i)))
                         <= DATA_CREDIT_W'(DATA_HALF)))
`endif

      // The credits left for the check are the limit of the cycle before,
      // minus Credits Consumed, minus the TLP that entered the issue stage
      logic         charged;
      hdr_credit_t  hdr_charge;
      data_credit_t data_charge;

      assign charged     = entered_q && (entered_vc_q == VC_W'(vc))
                        && (entered_cls_q == tlp_class_e'(cls));
      assign hdr_charge  = HDR_CREDIT_W'(charged);
      assign data_charge = charged ? DATA_CREDIT_W'(entered_data_q) : '0;

      `GSW_FV_ASSERT(hdr_left_exact,
                     hdr_left_i[vc][cls]
                     == HDR_CREDIT_W'(limit_q.hdr_limit[vc][cls] - hdr_used_q - hdr_charge))
      `GSW_FV_ASSERT(data_left_exact,
                     data_left_i[vc][cls]
                     == DATA_CREDIT_W'(limit_q.data_limit[vc][cls] - data_used_q - data_charge))

      // A check passes exactly when the credits are there, counted in wide
      // arithmetic from the room under the limit of the cycle before
      logic [HDR_SUM_W-1:0]  hdr_check_room;
      logic [DATA_SUM_W-1:0] data_check_room;
      logic [HDR_SUM_W-1:0]  hdr_need;
      logic [DATA_SUM_W-1:0] data_need;
      logic                  hdr_fits;
      logic                  data_fits;

      assign hdr_check_room  = HDR_SUM_W'(HDR_CREDIT_W'(limit_q.hdr_limit[vc][cls] - hdr_used_q));
      assign data_check_room = DATA_SUM_W'(DATA_CREDIT_W'(limit_q.data_limit[vc][cls]
                                                          - data_used_q));
      assign hdr_need  = HDR_SUM_W'(1) + HDR_SUM_W'(hdr_charge);
      assign data_need = DATA_SUM_W'(check_data_i) + DATA_SUM_W'(data_charge);
      assign hdr_fits  = hdr_inf || (hdr_need <= hdr_check_room);
      assign data_fits = data_inf || (check_data_i == '0) || (data_need <= data_check_room);

`ifndef GSW_FV_FC_LOCAL
      // The room under the limit of the cycle before equals the room of that
      // cycle less what was taken and plus what was given, with no wrap. It is
      // stated because the induction step does not derive the wide sum from
      // the modular counters in time.
      `GSW_FV_ASSERT(hdr_room_step,
                     !ready_q[vc] || limit_q.hdr_infinite[vc][cls]
                     || ((hdr_check_room + HDR_SUM_W'(hdr_take_q))
                         == (hdr_room_q + HDR_SUM_W'(hdr_give_q))))
      `GSW_FV_ASSERT(data_room_step,
                     !ready_q[vc] || limit_q.data_infinite[vc][cls]
                     || ((data_check_room + DATA_SUM_W'(data_take_q))
                         == (data_room_q + DATA_SUM_W'(data_give_q))))
`endif

      // The same check by the modular rule of the limit
      logic hdr_rule;
      logic data_rule;

      assign hdr_rule  = hdr_inf
                      || (HDR_CREDIT_W'(limit_q.hdr_limit[vc][cls] - hdr_used_q - hdr_charge
                                        - HDR_CREDIT_W'(1)) <= HDR_CREDIT_W'(HDR_HALF));
      assign data_rule = data_inf || (check_data_i == '0)
                      || (DATA_CREDIT_W'(limit_q.data_limit[vc][cls] - data_used_q - data_charge
                                         - DATA_CREDIT_W'(check_data_i))
                          <= DATA_CREDIT_W'(DATA_HALF));

      `GSW_FV_ASSERT(check_rule,
                     !checked || (check_ok_o == (limit_i.vc_ready[vc] && hdr_rule && data_rule)))
`ifndef GSW_FV_FC_LOCAL
      `GSW_FV_ASSERT(check_exact,
                     !checked || (check_ok_o == (limit_i.vc_ready[vc] && hdr_fits && data_fits)))
`endif
      `GSW_FV_ASSERT(infinite_honoured,
                     !(checked && limit_i.vc_ready[vc] && hdr_inf && (data_inf || check_data_i == '0))
                     || check_ok_o)
    end
  end

endmodule
