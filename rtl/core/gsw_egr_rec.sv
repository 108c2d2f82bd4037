// ============================================================================
// gsw_egr_rec.sv : issued records and retirement of one egress
// ============================================================================

`include "gsw_assert.svh"

module gsw_egr_rec
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,

  // Scheduler
  input  logic                            rec_push_i,
  input  egr_rec_t                        rec_i,
  output logic [INFLIGHT_W:0]             rec_count_o,
  output credit_ret_t                     credit_ret_o,

  // Record reads of the stream
  input  rec_ptr_t                        cur_ptr_i,
  output egr_rec_t                        cur_rec_o,
  output rec_state_e                      cur_state_o,
  input  rec_ptr_t                        rm_ptr_i,
  output egr_rec_t                        rm_rec_o,
  output rec_ptr_t                        wr_ptr_o,
  output rec_ptr_t                        ret_ptr_o,
  output rec_ptr_t                        str_ptr_o,
  output logic [INFLIGHT_W:0]             unstarted_o,

  // Stream events
  input  logic                            set_state_i,
  input  rec_ptr_t                        set_state_ptr_i,
  input  rec_state_e                      set_state_val_i,
  input  credit_ret_t                     stream_ret_i,
  input  logic                            hdr_accept_i,
  input  logic                            end_good_i,
  input  free_req_t                       free_push_i,
  output logic                            free_full_o,
  input  discard_req_t                    head_discard_i,

  // Rewind walk
  input  logic                            walk_step_i,
  input  logic                            walk_last_i,
  input  rec_ptr_t                        walk_ptr_i,
  input  logic                            walk_leave_i,
  input  logic         [NUM_VCS-1:0]      leave_vc_i,

  // Read pipeline feed
  input  logic                            restart_i,
  input  rec_ptr_t                        restart_ptr_i,
  input  logic [INFLIGHT_W:0]             restart_left_i,
  input  logic                            restart_drops_push_i,
  output logic                            next_valid_o,
  output logic                            next_skip_o,
  output rec_ptr_t                        next_ptr_o,
  output egr_rec_t                        next_rec_o,
  input  logic                            next_take_i,

  // Port completions
  input  egr_done_t                       egr_done_i,
  input  logic                            pnull_clear_i,
  output logic                            pnull_o,
  output rec_ptr_t                        pnull_rec_o,
  output logic                            pnull_start_o,

  // Queue manager
  output qm_sel_t                         retire_o,
  output qm_rewind_t                      rewind_o,
  output posted_ret_t                     posted_ret_o,

  // Buffer
  output free_req_t                       free_o,
  output discard_req_t                    discard_o,
  input  logic                            discard_ready_i,

  // Internal function
  output logic                            int_tx_pop_o,
  output logic                            int_clear_o
);

  localparam int unsigned FREE_DEPTH = 4;

  // ==========================================================================
  // Issued records
  // ==========================================================================
  egr_rec_t   rec_q   [MAX_INFLIGHT];
  rec_state_e state_q [MAX_INFLIGHT];
  rec_ptr_t   wr_ptr_q;
  rec_ptr_t   ret_ptr_q;
  rec_ptr_t   hd_ptr_q;
  logic [INFLIGHT_W:0] count_q;
  logic [INFLIGHT_W:0] hd_left_q;

  // Per record: still counted in its queue, holding credits, completed by
  // the port, and owning an entry in the free FIFO
  logic [MAX_INFLIGHT-1:0] queued_q;
  logic [MAX_INFLIGHT-1:0] credit_q;
  logic [MAX_INFLIGHT-1:0] done_q;
  logic [MAX_INFLIGHT-1:0] has_free_q;

  // Stream position: next record to start, and records started but not retired
  rec_ptr_t            str_ptr_q;
  logic [INFLIGHT_W:0] str_count_q;

  // Oldest TLP that the port ended nullified on its own
  logic     pnull_q;
  rec_ptr_t pnull_rec_q;

  logic     retire_take;
  logic     str_take;
  logic     truncate;

  // Queue manager events, registered on their way out
  qm_sel_t     retire;
  qm_rewind_t  rewind;
  posted_ret_t posted_ret;

  assign rec_count_o  = count_q;
  assign cur_rec_o    = rec_q[cur_ptr_i];
  assign cur_state_o  = state_q[cur_ptr_i];
  assign unstarted_o  = count_q - str_count_q;
  assign rm_rec_o     = rec_q[rm_ptr_i];
  assign wr_ptr_o     = wr_ptr_q;
  assign ret_ptr_o    = ret_ptr_q;
  assign str_ptr_o    = str_ptr_q;
  assign next_valid_o = hd_left_q != '0;
  assign next_skip_o  = state_q[hd_ptr_q] == REC_REMOVED;
  assign next_ptr_o   = hd_ptr_q;
  assign next_rec_o   = rec_q[hd_ptr_q];
  assign pnull_o      = pnull_q;
  assign pnull_rec_o  = pnull_rec_q;

  // ==========================================================================
  // Rewind walk, newest record first
  // ==========================================================================
  // Records the port has not seen are dropped. Records it has seen stay and
  // wait for their nullified completions, but their queues are rewound.
  // A leave walk takes only the records of the leaving VCs that have not
  // started or were cut short for the leave, and leaves the others in place.
  /* verilator lint_off UNUSEDSIGNAL */
  egr_rec_t    walk_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  rec_state_e  walk_state;
  logic        walk_seen;
  logic        walk_take;
  logic        leave_hit;
  rec_ptr_t    walk_offset;
  credit_ret_t walk_ret;

  assign walk_rec    = rec_q[walk_ptr_i];
  assign walk_state  = state_q[walk_ptr_i];
  assign walk_offset = walk_ptr_i - ret_ptr_q;
  assign walk_seen   = (INFLIGHT_W + 1)'(walk_offset) < str_count_q;
  assign leave_hit   = leave_vc_i[walk_rec.vc] && !walk_rec.flush && queued_q[walk_ptr_i]
                    && ((walk_state == REC_ISSUED) || (walk_state == REC_SENT_RETRY));
  assign walk_take   = walk_step_i && (!walk_leave_i || leave_hit);

  always_comb begin
    rewind   = '0;
    walk_ret = '0;
    truncate = walk_step_i && walk_last_i && !walk_leave_i;
    if (walk_take && queued_q[walk_ptr_i]) begin
      rewind.valid = !walk_rec.internal;
      rewind.src   = walk_rec.src;
      rewind.vc    = walk_rec.vc;
      rewind.cls   = walk_rec.cls;
      rewind.entry = walk_rec.entry;
    end
    walk_ret.valid        = walk_take && credit_q[walk_ptr_i] && walk_rec.consumed;
    walk_ret.epoch        = walk_rec.epoch;
    walk_ret.vc           = walk_rec.vc;
    walk_ret.cls          = walk_rec.cls;
    walk_ret.data_credits = walk_rec.entry.data_credits;
  end

  // Returns reach the credit gate a cycle late, which only delays a send
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      credit_ret_o <= '0;
    end else begin
      credit_ret_o <= walk_step_i ? walk_ret : stream_ret_i;
    end
  end

  // ==========================================================================
  // Completions from the port
  // ==========================================================================
  // Every TLP whose header the port took gets exactly one completion, in order.
  rec_ptr_t seen_head;
  logic     seen_empty;
  logic     done_port_null;

  gsw_fifo #(
    .DEPTH(MAX_INFLIGHT),
    .T    (rec_ptr_t)
  ) u_seen_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (hdr_accept_i),
    .data_i (cur_ptr_i),
    /* verilator lint_off PINCONNECTEMPTY */
    .full_o (),  // one entry per record at most
    .pop_i  (egr_done_i.valid),
    .data_o (seen_head),
    .empty_o(seen_empty),
    .count_o()
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // A nullified completion for a TLP the engine did not nullify
  assign done_port_null = egr_done_i.valid && egr_done_i.nullified
                       && ((state_q[seen_head] == REC_SENT) || (state_q[seen_head] == REC_ISSUED));
  assign pnull_start_o  = done_port_null && !pnull_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pnull_q     <= 1'b0;
      pnull_rec_q <= '0;
    end else if (pnull_clear_i) begin
      pnull_q <= 1'b0;
    end else if (done_port_null && !pnull_q) begin
      pnull_q     <= 1'b1;
      pnull_rec_q <= seen_head;
    end
  end

  // ==========================================================================
  // Retirement in issue order
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  egr_rec_t   ret_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  rec_state_e ret_state;
  logic       ret_done;
  logic       ret_sent;
  logic       ret_ready;
  logic       ret_release;
  logic       ret_pop;
  logic       ret_discard;
  free_req_t  free_head;
  logic       free_empty;
  logic       free_pop;

  assign ret_rec   = rec_q[ret_ptr_q];
  assign ret_state = state_q[ret_ptr_q];
  assign ret_done  = done_q[ret_ptr_q];
  assign ret_sent  = (ret_state == REC_SENT) || (ret_state == REC_SENT_BAD)
                  || (ret_state == REC_SENT_RETRY);

  // Bad TLPs are discarded only here, once nothing before them can rewind
  assign ret_discard = ret_sent && ret_done && (ret_state == REC_SENT_BAD);
  assign ret_ready   = (count_q != '0) && !walk_step_i && !pnull_q
                    && ((ret_sent && ret_done) || (ret_state == REC_REMOVED))
                    && (!ret_discard || discard_ready_i);
  assign ret_pop     = ret_ready && (str_count_q != '0);
  assign ret_release = ret_pop && (ret_state != REC_SENT_RETRY) && queued_q[ret_ptr_q];
  assign retire_take = ret_pop;
  assign free_pop    = ret_pop && has_free_q[ret_ptr_q];

  always_comb begin
    discard_o = head_discard_i;
    if (ret_discard && (count_q != '0) && !walk_step_i && !pnull_q) begin
      discard_o.valid = 1'b1;
      discard_o.src   = ret_rec.src;
      discard_o.idx   = ret_rec.entry.idx;
    end
  end

  gsw_fifo #(
    .DEPTH(FREE_DEPTH),
    .T    (free_req_t)
  ) u_free_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (end_good_i),
    .data_i (free_push_i),
    .full_o (free_full_o),
    .pop_i  (free_pop),
    .data_o (free_head),
    .empty_o(free_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o()  // the full flag is enough
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // Cells go back only once the port confirms the TLP left un-nullified
  always_comb begin
    free_o       = free_head;
    free_o.valid = free_pop && (ret_state == REC_SENT);
  end

  always_comb begin
    retire       = '0;
    retire.valid = ret_release && !ret_rec.internal;
    retire.src   = ret_rec.src;
    retire.vc    = ret_rec.vc;
    retire.cls   = ret_rec.cls;

    posted_ret       = '0;
    posted_ret.valid = ret_release && !ret_rec.internal && (ret_rec.cls == CLASS_P);
    posted_ret.src   = ret_rec.src;
    posted_ret.vc    = ret_rec.vc;

    int_tx_pop_o = ret_release && ret_rec.internal;
    int_clear_o  = int_tx_pop_o || (walk_take && walk_rec.internal && queued_q[walk_ptr_i]);
  end

  // ==========================================================================
  // Record FIFO
  // ==========================================================================
  // Records the stream has taken, either sent to the port or removed
  assign str_take = hdr_accept_i || (set_state_i && (set_state_val_i == REC_REMOVED));

  always_ff @(posedge clk_i) begin
    if (rec_push_i) begin
      rec_q[wr_ptr_q] <= rec_i;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      ret_ptr_q   <= '0;
      hd_ptr_q    <= '0;
      str_ptr_q   <= '0;
      count_q     <= '0;
      str_count_q <= '0;
      hd_left_q   <= '0;
      queued_q    <= '0;
      credit_q    <= '0;
      done_q      <= '0;
      has_free_q  <= '0;
      for (int rec = 0; rec < MAX_INFLIGHT; rec++) begin
        state_q[rec] <= REC_ISSUED;
      end
    end else begin
      if (rec_push_i) begin
        state_q[wr_ptr_q]    <= REC_ISSUED;
        queued_q[wr_ptr_q]   <= 1'b1;
        credit_q[wr_ptr_q]   <= rec_i.consumed;
        done_q[wr_ptr_q]     <= 1'b0;
        has_free_q[wr_ptr_q] <= 1'b0;
      end
      if (set_state_i) begin
        state_q[set_state_ptr_i] <= set_state_val_i;
      end
      if (stream_ret_i.valid) begin
        credit_q[set_state_ptr_i] <= 1'b0;
      end
      if (end_good_i) begin
        has_free_q[cur_ptr_i] <= 1'b1;
      end
      if (egr_done_i.valid) begin
        done_q[seen_head] <= 1'b1;
      end

      // A walked record keeps its place only if the port has seen it
      if (walk_take) begin
        queued_q[walk_ptr_i] <= 1'b0;
        credit_q[walk_ptr_i] <= 1'b0;
        if (walk_leave_i) begin
          if (walk_state == REC_ISSUED) begin
            state_q[walk_ptr_i] <= REC_REMOVED;
          end
        end else if (walk_seen) begin
          state_q[walk_ptr_i] <= REC_SENT_RETRY;
        end
      end

      if (truncate) begin
        wr_ptr_q <= str_ptr_q;
        count_q  <= str_count_q;
      end else begin
        wr_ptr_q <= wr_ptr_q + INFLIGHT_W'(rec_push_i);
        count_q  <= count_q + (INFLIGHT_W + 1)'(rec_push_i) - (INFLIGHT_W + 1)'(retire_take);
      end
      if (retire_take) begin
        ret_ptr_q <= ret_ptr_q + 1'b1;
      end
      if (str_take) begin
        str_ptr_q <= str_ptr_q + 1'b1;
      end
      str_count_q <= str_count_q + (INFLIGHT_W + 1)'(str_take) - (INFLIGHT_W + 1)'(retire_take);

      if (restart_i) begin
        hd_ptr_q  <= restart_ptr_i;
        hd_left_q <= restart_left_i + (INFLIGHT_W + 1)'(rec_push_i && !restart_drops_push_i);
      end else begin
        hd_ptr_q  <= hd_ptr_q + INFLIGHT_W'(next_take_i);
        hd_left_q <= hd_left_q + (INFLIGHT_W + 1)'(rec_push_i) - (INFLIGHT_W + 1)'(next_take_i);
      end
    end
  end

  // The queue manager sees retires and rewinds a cycle late, in their order.
  // The freeze after a walk covers that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retire_o     <= '0;
      rewind_o     <= '0;
      posted_ret_o <= '0;
    end else begin
      retire_o     <= retire;
      rewind_o     <= rewind;
      posted_ret_o <= posted_ret;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `GSW_ASSERT(record_push_has_room, !rec_push_i || (count_q < (INFLIGHT_W + 1)'(MAX_INFLIGHT)))
  `GSW_ASSERT(no_push_while_walking, !(rec_push_i && (walk_step_i || pnull_q)))
  `GSW_ASSERT(done_for_seen_record, !egr_done_i.valid || !seen_empty)
  `GSW_ASSERT(done_nullified_when_expected,
              !(egr_done_i.valid && !egr_done_i.nullified)
              || (state_q[seen_head] == REC_SENT) || (state_q[seen_head] == REC_ISSUED))
  `GSW_ASSERT(one_discard_source,
              !(head_discard_i.valid && ret_discard && (count_q != '0) && !walk_step_i && !pnull_q))
  `GSW_ASSERT(free_has_entry, !free_pop || !free_empty)
  `GSW_ASSERT(stream_behind_issue, str_count_q <= count_q)
  `GSW_ASSERT(leave_takes_unstarted,
              !(walk_take && walk_leave_i && (walk_state == REC_ISSUED)) || !walk_seen)

endmodule
