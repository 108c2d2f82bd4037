// ============================================================================
// gsw_egr_end.sv : end records of short ingress TLPs
// ============================================================================

`include "gsw_assert.svh"

module gsw_egr_end
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                         clk_i,
  input  logic                         rst_ni,

  input  ing_prog_t [NUM_PORTS-1:0]    prog_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  enq_t      [NUM_PORTS-1:0]    enq_i,  // index and length only
  /* verilator lint_on UNUSEDSIGNAL */
  output end_rec_t  [NUM_PORTS-1:0]    end_o
);

  typedef struct packed {
    logic      valid;
    hdr_idx_t  idx;
    cell_cnt_t cells;
  } count_t;

  // A list closes when its last cell is written, which may come before or
  // after the enqueue of its entry, so each source keeps its last two closes
  // and its last two enqueues, and judges a list at whichever of the two comes
  // last. An entry is only reused once its TLP has left, so the most recent
  // close or enqueue that names an entry belongs to the TLP being judged. A
  // record is dropped when its entry is written or enqueued again, so it never
  // gives the count of an earlier TLP in the same entry.
  for (genvar src = 0; src < NUM_PORTS; src++) begin : g_src
    ing_prog_t prog_prev_q;
    count_t    close_q;
    count_t    close_prev_q;
    count_t    decl_q;
    count_t    decl_prev_q;
    end_rec_t  rec_q;
    ing_prog_t prog;
    count_t    close_now;
    count_t    enq_now;
    /* verilator lint_off UNUSEDSIGNAL */
    count_t    close_decl;  // its index is the one judged
    /* verilator lint_on UNUSEDSIGNAL */
    count_t    enq_close;
    logic      reopen;
    count_t    close_held;
    count_t    close_prev_held;
    count_t    decl_held;
    count_t    decl_prev_held;

    // The count of an entry is not judged
    /* verilator lint_off UNUSEDSIGNAL */
    function automatic logic names(input count_t entry, input hdr_idx_t idx);
      return entry.valid && (entry.idx == idx);
    endfunction
    /* verilator lint_on UNUSEDSIGNAL */

    // Most recent of three, for the index of the one being judged
    function automatic count_t latest(input count_t now, input count_t last, input count_t prev,
                                      input hdr_idx_t idx);
      if (names(now, idx)) begin
        return now;
      end else if (names(last, idx)) begin
        return last;
      end else if (names(prev, idx)) begin
        return prev;
      end
      return '0;
    endfunction

    function automatic count_t held(input count_t entry, input logic drop, input hdr_idx_t idx);
      return (drop && (entry.idx == idx)) ? '0 : entry;
    endfunction

    assign prog = prog_i[src];

    always_comb begin
      close_now       = '0;
      close_now.valid = !prog.active && (prog.cells_written != '0) && (prog != prog_prev_q);
      close_now.idx   = prog.idx;
      close_now.cells = prog.cells_written;

      enq_now       = '0;
      enq_now.valid = enq_i[src].valid;
      enq_now.idx   = enq_i[src].idx;
      enq_now.cells = cells_of(enq_i[src].desc);
    end

    // The first cell of a TLP reopens its entry. Counts still held for that
    // entry belong to the TLP before it and are dropped, or the close or
    // enqueue of the new TLP would be judged against them.
    assign reopen          = (prog != prog_prev_q) && (prog.cells_written == cell_cnt_t'(1));
    assign close_held      = held(close_q, reopen, prog.idx);
    assign close_prev_held = held(close_prev_q, reopen, prog.idx);
    assign decl_held       = held(decl_q, reopen, prog.idx);
    assign decl_prev_held  = held(decl_prev_q, reopen, prog.idx);

    assign close_decl = latest(enq_now, decl_held, decl_prev_held, close_now.idx);
    assign enq_close  = latest(close_now, close_held, close_prev_held, enq_now.idx);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        prog_prev_q  <= '0;
        close_q      <= '0;
        close_prev_q <= '0;
        decl_q       <= '0;
        decl_prev_q  <= '0;
        rec_q        <= '0;
      end else begin
        prog_prev_q  <= prog;
        close_q      <= close_now.valid ? close_now : close_held;
        close_prev_q <= close_now.valid ? close_held : close_prev_held;
        decl_q       <= enq_now.valid ? enq_now : decl_held;
        decl_prev_q  <= enq_now.valid ? decl_held : decl_prev_held;

        // Record, the newer TLP first
        if (close_now.valid && close_decl.valid && (close_now.cells < close_decl.cells)) begin
          rec_q.valid <= 1'b1;
          rec_q.idx   <= close_now.idx;
          rec_q.cells <= close_now.cells;
        end else if (enq_now.valid && enq_close.valid && (enq_close.cells < enq_now.cells)) begin
          rec_q.valid <= 1'b1;
          rec_q.idx   <= enq_close.idx;
          rec_q.cells <= enq_close.cells;
        end else if (rec_q.valid && ((prog.active && (prog.idx == rec_q.idx))
                                     || (close_now.valid && (close_now.idx == rec_q.idx))
                                     || (enq_now.valid && (enq_now.idx == rec_q.idx)))) begin
          rec_q.valid <= 1'b0;
        end
      end
    end

    assign end_o[src] = rec_q;

    `GSW_ASSERT(record_within_tlp, !rec_q.valid || (rec_q.cells < CELL_CNT_W'(MAX_TLP_CELLS)))
  end

endmodule
