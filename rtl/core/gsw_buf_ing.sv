// ============================================================================
// gsw_buf_ing.sv : per-source ingress context and cell lists
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf_ing
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
(
  input  logic        clk_i,
  input  logic        rst_ni,

  // Ingress from the port
  input  ing_cell_t   cell_i,
  input  ing_desc_t   desc_i,
  input  ing_end_t    end_i,

  // Entry allocation
  input  logic        alloc_valid_i,
  input  hdr_idx_t    alloc_idx_i,
  output logic        alloc_take_o,

  // Bank matching
  output logic        wr_valid_o,
  output logic        wr_tail_o,
  output logic        wr_link_o,
  output logic        wr_wait_o,
  output logic        fill_high_o,
  output beat_data_t  wr_data_o,
  output logic        tail_valid_o,
  output logic [BANK_W-1:0] tail_bank_o,
  input  logic        wr_gnt_i,
  input  cell_addr_t  wr_addr_i,

  // Results
  output link_wr_t    link_wr_o,
  output hdr_wr_t     hdr_wr_o,
  output enq_t        enq_o,
  output ing_prog_t   prog_o,
  output ing_fin_t    fin_o,
  output tlp_end_t    tlp_end_o,
  output cell_cnt_t   charge_o,
  output logic        cell_written_o,
  output list_wr_t    list_wr_o,
  output logic        write_wait_o
);

  // A descriptor waits two cycles for its group 0 record even when its cell
  // is written at once, and the source can send one every cycle. The record
  // FIFOs hold that lag plus a few cycles of write waits.
  localparam int unsigned CELL_FIFO_DEPTH = 4;
  localparam int unsigned CELL_FILL_HIGH  = CELL_FIFO_DEPTH - 1;
  localparam int unsigned DESC_FIFO_DEPTH = 8;
  localparam int unsigned END_FIFO_DEPTH  = 8;
  localparam int unsigned END_CNT_W       = 4;

  typedef logic [END_CNT_W-1:0] end_cnt_t;

  // ==========================================================================
  // Arrival context
  // ==========================================================================

  logic      open_q;
  hdr_idx_t  open_idx_q;
  logic      open_desc_q;
  logic      open_cells_q;
  logic      open_last_q;
  logic      open_expect_q;
  cell_idx_t arrive_index_q;
  end_cnt_t  unended_q;

  ing_cell_t arrival;
  logic      fill;
  logic      split;
  logic      open_now;
  logic      cell_here;
  hdr_idx_t  desc_idx;
  hdr_idx_t  cell_idx;
  logic      desc_expect;
  logic      seen_desc;
  logic      seen_cells;
  logic      seen_last;
  logic      seen_expect;
  logic      close_now;
  cell_idx_t cell_index;

  // An end that finds its TLP still expecting cells closes the stream with a
  // filler cell, so the list, the entry and the cell count stay consistent
  assign fill = end_i.valid && unended_q == '0 && open_q && !open_last_q && !cell_i.valid
                && (open_cells_q || open_expect_q);

  always_comb begin
    arrival = cell_i;
    if (fill) begin
      arrival.valid = 1'b1;
      arrival.first = !open_cells_q;
      arrival.last  = 1'b1;
      arrival.data  = '0;
    end
  end

  // A first cell that follows a closed cell stream starts the next TLP even
  // while the desc of the previous one arrives in the same cycle
  assign split        = open_q && open_cells_q && arrival.valid && arrival.first;
  assign open_now     = !open_q && (arrival.valid || desc_i.valid);
  assign alloc_take_o = open_now || split;
  assign desc_idx     = open_q ? open_idx_q : alloc_idx_i;
  assign cell_idx     = (open_q && !split) ? open_idx_q : alloc_idx_i;
  assign cell_here    = arrival.valid && !split;
  assign desc_expect  = (desc_i.desc.pay_dw != '0) && !desc_i.desc.inline_data;
  assign seen_desc    = open_desc_q || desc_i.valid;
  assign seen_cells   = open_cells_q || cell_here;
  assign seen_last    = open_last_q || (cell_here && arrival.last);
  assign seen_expect  = desc_i.valid ? desc_expect : open_expect_q;
  assign close_now    = (open_q || open_now) && seen_desc
                        && (seen_last || (!seen_cells && !seen_expect));
  assign cell_index   = arrival.first ? '0 : arrive_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q         <= 1'b0;
      open_idx_q     <= '0;
      open_desc_q    <= 1'b0;
      open_cells_q   <= 1'b0;
      open_last_q    <= 1'b0;
      open_expect_q  <= 1'b0;
      arrive_index_q <= '0;
      unended_q      <= '0;
    end else begin
      unended_q <= unended_q + end_cnt_t'(close_now) - end_cnt_t'(end_i.valid);
      if (split) begin
        open_q        <= 1'b1;
        open_idx_q    <= alloc_idx_i;
        open_desc_q   <= 1'b0;
        open_cells_q  <= 1'b1;
        open_last_q   <= arrival.last;
        open_expect_q <= 1'b0;
      end else if (close_now) begin
        open_q        <= 1'b0;
        open_desc_q   <= 1'b0;
        open_cells_q  <= 1'b0;
        open_last_q   <= 1'b0;
        open_expect_q <= 1'b0;
      end else if (open_q || open_now) begin
        open_q        <= 1'b1;
        open_idx_q    <= cell_idx;
        open_desc_q   <= seen_desc;
        open_cells_q  <= seen_cells;
        open_last_q   <= seen_last;
        open_expect_q <= seen_expect;
      end
      if (arrival.valid) begin
        arrive_index_q <= cell_index + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Cell write path
  // ==========================================================================

  wr_cell_t cell_in;
  wr_cell_t head;
  logic     cell_full;
  logic     cell_pop;
  logic     ask_valid;

  assign cell_in.data  = arrival.data;
  assign cell_in.last  = arrival.last;
  assign cell_in.index = cell_index;
  assign cell_in.idx   = cell_idx;

  // The bank scheduler grants a cell a cycle after it asks, and the cell is
  // written from the FIFO head in the cycle the grant arrives. Meanwhile the
  // scheduler already matches the next cell, so the FIFO shows the cell behind
  // a granted head, and the tail as it stands after that grant. The flags it
  // shows are registered for both outcomes of the grant, so the matching
  // starts from a two-way select.
  localparam int unsigned CELL_PTR_W  = $clog2(CELL_FIFO_DEPTH);
  localparam int unsigned CELL_FILL_W = $clog2(CELL_FIFO_DEPTH + 1);

  typedef logic [CELL_PTR_W-1:0] cell_ptr_t;

  wr_cell_t                   cells_q [CELL_FIFO_DEPTH];
  logic [CELL_FIFO_DEPTH-1:0] tail_flag_q;
  logic [CELL_FIFO_DEPTH-1:0] last_flag_q;
  logic [CELL_FIFO_DEPTH-1:0] link_flag_q;
  cell_ptr_t                  cell_rd_q;
  cell_ptr_t                  cell_wr_q;
  logic [CELL_FILL_W-1:0]     cell_count_q;
  logic                       ask_prev_q;
  logic                       head_valid_q;
  logic                       head_tail_q;
  logic                       head_last_q;
  logic                       head_link_q;
  logic                       next_valid_q;
  logic                       next_tail_q;
  logic                       next_link_q;
  logic                       fill_high_q;

  logic                       in_tail;
  logic                       in_link;
  cell_ptr_t                  rd_next;
  logic [CELL_FILL_W-1:0]     count_next;

  assign in_tail    = (cell_index[1:0] == 2'd3) && !arrival.last;
  assign in_link    = (cell_index >= cell_idx_t'(GROUP_CELLS))
                      && ((cell_index[1:0] == 2'd3) || arrival.last);
  assign rd_next    = cell_rd_q + cell_ptr_t'(cell_pop);
  assign count_next = cell_count_q + CELL_FILL_W'(arrival.valid) - CELL_FILL_W'(cell_pop);

  function automatic logic flag_at(logic [CELL_FIFO_DEPTH-1:0] flags, logic in_flag,
                                   cell_ptr_t at, logic push, cell_ptr_t push_at);
    return (push && (at == push_at)) ? in_flag : flags[at];
  endfunction

  assign cell_full = cell_count_q == CELL_FILL_W'(CELL_FIFO_DEPTH);
  assign cell_pop  = wr_gnt_i;
  assign head      = cells_q[cell_rd_q];
  assign ask_valid = wr_gnt_i ? next_valid_q : head_valid_q;

  always_ff @(posedge clk_i) begin
    if (arrival.valid) begin
      cells_q[cell_wr_q] <= cell_in;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_flag_q  <= '0;
      last_flag_q  <= '0;
      link_flag_q  <= '0;
      cell_rd_q    <= '0;
      cell_wr_q    <= '0;
      cell_count_q <= '0;
      ask_prev_q   <= 1'b0;
      head_valid_q <= 1'b0;
      head_tail_q  <= 1'b0;
      head_last_q  <= 1'b0;
      head_link_q  <= 1'b0;
      next_valid_q <= 1'b0;
      next_tail_q  <= 1'b0;
      next_link_q  <= 1'b0;
      fill_high_q  <= 1'b0;
    end else begin
      if (arrival.valid) begin
        tail_flag_q[cell_wr_q] <= in_tail;
        last_flag_q[cell_wr_q] <= arrival.last;
        link_flag_q[cell_wr_q] <= in_link;
      end
      cell_wr_q    <= cell_wr_q + cell_ptr_t'(arrival.valid);
      cell_rd_q    <= rd_next;
      cell_count_q <= count_next;
      ask_prev_q   <= ask_valid;
      head_valid_q <= count_next != '0;
      head_tail_q  <= flag_at(tail_flag_q, in_tail, rd_next, arrival.valid, cell_wr_q);
      head_last_q  <= flag_at(last_flag_q, arrival.last, rd_next, arrival.valid, cell_wr_q);
      head_link_q  <= flag_at(link_flag_q, in_link, rd_next, arrival.valid, cell_wr_q);
      next_valid_q <= count_next > CELL_FILL_W'(1);
      next_tail_q  <= flag_at(tail_flag_q, in_tail, rd_next + 1'b1, arrival.valid, cell_wr_q);
      next_link_q  <= flag_at(link_flag_q, in_link, rd_next + 1'b1, arrival.valid, cell_wr_q);
      fill_high_q  <= count_next >= CELL_FILL_W'(CELL_FILL_HIGH);
    end
  end

  // Write priority next cycle while the FIFO is one cell short of full
  assign fill_high_o = fill_high_q;

  logic [1:0] slot;
  logic       group_end;
  logic       link_due;

  assign slot       = head.index[1:0];
  assign group_end  = slot == 2'd3;
  assign link_due   = (head.index >= cell_idx_t'(GROUP_CELLS)) && (group_end || head.last);
  assign wr_valid_o = ask_valid;
  assign wr_tail_o  = wr_gnt_i ? next_tail_q : head_tail_q;
  assign wr_link_o  = wr_gnt_i ? next_link_q : head_link_q;
  assign wr_data_o  = head.data;

  // Group and tail state
  group_t     group_q;
  group_t     group0_q;
  logic       tail_valid_q;
  cell_addr_t tail_q;
  logic       wait_now;
  link_wr_t   link_wr_q;
  list_wr_t   list_wr_q;

  group_t      group_now;
  group_t      link_next;
  group0_rec_t g0_in;

  always_comb begin
    group_now       = group_q;
    group_now[slot] = wr_addr_i;
    link_next       = '0;
    for (int member = 0; member < GROUP_CELLS; member++) begin
      if (member <= int'(slot)) begin
        link_next[member] = group_now[member];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      group_q      <= '0;
      group0_q     <= '0;
      tail_valid_q <= 1'b0;
      tail_q       <= '0;
      link_wr_q    <= '0;
      list_wr_q    <= '0;
    end else begin
      link_wr_q.valid <= cell_pop && link_due;
      list_wr_q.valid <= cell_pop && (group_end || head.last);
      if (cell_pop) begin
        group_q <= group_now;
        if (head.index < cell_idx_t'(GROUP_CELLS)) begin
          group0_q <= g0_in.group0;
        end
        if (link_due) begin
          link_wr_q.addr <= tail_q;
          link_wr_q.next <= link_next;
        end
        if (group_end || head.last) begin
          list_wr_q.idx   <= head.idx;
          list_wr_q.group <= head.index[CELL_IDX_W-1-:GROUP_IDX_W];
          list_wr_q.cells <= link_next;
        end
        if (group_end && !head.last) begin
          tail_valid_q <= 1'b1;
          tail_q       <= wr_addr_i;
        end else if (head.last) begin
          tail_valid_q <= 1'b0;
        end
      end
    end
  end

  // A cell that asked last cycle and got no grant has waited
  assign wait_now     = ask_prev_q && !wr_gnt_i;
  assign wr_wait_o    = wait_now;
  assign write_wait_o = wait_now;

  always_comb begin
    tail_valid_o = tail_valid_q;
    tail_bank_o  = tail_q.bank;
    if (cell_pop && head_tail_q) begin
      tail_valid_o = 1'b1;
      tail_bank_o  = wr_addr_i.bank;
    end else if (cell_pop && head_last_q) begin
      tail_valid_o = 1'b0;
    end
  end


  assign link_wr_o      = link_wr_q;
  assign list_wr_o      = list_wr_q;
  assign cell_written_o = cell_pop;

  // Progress of the TLP on the write side
  ing_prog_t prog_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prog_q <= '0;
    end else if (cell_pop) begin
      prog_q.active        <= !head.last;
      prog_q.idx           <= head.idx;
      prog_q.cells_written <= cell_cnt_t'(head.index) + 1'b1;
    end
  end

  assign prog_o = prog_q;

  // Group 0 and cell count records
  group0_rec_t g0_head;
  cells_rec_t  cells_in;
  cells_rec_t  cells_head;
  logic        g0_push;
  logic        g0_pop;
  logic        g0_empty;
  logic        g0_full;
  logic        cells_push;
  logic        cells_pop;
  logic        cells_empty;
  logic        cells_full;

  always_comb begin
    g0_in.idx          = head.idx;
    g0_in.group0       = (head.index == '0) ? '0 : group0_q;
    g0_in.group0[slot] = wr_addr_i;
  end

  assign g0_push        = cell_pop && (head.index < cell_idx_t'(GROUP_CELLS))
                          && (group_end || head.last);
  assign cells_in.idx   = head.idx;
  assign cells_in.cells = cell_cnt_t'(head.index) + 1'b1;
  assign cells_push     = cell_pop && head.last;

  // FIFO occupancy is not needed, so count_o stays open on every FIFO here
  /* verilator lint_off PINCONNECTEMPTY */
  gsw_fifo #(
    .DEPTH(DESC_FIFO_DEPTH),
    .T    (group0_rec_t)
  ) u_g0_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (g0_push),
    .data_i (g0_in),
    .full_o (g0_full),
    .pop_i  (g0_pop),
    .data_o (g0_head),
    .empty_o(g0_empty),
    .count_o()
  );

  gsw_fifo #(
    .DEPTH(END_FIFO_DEPTH),
    .T    (cells_rec_t)
  ) u_cells_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (cells_push),
    .data_i (cells_in),
    .full_o (cells_full),
    .pop_i  (cells_pop),
    .data_o (cells_head),
    .empty_o(cells_empty),
    .count_o()
  );

  // ==========================================================================
  // Header entry write and enqueue
  // ==========================================================================

  desc_rec_t desc_in;
  desc_rec_t desc_head;
  logic      desc_empty;
  logic      desc_full;
  logic      hdr_write;
  hdr_wr_t   hdr_wr_q;
  enq_t      enq_q;

  assign desc_in.idx       = desc_idx;
  assign desc_in.has_cells = desc_expect;
  assign desc_in.desc      = desc_i.desc;

  gsw_fifo #(
    .DEPTH(DESC_FIFO_DEPTH),
    .T    (desc_rec_t)
  ) u_desc_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (desc_i.valid),
    .data_i (desc_in),
    .full_o (desc_full),
    .pop_i  (hdr_write),
    .data_o (desc_head),
    .empty_o(desc_empty),
    .count_o()
  );

  assign hdr_write = !desc_empty && (!desc_head.has_cells || !g0_empty);
  assign g0_pop    = hdr_write && desc_head.has_cells;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_wr_q <= '0;
      enq_q    <= '0;
    end else begin
      hdr_wr_q.valid <= hdr_write;
      enq_q.valid    <= hdr_write;
      if (hdr_write) begin
        hdr_wr_q.idx    <= desc_head.idx;
        hdr_wr_q.desc   <= desc_head.desc;
        hdr_wr_q.group0 <= desc_head.has_cells ? g0_head.group0 : '0;
        enq_q.idx       <= desc_head.idx;
        enq_q.desc      <= desc_head.desc;
      end
    end
  end

  // Entries written, waiting for their last cell
  entry_rec_t   meta_in;
  entry_rec_t   meta_head;
  logic         meta_empty;
  logic         meta_full;
  logic         written_push;

  assign meta_in.idx          = desc_head.idx;
  assign meta_in.has_cells    = desc_head.has_cells;
  assign meta_in.vc           = desc_head.desc.vc;
  assign meta_in.cls          = desc_head.desc.cls;
  assign meta_in.data_credits = desc_head.desc.data_credits;

  gsw_fifo #(
    .DEPTH(END_FIFO_DEPTH),
    .T    (entry_rec_t)
  ) u_meta_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (hdr_write),
    .data_i (meta_in),
    .full_o (meta_full),
    .pop_i  (written_push),
    .data_o (meta_head),
    .empty_o(meta_empty),
    .count_o()
  );

  assign written_push = !meta_empty && (!meta_head.has_cells || !cells_empty);
  assign cells_pop    = written_push && meta_head.has_cells;

  assign hdr_wr_o = hdr_wr_q;
  assign enq_o    = enq_q;

  // ==========================================================================
  // End status pairing
  // ==========================================================================

  written_rec_t written_in;
  written_rec_t written_head;
  logic         written_empty;
  logic         written_full;
  end_status_e  end_head;
  logic         end_empty;
  logic         end_full;
  logic         finish;
  tlp_end_t     tlp_end_q;
  ing_fin_t     fin_q;

  assign written_in.idx          = meta_head.idx;
  assign written_in.cells        = meta_head.has_cells ? cells_head.cells : '0;
  assign written_in.vc           = meta_head.vc;
  assign written_in.cls          = meta_head.cls;
  assign written_in.data_credits = meta_head.data_credits;

  gsw_fifo #(
    .DEPTH(END_FIFO_DEPTH),
    .T    (written_rec_t)
  ) u_written_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (written_push),
    .data_i (written_in),
    .full_o (written_full),
    .pop_i  (finish),
    .data_o (written_head),
    .empty_o(written_empty),
    .count_o()
  );

  gsw_fifo #(
    .DEPTH(END_FIFO_DEPTH),
    .T    (end_status_e)
  ) u_end_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(1'b0),
    .push_i (end_i.valid),
    .data_i (end_i.status),
    .full_o (end_full),
    .pop_i  (finish),
    .data_o (end_head),
    .empty_o(end_empty),
    .count_o()
  );

  assign finish = !written_empty && !end_empty;

  // Cells the next end asks of the shared pool, a cycle ahead of tlp_end_o
  assign charge_o = (finish && (end_head == END_GOOD || end_head == END_MALFORMED))
                    ? written_head.cells : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tlp_end_q <= '0;
      fin_q     <= '0;
    end else begin
      tlp_end_q.valid <= finish;
      fin_q.valid     <= finish;
      if (finish) begin
        tlp_end_q.idx          <= written_head.idx;
        tlp_end_q.status       <= end_head;
        tlp_end_q.cells        <= written_head.cells;
        tlp_end_q.vc           <= written_head.vc;
        tlp_end_q.cls          <= written_head.cls;
        tlp_end_q.data_credits <= written_head.data_credits;
        fin_q.idx              <= written_head.idx;
        fin_q.status           <= end_head;
      end
    end
  end

  assign tlp_end_o = tlp_end_q;
  assign fin_o     = fin_q;

  /* verilator lint_on PINCONNECTEMPTY */

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GSW_ASSERT(alloc_ready, !alloc_take_o || alloc_valid_i)
  `GSW_ASSERT(split_closes_previous, !split || close_now)
  `GSW_ASSERT(unended_bound, unended_q != '1)
  `GSW_ASSERT(cell_fifo_room, !(arrival.valid && cell_full && !cell_pop))
  `GSW_ASSERT(grant_has_cell, !cell_pop || (cell_count_q != '0))
  `GSW_ASSERT(fill_high_matches_count,
              fill_high_q == (cell_count_q >= CELL_FILL_W'(CELL_FILL_HIGH)))
  `GSW_ASSERT(head_flags_match, !head_valid_q
                                || ((head_tail_q == (group_end && !head.last))
                                    && (head_last_q == head.last)
                                    && (head_link_q == link_due)))
  `GSW_ASSERT(end_after_close, !(end_i.valid && !close_now && unended_q == '0 && !fill))
  `GSW_ASSERT(fill_has_desc, !fill || seen_desc)
  `GSW_ASSERT(desc_fifo_room, !(desc_i.valid && desc_full))
  `GSW_ASSERT(end_fifo_room, !(end_i.valid && end_full))
  `GSW_ASSERT(g0_fifo_room, !(g0_push && g0_full))
  `GSW_ASSERT(cells_fifo_room, !(cells_push && cells_full))
  `GSW_ASSERT(written_fifo_room, !(written_push && written_full))
  `GSW_ASSERT(first_after_last, !split || open_last_q)
  `GSW_ASSERT(cell_inside_tlp, !(arrival.valid && !arrival.first && !open_cells_q))
  `GSW_ASSERT(one_desc_per_tlp, !(desc_i.valid && open_desc_q))
  `GSW_ASSERT(cell_after_last, !(cell_here && open_last_q))
  `GSW_ASSERT(desc_matches_cells, !(desc_i.valid && !desc_expect && seen_cells))
  `GSW_ASSERT(cell_count_limit, !(arrival.valid && !arrival.first && !arrival.last
                                  && arrive_index_q == cell_idx_t'(MAX_TLP_CELLS - 1)))
  `GSW_ASSERT(group0_in_order, !g0_pop || g0_head.idx == desc_head.idx)
  `GSW_ASSERT(cells_in_order, !cells_pop || cells_head.idx == meta_head.idx)
  `GSW_ASSERT(meta_fifo_room, !(hdr_write && meta_full))
  `GSW_ASSERT(link_has_tail, !(cell_pop && link_due) || tail_valid_q)
  `GSW_ASSERT_KNOWN(wr_valid_known, wr_valid_o)
  `GSW_ASSERT_KNOWN(enq_known, enq_o.valid)
  `GSW_ASSERT_KNOWN(fin_known, fin_o.valid)

endmodule
