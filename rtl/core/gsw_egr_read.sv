// ============================================================================
// gsw_egr_read.sv : egress read engine of one port
// ============================================================================

`include "gsw_assert.svh"

module gsw_egr_read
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
  output logic                            freeze_o,
  output logic                            freeze_start_o,
  output credit_ret_t                     credit_ret_o,
  output logic                            int_clear_o,

  // Queue manager
  output qm_sel_t                         retire_o,
  output qm_rewind_t                      rewind_o,
  output posted_ret_t                     posted_ret_o,
  output fin_query_t                      fin_query_o,
  input  fin_state_t                      fin_state_i,

  // Buffer
  input  ing_prog_t    [NUM_PORTS-1:0]    prog_i,
  input  cell_cnt_t                       end_i,
  output hdr_rd_req_t                     hdr_rd_o,
  input  logic                            hdr_rd_gnt_i,
  input  hdr_rd_rsp_t                     hdr_rd_i,
  output cell_req_t                       link_rd_o,
  input  logic                            link_rd_gnt_i,
  input  link_rd_rsp_t                    link_rd_i,
  output cell_req_t                       cell_rd_o,
  input  logic                            cell_rd_gnt_i,
  input  cell_rd_rsp_t                    cell_rd_i,
  output free_req_t                       free_o,
  output discard_req_t                    discard_o,
  input  logic                            discard_ready_i,

  // Port
  output egr_xfer_t                       egr_xfer_o,
  input  logic                            egr_ready_i,
  input  egr_done_t                       egr_done_i,
  input  logic                            flush_i,
  input  logic                            flush_next_i,
  input  logic                            contained_i,
  input  logic         [NUM_VCS-1:0]      vc_ready_i,

  // Internal function
  /* verilator lint_off UNUSEDSIGNAL */
  input  int_tx_t                         int_tx_i,  // only its descriptor is sent
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                            int_tx_pop_o,
  output handoff_t                        handoff_o,
  input  logic                            handoff_ready_i,

  // Events
  output logic                            posted_drop_o,
  output logic                            cpl_drop_o,

  // No record held and nothing being removed
  output logic                            idle_o
);

  localparam int unsigned WAIT_W            = $clog2(UNDERRUN_WAIT + 1);
  localparam int unsigned CUT_THROUGH_SLACK = 4;

  // Idle cycles after a TLP with data, so that a nullified completion for a
  // TLP the port cut short arrives before the next TLP starts
  localparam int unsigned POST_TLP_GAP      = 2;
  localparam int unsigned GAP_W             = $clog2(POST_TLP_GAP + 1);

  typedef enum logic [2:0] {
    ST_HEAD    = 3'd0,
    ST_CELLS   = 3'd1,
    ST_DISCARD = 3'd2,
    ST_HANDOFF = 3'd3,
    ST_WALK    = 3'd4
  } stream_state_e;

  // ==========================================================================
  // Issued records
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  egr_rec_t   cur_rec;  // the stream reads a few fields only
  egr_rec_t   rm_rec;
  /* verilator lint_on UNUSEDSIGNAL */
  rec_ptr_t   wr_ptr;
  rec_ptr_t   ret_ptr;
  rec_ptr_t   str_ptr;
  logic       pnull;
  rec_ptr_t   pnull_rec;
  logic       pnull_start;
  logic [INFLIGHT_W:0] unstarted;
  /* verilator lint_off UNUSEDSIGNAL */
  rec_state_e cur_state;  // checked against the context only
  /* verilator lint_on UNUSEDSIGNAL */
  logic       next_valid;
  logic       walk_step;
  logic       next_skip;
  rec_ptr_t   next_ptr;
  egr_rec_t   next_rec;
  logic       hd_take;
  logic       free_full;

  // Restart of the read pipeline from the record after the current one
  logic     restart;
  rec_ptr_t restart_ptr;
  logic [INFLIGHT_W:0] restart_left;
  logic     restart_drops_push;

  // Record state writes from the stream
  logic       set_state;
  rec_ptr_t   set_state_ptr;
  rec_state_e set_state_val;

  // ==========================================================================
  // Reads
  // ==========================================================================
  logic      ctx_valid;
  /* verilator lint_off UNUSEDSIGNAL */
  egr_ctx_t  cur;  // the stream needs neither the group nor the read flag
  /* verilator lint_on UNUSEDSIGNAL */
  logic      ctx_pop;
  logic      data_valid;
  egr_data_t data_head;
  logic      data_pop;
  logic      data_empty;

  gsw_egr_fetch u_fetch (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .restart_i    (restart),
    .next_valid_i (next_valid && !walk_step),
    .next_skip_i  (next_skip),
    .next_ptr_i   (next_ptr),
    .next_rec_i   (next_rec),
    .next_take_o  (hd_take),
    .prog_i       (prog_i),
    .end_i        (end_i),
    .hdr_rd_o     (hdr_rd_o),
    .hdr_rd_gnt_i (hdr_rd_gnt_i),
    .hdr_rd_i     (hdr_rd_i),
    .link_rd_o    (link_rd_o),
    .link_rd_gnt_i(link_rd_gnt_i),
    .link_rd_i    (link_rd_i),
    .cell_rd_o    (cell_rd_o),
    .cell_rd_gnt_i(cell_rd_gnt_i),
    .cell_rd_i    (cell_rd_i),
    .ctx_valid_o  (ctx_valid),
    .ctx_o        (cur),
    .ctx_pop_i    (ctx_pop),
    .data_valid_o (data_valid),
    .data_o       (data_head),
    .data_pop_i   (data_pop)
  );

  assign data_empty = !data_valid;

  // ==========================================================================
  // Stream
  // ==========================================================================
  stream_state_e st_q;
  cell_cnt_t     sent_q;
  logic [WAIT_W-1:0] wait_q;
  logic          underrun_q;
  logic [MAX_TLP_CELLS-1:0][CELL_ADDR_W-1:0] held_q;
  rec_ptr_t      walk_ptr_q;
  logic [1:0]    freeze_tail_q;

  // VCs that left the ready state, and the walk that removes their records
  logic [NUM_VCS-1:0] vc_ready_q;
  logic [NUM_VCS-1:0] leave_q;
  logic [NUM_VCS-1:0] leave_vc_q;
  logic [NUM_VCS-1:0] leave_now;
  logic [NUM_VCS-1:0] head_stuck;
  logic               walk_leave_q;
  vc_id_t             cur_vc_q;
  logic               leave_go;
  logic               leave_take;
  logic               leave_cut;
  logic               start_leave;
  logic               vc_open;
  logic               cur_gone;
  logic               head_open;

  fin_query_t    query_q;
  fin_query_t    query;
  logic          fin_known;
  logic          fin_good;
  logic          fin_bad;
  logic          remove;
  logic          last_cell;
  logic          xfer_valid;
  logic          xfer_accept;
  egr_xfer_t     xfer;

  // A record removed by a VC leaving the ready state is passed over at the head
  assign cur_gone  = ctx_valid && cur.skip;

  // A VC that leaves the ready state while the port stays in DL_Active, or a
  // head record waiting on such a VC. Once taken, the leave is carried through
  // even if the port is flushed after it, because a TLP cut short for it is
  // rewound only by the walk.
  assign head_open = ctx_valid && !pnull && !leave_go && !cur_gone;
  assign vc_open   = vc_ready_i[cur.vc];

  always_comb begin
    head_stuck = '0;
    if ((st_q == ST_HEAD) && ctx_valid && !cur_gone && !remove && !vc_open) begin
      head_stuck[cur.vc] = 1'b1;
    end
  end

  assign leave_now = ((vc_ready_q & ~vc_ready_i) | head_stuck)
                   & {NUM_VCS{!flush_i && !flush_next_i}};
  assign leave_go  = leave_q != '0;

  // End status of the TLP at the head, valid once the query has settled
  always_comb begin
    query       = '0;
    query.valid = ctx_valid && !cur_rec.internal && !cur_gone;
    query.src   = cur.src;
    query.idx   = cur.idx;
  end

  assign fin_query_o = query;
  assign fin_known   = query.valid && (query_q == query) && fin_state_i.done;
  assign fin_good    = fin_known && !fin_state_i.bad;
  assign fin_bad     = fin_known && fin_state_i.bad;

  assign remove    = cur_rec.flush || flush_i;
  assign last_cell = (sent_q + 1'b1) == cur.cells;

  // Transfer towards the port
  logic      end_now;
  logic [GAP_W-1:0] gap_q;
  ing_prog_t cur_prog;
  logic      cur_ahead;

  // Start a cut-through TLP only once the ingress is close to its end. The
  // port nullifies a TLP that runs dry, so a start too early costs a resend.
  assign cur_prog  = prog_i[cur.src];
  assign cur_ahead = !(cur_prog.active && (cur_prog.idx == cur.idx))
                  || ((cur_prog.cells_written + CELL_CNT_W'(CUT_THROUGH_SLACK)) >= cur.cells);

  // The port ended the TLP itself when it ran dry, so ours ends nullified too.
  // A TLP whose VC left the ready state is cut short the same way.
  assign leave_cut = (st_q == ST_CELLS) && leave_q[cur_vc_q];
  assign end_now   = fin_bad || underrun_q || pnull || leave_cut;

  always_comb begin
    xfer_valid = 1'b0;
    xfer       = '0;
    xfer.desc  = cur_rec.internal ? int_tx_i.desc : cur.desc;
    xfer.data  = data_head.data;
    data_pop   = 1'b0;
    unique case (st_q)
      ST_HEAD: begin
        xfer.hdr = 1'b1;
        if (head_open && !remove && vc_open && (gap_q == '0)) begin
          if (cur_rec.internal) begin
            xfer_valid = 1'b1;
            xfer.last  = 1'b1;
          end else if (!fin_bad && (cur.cells == '0)) begin
            xfer_valid = fin_good && !free_full;
            xfer.last  = 1'b1;
          end else if (!fin_bad) begin
            xfer_valid = !data_empty && cur_ahead;
          end
        end
      end
      ST_CELLS: begin
        // The closing beat of a nullified TLP carries no cell. The data FIFO
        // may be empty then, and its head slot was never written.
        if (end_now) begin
          xfer_valid   = 1'b1;
          xfer.last    = 1'b1;
          xfer.nullify = 1'b1;
          xfer.data    = '0;
        end else if (!data_empty) begin
          xfer_valid = !last_cell || (fin_good && !free_full);
          xfer.last  = last_cell;
          data_pop   = xfer_valid && egr_ready_i;
        end
      end
      default: begin
      end
    endcase
    xfer.valid = xfer_valid;
  end

  assign egr_xfer_o  = xfer;
  assign xfer_accept = xfer_valid && egr_ready_i;

  // --------------------------------------------------------------------------
  // Stream control
  // --------------------------------------------------------------------------
  discard_req_t head_discard_q;
  handoff_t     handoff_q;
  rec_ptr_t     rm_ptr_q;
  logic         restarted_q;
  logic         start_discard;
  logic         start_handoff;
  logic         start_walk;
  logic         end_nullified;
  logic         end_good;
  logic         hdr_accept;
  logic         cur_oldest;
  rec_ptr_t     walk_target;
  free_req_t    free_push_val;

  assign cur_oldest    = cur.rec == ret_ptr;
  assign end_nullified = (st_q == ST_CELLS) && xfer_accept && xfer.nullify;
  assign end_good      = xfer_accept && xfer.last && !xfer.nullify && !cur_rec.internal;
  assign hdr_accept    = (st_q == ST_HEAD) && xfer_accept;

  // The walk reaches back to the oldest TLP the port ended nullified
  assign walk_target = pnull ? pnull_rec : cur.rec;
  assign start_walk  = ((st_q == ST_HEAD) && pnull) || (end_nullified && (pnull || underrun_q));

  // The leave walk visits every record, newest first, and takes only those of
  // the leaving VCs that the port has not seen or that were just cut short
  assign leave_take  = (st_q == ST_HEAD) && !pnull && leave_go;
  assign start_leave = leave_take && ((rec_count_o != '0) || rec_push_i);

  always_comb begin
    free_push_val       = '0;
    free_push_val.valid = 1'b1;
    free_push_val.src   = cur.src;
    free_push_val.idx   = cur.idx;
    for (int slot = 0; slot < MAX_TLP_CELLS; slot++) begin
      free_push_val.cell_valid[slot] = CELL_CNT_W'(slot) < cur.cells;
      free_push_val.cells[slot]      = (CELL_CNT_W'(slot) == sent_q) ? CELL_ADDR_W'(data_head.addr)
                                                                     : held_q[slot];
    end
  end

  assign handoff_o = handoff_q;

  credit_ret_t stream_ret;

  always_comb begin
    ctx_pop                 = 1'b0;
    set_state               = 1'b0;
    set_state_ptr           = cur.rec;
    set_state_val           = REC_SENT;
    stream_ret              = '0;
    stream_ret.epoch        = cur_rec.epoch;
    stream_ret.vc           = cur_rec.vc;
    stream_ret.cls          = cur_rec.cls;
    stream_ret.data_credits = cur_rec.entry.data_credits;

    unique case (st_q)
      ST_HEAD: begin
        if (ctx_valid && !pnull && !leave_go) begin
          if (cur_gone) begin
            ctx_pop       = 1'b1;
            set_state     = 1'b1;
            set_state_val = REC_REMOVED;
          end else if (remove && cur_rec.internal && cur_oldest) begin
            ctx_pop          = 1'b1;
            set_state        = 1'b1;
            set_state_val    = REC_REMOVED;
            stream_ret.valid = cur_rec.consumed;
          end else if (xfer_accept && xfer.last) begin
            ctx_pop       = 1'b1;
            set_state     = 1'b1;
            set_state_val = REC_SENT;
          end
        end
      end
      ST_CELLS: begin
        if (xfer_accept && xfer.last) begin
          set_state = 1'b1;
          if (xfer.nullify) begin
            set_state_val    = (fin_bad && !pnull && !underrun_q) ? REC_SENT_BAD : REC_SENT_RETRY;
            stream_ret.valid = fin_bad && !pnull && !underrun_q && cur_rec.consumed;
          end else begin
            set_state_val = REC_SENT;
            ctx_pop       = 1'b1;
          end
        end
      end
      ST_DISCARD: begin
        if (discard_ready_i) begin
          set_state_ptr    = rm_ptr_q;
          set_state        = 1'b1;
          set_state_val    = REC_REMOVED;
          stream_ret.epoch        = rm_rec.epoch;
          stream_ret.vc           = rm_rec.vc;
          stream_ret.cls          = rm_rec.cls;
          stream_ret.data_credits = rm_rec.entry.data_credits;
          stream_ret.valid = rm_rec.consumed;
          ctx_pop          = !restarted_q;
        end
      end
      ST_HANDOFF: begin
        if (handoff_ready_i) begin
          set_state_ptr    = rm_ptr_q;
          set_state        = 1'b1;
          set_state_val    = REC_REMOVED;
          stream_ret.epoch        = rm_rec.epoch;
          stream_ret.vc           = rm_rec.vc;
          stream_ret.cls          = rm_rec.cls;
          stream_ret.data_credits = rm_rec.entry.data_credits;
          stream_ret.valid = rm_rec.consumed;
          ctx_pop          = !restarted_q;
        end
      end
      default: begin
      end
    endcase
  end

  // Removal at the head waits until every earlier TLP has retired, so a later
  // rewind never reaches past an entry that is already gone.
  always_comb begin
    start_discard = 1'b0;
    start_handoff = 1'b0;
    if ((st_q == ST_HEAD) && head_open && !cur_rec.internal && cur_oldest) begin
      if (remove && fin_known) begin
        if ((cur_rec.cls == CLASS_NP) && fin_good) begin
          start_handoff = 1'b1;
        end else begin
          start_discard = 1'b1;
        end
      end else if (!remove && fin_bad) begin
        start_discard = 1'b1;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Pipeline restart
  // --------------------------------------------------------------------------
  // Reads of a TLP that is about to be discarded are flushed first, so no
  // read of its cells is outstanding once the buffer starts walking its list.
  logic     walk_last;
  rec_ptr_t after_cur;

  assign walk_last = walk_ptr_q == rm_ptr_q;
  assign after_cur = wr_ptr - cur.rec - 1'b1;

  always_comb begin
    restart            = 1'b0;
    restart_drops_push = 1'b0;
    restart_ptr        = cur.rec + 1'b1;
    restart_left       = (INFLIGHT_W + 1)'(after_cur);
    if ((start_discard || start_handoff) && (cur.cells != '0)) begin
      restart = 1'b1;
    end
    if (end_nullified) begin
      restart = 1'b1;
    end
    if (start_walk) begin
      restart            = 1'b1;
      restart_ptr        = str_ptr + INFLIGHT_W'(hdr_accept);
      restart_left       = '0;
      restart_drops_push = 1'b1;
    end
    if (start_leave) begin
      restart      = 1'b1;
      restart_ptr  = str_ptr;
      restart_left = unstarted;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      st_q           <= ST_HEAD;
      sent_q         <= '0;
      wait_q         <= '0;
      underrun_q     <= 1'b0;
      restarted_q    <= 1'b0;
      rm_ptr_q       <= '0;
      held_q         <= '0;
      walk_ptr_q     <= '0;
      head_discard_q <= '0;
      handoff_q      <= '0;
      query_q        <= '0;
      freeze_tail_q  <= '0;
      gap_q          <= '0;
      vc_ready_q     <= '0;
      cur_vc_q       <= '0;
      leave_q        <= '0;
      leave_vc_q     <= '0;
      walk_leave_q   <= 1'b0;
    end else begin
      query_q       <= query;
      vc_ready_q    <= vc_ready_i;
      leave_q       <= (leave_take ? '0 : leave_q) | leave_now;
      freeze_tail_q <= {freeze_tail_q[0], st_q == ST_WALK};
      if ((st_q == ST_CELLS) && xfer_accept && xfer.last) begin
        gap_q <= GAP_W'(POST_TLP_GAP);
      end else if (gap_q != '0) begin
        gap_q <= gap_q - 1'b1;
      end

      unique case (st_q)
        ST_HEAD: begin
          sent_q      <= '0;
          wait_q      <= '0;
          underrun_q  <= 1'b0;
          rm_ptr_q    <= cur.rec;
          restarted_q <= restart;
          if (start_walk) begin
            st_q       <= ST_WALK;
            rm_ptr_q   <= walk_target;
            walk_ptr_q <= wr_ptr + INFLIGHT_W'(rec_push_i) - 1'b1;
          end else if (start_leave) begin
            st_q         <= ST_WALK;
            rm_ptr_q     <= ret_ptr;
            walk_ptr_q   <= wr_ptr + INFLIGHT_W'(rec_push_i) - 1'b1;
            walk_leave_q <= 1'b1;
            leave_vc_q   <= leave_q;
          end else if (start_handoff) begin
            st_q             <= ST_HANDOFF;
            handoff_q.valid  <= 1'b1;
            handoff_q.src    <= cur.src;
            handoff_q.idx    <= cur.idx;
            handoff_q.reason <= contained_i ? INT_FLUSHED : INT_DOWN;
          end else if (start_discard) begin
            st_q                 <= ST_DISCARD;
            head_discard_q.valid <= 1'b1;
            head_discard_q.src   <= cur.src;
            head_discard_q.idx   <= cur.idx;
          end else if (xfer_accept && !xfer.last) begin
            st_q     <= ST_CELLS;
            cur_vc_q <= cur_rec.vc;
          end
        end
        ST_CELLS: begin
          if (xfer_accept) begin
            if (!xfer.nullify) begin
              held_q[sent_q] <= CELL_ADDR_W'(data_head.addr);
              sent_q         <= sent_q + 1'b1;
            end
            wait_q <= '0;
            if (xfer.last) begin
              if (start_walk) begin
                st_q       <= ST_WALK;
                rm_ptr_q   <= walk_target;
                walk_ptr_q <= wr_ptr + INFLIGHT_W'(rec_push_i) - 1'b1;
              end else begin
                st_q <= ST_HEAD;
              end
            end
          end else if (data_empty && egr_ready_i && !underrun_q) begin
            wait_q <= wait_q + 1'b1;
            if (wait_q == WAIT_W'(UNDERRUN_WAIT - 1)) begin
              underrun_q <= 1'b1;
            end
          end
        end
        ST_DISCARD: begin
          if (discard_ready_i) begin
            head_discard_q.valid <= 1'b0;
            st_q                 <= ST_HEAD;
          end
        end
        ST_HANDOFF: begin
          if (handoff_ready_i) begin
            handoff_q.valid <= 1'b0;
            st_q            <= ST_HEAD;
          end
        end
        ST_WALK: begin
          walk_ptr_q <= walk_ptr_q - 1'b1;
          if (walk_last) begin
            st_q         <= ST_HEAD;
            walk_leave_q <= 1'b0;
          end
        end
        default: begin
          st_q <= ST_HEAD;
        end
      endcase
    end
  end

  // --------------------------------------------------------------------------
  // Walk and freeze
  // --------------------------------------------------------------------------
  assign walk_step = st_q == ST_WALK;
  assign freeze_o  = walk_step || (|freeze_tail_q) || pnull;

  // A walk or a nullified completion decided in this cycle freezes the
  // scheduler from the next one. The check stage drops on it, because the
  // issue stage after it is never dropped and would push into the walk.
  assign freeze_start_o = start_walk || start_leave || pnull_start;

  // ==========================================================================
  // Records and retirement
  // ==========================================================================
  gsw_egr_rec u_rec (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .rec_push_i          (rec_push_i),
    .rec_i               (rec_i),
    .rec_count_o         (rec_count_o),
    .credit_ret_o        (credit_ret_o),
    .cur_ptr_i           (cur.rec),
    .cur_rec_o           (cur_rec),
    .cur_state_o         (cur_state),
    .rm_ptr_i            (rm_ptr_q),
    .rm_rec_o            (rm_rec),
    .wr_ptr_o            (wr_ptr),
    .ret_ptr_o           (ret_ptr),
    .str_ptr_o           (str_ptr),
    .unstarted_o         (unstarted),
    .set_state_i         (set_state),
    .set_state_ptr_i     (set_state_ptr),
    .set_state_val_i     (set_state_val),
    .stream_ret_i        (stream_ret),
    .hdr_accept_i        (hdr_accept),
    .end_good_i          (end_good),
    .free_push_i         (free_push_val),
    .free_full_o         (free_full),
    .head_discard_i      (head_discard_q),
    .walk_step_i         (walk_step),
    .walk_last_i         (walk_last),
    .walk_ptr_i          (walk_ptr_q),
    .walk_leave_i        (walk_leave_q),
    .leave_vc_i          (leave_vc_q),
    .restart_i           (restart),
    .restart_ptr_i       (restart_ptr),
    .restart_left_i      (restart_left),
    .restart_drops_push_i(restart_drops_push),
    .next_valid_o        (next_valid),
    .next_skip_o         (next_skip),
    .next_ptr_o          (next_ptr),
    .next_rec_o          (next_rec),
    .next_take_i         (hd_take),
    .egr_done_i          (egr_done_i),
    .pnull_clear_i       (start_walk),
    .pnull_o             (pnull),
    .pnull_rec_o         (pnull_rec),
    .pnull_start_o       (pnull_start),
    .retire_o            (retire_o),
    .rewind_o            (rewind_o),
    .posted_ret_o        (posted_ret_o),
    .free_o              (free_o),
    .discard_o           (discard_o),
    .discard_ready_i     (discard_ready_i),
    .int_tx_pop_o        (int_tx_pop_o),
    .int_clear_o         (int_clear_o)
  );


  // Drop counts at the point of removal
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      posted_drop_o <= 1'b0;
      cpl_drop_o    <= 1'b0;
    end else begin
      posted_drop_o <= 1'b0;
      cpl_drop_o    <= 1'b0;
      if ((st_q == ST_HEAD) && head_open && remove && cur_rec.internal && cur_oldest) begin
        posted_drop_o <= cur_rec.cls == CLASS_P;
        cpl_drop_o    <= cur_rec.cls != CLASS_P;
      end
      if (start_discard && remove && fin_good) begin
        posted_drop_o <= cur_rec.cls == CLASS_P;
        cpl_drop_o    <= cur_rec.cls == CLASS_CPL;
      end
    end
  end


  assign idle_o = (rec_count_o == '0) && (st_q == ST_HEAD) && !handoff_q.valid
                  && !head_discard_q.valid;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `GSW_ASSERT(xfer_held, (st_q == ST_CELLS) && xfer_valid && !egr_ready_i |=> xfer_valid)
  `GSW_ASSERT(handoff_held, !(handoff_q.valid && !handoff_ready_i) || (st_q == ST_HANDOFF))
  `GSW_ASSERT(cell_beat_has_cell, !(xfer_valid && !xfer.hdr && !xfer.nullify) || data_valid)
  `GSW_ASSERT(no_start_on_idle_vc, !(hdr_accept && !remove) || vc_ready_i[cur_rec.vc])
  `GSW_ASSERT(skip_matches_state, !ctx_valid || (cur.skip == (cur_state == REC_REMOVED))
                                  || (st_q != ST_HEAD))
  `GSW_ASSERT(no_cell_on_left_vc,
              !((st_q == ST_CELLS) && xfer_accept && !xfer.nullify) || !leave_q[cur_rec.vc])
  `GSW_ASSERT(cells_keep_vc, (st_q != ST_CELLS) || !ctx_valid || (cur_vc_q == cur_rec.vc))
  `GSW_ASSERT(cell_data_known, !(xfer_valid && !xfer.hdr) || !$isunknown(xfer.data))

endmodule
