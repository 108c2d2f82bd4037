// ============================================================================
// gsw_egr_sched.sv : egress VC and port arbitration with credit gate
// ============================================================================

`include "gsw_assert.svh"

module gsw_egr_sched
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
#(
  parameter int unsigned PORT = 0
) (
  input  logic                                        clk_i,
  input  logic                                        rst_ni,

  // Queue candidates and ordering counts towards this port
  input  qm_cand_array_t                              cand_i,
  input  order_cnt_t [NUM_PORTS-1:0][NUM_VCS-1:0]     ret_cnt_i,
  input  order_cnt_t [NUM_PORTS-1:0][NUM_VCS-1:0]     enq_cnt_i,
  input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]     id_uniform_i,
  input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][15:0] id_value_i,
  output qm_sel_t                                     issue_o,

  // Internal TLP source in slot PORT
  /* verilator lint_off UNUSEDSIGNAL */
  input  int_tx_t                                     int_tx_i,  // the copy fields are for the internal drain
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic                                        int_clear_i,

  // Port state and settings
  input  fc_limit_t                                   fc_limit_i,
  input  arb_cfg_t                                    arb_cfg_i,
  input  logic                                        flush_i,
  input  logic                                        flush_next_i,

  // Read engine
  input  logic [INFLIGHT_W:0]                         rec_count_i,
  input  logic                                        freeze_i,
  input  logic                                        freeze_start_i,
  output logic                                        rec_push_o,
  output egr_rec_t                                    rec_o,
  input  credit_ret_t                                 credit_ret_i,

  // Events
  output logic [5:0]                                  credit_stall_o
);

  typedef logic [NUM_SLOTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0] queue_mask_t;

  // --------------------------------------------------------------------------
  // Credit gate
  // --------------------------------------------------------------------------
  // A pick reads its candidate in the next cycle (chk_q), is checked against
  // the registered credits left in the cycle after (issue_q), and is issued,
  // pushed and consumed from issue_q in the third. No path runs from the
  // candidate select to the counters, or from the check to the queue manager.
  logic                                                check_ok;
  logic                                                advance;
  logic                                                consume;
  logic        [NUM_VCS-1:0]                           epoch;
  logic        [NUM_VCS-1:0][NUM_CLASSES-1:0]          hdr_avail;
  logic        [NUM_VCS-1:0][NUM_CLASSES-1:0][TLP_CREDIT_W:0] data_avail;

  qm_sel_t      pick_q;
  logic         pick_flush_q;
  issue_stage_t chk_q;
  issue_stage_t issue_q;

  gsw_fc_gate u_gate (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .limit_i       (fc_limit_i),
    .check_valid_i (chk_q.valid && !chk_q.flush),
    .check_vc_i    (chk_q.vc),
    .check_cls_i   (chk_q.cls),
    .check_data_i  (chk_q.entry.data_credits),
    .check_ok_o    (check_ok),
    .advance_i     (advance),
    .consume_i     (consume),
    .consume_vc_i  (issue_q.vc),
    .consume_cls_i (issue_q.cls),
    .consume_data_i(issue_q.entry.data_credits),
    .epoch_o       (epoch),
    .ret_i         (credit_ret_i),
    .hdr_avail_o   (hdr_avail),
    .data_avail_o  (data_avail)
  );

  // --------------------------------------------------------------------------
  // Internal source candidate
  // --------------------------------------------------------------------------
  logic      int_issued_q;
  qm_entry_t int_entry;
  logic      int_present;
  logic      int_barrier_ok;

  // A broadcast copy waits for port 0's posted requests queued before it
  assign int_present    = int_tx_i.valid && !int_issued_q;
  assign int_barrier_ok = !int_tx_i.barrier_valid
                       || !barrier_unmet(int_tx_i.barrier,
                                         ret_cnt_i[UPSTREAM_PORT][int_tx_i.desc.egr_vc],
                                         enq_cnt_i[UPSTREAM_PORT][int_tx_i.desc.egr_vc]);

  always_comb begin
    int_entry              = '0;
    int_entry.data_credits = int_tx_i.desc.data_credits;
    int_entry.order_id     = int_tx_i.desc.order_id;
  end

  // --------------------------------------------------------------------------
  // Eligibility, registered
  // --------------------------------------------------------------------------
  // A queue stays out of the arbitration while its pick is in one of the
  // three stages, because its candidate changes only after the issue
  function automatic logic in_stage(logic valid, port_id_t src, vc_id_t vc, tlp_class_e cls,
                                    port_id_t src_at, vc_id_t vc_at, tlp_class_e cls_at);
    return valid && (src == src_at) && (vc == vc_at) && (cls == cls_at);
  endfunction

  queue_mask_t elig_q;
  logic        elig_flush_q;
  queue_mask_t elig_next;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] hdr_short;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] data_short;
  logic        issuing;

  always_comb begin
    elig_next  = '0;
    hdr_short  = '0;
    data_short = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          logic        present;
          logic        order_ok;
          logic        credit_ok;
          logic        issued_now;
          port_id_t    src_at;
          vc_id_t      vc_at;
          tlp_class_e  cls_at;
          tlp_credit_t need;

          src_at     = PORT_W'(slot);
          vc_at      = VC_W'(vc);
          cls_at     = tlp_class_e'(cls);
          issued_now = in_stage(pick_q.valid, pick_q.src, pick_q.vc, pick_q.cls,
                                src_at, vc_at, cls_at)
                    || in_stage(chk_q.valid, chk_q.src, chk_q.vc, chk_q.cls,
                                src_at, vc_at, cls_at)
                    || in_stage(issue_q.valid, issue_q.src, issue_q.vc, issue_q.cls,
                                src_at, vc_at, cls_at);
          if (slot == PORT) begin
            present  = int_present && (int_tx_i.desc.egr_vc == VC_W'(vc))
                    && (int_tx_i.desc.cls == tlp_class_e'(cls));
            order_ok = int_barrier_ok;
            need     = int_tx_i.desc.data_credits;
          end else begin
            present  = cand_i[slot][vc][cls].valid;
            order_ok = order_met(cand_i[slot][vc][cls].entry, cls_at, ret_cnt_i[slot][vc],
                                 enq_cnt_i[slot][vc], id_uniform_i[slot][vc], id_value_i[slot][vc]);
            need     = cand_i[slot][vc][cls].entry.data_credits;
          end
          credit_ok = hdr_avail[vc][cls] && (data_avail[vc][cls] >= (TLP_CREDIT_W + 1)'(need));

          if (flush_i) begin
            elig_next[slot][vc][cls] = present && !issued_now;
          end else begin
            elig_next[slot][vc][cls] = present && order_ok && credit_ok && !issued_now;
            if (present && order_ok && !hdr_avail[vc][cls]) begin
              hdr_short[vc][cls] = 1'b1;
            end
            if (present && order_ok && hdr_avail[vc][cls] && !credit_ok) begin
              data_short[vc][cls] = 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      elig_q         <= '0;
      elig_flush_q   <= 1'b0;
      credit_stall_o <= '0;
    end else begin
      elig_q       <= elig_next;
      elig_flush_q <= flush_i;
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        credit_stall_o[2*cls]   <= |{hdr_short[1][cls], hdr_short[0][cls]};
        credit_stall_o[2*cls+1] <= |{data_short[1][cls], data_short[0][cls]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Arbitration
  // --------------------------------------------------------------------------
  queue_mask_t req;
  logic        room;
  logic        hold;
  logic        pick_valid;
  vc_id_t      pick_vc;
  port_id_t    pick_src;
  tlp_class_e  pick_cls;

  logic [NUM_SLOTS-1:0][NUM_VCS-1:0][1:0]             cls_idx;
  logic [NUM_VCS-1:0][NUM_SLOTS-1:0]                  src_req;
  port_id_t [NUM_VCS-1:0]                             src_idx;
  logic [NUM_VCS-1:0]                                 src_valid;
  logic [0:0]                                         vc_wrr_idx;

  // The arbiters' one-hot grants are not needed, their indices are
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NUM_SLOTS-1:0][NUM_VCS-1:0][NUM_CLASSES-1:0] cls_gnt;
  logic [NUM_VCS-1:0][NUM_SLOTS-1:0]                  src_gnt;
  logic [NUM_VCS-1:0]                                 vc_gnt;
  logic                                               vc_wrr_valid;
  /* verilator lint_on UNUSEDSIGNAL */

  assign room = (rec_count_i + (INFLIGHT_W + 1)'(pick_q.valid) + (INFLIGHT_W + 1)'(chk_q.valid)
                 + (INFLIGHT_W + 1)'(issue_q.valid)) < (INFLIGHT_W + 1)'(MAX_INFLIGHT);

  // A held pick advances no arbiter. The hold is applied to the pick rather
  // than to the requests, because its terms are late inputs.
  assign hold = freeze_i || !room || (elig_flush_q != flush_i);

  always_comb begin
    req = elig_q;
    if (pick_q.valid) begin
      req[pick_q.src][pick_q.vc][pick_q.cls] = 1'b0;
    end
  end

  // Class turns within a source and VC
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_vc
      gsw_rr_arb #(
        .N(NUM_CLASSES)
      ) u_cls_arb (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .req_i      (req[slot][vc]),
        .advance_i  (pick_valid && (pick_src == PORT_W'(slot)) && (pick_vc == VC_W'(vc))),
        .gnt_o      (cls_gnt[slot][vc]),
        .gnt_idx_o  (cls_idx[slot][vc]),
        .gnt_valid_o(src_req[vc][slot])
      );
    end
  end

  // Source slots per VC
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_port_arb
    gsw_wrr_arb #(
      .N       (NUM_SLOTS),
      .WEIGHT_W(4)
    ) u_src_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (src_req[vc]),
      .weight_i   (arb_cfg_i.port_weight),
      .advance_i  (pick_valid && (pick_vc == VC_W'(vc))),
      .gnt_o      (src_gnt[vc]),
      .gnt_idx_o  (src_idx[vc]),
      .gnt_valid_o(src_valid[vc])
    );
  end

  // VCs, strict with VC1 first or weighted
  gsw_wrr_arb #(
    .N       (NUM_VCS),
    .WEIGHT_W(4)
  ) u_vc_arb (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .req_i      (src_valid),
    .weight_i   (arb_cfg_i.vc_weight),
    .advance_i  (pick_valid && arb_cfg_i.vc_wrr),
    .gnt_o      (vc_gnt),
    .gnt_idx_o  (vc_wrr_idx),
    .gnt_valid_o(vc_wrr_valid)
  );

  always_comb begin
    pick_valid = (|src_valid) && !hold;
    if (arb_cfg_i.vc_wrr) begin
      pick_vc = vc_wrr_idx;
    end else begin
      pick_vc = src_valid[1] ? 1'b1 : 1'b0;
    end
    pick_src = src_idx[pick_vc];
    pick_cls = tlp_class_e'(cls_idx[pick_src][pick_vc]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_q       <= '0;
      pick_flush_q <= 1'b0;
    end else begin
      pick_q.valid <= pick_valid && !freeze_i;
      pick_q.src   <= pick_src;
      pick_q.vc    <= pick_vc;
      pick_q.cls   <= pick_cls;
      pick_flush_q <= elig_flush_q;
    end
  end

  // --------------------------------------------------------------------------
  // Candidate select
  // --------------------------------------------------------------------------
  logic      pick_internal;
  logic      pick_present;
  logic      pick_live;
  qm_cand_t  pick_cand;
  qm_entry_t pick_entry;

  assign pick_internal = pick_q.src == PORT_W'(PORT);
  assign pick_cand     = cand_i[pick_q.src][pick_q.vc][pick_q.cls];
  assign pick_present  = pick_internal ? int_present : pick_cand.valid;
  assign pick_entry    = pick_internal ? int_entry : pick_cand.entry;
  assign pick_live     = pick_q.valid && !freeze_i && pick_present && (pick_flush_q == flush_i);

  // --------------------------------------------------------------------------
  // Credit check, then issue
  // --------------------------------------------------------------------------
  // The select and check stages drop their candidate on a freeze or a change
  // of flush, and the check also on a VC that is not ready. The issue stage
  // is final, so its valid is a register and nothing is consumed or issued
  // before it. A TLP issued as the flush rises is removed by the read engine.
  logic chk_keep;
  logic chk_live;
  logic int_port_leaving;

  // The internal TLP source discards its entries one cycle after the port
  // state changes, so an internal entry is dropped at the check when the
  // port is about to be flushed, and is never issued as it is discarded.
  assign int_port_leaving = chk_q.internal && !chk_q.flush && flush_next_i;

  assign chk_keep = chk_q.valid && !freeze_i && !freeze_start_i && (chk_q.flush == flush_i)
                 && !int_port_leaving;
  assign chk_live = chk_keep && (chk_q.flush || (check_ok && fc_limit_i.vc_ready[chk_q.vc]));

  // The gate charges a passed check with exactly these drop terms
  assign advance = chk_keep && !chk_q.flush;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      chk_q   <= '0;
      issue_q <= '0;
    end else begin
      chk_q.valid    <= pick_live;
      chk_q.flush    <= pick_flush_q;
      chk_q.internal <= pick_internal;
      chk_q.src      <= pick_q.src;
      chk_q.vc       <= pick_q.vc;
      chk_q.cls      <= pick_q.cls;
      chk_q.entry    <= pick_entry;
      issue_q        <= chk_q;
      issue_q.valid  <= chk_live;
    end
  end

  // The credit gate clears a VC that leaves the ready state, so a TLP issued
  // in that cycle consumes nothing there and owes no return. It is still
  // pushed, and the read engine removes it with the other records of its VC.
  assign consume = issue_q.valid && !issue_q.flush && fc_limit_i.vc_ready[issue_q.vc];
  assign issuing = issue_q.valid;

  always_comb begin
    issue_o       = '0;
    issue_o.valid = issuing && !issue_q.internal;
    issue_o.src   = issue_q.src;
    issue_o.vc    = issue_q.vc;
    issue_o.cls   = issue_q.cls;

    rec_push_o     = issuing;
    rec_o.internal = issue_q.internal;
    rec_o.flush    = issue_q.flush;
    rec_o.consumed = consume;
    rec_o.epoch    = epoch[issue_q.vc];
    rec_o.src      = issue_q.src;
    rec_o.vc       = issue_q.vc;
    rec_o.cls      = issue_q.cls;
    rec_o.entry    = issue_q.entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_issued_q <= 1'b0;
    end else if (issuing && issue_q.internal) begin
      int_issued_q <= 1'b1;
    end else if (int_clear_i) begin
      int_issued_q <= 1'b0;
    end
  end

  // Ordering barrier holds for every request or completion that issues
  `GSW_ASSERT(barrier_met_at_issue,
              !(issuing && !issue_q.flush && !issue_q.internal && (issue_q.cls != CLASS_P)
                && !((issue_q.cls == CLASS_CPL) && issue_q.entry.relaxed)
                && !issue_q.entry.id_ordered)
              || !barrier_unmet(issue_q.entry.barrier, ret_cnt_i[issue_q.src][issue_q.vc],
                                enq_cnt_i[issue_q.src][issue_q.vc]))
  `GSW_ASSERT(copy_barrier_met_at_issue,
              !(issuing && !issue_q.flush && issue_q.internal) || int_barrier_ok)
  `GSW_ASSERT(pick_still_present,
              !(pick_q.valid && !freeze_i && (pick_flush_q == flush_i)) || pick_present)
  `GSW_ASSERT(no_issue_when_full, !issuing || (rec_count_i < (INFLIGHT_W + 1)'(MAX_INFLIGHT)))
  `GSW_ASSERT(no_check_on_idle_vc, !chk_live || chk_q.flush || fc_limit_i.vc_ready[chk_q.vc])
  `GSW_ASSERT(no_advance_when_frozen, !(freeze_i && (pick_live || chk_live)))
  `GSW_ASSERT(no_issue_after_freeze, !(issuing && $past(freeze_i || freeze_start_i)))
  `GSW_ASSERT(int_clear_only_issued, !int_clear_i || int_issued_q)

endmodule
