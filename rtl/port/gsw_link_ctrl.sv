// ============================================================================
// gsw_link_ctrl.sv : DL control state machine and flow control init
// ============================================================================

`include "gsw_assert.svh"

module gsw_link_ctrl
  import gsw_pkg::*;
  import gsw_dllp_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,
  input  logic                         link_up_i,
  input  logic                         vc1_enable_i,
  input  logic                         hold_i,
  input  logic                         egress_empty_i,
  input  dllp_t       [DLLP_SLOTS-1:0] dllp_i,
  input  logic                         tlp_seen_i,
  input  fc_release_t                  release_i,
  input  logic        [          15:0] updatefc_limit_i,
  input  fc_charge_t                   charge_i,
  output logic                         overflow_o,
  input  fc_charge_t                   received_i,
  output dl_state_e                    dl_state_o,
  output logic                         start_ok_o,
  input  logic                         start_waiting_i,
  output fc_limit_t                    fc_limit_o,
  output logic                         fc_dllp_valid_o,
  output logic                         fc_dllp_urgent_o,
  output dword_t                       fc_dllp_body_o,
  input  logic                         fc_dllp_taken_i,
  output logic                         surprise_down_o,
  output logic                         fc_protocol_o
);

  localparam int unsigned TIMER_W = 16;
  localparam int unsigned ROTATION_W = 2;
  localparam int unsigned SETTLE_CYCLES = 8;
  localparam int unsigned SETTLE_W = $clog2(SETTLE_CYCLES + 1);

  typedef enum logic [2:0] {
    FC_IDLE  = 3'd0,
    FC_WAIT  = 3'd1,
    FC_INIT1 = 3'd2,
    FC_INIT2 = 3'd3,
    FC_DONE  = 3'd4
  } fc_state_e;

  typedef struct packed {
    logic         valid;
    logic         urgent;
    logic         update;
    logic         init2;
    vc_id_t       vc;
    tlp_class_e   cls;
    dword_t       body;
    hdr_credit_t  hdr_delta;
    data_credit_t data_delta;
  } fc_offer_t;

  // --------------------------------------------------------------------------
  // DL control state machine
  // --------------------------------------------------------------------------
  dl_state_e               dl_state_q;
  dl_state_e               dl_state_d;
  logic                    link_low_seen_q;
  logic                    go_down;
  logic     [SETTLE_W-1:0] settle_q;
  logic                    settled;
  fc_state_e [NUM_VCS-1:0] fc_state_q;
  fc_state_e [NUM_VCS-1:0] fc_state_d;

  assign go_down = !link_up_i || (hold_i && !(dl_state_q == DL_ACTIVE && start_waiting_i));
  assign settled = settle_q == SETTLE_W'(SETTLE_CYCLES);

  // A hold leaves DL_Active only once the PHY has taken a TLP start it was
  // offered. The hold is seen a cycle before LinkUp falls, and a start held
  // over into DL_Inactive would reach the PHY while LinkUp is still seen high.
  // No new start is offered once the hold is seen.
  //
  // A returning link stays in DL_Inactive, sending no InitFC, until nothing
  // routed to the port before LinkUp fell is held in the buffer slice. TLPs
  // queued for the old link are then all flushed and none is sent on the new one.
  always_comb begin
    dl_state_d = dl_state_q;
    case (dl_state_q)
      DL_INACTIVE: begin
        if (link_low_seen_q && !go_down && egress_empty_i && settled) begin
          dl_state_d = DL_INIT;
        end
      end
      DL_INIT: begin
        if (go_down) begin
          dl_state_d = DL_INACTIVE;
        end else if (fc_state_q[0] == FC_DONE) begin
          dl_state_d = DL_ACTIVE;
        end
      end
      DL_ACTIVE: begin
        if (go_down) begin
          dl_state_d = DL_INACTIVE;
        end
      end
      default: dl_state_d = DL_INACTIVE;
    endcase
  end

  // The receive DLL still reports verdicts of the old link for a few cycles
  // after DL_Inactive is entered. They must reach the credit counters before
  // FC init folds the old advertisement into the new one.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settle_q <= SETTLE_W'(SETTLE_CYCLES);
    end else if (dl_state_q != DL_INACTIVE) begin
      settle_q <= '0;
    end else if (!settled) begin
      settle_q <= settle_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dl_state_q      <= DL_INACTIVE;
      link_low_seen_q <= 1'b0;
      surprise_down_o <= 1'b0;
    end else begin
      dl_state_q <= dl_state_d;
      if (!link_up_i) begin
        link_low_seen_q <= 1'b1;
      end else if (dl_state_q == DL_INACTIVE && dl_state_d == DL_INIT) begin
        link_low_seen_q <= 1'b0;
      end
      surprise_down_o <= (dl_state_q == DL_ACTIVE) && !link_up_i && !hold_i;
    end
  end

  assign dl_state_o = dl_state_q;
  assign start_ok_o = dl_state_d == DL_ACTIVE && !hold_i;

  // --------------------------------------------------------------------------
  // Received FC DLLPs
  // --------------------------------------------------------------------------
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] init_hit;
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] init_split;
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] update_hit;
  hdr_credit_t  [NUM_VCS-1:0][NUM_CLASSES-1:0] rx_hdr_fc;
  data_credit_t [NUM_VCS-1:0][NUM_CLASSES-1:0] rx_data_fc;
  logic         [NUM_VCS-1:0]                  init2_hit;

  always_comb begin
    init_hit   = '0;
    init_split = '0;
    update_hit = '0;
    rx_hdr_fc  = '0;
    rx_data_fc = '0;
    init2_hit  = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        for (int unsigned slot = 0; slot < DLLP_SLOTS; slot++) begin
          if (dllp_i[slot].valid && dllp_i[slot].vc == vc_id_t'(vc)
              && dllp_i[slot].cls == tlp_class_e'(cls)) begin
            if (dllp_i[slot].kind == DLLP_KIND_INITFC1 || dllp_i[slot].kind == DLLP_KIND_INITFC2) begin
              // The first InitFC of a beat is the advertisement; a later one with
              // other values in the same beat is a protocol error, not a new limit
              if (!init_hit[vc][cls]) begin
                init_hit[vc][cls]   = 1'b1;
                rx_hdr_fc[vc][cls]  = dllp_i[slot].hdr_fc;
                rx_data_fc[vc][cls] = dllp_i[slot].data_fc;
              end else if (dllp_i[slot].hdr_fc != rx_hdr_fc[vc][cls]
                           || dllp_i[slot].data_fc != rx_data_fc[vc][cls]) begin
                init_split[vc][cls] = 1'b1;
              end
            end else if (dllp_i[slot].kind == DLLP_KIND_UPDATEFC) begin
              update_hit[vc][cls] = 1'b1;
              rx_hdr_fc[vc][cls]  = dllp_i[slot].hdr_fc;
              rx_data_fc[vc][cls] = dllp_i[slot].data_fc;
            end
          end
        end
      end
      for (int unsigned slot = 0; slot < DLLP_SLOTS; slot++) begin
        if (dllp_i[slot].valid && dllp_i[slot].vc == vc_id_t'(vc)
            && (dllp_i[slot].kind == DLLP_KIND_INITFC2 || dllp_i[slot].kind == DLLP_KIND_UPDATEFC)) begin
          init2_hit[vc] = 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Receive credit engines
  // --------------------------------------------------------------------------
  logic         [NUM_VCS-1:0]                  fc_start;
  logic         [NUM_VCS-1:0]                  fc_latch;
  logic         [NUM_VCS-1:0]                  fc_check;
  logic         [NUM_VCS-1:0]                  vc_overflow;
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] sent;
  hdr_credit_t  [NUM_VCS-1:0][NUM_CLASSES-1:0] allocated_hdr;
  data_credit_t [NUM_VCS-1:0][NUM_CLASSES-1:0] allocated_data;
  hdr_credit_t  [NUM_VCS-1:0][NUM_CLASSES-1:0] pending_hdr;
  data_credit_t [NUM_VCS-1:0][NUM_CLASSES-1:0] pending_data;
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] update_due;
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] update_urgent;
  fc_offer_t                                   offer_q;

  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_fc_rx
    assign fc_start[vc] = fc_state_q[vc] == FC_WAIT;
    assign fc_check[vc] = fc_state_q[vc] inside {FC_INIT1, FC_INIT2, FC_DONE};

    gsw_fc_rx #(
      .VC(vc)
    ) u_fc_rx (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .release_i       (release_i),
      .start_i         (fc_start[vc]),
      .latch_o         (fc_latch[vc]),
      .check_i         (fc_check[vc]),
      .charge_i        (charge_i),
      .overflow_o      (vc_overflow[vc]),
      .received_i      (received_i),
      .sent_i          (sent[vc]),
      .sent_hdr_i      (offer_q.hdr_delta),
      .sent_data_i     (offer_q.data_delta),
      .allocated_hdr_o (allocated_hdr[vc]),
      .allocated_data_o(allocated_data[vc]),
      .pending_hdr_o   (pending_hdr[vc]),
      .pending_data_o  (pending_data[vc]),
      .due_o           (update_due[vc]),
      .urgent_o        (update_urgent[vc])
    );
  end

  assign overflow_o = |vc_overflow;

  // --------------------------------------------------------------------------
  // FC init state machines
  // --------------------------------------------------------------------------
  logic [NUM_VCS-1:0]                  vc_allowed;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] got_init_q;
  logic [NUM_VCS-1:0]                  got_init2_q;
  logic [NUM_VCS-1:0][ ROTATION_W-1:0] rotation_q;
  logic [NUM_VCS-1:0][ ROTATION_W-1:0] rotation_next;
  logic [NUM_VCS-1:0]                  round_sent_q;
  logic [NUM_VCS-1:0]                  init_taken;
  logic [NUM_VCS-1:0]                  offer_stale;
  logic                                offer_live;

  assign vc_allowed[0] = !go_down && (dl_state_q != DL_INACTIVE);
  assign vc_allowed[1] = !go_down && (dl_state_q == DL_ACTIVE) && vc1_enable_i;

  // An InitFC counts toward the round only if it matches the current state
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_init_taken
    assign init_taken[vc] = fc_dllp_taken_i && !offer_q.update && offer_q.vc == vc_id_t'(vc)
                         && !offer_stale[vc];
    assign rotation_next[vc]   = !init_taken[vc] ? rotation_q[vc]
                          : (rotation_q[vc] == ROTATION_W'(NUM_CLASSES - 1)) ? '0 : rotation_q[vc] + 1'b1;
  end

  always_comb begin
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      fc_state_d[vc] = fc_state_q[vc];
      if (!vc_allowed[vc]) begin
        fc_state_d[vc] = FC_IDLE;
      end else begin
        case (fc_state_q[vc])
          FC_IDLE: fc_state_d[vc] = FC_WAIT;
          FC_WAIT: begin
            if (fc_latch[vc]) begin
              fc_state_d[vc] = FC_INIT1;
            end
          end
          FC_INIT1: begin
            if ((&got_init_q[vc]) && round_sent_q[vc]) begin
              fc_state_d[vc] = FC_INIT2;
            end
          end
          FC_INIT2: begin
            if (got_init2_q[vc] && round_sent_q[vc]) begin
              fc_state_d[vc] = FC_DONE;
            end
          end
          FC_DONE: fc_state_d[vc] = FC_DONE;
          default: fc_state_d[vc] = FC_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        fc_state_q[vc] <= FC_IDLE;
      end
      got_init_q   <= '0;
      got_init2_q  <= '0;
      rotation_q   <= '0;
      round_sent_q <= '0;
    end else begin
      fc_state_q <= fc_state_d;
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        if (fc_state_d[vc] == FC_IDLE) begin
          got_init_q[vc]   <= '0;
          got_init2_q[vc]  <= 1'b0;
          rotation_q[vc]   <= '0;
          round_sent_q[vc] <= 1'b0;
        end else if (fc_state_q[vc] != fc_state_d[vc]) begin
          rotation_q[vc]   <= '0;
          round_sent_q[vc] <= 1'b0;
        end else begin
          rotation_q[vc] <= rotation_next[vc];
          if (init_taken[vc] && rotation_q[vc] == ROTATION_W'(NUM_CLASSES - 1)) begin
            round_sent_q[vc] <= 1'b1;
          end
        end

        if (fc_state_q[vc] inside {FC_WAIT, FC_INIT1}) begin
          got_init_q[vc] <= got_init_q[vc] | init_hit[vc];
        end
        if (fc_state_q[vc] inside {FC_WAIT, FC_INIT1, FC_INIT2}
            && (init2_hit[vc] || (vc == 0 && tlp_seen_i))) begin
          got_init2_q[vc] <= 1'b1;
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // Flow control protocol checks
  // --------------------------------------------------------------------------
  localparam hdr_credit_t  HDR_HALF  = hdr_credit_t'(1 << (HDR_CREDIT_W - 1));
  localparam data_credit_t DATA_HALF = data_credit_t'(1 << (DATA_CREDIT_W - 1));

  fc_limit_t                           limit_q;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] init_changed;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] update_bad;

  always_comb begin
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        hdr_credit_t  hdr_step;
        data_credit_t data_step;
        hdr_step  = rx_hdr_fc[vc][cls] - limit_q.hdr_limit[vc][cls];
        data_step = rx_data_fc[vc][cls] - limit_q.data_limit[vc][cls];
        init_changed[vc][cls] = fc_state_q[vc] inside {FC_WAIT, FC_INIT1} && init_hit[vc][cls]
                             && (init_split[vc][cls]
                                 || (got_init_q[vc][cls]
                                     && (rx_hdr_fc[vc][cls] != limit_q.hdr_limit[vc][cls]
                                         || rx_data_fc[vc][cls] != limit_q.data_limit[vc][cls])));
        update_bad[vc][cls]   = fc_state_q[vc] inside {FC_INIT2, FC_DONE} && update_hit[vc][cls]
                             && ((!limit_q.hdr_infinite[vc][cls] && hdr_step > HDR_HALF)
                                 || (!limit_q.data_infinite[vc][cls] && data_step > DATA_HALF));
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fc_protocol_o <= 1'b0;
    end else begin
      fc_protocol_o <= |{init_changed, update_bad};
    end
  end

  // --------------------------------------------------------------------------
  // Partner credit limits
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      limit_q <= '0;
    end else begin
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        limit_q.vc_ready[vc] <= fc_state_d[vc] == FC_DONE;
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          if (fc_state_q[vc] == FC_IDLE) begin
            limit_q.hdr_infinite[vc][cls]  <= 1'b0;
            limit_q.data_infinite[vc][cls] <= 1'b0;
            limit_q.hdr_limit[vc][cls]     <= '0;
            limit_q.data_limit[vc][cls]    <= '0;
          end else if (fc_state_q[vc] inside {FC_WAIT, FC_INIT1} && init_hit[vc][cls]
                       && !got_init_q[vc][cls]) begin
            limit_q.hdr_infinite[vc][cls]  <= rx_hdr_fc[vc][cls] == '0;
            limit_q.data_infinite[vc][cls] <= rx_data_fc[vc][cls] == '0;
            limit_q.hdr_limit[vc][cls]     <= rx_hdr_fc[vc][cls];
            limit_q.data_limit[vc][cls]    <= rx_data_fc[vc][cls];
          end else if (update_hit[vc][cls] && !update_bad[vc][cls]
                       && fc_state_q[vc] inside {FC_INIT2, FC_DONE}) begin
            if (!limit_q.hdr_infinite[vc][cls]) begin
              limit_q.hdr_limit[vc][cls] <= rx_hdr_fc[vc][cls];
            end
            if (!limit_q.data_infinite[vc][cls]) begin
              limit_q.data_limit[vc][cls] <= rx_data_fc[vc][cls];
            end
          end
        end
      end
    end
  end

  assign fc_limit_o = limit_q;

  // --------------------------------------------------------------------------
  // UpdateFC timer
  // --------------------------------------------------------------------------
  // On expiry every initialized class is refreshed, whether or not credits
  // wait, so that a lost UpdateFC is repaired. A new round starts only once
  // every class of the last one has been sent, because the pick favours the
  // lowest class and a limit shorter than a round would otherwise starve the
  // others.
  logic [TIMER_W-1:0]                  timer_q;
  logic                                timer_expired;
  logic                                round_open;
  logic [NUM_VCS-1:0][NUM_CLASSES-1:0] refresh_q;

  assign timer_expired = timer_q >= updatefc_limit_i;
  assign round_open    = |refresh_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      timer_q   <= '0;
      refresh_q <= '0;
    end else begin
      if (dl_state_q != DL_ACTIVE || timer_expired) begin
        timer_q <= '0;
      end else begin
        timer_q <= timer_q + 1'b1;
      end
      for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
        for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
          if (fc_state_q[vc] != FC_DONE) begin
            refresh_q[vc][cls] <= 1'b0;
          end else if (dl_state_q == DL_ACTIVE && timer_expired && !round_open) begin
            refresh_q[vc][cls] <= 1'b1;
          end else if (sent[vc][cls]) begin
            refresh_q[vc][cls] <= 1'b0;
          end
        end
      end
    end
  end

  // --------------------------------------------------------------------------
  // DLLP offer
  // --------------------------------------------------------------------------
  // Priority: VC0 InitFC, urgent UpdateFC, routine UpdateFC, VC1 InitFC. A
  // routine offer that has not been taken is replaced as soon as an urgent one
  // appears, because the transmitter takes routine DLLPs only when idle.
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] update_taken;
  logic                                        repeat_pick;
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] urgent_candidate;
  logic         [NUM_VCS-1:0][NUM_CLASSES-1:0] routine_candidate;
  logic         [NUM_VCS-1:0]                  init_candidate;
  logic                                        any_urgent;
  logic                                        any_routine;
  vc_id_t                                      pick_vc;
  tlp_class_e                                  pick_cls;
  fc_offer_t                                   offer_d;
  logic                                        reload;
  hdr_credit_t  [NUM_VCS-1:0][NUM_CLASSES-1:0] update_hdr;
  data_credit_t [NUM_VCS-1:0][NUM_CLASSES-1:0] update_data;
  hdr_credit_t                                 pick_hdr_update;
  data_credit_t                                pick_data_update;
  hdr_credit_t                                 pick_hdr_pending;
  data_credit_t                                pick_data_pending;

  // vc_ready is the registered copy of FC_DONE, which keeps the state decode
  // off the path through the priority pick and the credit adders
  always_comb begin
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      init_candidate[vc] = fc_state_q[vc] inside {FC_INIT1, FC_INIT2};
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        update_taken[vc][cls] = fc_dllp_taken_i && offer_q.update && offer_q.vc == vc_id_t'(vc)
                             && offer_q.cls == tlp_class_e'(cls);
        urgent_candidate[vc][cls] = limit_q.vc_ready[vc] && update_urgent[vc][cls];
        routine_candidate[vc][cls] = limit_q.vc_ready[vc]
                             && (update_due[vc][cls] || refresh_q[vc][cls]);
      end
    end
  end

  assign any_urgent  = |urgent_candidate;
  assign any_routine = |routine_candidate;

  // Lowest VC and class first
  always_comb begin
    logic found;
    found    = 1'b0;
    pick_vc  = '0;
    pick_cls = CLASS_P;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (!found && (any_urgent ? urgent_candidate[vc][cls] : routine_candidate[vc][cls])) begin
          found    = 1'b1;
          pick_vc  = vc_id_t'(vc);
          pick_cls = tlp_class_e'(cls);
        end
      end
    end
  end

  // Every class's new limit is summed beside the priority pick, which then
  // only selects one
  always_comb begin
    pick_hdr_update   = '0;
    pick_data_update  = '0;
    pick_hdr_pending  = '0;
    pick_data_pending = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        update_hdr[vc][cls]  = allocated_hdr[vc][cls] + pending_hdr[vc][cls];
        update_data[vc][cls] = allocated_data[vc][cls] + pending_data[vc][cls];
        if (pick_vc == vc_id_t'(vc) && pick_cls == tlp_class_e'(cls)) begin
          pick_hdr_update   = update_hdr[vc][cls];
          pick_data_update  = update_data[vc][cls];
          pick_hdr_pending  = pending_hdr[vc][cls];
          pick_data_pending = pending_data[vc][cls];
        end
      end
    end
  end

  // The class whose UpdateFC is taken this cycle still shows as due, so it is
  // not offered again until its flags have caught up. Applying taken_i this
  // late keeps it off the priority and adder path.
  hdr_credit_t  [NUM_VCS-1:0] init_hdr;
  data_credit_t [NUM_VCS-1:0] init_data;

  always_comb begin
    init_hdr  = '0;
    init_data = '0;
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        if (rotation_next[vc] == ROTATION_W'(cls)) begin
          init_hdr[vc]  = allocated_hdr[vc][cls];
          init_data[vc] = allocated_data[vc][cls];
        end
      end
    end
  end

  assign repeat_pick = fc_dllp_taken_i && offer_q.update && offer_q.vc == pick_vc
                    && offer_q.cls == pick_cls;

  always_comb begin
    offer_d = '0;
    if (dl_state_q == DL_INACTIVE || go_down) begin
      offer_d = '0;
    end else if (init_candidate[0]) begin
      offer_d.valid = 1'b1;
      offer_d.urgent = 1'b1;
      offer_d.init2 = fc_state_q[0] == FC_INIT2;
      offer_d.vc = '0;
      offer_d.cls = tlp_class_e'(rotation_next[0]);
      offer_d.body = dllp_fc_body(
        offer_d.init2 ? DLLP_KIND_INITFC2 : DLLP_KIND_INITFC1,
        offer_d.cls,
        '0,
        init_hdr[0],
        init_data[0]
      );
    end else if (any_urgent || any_routine) begin
      offer_d.valid = !repeat_pick;
      offer_d.urgent = any_urgent;
      offer_d.update = 1'b1;
      offer_d.vc = pick_vc;
      offer_d.cls = pick_cls;
      offer_d.hdr_delta = pick_hdr_pending;
      offer_d.data_delta = pick_data_pending;
      offer_d.body = dllp_fc_body(
        DLLP_KIND_UPDATEFC,
        pick_cls,
        pick_vc,
        pick_hdr_update,
        pick_data_update
      );
    end else if (init_candidate[1]) begin
      offer_d.valid = 1'b1;
      offer_d.init2 = fc_state_q[1] == FC_INIT2;
      offer_d.vc = vc_id_t'(1);
      offer_d.cls = tlp_class_e'(rotation_next[1]);
      offer_d.body = dllp_fc_body(
        offer_d.init2 ? DLLP_KIND_INITFC2 : DLLP_KIND_INITFC1,
        offer_d.cls,
        vc_id_t'(1),
        init_hdr[1],
        init_data[1]
      );
    end
  end

  // An offer left over from an earlier state is withdrawn before it is taken
  always_comb begin
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      if (offer_q.update) begin
        offer_stale[vc] = fc_state_q[vc] != FC_DONE;
      end else begin
        offer_stale[vc] = !(fc_state_q[vc] inside {FC_INIT1, FC_INIT2})
                       || (offer_q.init2 != (fc_state_q[vc] == FC_INIT2));
      end
    end
  end

  assign offer_live = offer_q.valid && !offer_stale[offer_q.vc] && !go_down
                   && dl_state_q != DL_INACTIVE;
  assign reload = !offer_live || fc_dllp_taken_i || (!offer_q.urgent && any_urgent);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      offer_q <= '0;
    end else if (reload) begin
      offer_q <= offer_d;
    end
  end

  always_comb begin
    for (int unsigned vc = 0; vc < NUM_VCS; vc++) begin
      for (int unsigned cls = 0; cls < NUM_CLASSES; cls++) begin
        sent[vc][cls] = update_taken[vc][cls];
      end
    end
  end

  assign fc_dllp_valid_o  = offer_live;
  assign fc_dllp_urgent_o = offer_q.urgent;
  assign fc_dllp_body_o   = offer_q.body;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT_KNOWN(a_state_known, dl_state_q)
  `GSW_ASSERT_KNOWN(a_offer_known, fc_dllp_valid_o)
  `GSW_ASSERT(a_taken_needs_valid, fc_dllp_taken_i |-> fc_dllp_valid_o)
  `GSW_ASSERT(a_no_offer_inactive, dl_state_q == DL_INACTIVE |-> !fc_dllp_valid_o)
  `GSW_ASSERT(a_active_vc0_ready, dl_state_q == DL_ACTIVE |-> fc_state_q[0] == FC_DONE)
  `GSW_ASSERT(a_vc1_after_vc0, fc_state_q[1] != FC_IDLE |-> dl_state_q == DL_ACTIVE)
  `GSW_ASSERT(a_ready_inactive, dl_state_q == DL_INACTIVE |=> fc_limit_o.vc_ready == '0)
  `GSW_ASSERT(a_up_after_low,
              dl_state_q == DL_INACTIVE && dl_state_d == DL_INIT |-> link_low_seen_q)
  `GSW_ASSERT(a_up_after_empty,
              dl_state_q == DL_INACTIVE && dl_state_d == DL_INIT |-> egress_empty_i)
  for (genvar vc = 0; vc < NUM_VCS; vc++) begin : g_ready_check
    `GSW_ASSERT(a_ready_is_done, limit_q.vc_ready[vc] == (fc_state_q[vc] == FC_DONE))
  end

  `GSW_COVER(c_vc0_wait, fc_state_q[0] == FC_WAIT && !fc_latch[0])
  `GSW_COVER(c_relink_wait, dl_state_q == DL_INACTIVE && link_low_seen_q && !go_down
                            && !egress_empty_i)
  `GSW_COVER(c_fc_protocol, fc_protocol_o)
  `GSW_COVER(c_urgent_preempt, offer_live && !offer_q.urgent && any_urgent && !fc_dllp_taken_i)
  `GSW_COVER(c_vc1_done, fc_state_q[1] == FC_DONE)

endmodule
