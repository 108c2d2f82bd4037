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

  // Check of a candidate, with the consume of the cycle forwarded
  input  logic                                                    check_valid_i,
  input  vc_id_t                                                  check_vc_i,
  input  tlp_class_e                                              check_cls_i,
  input  tlp_credit_t                                             check_data_i,
  input  logic                                                    fwd_i,
  input  tlp_credit_t                                             fwd_data_i,
  output logic                                                    check_ok_o,

  // Consume of a checked candidate, a cycle after its check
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
  logic         [NUM_VCS-1:0]                  epoch_q;
  logic         [NUM_VCS-1:0]                  ready_q;

  // --------------------------------------------------------------------------
  // Authoritative check
  // --------------------------------------------------------------------------
  // The consume of the candidate checked in the cycle before lands on the
  // counters only at the end of this cycle, so it is added here. A return in
  // this cycle is seen a cycle late, which only delays a send.
  hdr_credit_t  hdr_need;
  data_credit_t data_need;
  hdr_credit_t  hdr_left;
  data_credit_t data_left;
  logic         hdr_ok;
  logic         data_ok;

  assign hdr_need  = HDR_CREDIT_W'(1) + HDR_CREDIT_W'(fwd_i);
  assign data_need = DATA_CREDIT_W'(check_data_i) + (fwd_i ? DATA_CREDIT_W'(fwd_data_i) : '0);
  assign hdr_left  = limit_i.hdr_limit[check_vc_i][check_cls_i]
                   - (hdr_used_q[check_vc_i][check_cls_i] + hdr_need);
  assign data_left = limit_i.data_limit[check_vc_i][check_cls_i]
                   - (data_used_q[check_vc_i][check_cls_i] + data_need);

  assign hdr_ok  = limit_i.hdr_infinite[check_vc_i][check_cls_i]
                || (hdr_left <= HDR_CREDIT_W'(HDR_HALF));
  assign data_ok = limit_i.data_infinite[check_vc_i][check_cls_i]
                || (check_data_i == '0)
                || (data_left <= DATA_CREDIT_W'(DATA_HALF));

  assign check_ok_o = check_valid_i && limit_i.vc_ready[check_vc_i] && hdr_ok && data_ok;

  // --------------------------------------------------------------------------
  // Credits Consumed
  // --------------------------------------------------------------------------
  // Returns from an earlier link (older epoch) are ignored because the
  // counters restarted from zero when the VC went down.
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
    for (genvar cls = 0; cls < NUM_CLASSES; cls++) begin : g_cls
      logic         take;
      logic         give;
      data_credit_t data_take;
      data_credit_t data_give;

      assign take = consume_i && (consume_vc_i == VC_W'(vc))
                 && (consume_cls_i == tlp_class_e'(cls));
      assign give = ret_i.valid && (ret_i.vc == VC_W'(vc)) && (ret_i.cls == tlp_class_e'(cls))
                 && (ret_i.epoch == epoch_q[vc]);
      assign data_take = take ? DATA_CREDIT_W'(consume_data_i) : '0;
      assign data_give = give ? DATA_CREDIT_W'(ret_i.data_credits) : '0;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          hdr_used_q[vc][cls]  <= '0;
          data_used_q[vc][cls] <= '0;
        end else if (!limit_i.vc_ready[vc]) begin
          hdr_used_q[vc][cls]  <= '0;
          data_used_q[vc][cls] <= '0;
        end else begin
          hdr_used_q[vc][cls]  <= hdr_used_q[vc][cls] + HDR_CREDIT_W'(take) - HDR_CREDIT_W'(give);
          data_used_q[vc][cls] <= data_used_q[vc][cls] + data_take - data_give;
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

  assign epoch_o = epoch_q;

  `GSW_ASSERT(consume_on_ready_vc, !consume_i || limit_i.vc_ready[consume_vc_i])

endmodule
