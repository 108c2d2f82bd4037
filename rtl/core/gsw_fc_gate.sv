// ============================================================================
// gsw_fc_gate.sv : transmit credit check and Credits Consumed
// ============================================================================

`include "gsw_assert.svh"

module gsw_fc_gate
  import gsw_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                                                    clk_i,
  input  logic                                                    rst_ni,

  // Credit Limits from the port
  input  fc_limit_t                                               limit_i,

  // Check of a candidate. It enters the issue stage when it passes and
  // the scheduler drops it on no other term (advance_i).
  input  logic                                                    check_valid_i,
  input  vc_id_t                                                  check_vc_i,
  input  tlp_class_e                                              check_cls_i,
  input  tlp_credit_t                                             check_data_i,
  output logic                                                    check_ok_o,
  input  logic                                                    advance_i,

  // Consume of the TLP in the issue stage
  input  logic                                                    consume_i,
  input  vc_id_t                                                  consume_vc_i,
  input  tlp_class_e                                              consume_cls_i,
  input  tlp_credit_t                                             consume_data_i,
  output logic [NUM_VCS-1:0]                                      epoch_o,

  // Returned credits
  input  credit_ret_t                                             ret_i,

  // Registered availability for the pre-filter
  output logic [NUM_VCS-1:0][NUM_CLASSES-1:0]                     hdr_avail_o,
  output logic [NUM_VCS-1:0][NUM_CLASSES-1:0][TLP_CREDIT_W:0]     data_avail_o
);

  localparam int unsigned HDR_HALF  = 1 << (HDR_CREDIT_W - 1);
  localparam int unsigned DATA_HALF = 1 << (DATA_CREDIT_W - 1);

  hdr_credit_t  [NUM_VCS-1:0][NUM_CLASSES-1:0] hdr_used_q;
  data_credit_t [NUM_VCS-1:0][NUM_CLASSES-1:0] data_used_q;
  hdr_credit_t  [NUM_VCS-1:0][NUM_CLASSES-1:0] hdr_left_q;
  data_credit_t [NUM_VCS-1:0][NUM_CLASSES-1:0] data_left_q;
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] pass;
  logic         [NUM_VCS-1:0]                  epoch_q;
  logic         [NUM_VCS-1:0]                  ready_q;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_cls
      // ----------------------------------------------------------------------
      // Authoritative check
      // ----------------------------------------------------------------------
      // A range test of the registered credits left against the need of the
      // candidate, made for every VC and type so that the entry to the issue
      // stage needs no select. Both tests are the modular rule
      // (left - need) mod 2**n <= 2**(n-1), written out for a need below 64.
      logic hdr_ok;
      logic data_ok;

      assign hdr_ok  = limit_i.hdr_infinite[vc][cls]
                    || ((hdr_left_q[vc][cls] != '0)
                        && (hdr_left_q[vc][cls] <= HDR_CREDIT_W'(HDR_HALF + 1)));
      assign data_ok = limit_i.data_infinite[vc][cls]
                    || (check_data_i == '0)
                    || ((data_left_q[vc][cls] >= DATA_CREDIT_W'(check_data_i))
                        && (data_left_q[vc][cls]
                            <= DATA_CREDIT_W'(DATA_HALF) + DATA_CREDIT_W'(check_data_i)));
      assign pass[vc][cls] = check_valid_i && (check_vc_i == VC_W'(vc))
                          && (check_cls_i == tlp_class_e'(cls)) && limit_i.vc_ready[vc]
                          && hdr_ok && data_ok;

      // ----------------------------------------------------------------------
      // Credits Consumed and credits left
      // ----------------------------------------------------------------------
      // Returns from an earlier link (older epoch) are ignored because the
      // counters restarted from zero when the VC went down. The credits left
      // are the Credit Limit minus the next Credits Consumed minus the TLP
      // that enters the issue stage, so they trail a raised limit by one
      // cycle. The entry is decided late, so both sums are formed and it
      // only selects.
      logic         take;
      logic         give;
      logic         enter;
      data_credit_t data_take;
      data_credit_t data_give;
      hdr_credit_t  hdr_used_d;
      data_credit_t data_used_d;
      hdr_credit_t  hdr_left_stay;
      hdr_credit_t  hdr_left_enter;
      data_credit_t data_left_stay;
      data_credit_t data_left_enter;

      assign take = consume_i && (consume_vc_i == VC_W'(vc))
                 && (consume_cls_i == tlp_class_e'(cls));
      assign give = ret_i.valid && (ret_i.vc == VC_W'(vc)) && (ret_i.cls == tlp_class_e'(cls))
                 && (ret_i.epoch == epoch_q[vc]);
      assign enter = advance_i && pass[vc][cls];
      assign data_take = take ? DATA_CREDIT_W'(consume_data_i) : '0;
      assign data_give = give ? DATA_CREDIT_W'(ret_i.data_credits) : '0;

      assign hdr_used_d  = hdr_used_q[vc][cls] + HDR_CREDIT_W'(take) - HDR_CREDIT_W'(give);
      assign data_used_d = data_used_q[vc][cls] + data_take - data_give;

      assign hdr_left_stay   = limit_i.hdr_limit[vc][cls] - hdr_used_d;
      assign hdr_left_enter  = limit_i.hdr_limit[vc][cls] - hdr_used_d - HDR_CREDIT_W'(1);
      assign data_left_stay  = limit_i.data_limit[vc][cls] - data_used_d;
      assign data_left_enter = limit_i.data_limit[vc][cls] - data_used_d
                             - DATA_CREDIT_W'(check_data_i);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hdr_used_q[vc][cls]  <= '0;
          data_used_q[vc][cls] <= '0;
          hdr_left_q[vc][cls]  <= '0;
          data_left_q[vc][cls] <= '0;
        end else if (!limit_i.vc_ready[vc]) begin
          hdr_used_q[vc][cls]  <= '0;
          data_used_q[vc][cls] <= '0;
          hdr_left_q[vc][cls]  <= limit_i.hdr_limit[vc][cls];
          data_left_q[vc][cls] <= limit_i.data_limit[vc][cls];
        end else begin
          hdr_used_q[vc][cls]  <= hdr_used_d;
          data_used_q[vc][cls] <= data_used_d;
          hdr_left_q[vc][cls]  <= enter ? hdr_left_enter : hdr_left_stay;
          data_left_q[vc][cls] <= enter ? data_left_enter : data_left_stay;
        end
      end

      // Pre-filter view, a cycle old
      hdr_credit_t  hdr_room;
      data_credit_t data_room;

      assign hdr_room  = limit_i.hdr_limit[vc][cls] - hdr_used_q[vc][cls];
      assign data_room = limit_i.data_limit[vc][cls] - data_used_q[vc][cls];

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hdr_avail_o[vc][cls]  <= 1'b0;
          data_avail_o[vc][cls] <= '0;
        end else begin
          hdr_avail_o[vc][cls] <= limit_i.vc_ready[vc]
                               && (limit_i.hdr_infinite[vc][cls]
                                   || ((hdr_room != '0) && (hdr_room <= HDR_CREDIT_W'(HDR_HALF))));
          if (limit_i.data_infinite[vc][cls]
              || ((data_room > DATA_CREDIT_W'(MAX_DATA_CREDITS))
                  && (data_room <= DATA_CREDIT_W'(DATA_HALF)))) begin
            data_avail_o[vc][cls] <= (TLP_CREDIT_W + 1)'(MAX_DATA_CREDITS);
          end else if (data_room <= DATA_CREDIT_W'(MAX_DATA_CREDITS)) begin
            data_avail_o[vc][cls] <= (TLP_CREDIT_W + 1)'(data_room);
          end else begin
            data_avail_o[vc][cls] <= '0;
          end
        end
      end

      // Never more than the limit outstanding
      `GSW_ASSERT(hdr_within_limit,
                  !limit_i.vc_ready[vc] || limit_i.hdr_infinite[vc][cls]
                  || (hdr_room <= HDR_CREDIT_W'(HDR_HALF)))
      `GSW_ASSERT(data_within_limit,
                  !limit_i.vc_ready[vc] || limit_i.data_infinite[vc][cls]
                  || (data_room <= DATA_CREDIT_W'(DATA_HALF)))

      // Credits left equal the limit of the cycle before, minus Credits
      // Consumed, minus the TLP that entered the issue stage. The terms of
      // the cycle before are kept in reset registers rather than taken with
      // $past, which would sample the limit while the port is still in reset.
`ifndef SYNTHESIS
      hdr_credit_t  hdr_limit_last_q;
      data_credit_t data_limit_last_q;
      data_credit_t data_enter_last_q;
      logic         enter_last_q;
      logic         armed_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hdr_limit_last_q  <= '0;
          data_limit_last_q <= '0;
          data_enter_last_q <= '0;
          enter_last_q      <= 1'b0;
          armed_q           <= 1'b0;
        end else begin
          hdr_limit_last_q  <= limit_i.hdr_limit[vc][cls];
          data_limit_last_q <= limit_i.data_limit[vc][cls];
          data_enter_last_q <= enter ? DATA_CREDIT_W'(check_data_i) : '0;
          enter_last_q      <= enter;
          armed_q           <= 1'b1;
        end
      end

      `GSW_ASSERT(hdr_left_exact,
                  !armed_q
                  || (hdr_left_q[vc][cls] == hdr_limit_last_q - hdr_used_q[vc][cls]
                                             - HDR_CREDIT_W'(enter_last_q)))
      `GSW_ASSERT(data_left_exact,
                  !armed_q
                  || (data_left_q[vc][cls] == data_limit_last_q - data_used_q[vc][cls]
                                              - data_enter_last_q))
`endif
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        ready_q[vc] <= 1'b0;
        epoch_q[vc] <= 1'b0;
      end else begin
        ready_q[vc] <= limit_i.vc_ready[vc];
        if (ready_q[vc] && !limit_i.vc_ready[vc]) begin
          epoch_q[vc] <= !epoch_q[vc];
        end
      end
    end
  end

  assign epoch_o    = epoch_q;
  assign check_ok_o = |pass;

  `GSW_ASSERT(consume_on_ready_vc, !consume_i || limit_i.vc_ready[consume_vc_i])
  `GSW_ASSERT(pass_onehot, $onehot0(pass))

endmodule
