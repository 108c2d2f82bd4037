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
  input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0]     id_uniform_i,
  input  logic       [NUM_PORTS-1:0][NUM_VCS-1:0][15:0] id_value_i,
  output qm_sel_t                                     issue_o,

  // Internal TLP source in slot PORT
  input  int_tx_t                                     int_tx_i,
  input  logic                                        int_clear_i,

  // Port state and settings
  input  fc_limit_t                                   fc_limit_i,
  input  arb_cfg_t                                    arb_cfg_i,
  input  logic                                        flush_i,

  // Read engine
  input  logic [INFLIGHT_W:0]                         rec_count_i,
  input  logic                                        freeze_i,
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
  logic                                                check_ok;
  logic                                                consume;
  logic        [NUM_VCS-1:0]                           epoch;
  logic        [NUM_VCS-1:0][NUM_CLASSES-1:0]          hdr_avail;
  logic        [NUM_VCS-1:0][NUM_CLASSES-1:0][TLP_CREDIT_W:0] data_avail;

  qm_sel_t     pick_q;
  logic        pick_flush_q;
  qm_entry_t   pick_entry;
  logic        pick_live;

  gsw_fc_gate u_gate (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .limit_i      (fc_limit_i),
    .check_valid_i(pick_live && !pick_flush_q),
    .check_vc_i   (pick_q.vc),
    .check_cls_i  (pick_q.cls),
    .check_data_i (pick_entry.data_credits),
    .check_ok_o   (check_ok),
    .consume_i    (consume),
    .epoch_o      (epoch),
    .ret_i        (credit_ret_i),
    .hdr_avail_o  (hdr_avail),
    .data_avail_o (data_avail)
  );

  // --------------------------------------------------------------------------
  // Internal source candidate
  // --------------------------------------------------------------------------
  logic      int_issued_q;
  qm_entry_t int_entry;
  logic      int_present;
  logic      int_barrier_ok;
  order_cnt_t int_gap;

  assign int_present = int_tx_i.valid && !int_issued_q;
  assign int_gap     = ret_cnt_i[UPSTREAM_PORT][int_tx_i.desc.egr_vc] - int_tx_i.barrier;
  assign int_barrier_ok = !int_tx_i.barrier_valid || !int_gap[ORDER_CNT_W-1];

  always_comb begin
    int_entry              = '0;
    int_entry.data_credits = int_tx_i.desc.data_credits;
    int_entry.order_id     = int_tx_i.desc.order_id;
  end

  // --------------------------------------------------------------------------
  // Eligibility, registered
  // --------------------------------------------------------------------------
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
          order_cnt_t  gap;
          tlp_credit_t need;

          issued_now = issuing && (pick_q.src == PORT_W'(slot)) && (pick_q.vc == VC_W'(vc))
                    && (pick_q.cls == tlp_class_e'(cls));
          if (slot == PORT) begin
            present  = int_present && (int_tx_i.desc.egr_vc == VC_W'(vc))
                    && (int_tx_i.desc.cls == tlp_class_e'(cls));
            order_ok = int_barrier_ok;
            need     = int_tx_i.desc.data_credits;
          end else begin
            present  = cand_i[slot][vc][cls].valid;
            gap      = ret_cnt_i[slot][vc] - cand_i[slot][vc][cls].entry.barrier;
            order_ok = (cls == int'(CLASS_P))
                    || ((cls == int'(CLASS_CPL)) && cand_i[slot][vc][cls].entry.relaxed)
                    || !gap[ORDER_CNT_W-1]
                    || (cand_i[slot][vc][cls].entry.id_ordered && id_uniform_i[slot][vc]
                        && (id_value_i[slot][vc] != cand_i[slot][vc][cls].entry.order_id));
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

  assign room = (rec_count_i + (INFLIGHT_W + 1)'(pick_q.valid)) < (INFLIGHT_W + 1)'(MAX_INFLIGHT);

  always_comb begin
    req = (freeze_i || !room || (elig_flush_q != flush_i)) ? '0 : elig_q;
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
    pick_valid = |src_valid;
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
  // Issue: check, consume, record
  // --------------------------------------------------------------------------
  logic pick_internal;
  logic pick_present;

  assign pick_internal = pick_q.src == PORT_W'(PORT);
  qm_cand_t pick_cand;

  assign pick_cand     = cand_i[pick_q.src][pick_q.vc][pick_q.cls];
  assign pick_present  = pick_internal ? int_present : pick_cand.valid;
  assign pick_entry    = pick_internal ? int_entry : pick_cand.entry;
  assign pick_live     = pick_q.valid && !freeze_i && pick_present && (pick_flush_q == flush_i);

  assign consume = pick_live && !pick_flush_q && check_ok;
  assign issuing = pick_live && (pick_flush_q || check_ok);

  always_comb begin
    issue_o       = pick_q;
    issue_o.valid = issuing && !pick_internal;

    rec_push_o    = issuing;
    rec_o.internal = pick_internal;
    rec_o.flush    = pick_flush_q;
    rec_o.consumed = consume;
    rec_o.epoch    = epoch[pick_q.vc];
    rec_o.src      = pick_q.src;
    rec_o.vc       = pick_q.vc;
    rec_o.cls      = pick_q.cls;
    rec_o.entry    = pick_entry;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      int_issued_q <= 1'b0;
    end else if (issuing && pick_internal) begin
      int_issued_q <= 1'b1;
    end else if (int_clear_i) begin
      int_issued_q <= 1'b0;
    end
  end

  // Ordering barrier holds for every request or completion that issues
  order_cnt_t issue_gap;

  assign issue_gap = ret_cnt_i[pick_q.src][pick_q.vc] - pick_entry.barrier;

  `GSW_ASSERT(barrier_met_at_issue,
              !(issuing && !pick_flush_q && !pick_internal && (pick_q.cls != CLASS_P)
                && !((pick_q.cls == CLASS_CPL) && pick_entry.relaxed) && !pick_entry.id_ordered)
              || !issue_gap[ORDER_CNT_W-1])
  `GSW_ASSERT(pick_still_present,
              !(pick_q.valid && !freeze_i && (pick_flush_q == flush_i)) || pick_present)
  `GSW_ASSERT(no_issue_when_full, !issuing || (rec_count_i < (INFLIGHT_W + 1)'(MAX_INFLIGHT)))
  `GSW_ASSERT(no_issue_on_idle_vc, !issuing || pick_flush_q || fc_limit_i.vc_ready[pick_q.vc])
  `GSW_ASSERT(int_clear_only_issued, !int_clear_i || int_issued_q)

endmodule
