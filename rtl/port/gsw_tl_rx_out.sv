// ============================================================================
// gsw_tl_rx_out.sv : ingress TLP order and end status
// ============================================================================

`include "gsw_assert.svh"

module gsw_tl_rx_out
  import gsw_pkg::*;
  import gsw_cfg_pkg::*;
  import gsw_tl_rx_pkg::*;
(
  input  logic         clk_i,
  input  logic         rst_ni,

  // Cells and descriptors from the realignment stage
  input  ing_cell_t    cell_i,
  input  rx_tag_t      cell_tag_i,
  input  logic         cell_defer_i,
  input  logic         desc_push_i,
  input  tlp_desc_t    desc_i,
  input  rx_tag_t      desc_tag_i,
  input  logic         desc_defer_i,
  input  logic         desc_no_cells_i,

  // Check results and LCRC verdicts
  input  logic         result_push_i,
  input  rx_result_t   result_i,
  input  tlp_verdict_t verdict_i,

  // Core
  output ing_cell_t    ing_cell_o,
  output ing_desc_t    ing_desc_o,
  output ing_end_t     ing_end_o,

  // Credits received and returned, events and counts
  input  fc_release_t  release_i,
  output fc_release_t  release_o,
  output fc_charge_t   received_o,
  output port_err_t    err_o,
  output logic         tlp_rx_o,
  output tlp_bytes_t   bytes_rx_o
);

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned OUT_DEPTH  = 4;
  localparam int unsigned DONE_CNT_W = 4;
  localparam int unsigned OPEN_CNT_W = 5;

  // Cell and descriptor queued for the core, tagged with their TLP
  typedef struct packed {
    rx_tag_t    tag;
    logic       defer;
    logic       first;
    logic       last;
    beat_data_t data;
  } tagged_cell_t;

  typedef struct packed {
    rx_tag_t   tag;
    logic      defer;
    logic      no_cells;
    tlp_desc_t desc;
  } tagged_desc_t;

  // ==========================================================================
  // Core outputs
  // ==========================================================================
  // Descriptors and cells queue apart and leave in TLP order. A descriptor
  // waits until every cell of older TLPs has left and a cell waits for its own
  // descriptor. A TLP with a digest and data is the reverse: its cells leave
  // once the older TLPs are done, and its descriptor leaves with or after its
  // last cell. A cycle holds one TLP, or the descriptor of one deferred TLP and
  // the first cell of the next.
  tagged_cell_t cell_in;
  tagged_cell_t cell_head;
  tagged_desc_t desc_in;
  tagged_desc_t desc_head;
  logic         desc_go;
  logic         cell_go;
  logic         prev_done;
  logic         cells_done_q;
  logic         cell_empty;
  logic         cell_full;
  logic         desc_empty;
  logic         desc_full;
  logic         emit_desc;
  logic         emit_cell;
  logic         older_cells;
  rx_tag_t      desc_out_tag_q;

  always_comb begin
    cell_in          = '0;
    cell_in.tag      = cell_tag_i;
    cell_in.defer    = cell_defer_i;
    cell_in.first    = cell_i.first;
    cell_in.last     = cell_i.last;
    cell_in.data     = cell_i.data;
    desc_in          = '0;
    desc_in.tag      = desc_tag_i;
    desc_in.defer    = desc_defer_i;
    desc_in.no_cells = desc_no_cells_i;
    desc_in.desc     = desc_i;
  end

  logic [$clog2(OUT_DEPTH+1)-1:0] cell_count;
  logic [$clog2(OUT_DEPTH+1)-1:0] desc_count;

  gsw_fifo #(
    .DEPTH(OUT_DEPTH),
    .T    (tagged_cell_t)
  ) u_cell_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (cell_i.valid),
    .data_i (cell_in),
    .full_o (cell_full),
    .pop_i  (emit_cell),
    .data_o (cell_head),
    .empty_o(cell_empty),
    .count_o(cell_count)
  );

  gsw_fifo #(
    .DEPTH(OUT_DEPTH),
    .T    (tagged_desc_t)
  ) u_desc_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (desc_push_i),
    .data_i (desc_in),
    .full_o (desc_full),
    .pop_i  (emit_desc),
    .data_o (desc_head),
    .empty_o(desc_empty),
    .count_o(desc_count)
  );

  always_comb begin
    older_cells = !cell_empty && cell_head.tag == desc_out_tag_q;
    desc_go     = !desc_empty && !desc_head.defer && !older_cells;
    prev_done   = desc_out_tag_q == cell_head.tag - 1'b1
               || (!desc_empty && desc_head.defer && cells_done_q
                   && desc_head.tag == cell_head.tag - 1'b1);
    if (cell_head.defer) begin
      cell_go = prev_done;
    end else begin
      cell_go = cell_head.tag == desc_out_tag_q || (desc_go && cell_head.tag == desc_head.tag);
    end
    emit_cell = !cell_empty && cell_go;
    if (desc_head.defer) begin
      emit_desc = !desc_empty && (cells_done_q || (emit_cell && cell_head.last
                                                   && cell_head.tag == desc_head.tag));
    end else begin
      emit_desc = desc_go;
    end
  end

  ing_cell_t cell_q;
  ing_desc_t desc_q;

  // Last cell of a deferred TLP gone, its descriptor still queued
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cells_done_q <= 1'b0;
    end else begin
      cells_done_q <= (cells_done_q && !(emit_desc && desc_head.defer))
                   || (emit_cell && cell_head.defer && cell_head.last
                       && !(emit_desc && desc_head.tag == cell_head.tag));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_q         <= '0;
      desc_q         <= '0;
      desc_out_tag_q <= '0;  // first TLP takes tag 1
    end else begin
      cell_q.valid <= emit_cell;
      if (emit_cell) begin
        cell_q.first <= cell_head.first;
        cell_q.last  <= cell_head.last;
        cell_q.data  <= cell_head.data;
      end
      desc_q.valid <= emit_desc;
      if (emit_desc) begin
        desc_q.desc    <= desc_head.desc;
        desc_out_tag_q <= desc_head.tag;
      end
    end
  end

  assign ing_cell_o = cell_q;
  assign ing_desc_o = desc_q;

  // ==========================================================================
  // End status
  // ==========================================================================
  rx_result_t  result_head;
  end_status_e verdict_head;
  logic        result_empty;
  logic        verdict_empty;
  logic        result_full;
  logic        verdict_full;
  logic        end_pop;

  logic [$clog2(FIFO_DEPTH+1)-1:0] result_count;
  logic [$clog2(FIFO_DEPTH+1)-1:0] verdict_count;

  gsw_fifo #(
    .DEPTH(FIFO_DEPTH),
    .T    (rx_result_t)
  ) u_result_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (result_push_i),
    .data_i (result_i),
    .full_o (result_full),
    .pop_i  (end_pop),
    .data_o (result_head),
    .empty_o(result_empty),
    .count_o(result_count)
  );

  gsw_fifo #(
    .DEPTH(FIFO_DEPTH),
    .T    (end_status_e)
  ) u_verdict_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (verdict_i.valid),
    .data_i (verdict_i.status),
    .full_o (verdict_full),
    .pop_i  (end_pop),
    .data_o (verdict_head),
    .empty_o(verdict_empty),
    .count_o(verdict_count)
  );

  // TLPs whose last cell has left, so an end never overtakes its own cells
  logic [DONE_CNT_W-1:0] done_count_q;
  logic                  done_inc;

  assign done_inc = (emit_cell && cell_head.last && !cell_head.defer)
                 || (emit_desc && (desc_head.no_cells || desc_head.defer));
  assign end_pop  = !result_empty && !verdict_empty && done_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_count_q <= '0;
    end else begin
      done_count_q <= done_count_q + DONE_CNT_W'(done_inc) - DONE_CNT_W'(end_pop);
    end
  end

  end_status_e status;
  logic        link_good;

  always_comb begin
    link_good = verdict_head == END_GOOD;
    if (!link_good) begin
      status = verdict_head;
    end else if (result_head.overflow) begin
      status = END_BAD;
    end else if (result_head.malformed) begin
      status = END_MALFORMED;
    end else begin
      status = END_GOOD;
    end
  end

  ing_end_t   end_q;
  fc_charge_t received_q;
  fc_charge_t returned_q;
  port_err_t  err_d;
  port_err_t  err_q;
  logic       tlp_rx_q;
  tlp_bytes_t bytes_rx_q;

  always_comb begin
    err_d                = '0;
    err_d.rx_overflow    = link_good && result_head.overflow;
    err_d.malformed      = status == END_MALFORMED;
    err_d.acs_violation  = status == END_GOOD && result_head.acs_violation;
    err_d.unsupported    = status == END_GOOD && result_head.unsupported;
    err_d.unexpected_cpl = status == END_GOOD && result_head.unexpected;
    err_d.poisoned       = status == END_GOOD && result_head.poisoned
                        && !result_head.acs_violation && !result_head.unsupported
                        && !result_head.unexpected;
    err_d.hdr_log_valid  = err_d.rx_overflow || err_d.malformed || err_d.acs_violation
                        || err_d.unsupported || err_d.unexpected_cpl || err_d.poisoned;
    err_d.hdr_log        = result_head.hdr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      end_q      <= '0;
      received_q <= '0;
      returned_q <= '0;
      err_q      <= '0;
      tlp_rx_q   <= 1'b0;
      bytes_rx_q <= '0;
    end else begin
      end_q.valid      <= end_pop;
      received_q.valid <= end_pop && link_good && !result_head.overflow;
      returned_q.valid <= end_pop && status == END_MALFORMED && result_head.early_drop;
      tlp_rx_q         <= end_pop && link_good;
      bytes_rx_q       <= (end_pop && link_good) ? {result_head.content_dws, 2'b00} : '0;
      if (end_pop) begin
        end_q.status            <= status;
        received_q.vc           <= result_head.vc;
        received_q.cls          <= result_head.cls;
        received_q.data_credits <= result_head.data_credits;
        returned_q.vc           <= result_head.vc;
        returned_q.cls          <= result_head.cls;
        returned_q.data_credits <= result_head.data_credits;
        err_q                   <= err_d;
      end else begin
        err_q <= '0;
      end
    end
  end

  assign ing_end_o  = end_q;
  assign received_o = received_q;
  assign err_o      = err_q;
  assign tlp_rx_o   = tlp_rx_q;
  assign bytes_rx_o = bytes_rx_q;

  // ==========================================================================
  // Credit releases
  // ==========================================================================
  // The data credits of a TLP discarded before it reached the buffer join the
  // core's releases here. This register is also the slice edge register of
  // the releases.
  fc_release_t release_d;
  fc_release_t release_q;

  always_comb begin
    release_d = release_i;
    for (int vc = 0; vc < NUM_VCS; vc++) begin
      for (int cls = 0; cls < NUM_CLASSES; cls++) begin
        if (returned_q.valid && returned_q.vc == vc_id_t'(vc)
            && returned_q.cls == tlp_class_e'(cls)) begin
          release_d.data[vc][cls] = release_i.data[vc][cls] + REL_DATA_W'(returned_q.data_credits);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      release_q <= release_d;
    end
  end

  assign release_o = release_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  logic [OPEN_CNT_W-1:0] open_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_count_q <= '0;
    end else begin
      open_count_q <= open_count_q + OPEN_CNT_W'(desc_q.valid) - OPEN_CNT_W'(end_q.valid);
    end
  end

  `GSW_ASSERT(rx_cell_room, cell_i.valid |-> !cell_full)
  `GSW_ASSERT(rx_desc_room, desc_push_i |-> !desc_full)
  `GSW_ASSERT(rx_out_lag_bounded, cell_count <= 2 && desc_count <= 2)
  `GSW_ASSERT(rx_verdict_lead, verdict_count <= result_count + 2)
  `GSW_ASSERT(rx_one_tlp_a_cycle, ing_desc_o.valid && ing_cell_o.valid
                                  |-> ing_cell_o.first || ing_cell_o.last)
  `GSW_ASSERT(rx_deferred_has_cells, desc_push_i && desc_defer_i |-> !desc_no_cells_i)
  `GSW_ASSERT(rx_result_room, result_push_i |-> !result_full)
  `GSW_ASSERT(rx_verdict_room, verdict_i.valid |-> !verdict_full)
  `GSW_ASSERT(rx_end_after_desc, end_q.valid |-> open_count_q != '0 || desc_q.valid)
  `GSW_ASSERT(rx_done_no_wrap, done_count_q != '1)
  `GSW_ASSERT(rx_returned_no_wrap,
              returned_q.valid |-> {1'b0, release_i.data[returned_q.vc][returned_q.cls]}
                                   + (REL_DATA_W + 1)'(returned_q.data_credits)
                                   < (REL_DATA_W + 1)'(1 << REL_DATA_W))
  `GSW_ASSERT(rx_inline_single_dw, desc_q.valid && desc_q.desc.inline_data
                                   |-> desc_q.desc.pay_dw == pay_dw_t'(1))
  `GSW_ASSERT(rx_bytes_with_tlp, bytes_rx_o != '0 |-> tlp_rx_o)
  `GSW_ASSERT_KNOWN(rx_cell_valid_known, ing_cell_o.valid)
  `GSW_ASSERT_KNOWN(rx_desc_valid_known, ing_desc_o.valid)
  `GSW_ASSERT_KNOWN(rx_end_valid_known, ing_end_o.valid)
  `GSW_COVER(rx_malformed_end, ing_end_o.valid && ing_end_o.status == END_MALFORMED)
  `GSW_COVER(rx_deferred_with_last_cell, emit_desc && desc_head.defer && emit_cell)
  `GSW_COVER(rx_bytes_of_failed_tlp, end_pop && !link_good && result_head.content_dws != '0)
  `GSW_COVER(rx_bytes_of_malformed_tlp, end_pop && link_good && result_head.malformed
                                        && result_head.content_dws != '0)

endmodule
