// ============================================================================
// gsw_dl_rx.sv : receive data link layer
// ============================================================================

`include "gsw_assert.svh"

module gsw_dl_rx
  import gsw_pkg::*;
(
  input  logic                                 clk_i,
  input  logic                                 rst_ni,
  input  phy_beat_t                            phy_rx_i,
  input  dl_state_e                            dl_state_i,
  input  logic                [          15:0] acknak_limit_i,
  output tlp_beat_t                            tlp_o,
  output tlp_verdict_t                         verdict_o,
  output gsw_dllp_pkg::dllp_t [DLLP_SLOTS-1:0] dllp_o,
  output logic                                 tlp_seen_o,
  output logic                                 acknak_valid_o,
  output logic                                 acknak_nak_o,
  output seq_num_t                             acknak_seq_o,
  input  logic                                 acknak_taken_i,
  output logic                                 bad_tlp_o,
  output logic                                 bad_dllp_o,
  output logic                                 receiver_error_o
);

  localparam seq_num_t SEQ_HALF = seq_num_t'(1 << (SEQ_W - 1));

  // Register contents at the end of a TLP, seen through crc_o of the LCRC
  // pipeline, which covers the LCRC DW as well as the TLP.
  localparam logic [31:0] CRC_RESIDUE_GOOD =
      gsw_dllp_pkg::lcrc_lane(gsw_dllp_pkg::lcrc_step('0, '1));
  localparam logic [31:0] CRC_RESIDUE_NULL = '1;

  typedef enum logic [1:0] {
    SEQ_NEXT = 2'd0,
    SEQ_DUP  = 2'd1,
    SEQ_GAP  = 2'd2
  } seq_check_e;

  typedef struct packed {
    logic       forward;
    seq_check_e check;
    seq_num_t   seq;
    logic       epoch;
  } tlp_ctx_t;

  typedef struct packed {
    logic     valid;
    tlp_ctx_t ctx;
    logic     nullify;
    logic     cut_off;
    logic     synthetic;
    logic     old;
  } tlp_end_t;

  // --------------------------------------------------------------------------
  // Input register
  // --------------------------------------------------------------------------
  phy_beat_t phy_q;
  logic      accepting;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phy_q <= '0;
    end else begin
      phy_q <= phy_rx_i;
    end
  end

  assign accepting = (dl_state_i == DL_INIT) || (dl_state_i == DL_ACTIVE);

  // --------------------------------------------------------------------------
  // Sequence state
  // --------------------------------------------------------------------------
  // expect_seq_q is the number the next TLP must carry if every TLP whose
  // verdict is still pending passes. A bad verdict rolls it back to
  // next_rcv_seq_q and flips epoch_q, which marks every TLP accepted since then
  // as squashed.
  seq_num_t   next_rcv_seq_q;
  seq_num_t   expect_seq_q;
  logic       epoch_q;
  logic       nak_scheduled_q;

  // --------------------------------------------------------------------------
  // First beat check
  // --------------------------------------------------------------------------
  seq_num_t   rx_seq;
  seq_num_t   seq_behind;
  seq_check_e rx_check;

  assign rx_seq     = phy_q.data[0][SEQ_W-1:0];
  assign seq_behind = expect_seq_q - rx_seq;

  always_comb begin
    if (seq_behind == '0) begin
      rx_check = SEQ_NEXT;
    end else if (seq_behind <= SEQ_HALF) begin
      rx_check = SEQ_DUP;
    end else begin
      rx_check = SEQ_GAP;
    end
  end

  // --------------------------------------------------------------------------
  // TLP framing
  // --------------------------------------------------------------------------
  // A start inside an open TLP cuts the open one off and opens the new one as
  // ignored, so its later beats and its end are not reported again.
  logic                  active_q;
  logic                  ignore_q;
  tlp_ctx_t              current_q;
  logic                  beat;
  logic                  nested;
  logic                  stray_end;
  logic                  start;
  logic                  in_tlp;
  logic                  last;
  logic                  cut_off;
  logic [DLLP_SLOTS-1:0] slots_in_tlp;
  logic [DLLP_SLOTS-1:0] dllp_clash;
  tlp_ctx_t              ctx;

  assign beat      = accepting && phy_q.valid;
  assign nested    = beat && phy_q.tlp_start && (active_q || ignore_q);
  assign stray_end = beat && phy_q.tlp_end && !phy_q.tlp_start && !active_q && !ignore_q;
  assign start     = beat && phy_q.tlp_start && !nested;
  assign in_tlp    = beat && (start || (active_q && !nested));
  assign last      = in_tlp && phy_q.tlp_end;
  assign cut_off   = (!accepting || nested) && active_q && current_q.forward;

  always_comb begin
    for (int unsigned slot = 0; slot < DLLP_SLOTS; slot++) begin
      slots_in_tlp[slot] = (phy_q.tlp_start || phy_q.tlp_end || active_q || ignore_q)
                        && (!phy_q.tlp_end || (lane_t'(2 * slot) <= phy_q.end_lane));
    end
    dllp_clash = phy_q.dllp_valid & slots_in_tlp;
  end

  always_comb begin
    ctx = current_q;
    if (start) begin
      ctx.forward = rx_check == SEQ_NEXT;
      ctx.check   = rx_check;
      ctx.seq     = rx_seq;
      ctx.epoch   = epoch_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      ignore_q  <= 1'b0;
      current_q <= '0;
    end else begin
      if (!accepting || last || nested) begin
        active_q <= 1'b0;
      end else if (start) begin
        active_q <= 1'b1;
      end
      if (!accepting || (beat && phy_q.tlp_end)) begin
        ignore_q <= 1'b0;
      end else if (nested) begin
        ignore_q <= 1'b1;
      end
      if (start) begin
        current_q <= ctx;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Forwarded beats
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlp_o <= '0;
    end else begin
      tlp_o.valid    <= (in_tlp && ctx.forward) || cut_off;
      tlp_o.sop      <= start;
      tlp_o.eop      <= last || cut_off;
      tlp_o.eop_lane <= cut_off ? '0 : phy_q.end_lane;
      tlp_o.nullify  <= cut_off || (last && phy_q.nullify);
      tlp_o.data     <= phy_q.data;
    end
  end

  // --------------------------------------------------------------------------
  // LCRC
  // --------------------------------------------------------------------------
  logic        crc_valid;
  logic        crc_eop;
  logic [31:0] crc_value;

  gsw_lcrc32 u_lcrc32 (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .valid_i   (in_tlp),
    .sop_i     (start),
    .eop_i     (last),
    .eop_lane_i(phy_q.end_lane),
    .data_i    (phy_q.data),
    .valid_o   (crc_valid),
    .eop_o     (crc_eop),
    .crc_o     (crc_value)
  );

  // --------------------------------------------------------------------------
  // End records beside the LCRC pipeline
  // --------------------------------------------------------------------------
  // A record still in flight when the link leaves DL_Init or DL_Active is
  // marked old. Its TLP was received whole, so its verdict still goes to the
  // transaction layer, but it moves no sequence state and schedules no Ack or
  // Nak. The link control stays in DL_Inactive until these verdicts are out.
  tlp_end_t end_new;
  tlp_end_t end1_q;
  tlp_end_t end2_q;
  tlp_end_t ending;

  always_comb begin
    end_new           = '0;
    end_new.valid     = last || cut_off;
    end_new.ctx       = ctx;
    end_new.nullify   = phy_q.nullify;
    end_new.cut_off   = cut_off;
    end_new.synthetic = cut_off;
    if (cut_off) begin
      end_new.ctx.forward = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end1_q <= '0;
      end2_q <= '0;
    end else begin
      end1_q     <= end_new;
      end2_q     <= end1_q;
      end2_q.old <= end1_q.old || !accepting;
    end
  end

  always_comb begin
    ending     = end2_q;
    ending.old = end2_q.old || !accepting;
  end

  // --------------------------------------------------------------------------
  // Verdict
  // --------------------------------------------------------------------------
  logic        crc_pass;
  logic        null_pass;
  logic        stale;
  logic        live;
  logic        pass_good;
  logic        pass_dup;
  logic        tlp_error;
  logic        send_nak;
  logic        rollback;
  end_status_e status;

  assign crc_pass  = !ending.nullify && (crc_value == CRC_RESIDUE_GOOD);
  assign null_pass = ending.nullify && (crc_value == CRC_RESIDUE_NULL);
  assign stale     = ending.ctx.epoch != epoch_q;
  assign live      = ending.valid && !ending.cut_off && !null_pass && !stale;

  assign pass_good = live && !ending.old && ending.ctx.forward && crc_pass;
  assign pass_dup  = live && !ending.old && !ending.ctx.forward && crc_pass
                  && (ending.ctx.check == SEQ_DUP);
  assign tlp_error = live && !ending.old
                  && (!crc_pass || (!ending.ctx.forward && ending.ctx.check == SEQ_GAP));
  assign send_nak  = tlp_error && !nak_scheduled_q;
  assign rollback  = live && ending.ctx.forward && !crc_pass;

  always_comb begin
    if (ending.cut_off || null_pass) begin
      status = END_NULLIFIED;
    end else if (stale) begin
      status = END_SQUASHED;
    end else if (crc_pass) begin
      status = END_GOOD;
    end else begin
      status = END_BAD;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      verdict_o        <= '0;
      tlp_seen_o       <= 1'b0;
      bad_tlp_o        <= 1'b0;
      receiver_error_o <= 1'b0;
    end else begin
      verdict_o.valid  <= ending.valid && ending.ctx.forward;
      verdict_o.status <= status;
      tlp_seen_o       <= pass_good || pass_dup;
      bad_tlp_o        <= tlp_error;
      receiver_error_o <= nested || stray_end || (beat && dllp_clash != '0);
    end
  end

  // --------------------------------------------------------------------------
  // Sequence state update
  // --------------------------------------------------------------------------
  logic advance;

  assign advance = last && ctx.forward && !phy_q.nullify && (ctx.epoch == epoch_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_rcv_seq_q  <= '0;
      expect_seq_q    <= '0;
      epoch_q         <= 1'b0;
      nak_scheduled_q <= 1'b0;
    end else if (!accepting) begin
      next_rcv_seq_q  <= '0;
      expect_seq_q    <= '0;
      nak_scheduled_q <= 1'b0;
      // A failed old TLP still squashes the old TLPs behind it
      if (rollback) begin
        epoch_q <= !epoch_q;
      end
    end else begin
      if (pass_good) begin
        next_rcv_seq_q <= ending.ctx.seq + 1'b1;
      end

      if (rollback) begin
        expect_seq_q <= next_rcv_seq_q;
        epoch_q      <= !epoch_q;
      end else if (advance) begin
        expect_seq_q <= ctx.seq + 1'b1;
      end

      if (pass_good) begin
        nak_scheduled_q <= 1'b0;
      end else if (tlp_error) begin
        nak_scheduled_q <= 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Ack and Nak
  // --------------------------------------------------------------------------
  gsw_ack_sched u_ack_sched (
    .clk_i     (clk_i),
    .rst_ni    (rst_ni),
    .flush_i   (!accepting),
    .limit_i   (acknak_limit_i),
    .good_i    (pass_good),
    .dup_i     (pass_dup),
    .nak_i     (send_nak),
    .good_seq_i(ending.ctx.seq),
    .valid_o   (acknak_valid_o),
    .nak_o     (acknak_nak_o),
    .seq_o     (acknak_seq_o),
    .taken_i   (acknak_taken_i)
  );

  // --------------------------------------------------------------------------
  // DLLPs
  // --------------------------------------------------------------------------
  gsw_dllp_rx u_dllp_rx (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .enable_i    (accepting),
    .valid_i     (phy_q.valid),
    .dllp_valid_i(phy_q.dllp_valid & ~slots_in_tlp),
    .data_i      (phy_q.data),
    .dllp_o      (dllp_o),
    .bad_dllp_o  (bad_dllp_o)
  );

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(a_phy_valid_known, phy_q.valid)
  `GSW_ASSERT(a_phy_ctrl_known, phy_q.valid |-> !$isunknown({phy_q.tlp_start, phy_q.tlp_end}))
  `GSW_ASSERT(a_open_or_ignored, !(active_q && ignore_q))
  `GSW_ASSERT(a_crc_aligned, crc_eop == (ending.valid && !ending.synthetic))
  `GSW_ASSERT(a_crc_eop_valid, crc_eop |-> crc_valid)
  `GSW_ASSERT(a_verdict_after_eop, verdict_o.valid |-> $past(tlp_o.valid && tlp_o.eop, 2))
  `GSW_ASSERT(
      a_tlp_framing,
      tlp_o.valid && tlp_o.sop && !tlp_o.eop |=> !(tlp_o.valid && tlp_o.sop) until (tlp_o.valid && tlp_o.eop))
  `GSW_ASSERT(a_one_nak_while_scheduled, nak_scheduled_q |-> !send_nak)
  `GSW_ASSERT_KNOWN(a_verdict_known, verdict_o.valid)
  `GSW_ASSERT_KNOWN(a_tlp_valid_known, tlp_o.valid)
  `GSW_COVER(c_squash, verdict_o.valid && verdict_o.status == END_SQUASHED)
  `GSW_COVER(c_old_pass, verdict_o.valid && verdict_o.status == END_GOOD && !accepting)
  `GSW_COVER(c_rollback, rollback)
  `GSW_COVER(c_duplicate, pass_dup)
  `GSW_COVER(c_abort, cut_off)
  `GSW_COVER(c_nested_start, nested)
  `GSW_COVER(c_dllp_clash, beat && dllp_clash != '0)

endmodule
