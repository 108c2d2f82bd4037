// ============================================================================
// gsw_egr_fetch.sv : header, link and cell reads of one egress
// ============================================================================

`include "gsw_assert.svh"

module gsw_egr_fetch
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_egr_pkg::*;
(
  input  logic                            clk_i,
  input  logic                            rst_ni,
  input  logic                            restart_i,

  // Next issued record to read
  input  logic                            next_valid_i,
  input  logic                            next_skip_i,  // removed record, passed over unread
  input  rec_ptr_t                        next_ptr_i,
  /* verilator lint_off UNUSEDSIGNAL */
  input  egr_rec_t                        next_rec_i,  // source, index and kind only
  /* verilator lint_on UNUSEDSIGNAL */
  output logic                            next_take_o,

  // Buffer
  input  ing_prog_t    [NUM_PORTS-1:0]    prog_i,
  input  cell_cnt_t                       end_i,  // count of the entry read a cycle before
  output hdr_rd_req_t                     hdr_rd_o,
  input  logic                            hdr_rd_gnt_i,
  input  hdr_rd_rsp_t                     hdr_rd_i,
  output cell_req_t                       link_rd_o,
  input  logic                            link_rd_gnt_i,
  input  link_rd_rsp_t                    link_rd_i,
  output cell_req_t                       cell_rd_o,
  input  logic                            cell_rd_gnt_i,
  input  cell_rd_rsp_t                    cell_rd_i,

  // Stream side
  output logic                            ctx_valid_o,
  output egr_ctx_t                        ctx_o,
  input  logic                            ctx_pop_i,
  output logic                            data_valid_o,
  output egr_data_t                       data_o,
  input  logic                            data_pop_i
);

  localparam int unsigned CTX_DEPTH  = 4;
  localparam int unsigned CTX_W      = $clog2(CTX_DEPTH);
  localparam int unsigned ADDR_DEPTH = 4;
  localparam int unsigned DATA_DEPTH = 8;

  typedef struct packed {
    port_id_t   src;
    hdr_idx_t   idx;
    cell_cnt_t  number;
    cell_addr_t addr;
  } addr_ent_t;

  typedef struct packed {
    logic      valid;
    logic      noread;
    logic      skip;
    vc_id_t    vc;
    rec_ptr_t  rec;
    port_id_t  src;
    hdr_idx_t  idx;
    logic      looked_up;
    cell_cnt_t written;
  } hdr_tok_t;

  // ==========================================================================
  // Header stage
  // ==========================================================================
  hdr_tok_t hdr_req_q;
  hdr_tok_t [BUF_RD_LATENCY-1:0] hdr_pipe_q;
  logic     hdr_granted;
  logic     hdr_req_load;
  logic [CTX_W:0] ctx_count_q;
  logic [CTX_W:0] hdr_inflight;

  // Context FIFO
  egr_ctx_t       ctx_q [CTX_DEPTH];
  logic [CTX_W-1:0] ctx_wr_q;
  logic [CTX_W-1:0] ctx_rd_q;
  logic [CTX_W-1:0] ctx_ch_q;
  logic [CTX_W:0]   ctx_chase_left_q;
  logic       ctx_push;
  egr_ctx_t       ctx_push_val;
  cell_cnt_t      ctx_written_q [CTX_DEPTH];

  assign hdr_granted = hdr_req_q.valid && (hdr_req_q.noread || hdr_rd_gnt_i);

  // Written count of every TLP read
  // An entry that the progress no longer names at the grant was closed before
  // it, so the count looked up with the header read is final. Otherwise the
  // count follows the progress for as long as it names the entry.
  hdr_tok_t  grant_tok;
  cell_cnt_t [BUF_RD_LATENCY-1:0] tok_written;

  always_comb begin
    grant_tok           = hdr_req_q;
    grant_tok.looked_up = prog_i[hdr_req_q.src].idx != hdr_req_q.idx;
    grant_tok.written   = prog_i[hdr_req_q.src].cells_written;
    for (int stage = 0; stage < BUF_RD_LATENCY; stage++) begin
      tok_written[stage] = count_of(prog_i[hdr_pipe_q[stage].src], hdr_pipe_q[stage].idx,
                                    ((stage == 0) && hdr_pipe_q[0].looked_up)
                                    ? end_i : hdr_pipe_q[stage].written);
    end
  end

  always_comb begin
    hdr_inflight = (CTX_W + 1)'(hdr_req_q.valid);
    for (int stage = 0; stage < BUF_RD_LATENCY; stage++) begin
      hdr_inflight = hdr_inflight + (CTX_W + 1)'(hdr_pipe_q[stage].valid);
    end
  end

  assign hdr_req_load = (!hdr_req_q.valid || hdr_granted) && next_valid_i
                     && ((ctx_count_q + hdr_inflight) < (CTX_W + 1)'(CTX_DEPTH));
  assign next_take_o = hdr_req_load && !restart_i;

  always_comb begin
    hdr_rd_o       = '0;
    hdr_rd_o.valid = hdr_req_q.valid && !hdr_req_q.noread;
    hdr_rd_o.src   = hdr_req_q.src;
    hdr_rd_o.idx   = hdr_req_q.idx;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr_req_q  <= '0;
      hdr_pipe_q <= '0;
    end else if (restart_i) begin
      hdr_req_q  <= '0;
      hdr_pipe_q <= '0;
    end else begin
      hdr_pipe_q[0] <= hdr_granted ? grant_tok : '0;
      for (int stage = 1; stage < BUF_RD_LATENCY; stage++) begin
        hdr_pipe_q[stage]         <= hdr_pipe_q[stage-1];
        hdr_pipe_q[stage].written <= tok_written[stage-1];
      end
      if (hdr_req_load) begin
        hdr_req_q.valid  <= 1'b1;
        hdr_req_q.noread <= next_rec_i.internal || next_rec_i.flush || next_skip_i;
        hdr_req_q.skip   <= next_skip_i;
        hdr_req_q.vc     <= next_rec_i.vc;
        hdr_req_q.rec    <= next_ptr_i;
        hdr_req_q.src    <= next_rec_i.src;
        hdr_req_q.idx    <= next_rec_i.entry.idx;
      end else if (hdr_granted) begin
        hdr_req_q.valid <= 1'b0;
      end
    end
  end

  always_comb begin
    /* verilator lint_off UNUSEDSIGNAL */
    hdr_tok_t tok;  // its count goes to the context by itself
    /* verilator lint_on UNUSEDSIGNAL */
    tok                 = hdr_pipe_q[BUF_RD_LATENCY-1];
    ctx_push            = tok.valid;
    ctx_push_val        = '0;
    ctx_push_val.rec    = tok.rec;
    ctx_push_val.noread = tok.noread;
    ctx_push_val.skip   = tok.skip;
    ctx_push_val.vc     = tok.vc;
    ctx_push_val.src    = tok.src;
    ctx_push_val.idx    = tok.idx;
    if (!tok.noread) begin
      ctx_push_val.desc   = hdr_rd_i.desc;
      ctx_push_val.group0 = hdr_rd_i.group0;
      ctx_push_val.cells  = cells_of(hdr_rd_i.desc);
    end
  end

  // ==========================================================================
  // Link chase
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  egr_ctx_t       ch_ctx;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       ch_active;
  logic       ch_loaded_q;
  cell_cnt_t  ch_cell_q;
  logic       ch_grp_valid_q;
  logic [GROUP_CELLS-1:0][CELL_ADDR_W-1:0] ch_grp_q;
  logic       ch_next_valid_q;
  logic [GROUP_CELLS-1:0][CELL_ADDR_W-1:0] ch_next_q;
  logic       ch_cross;
  logic       link_req_q;
  cell_addr_t link_addr_q;
  cell_cnt_t  link_base_q;
  logic       link_has_next;
  logic       link_issue;
  logic [BUF_RD_LATENCY-1:0] link_pipe_q;
  logic       link_granted;
  logic       link_rsp;
  ing_prog_t  ch_prog;
  logic       ch_named;
  logic       ch_complete;
  logic       ch_listed;
  logic       ch_link_ready;
  logic       ch_push;
  logic       ch_done;
  logic [CELL_CNT_W:0] ch_written;
  logic [CELL_CNT_W:0] link_next_base;
  logic [CELL_CNT_W:0] link_group_end;
  logic       addr_full;
  logic       addr_empty;
  addr_ent_t  addr_head;
  logic       addr_pop;
  addr_ent_t  addr_push_val;

  assign ch_ctx    = ctx_q[ctx_ch_q];
  assign ch_active = ctx_chase_left_q != '0;
  assign ch_prog   = prog_i[ch_ctx.src];
  assign ch_named  = ch_prog.idx == ch_ctx.idx;
  assign ch_complete = !(ch_prog.active && ch_named);

  // The link entry of a group is written once the next group is complete.
  // It is read while the group is still being chased, one group ahead, so
  // the cell reads run on across the group boundary without a bubble.
  assign link_next_base = (CELL_CNT_W + 1)'(link_base_q) + (CELL_CNT_W + 1)'(GROUP_CELLS);
  assign link_group_end = link_next_base + (CELL_CNT_W + 1)'(GROUP_CELLS);
  assign link_has_next  = link_next_base < (CELL_CNT_W + 1)'(ch_ctx.cells);

  // An ingress that ended early closed its list with one filler cell and
  // wrote no link entry after it. Once the list is closed, the chase lists no
  // cell and reads no link entry past its written count.
  assign ch_written     = (CELL_CNT_W + 1)'(count_of(ch_prog, ch_ctx.idx,
                                                    ctx_written_q[ctx_ch_q]));
  assign ch_link_ready  = ch_complete ? (ch_written > link_next_base)
                                      : (ch_written >= link_group_end);
  assign link_issue     = ch_active && ch_loaded_q && !ch_next_valid_q && !link_req_q
                       && (link_pipe_q == '0) && link_has_next && ch_link_ready;

  assign ch_listed = !ch_complete || ((CELL_CNT_W + 1)'(ch_cell_q) < ch_written);
  assign ch_push   = ch_active && ch_loaded_q && ch_grp_valid_q && ch_listed
                  && (ch_cell_q < ch_ctx.cells) && !addr_full;
  assign ch_cross = ch_push && (ch_cell_q[1:0] == 2'd3) && (ch_cell_q + 1'b1 < ch_ctx.cells);
  assign ch_done  = ch_active && ch_loaded_q && (ch_cell_q == ch_ctx.cells);

  assign link_granted = link_req_q && link_rd_gnt_i;
  assign link_rsp     = link_pipe_q[BUF_RD_LATENCY-1];

  always_comb begin
    addr_push_val      = '0;
    addr_push_val.src  = ch_ctx.src;
    addr_push_val.idx  = ch_ctx.idx;
    addr_push_val.number = ch_cell_q;
    addr_push_val.addr = cell_addr_t'(ch_grp_q[ch_cell_q[1:0]]);
  end

  always_comb begin
    link_rd_o       = '0;
    link_rd_o.valid = link_req_q;
    link_rd_o.addr  = link_addr_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ch_loaded_q     <= 1'b0;
      ch_cell_q       <= '0;
      ch_grp_valid_q  <= 1'b0;
      ch_grp_q        <= '0;
      ch_next_valid_q <= 1'b0;
      ch_next_q       <= '0;
      link_req_q      <= 1'b0;
      link_addr_q     <= '0;
      link_base_q     <= '0;
      link_pipe_q     <= '0;
    end else if (restart_i) begin
      ch_loaded_q     <= 1'b0;
      ch_cell_q       <= '0;
      ch_grp_valid_q  <= 1'b0;
      ch_next_valid_q <= 1'b0;
      link_req_q      <= 1'b0;
      link_pipe_q     <= '0;
    end else begin
      link_pipe_q <= {link_pipe_q[BUF_RD_LATENCY-2:0], link_granted};

      // Current group
      if (ch_active && !ch_loaded_q && (ch_ctx.cells != '0)) begin
        ch_loaded_q     <= 1'b1;
        ch_cell_q       <= '0;
        ch_grp_valid_q  <= 1'b1;
        ch_grp_q        <= ch_ctx.group0;
        ch_next_valid_q <= 1'b0;
        link_addr_q     <= cell_addr_t'(ch_ctx.group0[GROUP_CELLS-1]);
        link_base_q     <= '0;
      end else if (ch_done) begin
        ch_loaded_q <= 1'b0;
      end else begin
        if (ch_push) begin
          ch_cell_q <= ch_cell_q + 1'b1;
        end
        if (ch_cross) begin
          if (ch_next_valid_q) begin
            ch_grp_q        <= ch_next_q;
            ch_next_valid_q <= 1'b0;
          end else if (link_rsp) begin
            ch_grp_q <= link_rd_i.next;
          end else begin
            ch_grp_valid_q <= 1'b0;
          end
        end else if (link_rsp) begin
          if (ch_grp_valid_q) begin
            ch_next_q       <= link_rd_i.next;
            ch_next_valid_q <= 1'b1;
          end else begin
            ch_grp_q       <= link_rd_i.next;
            ch_grp_valid_q <= 1'b1;
          end
        end
        if (link_rsp) begin
          link_addr_q <= cell_addr_t'(link_rd_i.next[GROUP_CELLS-1]);
          link_base_q <= link_base_q + CELL_CNT_W'(GROUP_CELLS);
        end
      end

      // Link read of the next group, once the ingress has linked it
      if (link_granted) begin
        link_req_q <= 1'b0;
      end else if (link_issue) begin
        link_req_q <= 1'b1;
      end
    end
  end

  gsw_fifo #(
    .DEPTH(ADDR_DEPTH),
    .T    (addr_ent_t)
  ) u_addr_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(restart_i),
    .push_i (ch_push),
    .data_i (addr_push_val),
    .full_o (addr_full),
    .pop_i  (addr_pop),
    .data_o (addr_head),
    .empty_o(addr_empty),
    /* verilator lint_off PINCONNECTEMPTY */
    .count_o()  // the full flag is enough
    /* verilator lint_on PINCONNECTEMPTY */
  );

  // ==========================================================================
  // Data reads
  // ==========================================================================
  logic       cell_req_q;
  /* verilator lint_off UNUSEDSIGNAL */
  addr_ent_t  cell_ent_q;
  /* verilator lint_on UNUSEDSIGNAL */
  cell_addr_t [BUF_RD_LATENCY-1:0] cell_pipe_addr_q;
  logic       [BUF_RD_LATENCY-1:0] cell_pipe_q;
  logic       cell_granted;
  logic       data_full;
  logic       data_empty;
  egr_data_t  data_head;
  egr_data_t  data_push_val;
  logic [$clog2(DATA_DEPTH+1)-1:0] data_count;
  logic [$clog2(DATA_DEPTH+1)-1:0] data_inflight;
  logic       rd_written;
  logic       cell_load;

  assign cell_granted = cell_req_q && cell_rd_gnt_i;
  assign rd_written   = cell_written(prog_i[addr_head.src], addr_head.idx, addr_head.number);

  always_comb begin
    data_inflight = $bits(data_inflight)'(cell_req_q);
    for (int stage = 0; stage < BUF_RD_LATENCY; stage++) begin
      data_inflight = data_inflight + $bits(data_inflight)'(cell_pipe_q[stage]);
    end
  end

  assign cell_load = (!cell_req_q || cell_granted) && !addr_empty && rd_written
                  && ((data_count + data_inflight) < $bits(data_count)'(DATA_DEPTH));
  assign addr_pop  = cell_load && !restart_i;

  always_comb begin
    cell_rd_o       = '0;
    cell_rd_o.valid = cell_req_q;
    cell_rd_o.addr  = cell_ent_q.addr;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cell_req_q       <= 1'b0;
      cell_ent_q       <= '0;
      cell_pipe_q      <= '0;
      cell_pipe_addr_q <= '0;
    end else if (restart_i) begin
      cell_req_q  <= 1'b0;
      cell_pipe_q <= '0;
    end else begin
      cell_pipe_q[0]      <= cell_granted;
      cell_pipe_addr_q[0] <= cell_ent_q.addr;
      for (int stage = 1; stage < BUF_RD_LATENCY; stage++) begin
        cell_pipe_q[stage]      <= cell_pipe_q[stage-1];
        cell_pipe_addr_q[stage] <= cell_pipe_addr_q[stage-1];
      end
      if (cell_load) begin
        cell_req_q <= 1'b1;
        cell_ent_q <= addr_head;
      end else if (cell_granted) begin
        cell_req_q <= 1'b0;
      end
    end
  end

  assign data_push_val.addr = cell_pipe_addr_q[BUF_RD_LATENCY-1];
  assign data_push_val.data = cell_rd_i.data;

  gsw_fifo #(
    .DEPTH(DATA_DEPTH),
    .T    (egr_data_t)
  ) u_data_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(restart_i),
    .push_i (cell_pipe_q[BUF_RD_LATENCY-1]),
    .data_i (data_push_val),
    .full_o (data_full),
    .pop_i  (data_pop_i),
    .data_o (data_head),
    .empty_o(data_empty),
    .count_o(data_count)
  );

  // ==========================================================================
  // Context FIFO pointers
  // ==========================================================================
  logic ch_advance;

  assign ch_advance = ch_done || (ch_active && !ch_loaded_q && (ch_ctx.cells == '0));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_wr_q         <= '0;
      ctx_rd_q         <= '0;
      ctx_ch_q         <= '0;
      ctx_count_q      <= '0;
      ctx_chase_left_q <= '0;
    end else if (restart_i) begin
      ctx_wr_q         <= '0;
      ctx_rd_q         <= '0;
      ctx_ch_q         <= '0;
      ctx_count_q      <= '0;
      ctx_chase_left_q <= '0;
    end else begin
      if (ctx_push) begin
        ctx_wr_q <= ctx_wr_q + 1'b1;
      end
      if (ctx_pop_i) begin
        ctx_rd_q <= ctx_rd_q + 1'b1;
      end
      if (ch_advance) begin
        ctx_ch_q <= ctx_ch_q + 1'b1;
      end
      ctx_count_q      <= ctx_count_q + (CTX_W + 1)'(ctx_push) - (CTX_W + 1)'(ctx_pop_i);
      ctx_chase_left_q <= ctx_chase_left_q + (CTX_W + 1)'(ctx_push) - (CTX_W + 1)'(ch_advance);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ctx_push) begin
      ctx_q[ctx_wr_q] <= ctx_push_val;
    end
    for (int slot = 0; slot < CTX_DEPTH; slot++) begin
      if (ctx_push && (ctx_wr_q == CTX_W'(slot))) begin
        ctx_written_q[slot] <= tok_written[BUF_RD_LATENCY-1];
      end else begin
        ctx_written_q[slot] <= count_of(prog_i[ctx_q[slot].src], ctx_q[slot].idx,
                                        ctx_written_q[slot]);
      end
    end
  end

  assign ctx_valid_o  = ctx_count_q != '0;
  assign ctx_o        = ctx_q[ctx_rd_q];
  assign data_valid_o = !data_empty;
  assign data_o       = data_head;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `GSW_ASSERT(context_not_overrun,
              !(ctx_push && (ctx_count_q == (CTX_W + 1)'(CTX_DEPTH)) && !ctx_pop_i))
  `GSW_ASSERT(context_pop_valid, !ctx_pop_i || ctx_valid_o)
  `GSW_ASSERT(data_not_overrun, !(cell_pipe_q[BUF_RD_LATENCY-1] && data_full))
  `GSW_ASSERT(hdr_rsp_on_time,
              !(ctx_push && !hdr_pipe_q[BUF_RD_LATENCY-1].noread) || hdr_rd_i.valid)
  `GSW_ASSERT(link_rsp_on_time, !link_rsp || link_rd_i.valid)
  `GSW_ASSERT(link_rsp_has_room, !link_rsp || (ch_loaded_q && !ch_next_valid_q))
  `GSW_ASSERT(cell_rsp_on_time, !cell_pipe_q[BUF_RD_LATENCY-1] || cell_rd_i.valid)
  `GSW_ASSERT(hdr_request_held, hdr_rd_o.valid && !hdr_rd_gnt_i && !restart_i |=> $stable(hdr_rd_o))
  `GSW_ASSERT(link_request_held,
              link_rd_o.valid && !link_rd_gnt_i && !restart_i |=> $stable(link_rd_o))
  `GSW_ASSERT(cell_request_held,
              cell_rd_o.valid && !cell_rd_gnt_i && !restart_i |=> $stable(cell_rd_o))
  `GSW_ASSERT(cells_within_tlp, !ctx_valid_o || (ctx_o.cells <= CELL_CNT_W'(MAX_TLP_CELLS)))

`ifndef SYNTHESIS
  // Cells read and sent against the ingress
  // The count of each close is kept here from the progress alone, apart from
  // the count lookup and the counts followed above, so that a fault in those
  // shows as a cell read or sent past the close.
  cell_cnt_t closed_cells [NUM_PORTS][HDR_ENTRIES];
  cell_cnt_t head_sent_q;
  logic      read_in_list;
  logic      sent_in_list;

  always_ff @(posedge clk_i) begin
    for (int src = 0; src < NUM_PORTS; src++) begin
      if (!prog_i[src].active) begin
        closed_cells[src][prog_i[src].idx] <= prog_i[src].cells_written;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_sent_q <= '0;
    end else if (restart_i || ctx_pop_i) begin
      head_sent_q <= '0;
    end else if (data_pop_i) begin
      head_sent_q <= head_sent_q + 1'b1;
    end
  end

  assign read_in_list = (prog_i[cell_ent_q.src].idx == cell_ent_q.idx)
                        ? (prog_i[cell_ent_q.src].cells_written > cell_ent_q.number)
                        : (closed_cells[cell_ent_q.src][cell_ent_q.idx] > cell_ent_q.number);
  assign sent_in_list = (prog_i[ctx_o.src].idx == ctx_o.idx)
                        ? (prog_i[ctx_o.src].cells_written > head_sent_q)
                        : (closed_cells[ctx_o.src][ctx_o.idx] > head_sent_q);

  `GSW_ASSERT(cell_read_before_close, !cell_granted || read_in_list)
  `GSW_ASSERT(cell_sent_before_close, !data_pop_i || sent_in_list)
`endif

endmodule
