// ============================================================================
// gsw_buf_sched.sv : data bank scheduler and write matching
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf_sched
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // Writers, one per source, with grants a cycle after the request
  input  logic       [NUM_PORTS-1:0]             wr_valid_i,
  input  logic       [NUM_PORTS-1:0]             wr_tail_i,
  input  logic       [NUM_PORTS-1:0]             wr_wait_i,
  input  logic       [NUM_PORTS-1:0]             tail_valid_i,
  input  logic       [NUM_PORTS-1:0][BANK_W-1:0] tail_bank_i,
  output logic       [NUM_PORTS-1:0]             wr_gnt_o,
  output cell_addr_t [NUM_PORTS-1:0]             wr_addr_o,

  // Free rows
  input  logic       [NUM_BANKS-1:0]             row_valid_i,
  input  logic       [NUM_BANKS-1:0][ROW_W-1:0]  next_row_i,
  input  row_cnt_t   [NUM_BANKS-1:0]             free_rows_i,

  // Data reads
  input  cell_req_t  [NUM_PORTS-1:0]             cell_rd_i,
  output logic       [NUM_PORTS-1:0]             cell_rd_gnt_o,

  // Bank controls, registered; bank_we_o also takes the row from the free map
  output logic       [NUM_BANKS-1:0]             bank_we_o,
  output logic       [NUM_BANKS-1:0][PORT_W-1:0] bank_writer_o,
  output logic       [NUM_BANKS-1:0][ROW_W-1:0]  bank_wr_row_o,
  output logic       [NUM_BANKS-1:0]             bank_re_o,
  output logic       [NUM_BANKS-1:0][ROW_W-1:0]  bank_rd_row_o
);

  localparam int unsigned POS_CNT_W = BANK_W + 1;
  localparam int unsigned WR_CNT_W  = PORT_W + 1;

  typedef logic [POS_CNT_W-1:0] pos_cnt_t;
  typedef logic [WR_CNT_W-1:0]  wr_cnt_t;

  // ==========================================================================
  // Bank ranking
  // ==========================================================================

  // One odd-even transposition step per cycle keeps the bank order close to
  // sorted by free rows. The order is only a preference, so a stale step is harmless.
  logic [NUM_BANKS-1:0][BANK_W-1:0] order_q;
  logic                             phase_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pos = 0; pos < NUM_BANKS; pos++) begin
        order_q[pos] <= BANK_W'(pos);
      end
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
      for (int pos = 0; pos + 1 < NUM_BANKS; pos++) begin
        if ((pos % 2) == int'(phase_q)
            && free_rows_i[order_q[pos]] < free_rows_i[order_q[pos+1]]) begin
          order_q[pos]   <= order_q[pos+1];
          order_q[pos+1] <= order_q[pos];
        end
      end
    end
  end

  // ==========================================================================
  // Read claims
  // ==========================================================================

  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] rd_req;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] rd_pick;
  logic [NUM_BANKS-1:0]                claimed;
  logic                                writes_first;

  always_comb begin
    rd_req = '0;
    for (int reader = 0; reader < NUM_PORTS; reader++) begin
      if (cell_rd_i[reader].valid) begin
        rd_req[cell_rd_i[reader].addr.bank][reader] = 1'b1;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      claimed[bank] = |rd_req[bank];
    end
  end

  // A write that waited last cycle goes ahead of reads. For that cycle the
  // matching ignores every claim, and reads are granted only on banks with no
  // free row, which no write can take. This keeps the read grant off the
  // matching path and still lets reads drain a full buffer.
  logic [NUM_BANKS-1:0] read_ok;

  assign writes_first = |wr_wait_i;
  assign read_ok      = writes_first ? ~row_valid_i : '1;

  // ==========================================================================
  // Write matching
  // ==========================================================================

  // Claims, rows and tails are compared against the registered rank order
  // and the tail banks directly, so neither waits for a bank decode and a
  // permutation behind it.
  logic [NUM_BANKS-1:0]                tail_here;
  logic [NUM_PORTS-1:0]                tail_ok;
  logic [NUM_PORTS-1:0]                is_tail;
  logic [NUM_PORTS-1:0]                reuse;
  logic [NUM_PORTS-1:0]                fresh;
  logic [NUM_PORTS-1:0]                is_plain;
  logic [NUM_BANKS-1:0]                claimed_s;
  logic [NUM_BANKS-1:0]                rows_s;
  logic [NUM_BANKS-1:0]                tail_here_s;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] tail_at_s;
  logic [NUM_BANKS-1:0]                avail_s;
  logic [NUM_BANKS-1:0]                free_s;
  logic [NUM_BANKS-1:0]                other_s;

  always_comb begin
    tail_here = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (tail_valid_i[port]) begin
        tail_here[tail_bank_i[port]] = 1'b1;
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic tail_claimed;
      tail_claimed = 1'b0;
      for (int reader = 0; reader < NUM_PORTS; reader++) begin
        tail_claimed |= cell_rd_i[reader].valid && cell_rd_i[reader].addr.bank == tail_bank_i[port];
      end
      tail_ok[port] = tail_valid_i[port] && row_valid_i[tail_bank_i[port]]
                      && (writes_first || !tail_claimed);
    end
    is_tail  = wr_valid_i & wr_tail_i;
    reuse    = is_tail & tail_ok;
    fresh    = is_tail & ~tail_ok;
    is_plain = wr_valid_i & ~wr_tail_i;
  end

  always_comb begin
    for (int pos = 0; pos < NUM_BANKS; pos++) begin
      logic reuse_at;
      claimed_s[pos]   = 1'b0;
      tail_here_s[pos] = 1'b0;
      reuse_at         = 1'b0;
      rows_s[pos]      = row_valid_i[order_q[pos]];
      for (int reader = 0; reader < NUM_PORTS; reader++) begin
        claimed_s[pos] |= cell_rd_i[reader].valid && cell_rd_i[reader].addr.bank == order_q[pos];
      end
      for (int port = 0; port < NUM_PORTS; port++) begin
        tail_at_s[port][pos] = tail_valid_i[port] && tail_bank_i[port] == order_q[pos];
        tail_here_s[pos]    |= tail_at_s[port][pos];
        reuse_at            |= reuse[port] && tail_at_s[port][pos];
      end
      avail_s[pos] = rows_s[pos] && (writes_first || !claimed_s[pos]);
      free_s[pos]  = avail_s[pos] && !tail_here_s[pos];
      other_s[pos] = avail_s[pos] && !reuse_at;
    end
  end

  // Prefix counts, one popcount tree per position to keep the depth logarithmic
  pos_cnt_t [NUM_BANKS-1:0] pre_free;
  pos_cnt_t [NUM_BANKS-1:0] pre_avail;
  pos_cnt_t [NUM_BANKS-1:0] pre_other;
  pos_cnt_t                 free_total;
  wr_cnt_t                  fresh_count;
  wr_cnt_t                  tail_count;

  always_comb begin
    for (int pos = 0; pos < NUM_BANKS; pos++) begin
      logic [NUM_BANKS-1:0] below;
      below          = (NUM_BANKS'(1) << pos) - 1'b1;
      pre_free[pos]  = pos_cnt_t'($countones(free_s & below));
      pre_avail[pos] = pos_cnt_t'($countones(avail_s & below));
      pre_other[pos] = pos_cnt_t'($countones(other_s & below));
    end
    free_total  = pos_cnt_t'($countones(free_s));
    fresh_count = wr_cnt_t'($countones(fresh));
    tail_count  = wr_cnt_t'($countones(is_tail));
  end

  // Every tail-creating write takes a tail-free bank when there are enough,
  // otherwise writes that can reuse their own tail bank do so
  logic                     all_free;
  pos_cnt_t                 tail_taken;
  logic [NUM_BANKS-1:0]     rest_s;
  pos_cnt_t [NUM_BANKS-1:0] rest_rank;

  assign all_free   = free_total >= pos_cnt_t'(tail_count);
  assign tail_taken = all_free ? pos_cnt_t'(tail_count) : pos_cnt_t'(fresh_count);

  always_comb begin
    for (int pos = 0; pos < NUM_BANKS; pos++) begin
      logic     taken;
      pos_cnt_t taken_below;
      taken          = free_s[pos] && (pre_free[pos] < tail_taken);
      taken_below    = (pre_free[pos] < tail_taken) ? pre_free[pos] : tail_taken;
      if (all_free) begin
        rest_s[pos]    = avail_s[pos] && !taken;
        rest_rank[pos] = pre_avail[pos] - taken_below;
      end else begin
        rest_s[pos]    = other_s[pos] && !taken;
        rest_rank[pos] = pre_other[pos] - taken_below;
      end
    end
  end

  // Writer positions
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] pick;
  logic [NUM_PORTS-1:0]                own_bank;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [NUM_PORTS-1:0] lower;
      pos_cnt_t             tail_index;
      pos_cnt_t             plain_index;
      lower       = (NUM_PORTS'(1) << port) - 1'b1;
      tail_index  = fresh[port] ? pos_cnt_t'($countones(fresh & lower))
                                : pos_cnt_t'(fresh_count) + pos_cnt_t'($countones(reuse & lower));
      plain_index = pos_cnt_t'($countones(is_plain & lower));
      own_bank[port] = reuse[port] && !all_free;
      for (int pos = 0; pos < NUM_BANKS; pos++) begin
        pick[port][pos] = (is_tail[port] && !own_bank[port] && free_s[pos]
                           && pre_free[pos] == tail_index)
                          || (is_plain[port] && rest_s[pos] && rest_rank[pos] == plain_index);
      end
    end
  end

  // Rows are looked up per rank position beside the matching, so the row
  // select does not wait for the bank number
  logic [NUM_BANKS-1:0][ROW_W-1:0] row_s;

  always_comb begin
    for (int pos = 0; pos < NUM_BANKS; pos++) begin
      row_s[pos] = next_row_i[order_q[pos]];
    end
  end

  logic       [NUM_PORTS-1:0] gnt;
  cell_addr_t [NUM_PORTS-1:0] gnt_addr;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [BANK_W-1:0] bank;
      logic [ROW_W-1:0]  row;
      bank = own_bank[port] ? tail_bank_i[port] : '0;
      row  = own_bank[port] ? next_row_i[tail_bank_i[port]] : '0;
      for (int pos = 0; pos < NUM_BANKS; pos++) begin
        bank |= pick[port][pos] ? order_q[pos] : '0;
        row  |= pick[port][pos] ? row_s[pos] : '0;
      end
      gnt[port]           = own_bank[port] || (|pick[port]);
      gnt_addr[port].bank = bank;
      gnt_addr[port].row  = row;
    end
  end

  // ==========================================================================
  // Bank controls
  // ==========================================================================

  // Grants and read picks of this cycle drive the banks in the next cycle,
  // so the 256-bit write mux and the RAM pins start from registers. Reads
  // and writes for that access cycle are decided together here, on one claim
  // vector, so a bank never sees both.
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] bank_hit;
  logic [NUM_BANKS-1:0]                take;
  logic [NUM_BANKS-1:0][PORT_W-1:0]    writer;
  logic [NUM_BANKS-1:0]                read_now;
  logic [NUM_BANKS-1:0][ROW_W-1:0]     read_row;

  // Bank hits are formed from the rank positions and the registered order,
  // not from the encoded bank number, to keep the decode off the matching
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] order_is;
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] tail_is;

  always_comb begin
    for (int pos = 0; pos < NUM_BANKS; pos++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        order_is[pos][bank] = order_q[pos] == BANK_W'(bank);
      end
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        tail_is[port][bank] = tail_bank_i[port] == BANK_W'(bank);
      end
    end
  end

  always_comb begin
    bank_hit = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        bank_hit[bank][port] = own_bank[port] && tail_is[port][bank];
        for (int pos = 0; pos < NUM_BANKS; pos++) begin
          bank_hit[bank][port] |= pick[port][pos] && order_is[pos][bank];
        end
      end
    end
    take   = '0;
    writer = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      take[bank] = |bank_hit[bank];
      for (int port = 0; port < NUM_PORTS; port++) begin
        writer[bank] |= bank_hit[bank][port] ? PORT_W'(port) : '0;
      end
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_read
    logic [PORT_W-1:0] reader;
    logic              any;

    gsw_rr_arb #(
      .N(NUM_PORTS)
    ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (rd_req[bank]),
      .advance_i  (read_ok[bank]),
      .gnt_o      (rd_pick[bank]),
      .gnt_idx_o  (reader),
      .gnt_valid_o(any)
    );

    assign read_now[bank] = any && read_ok[bank];
    assign read_row[bank] = cell_rd_i[reader].addr.row;

    `GSW_ASSERT(one_writer, $onehot0(bank_hit[bank]))
    `GSW_ASSERT(write_has_row, !take[bank] || row_valid_i[bank])
    `GSW_ASSERT(read_or_write, !(take[bank] && read_now[bank]))
    `GSW_ASSERT(write_respects_claim, !(take[bank] && claimed[bank] && !writes_first))
    `GSW_ASSERT(access_single, !(bank_we_o[bank] && bank_re_o[bank]))
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_gnt_o      <= '0;
      wr_addr_o     <= '0;
      bank_we_o     <= '0;
      bank_writer_o <= '0;
      bank_wr_row_o <= '0;
      bank_re_o     <= '0;
      bank_rd_row_o <= '0;
    end else begin
      wr_gnt_o      <= gnt;
      wr_addr_o     <= gnt_addr;
      bank_we_o     <= take;
      bank_writer_o <= writer;
      bank_re_o     <= read_now;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_wr_row_o[bank] <= next_row_i[bank];
        bank_rd_row_o[bank] <= read_row[bank];
      end
    end
  end

  always_comb begin
    cell_rd_gnt_o = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (read_ok[bank]) begin
        cell_rd_gnt_o |= rd_pick[bank];
      end
    end
  end

  // ==========================================================================
  // Assertions and covers
  // ==========================================================================

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    `GSW_ASSERT(tail_write_avoids_tails,
                !(gnt[port] && wr_tail_i[port]
                  && tail_here[gnt_addr[port].bank]
                  && !(tail_valid_i[port] && tail_bank_i[port] == gnt_addr[port].bank)))
    `GSW_ASSERT(grant_only_valid, !gnt[port] || wr_valid_i[port])
    `GSW_ASSERT(grant_hits_bank, !gnt[port] || bank_hit[gnt_addr[port].bank][port])
    `GSW_ASSERT(read_grant_requested, !cell_rd_gnt_o[port] || cell_rd_i[port].valid)
  end

  `GSW_ASSERT(tails_distinct, $countones(tail_valid_i) == $countones(tail_here))
  `GSW_COVER(write_waits, |(wr_valid_i & ~gnt))
  `GSW_COVER(tail_reuse, |own_bank)
  `GSW_COVER(eight_writes, &gnt)

endmodule
