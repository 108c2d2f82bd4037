// ============================================================================
// gsw_replay.sv : replay RAM, DW packer and replay realigner
// ============================================================================

`include "gsw_assert.svh"

module gsw_replay
  import gsw_pkg::*;
#(
  parameter  int unsigned LEN_W = 8,
  parameter  int unsigned PTR_W = 12,
  localparam int unsigned WORDS = 256
) (
  input logic clk_i,
  input logic rst_ni,
  input logic flush_i,

  // New TLP beats as they are sent
  input  logic                  wr_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // The valid bit travels separately as wr_valid_i
  input  tlp_beat_t             wr_beat_i,
  /* verilator lint_on UNUSEDSIGNAL */
  input  logic      [LEN_W-1:0] wr_len_i,
  input  seq_num_t              wr_seq_i,
  output logic      [PTR_W-1:0] room_o,

  // Purge up to an acknowledged sequence number
  input  logic     purge_valid_i,
  /* verilator lint_off UNUSEDSIGNAL */
  // The end index is addressed by the low sequence bits only
  input  seq_num_t purge_seq_i,
  /* verilator lint_on UNUSEDSIGNAL */
  output logic     purge_busy_o,

  // Replay stream
  input  logic      replay_go_i,
  input  logic      replay_stop_i,
  output logic      replay_busy_o,
  output tlp_beat_t replay_beat_o,
  input  logic      replay_pop_i
);

  // --------------------------------------------------------------------------
  // Geometry
  // --------------------------------------------------------------------------
  localparam int unsigned WORD_ADDR_W = $clog2(WORDS);
  localparam int unsigned RAM_DWS = WORDS * LANES;
  localparam int unsigned DW_ADDR_W = $clog2(RAM_DWS);
  localparam int unsigned WORD_FIFO_DEPTH = 3;
  localparam int unsigned WORD_CNT_W = $clog2(WORD_FIFO_DEPTH + 1);
  localparam int unsigned BUF_LANES = 2 * LANES;
  localparam int unsigned BUF_CNT_W = $clog2(BUF_LANES + 1);
  localparam int unsigned WORDS_LEFT_W = WORD_ADDR_W + 1;
  localparam int unsigned LEN_LSB = 16;

  // A stored TLP is at least the sequence DW and a 3-DW header, so the RAM
  // never holds more TLPs than this and the index is addressed by the low
  // sequence bits.
  localparam int unsigned MIN_TLP_DWS = 4;
  localparam int unsigned INDEX_DEPTH = RAM_DWS / MIN_TLP_DWS;
  localparam int unsigned INDEX_W = $clog2(INDEX_DEPTH);

  // Two beats are held back from the admission limit. One covers the cycle
  // by which room_o lags the write pointer. The other keeps the tail out of
  // the head's word after a wrap, because the staging flush writes a whole
  // word and the RAM has no write mask.
  localparam int unsigned CAPACITY = RAM_DWS - 2 * LANES;

  typedef logic [BUF_LANES-1:0][DW_BITS-1:0] buf_t;
  typedef logic [PTR_W-1:0] ptr_t;

  // --------------------------------------------------------------------------
  // Replay RAM port
  // --------------------------------------------------------------------------
  logic                         ram_en;
  logic                         ram_we;
  logic       [WORD_ADDR_W-1:0] ram_addr;
  beat_data_t                   ram_wdata;
  beat_data_t                   ram_rdata;

  logic                         pack_we;
  logic       [WORD_ADDR_W-1:0] pack_addr;
  beat_data_t                   pack_wdata;
  logic                         flush_we;
  logic                         rd_en;
  logic       [WORD_ADDR_W-1:0] rd_word_q;

  always_comb begin
    ram_en    = pack_we || flush_we || rd_en;
    ram_we    = pack_we || flush_we;
    ram_addr  = rd_word_q;
    ram_wdata = pack_wdata;
    if (pack_we || flush_we) begin
      ram_addr = pack_addr;
    end
  end

  gsw_ram_sp #(
    .DEPTH(WORDS),
    .WIDTH(BEAT_BITS)
  ) u_ram (
    .clk_i  (clk_i),
    .en_i   (ram_en),
    .we_i   (ram_we),
    .addr_i (ram_addr),
    .wdata_i(ram_wdata),
    .rdata_o(ram_rdata)
  );

  // --------------------------------------------------------------------------
  // Packer
  // --------------------------------------------------------------------------
  ptr_t                    wr_ptr_q;
  ptr_t                    wr_ptr_d;
  ptr_t                    tail_q;
  ptr_t                    head_q;
  ptr_t                    start_ptr_q;
  beat_data_t              stage_q;
  beat_data_t              stage_d;
  beat_data_t              start_stage_q;
  beat_data_t              stage_keep;
  beat_data_t              wr_data;
  buf_t                    merged;
  logic       [  LANE_W:0] wr_dws;
  logic       [LANE_W-1:0] wr_offset;
  logic                    word_full;
  logic                    commit;
  logic                    rewind;

  assign wr_offset = wr_ptr_q[LANE_W-1:0];
  assign wr_dws    = wr_beat_i.eop ? {1'b0, wr_beat_i.eop_lane} + 1'b1 : (LANE_W + 1)'(LANES);
  assign word_full = ({1'b0, wr_offset} + wr_dws) >= (LANE_W + 1)'(LANES);
  assign commit    = wr_valid_i && wr_beat_i.eop && !wr_beat_i.nullify;
  assign rewind    = wr_valid_i && wr_beat_i.eop && wr_beat_i.nullify;

  // Stored sequence DW carries the stored length for the realigner
  always_comb begin
    wr_data = wr_beat_i.data;
    if (wr_beat_i.sop) begin
      wr_data[0]                 = '0;
      wr_data[0][SEQ_W-1:0]      = wr_seq_i;
      wr_data[0][LEN_LSB+:LEN_W] = wr_len_i;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      stage_keep[lane] = (lane < int'(wr_offset)) ? stage_q[lane] : '0;
    end
    merged = (buf_t'(wr_data) << (DW_BITS * wr_offset)) | buf_t'(stage_keep);
  end

  assign pack_we    = wr_valid_i && word_full && !rewind;
  assign pack_addr  = wr_ptr_q[DW_ADDR_W-1:LANE_W];
  assign pack_wdata = flush_we ? stage_q : merged[LANES-1:0];

  always_comb begin
    wr_ptr_d = wr_ptr_q;
    stage_d  = stage_q;
    if (rewind) begin
      if (!wr_beat_i.sop) begin
        wr_ptr_d = start_ptr_q;
        stage_d  = start_stage_q;
      end
    end else if (wr_valid_i) begin
      wr_ptr_d = wr_ptr_q + ptr_t'(wr_dws);
      stage_d  = word_full ? merged[BUF_LANES-1:LANES] : merged[LANES-1:0];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q    <= '0;
      tail_q      <= '0;
      start_ptr_q <= '0;
    end else if (flush_i) begin
      wr_ptr_q    <= '0;
      tail_q      <= '0;
      start_ptr_q <= '0;
    end else begin
      wr_ptr_q <= wr_ptr_d;
      if (wr_valid_i && wr_beat_i.sop) begin
        start_ptr_q <= wr_ptr_q;
      end
      if (commit) begin
        tail_q <= wr_ptr_d;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    stage_q <= stage_d;
    if (wr_valid_i && wr_beat_i.sop) begin
      start_stage_q <= stage_q;
    end
  end

  // --------------------------------------------------------------------------
  // End index and purge
  // --------------------------------------------------------------------------
  ptr_t index_rdata;
  logic purge_rd_q;

  gsw_ram_1r1w #(
    .DEPTH(INDEX_DEPTH),
    .WIDTH(PTR_W)
  ) u_index (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .wr_en_i  (commit),
    .wr_addr_i(wr_seq_i[INDEX_W-1:0]),
    .wr_data_i(wr_ptr_d),
    .rd_en_i  (purge_valid_i),
    .rd_addr_i(purge_seq_i[INDEX_W-1:0]),
    .rd_data_o(index_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      purge_rd_q <= 1'b0;
      head_q     <= '0;
    end else if (flush_i) begin
      purge_rd_q <= 1'b0;
      head_q     <= '0;
    end else begin
      purge_rd_q <= purge_valid_i;
      if (purge_rd_q) begin
        head_q <= index_rdata;
      end
    end
  end

  assign purge_busy_o = purge_valid_i || purge_rd_q;

  // --------------------------------------------------------------------------
  // Room for new TLPs
  // --------------------------------------------------------------------------
  ptr_t used;
  ptr_t room_q;

  assign used = wr_ptr_q - head_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      room_q <= ptr_t'(CAPACITY);
    end else if (flush_i) begin
      room_q <= ptr_t'(CAPACITY);
    end else begin
      room_q <= (used >= ptr_t'(CAPACITY)) ? '0 : ptr_t'(CAPACITY) - used;
    end
  end

  assign room_o = room_q;

  // --------------------------------------------------------------------------
  // Replay reader
  // --------------------------------------------------------------------------
  logic                          run_q;
  logic                          stop_q;
  logic                          done;
  logic                          rd_inflight_q;
  logic       [WORDS_LEFT_W-1:0] words_left_q;
  logic       [WORDS_LEFT_W-1:0] words_total;
  logic       [         PTR_W:0] span_end;
  logic       [  WORD_CNT_W-1:0] wf_count;
  logic                          wf_empty;
  logic                          wf_full;
  logic                          wf_pop;
  beat_data_t                    wf_data;

  // The partial staging word goes to the RAM before the first read
  assign flush_we = replay_go_i && (wr_offset != '0);

  assign span_end    = (PTR_W + 1)'(head_q[LANE_W-1:0]) + (PTR_W + 1)'(tail_q - head_q)
                     + (PTR_W + 1)'(LANES - 1);
  assign words_total = WORDS_LEFT_W'(span_end >> LANE_W);

  // A stop still reads on to the end of the TLP in flight
  assign rd_en = run_q && (words_left_q != '0)
              && ((WORD_CNT_W + 1)'(wf_count) + (WORD_CNT_W + 1)'(rd_inflight_q)
                  < (WORD_CNT_W + 1)'(WORD_FIFO_DEPTH));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      run_q         <= 1'b0;
      stop_q        <= 1'b0;
      rd_inflight_q <= 1'b0;
      words_left_q  <= '0;
      rd_word_q     <= '0;
    end else if (flush_i) begin
      run_q         <= 1'b0;
      stop_q        <= 1'b0;
      rd_inflight_q <= 1'b0;
      words_left_q  <= '0;
      rd_word_q     <= '0;
    end else begin
      rd_inflight_q <= rd_en;
      if (replay_go_i) begin
        run_q        <= 1'b1;
        stop_q       <= 1'b0;
        words_left_q <= words_total;
        rd_word_q    <= head_q[DW_ADDR_W-1:LANE_W];
      end else if (done) begin
        run_q  <= 1'b0;
        stop_q <= 1'b0;
      end else begin
        if (replay_stop_i && run_q) begin
          stop_q <= 1'b1;
        end
        if (rd_en) begin
          words_left_q <= words_left_q - 1'b1;
          rd_word_q    <= rd_word_q + 1'b1;
        end
      end
    end
  end

  gsw_fifo #(
    .DEPTH(WORD_FIFO_DEPTH),
    .T    (beat_data_t)
  ) u_word_fifo (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .flush_i(flush_i || done || replay_go_i),
    .push_i (rd_inflight_q && run_q),
    .data_i (ram_rdata),
    .full_o (wf_full),
    .pop_i  (wf_pop),
    .data_o (wf_data),
    .empty_o(wf_empty),
    .count_o(wf_count)
  );

  // --------------------------------------------------------------------------
  // Realigner
  // --------------------------------------------------------------------------
  buf_t                      buf_q;
  buf_t                      buf_d;
  buf_t                      shifted;
  buf_t                      word_in;
  logic      [BUF_CNT_W-1:0] cnt_q;
  logic      [BUF_CNT_W-1:0] cnt_after;
  logic      [BUF_CNT_W-1:0] cnt_d;
  logic                      first_word_q;
  logic      [   LANE_W-1:0] skip_q;
  logic                      in_tlp_q;
  logic      [    LEN_W-1:0] rem_q;
  logic      [    LEN_W-1:0] cur_len;
  logic      [    LEN_W-1:0] left_after;
  logic      [     LANE_W:0] need;
  ptr_t                      ptr_q;
  ptr_t                      end_q;
  logic                      can_start;
  logic                      out_free;
  logic                      emit;
  logic                      out_valid_q;
  tlp_beat_t                 out_q;

  assign cur_len    = in_tlp_q ? rem_q : buf_q[0][LEN_LSB+:LEN_W];
  assign need       = (cur_len >= LEN_W'(LANES)) ? (LANE_W + 1)'(LANES) : cur_len[LANE_W:0];
  assign can_start  = !in_tlp_q && !stop_q && !replay_stop_i && (cnt_q != '0) && (ptr_q != end_q);
  assign out_free   = !out_valid_q || replay_pop_i;
  assign emit       = run_q && out_free && (in_tlp_q || can_start) && (cnt_q >= BUF_CNT_W'(need));
  assign cnt_after  = emit ? cnt_q - BUF_CNT_W'(need) : cnt_q;
  assign wf_pop     = run_q && !wf_empty && (cnt_after <= BUF_CNT_W'(LANES));
  assign left_after = cur_len - LEN_W'(need);
  assign done       = run_q && !in_tlp_q && (stop_q || (ptr_q == end_q));

  always_comb begin
    shifted = emit ? (buf_q >> (DW_BITS * need)) : buf_q;
    for (int lane = 0; lane < BUF_LANES; lane++) begin
      if (lane >= int'(cnt_after)) begin
        shifted[lane] = '0;
      end
    end
    word_in = buf_t'(wf_data);
    if (first_word_q) begin
      word_in = word_in >> (DW_BITS * skip_q);
    end
    buf_d = shifted;
    if (wf_pop) begin
      buf_d = shifted | (word_in << (DW_BITS * cnt_after));
    end
    cnt_d = cnt_after;
    if (wf_pop) begin
      cnt_d = cnt_after + (first_word_q ? BUF_CNT_W'(LANES) - BUF_CNT_W'(skip_q)
                                        : BUF_CNT_W'(LANES));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cnt_q        <= '0;
      first_word_q <= 1'b0;
      skip_q       <= '0;
      in_tlp_q     <= 1'b0;
      rem_q        <= '0;
      ptr_q        <= '0;
      end_q        <= '0;
      out_valid_q  <= 1'b0;
    end else if (flush_i) begin
      cnt_q        <= '0;
      first_word_q <= 1'b0;
      skip_q       <= '0;
      in_tlp_q     <= 1'b0;
      rem_q        <= '0;
      ptr_q        <= '0;
      end_q        <= '0;
      out_valid_q  <= 1'b0;
    end else begin
      if (replay_go_i) begin
        cnt_q        <= '0;
        first_word_q <= 1'b1;
        skip_q       <= head_q[LANE_W-1:0];
        in_tlp_q     <= 1'b0;
        ptr_q        <= head_q;
        end_q        <= tail_q;
      end else if (done) begin
        cnt_q        <= '0;
        first_word_q <= 1'b0;
      end else begin
        cnt_q <= cnt_d;
        if (wf_pop) begin
          first_word_q <= 1'b0;
        end
        if (emit) begin
          in_tlp_q <= left_after != '0;
          rem_q    <= left_after;
          ptr_q    <= ptr_q + ptr_t'(need);
        end
      end
      if (emit) begin
        out_valid_q <= 1'b1;
      end else if (replay_pop_i) begin
        out_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    buf_q <= buf_d;
    if (emit) begin
      out_q.valid    <= 1'b1;
      out_q.sop      <= !in_tlp_q;
      out_q.eop      <= cur_len <= LEN_W'(LANES);
      out_q.eop_lane <= lane_t'(cur_len - 1'b1);
      out_q.nullify  <= 1'b0;
      out_q.data     <= buf_q[LANES-1:0];
      if (!in_tlp_q) begin
        out_q.data[0] <= {{(DW_BITS - SEQ_W) {1'b0}}, buf_q[0][SEQ_W-1:0]};
      end
    end
  end

  always_comb begin
    replay_beat_o       = out_q;
    replay_beat_o.valid = out_valid_q;
  end

  assign replay_busy_o = run_q || out_valid_q;

  // --------------------------------------------------------------------------
  // Assertions
  // --------------------------------------------------------------------------
  `GSW_ASSERT(a_ram_one_access, !(pack_we && (flush_we || rd_en)))
  `GSW_ASSERT(a_no_write_in_replay, !(wr_valid_i && (run_q || replay_go_i)))
  `GSW_ASSERT(a_go_when_idle, replay_go_i |-> !run_q && !out_valid_q && !purge_busy_o)
  `GSW_ASSERT(a_go_at_boundary, replay_go_i |-> wr_ptr_q == tail_q)
  `GSW_ASSERT(a_used_in_range, (wr_ptr_q - head_q) <= ptr_t'(RAM_DWS - LANES))
  `GSW_ASSERT(a_tail_behind_write, (wr_ptr_q - tail_q) <= ptr_t'(MAX_PAYLOAD_DW + 2 * LANES))
  `GSW_ASSERT(a_word_fifo_no_overflow, !(rd_inflight_q && run_q && wf_full))
  `GSW_ASSERT(a_buffer_in_range, cnt_q <= BUF_CNT_W'(BUF_LANES))
  `GSW_ASSERT(a_stored_len_sane, emit && !in_tlp_q |-> cur_len >= LEN_W'(MIN_TLP_DWS))
  `GSW_ASSERT(a_replay_no_gap, run_q && in_tlp_q && out_free |-> emit)
  `GSW_ASSERT(a_pop_only_when_valid, replay_pop_i |-> out_valid_q)
  `GSW_ASSERT_KNOWN(a_wr_valid_known, wr_valid_i)
  `GSW_ASSERT_KNOWN(a_go_known, replay_go_i)

endmodule
