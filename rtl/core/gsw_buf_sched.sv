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
  input  logic       [NUM_PORTS-1:0]             wr_link_i,
  input  logic       [NUM_PORTS-1:0]             wr_wait_i,
  input  logic       [NUM_PORTS-1:0]             fill_high_i,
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
  logic [NUM_BANKS-1:0][BANK_W-1:0]    order_q;
  logic                                phase_q;
  logic [NUM_BANKS-2:0]                swap;

  always_comb begin
    for (int pos = 0; pos + 1 < NUM_BANKS; pos++) begin
      swap[pos] = (pos % 2) == int'(phase_q)
                  && free_rows_i[order_q[pos]] < free_rows_i[order_q[pos+1]];
    end
  end

  // The same order is kept as a matrix of bank pairs, with ahead_q[b][c] set
  // while bank c ranks above bank b. The matching counts along one row per
  // bank, so no bank number is decoded or permuted between these registers
  // and the grants.
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] ahead_q;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] order_is;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] behind_is;
  logic [NUM_BANKS-1:0]                moves_down;
  logic [NUM_BANKS-1:0][NUM_BANKS-1:0] passed;

  always_comb begin
    for (int pos = 0; pos < NUM_BANKS; pos++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        order_is[pos][bank] = order_q[pos] == BANK_W'(bank);
      end
    end
    moves_down = '0;
    behind_is  = '0;
    for (int pos = 0; pos + 1 < NUM_BANKS; pos++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        moves_down[bank] |= swap[pos] && order_is[pos][bank];
        behind_is[bank]  |= order_is[pos][bank] ? order_is[pos+1] : '0;
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      passed[bank] = moves_down[bank] ? behind_is[bank] : '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int pos = 0; pos < NUM_BANKS; pos++) begin
        order_q[pos] <= BANK_W'(pos);
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int peer = 0; peer < NUM_BANKS; peer++) begin
          ahead_q[bank][peer] <= peer < bank;
        end
      end
      phase_q <= 1'b0;
    end else begin
      phase_q <= !phase_q;
      for (int pos = 0; pos + 1 < NUM_BANKS; pos++) begin
        if (swap[pos]) begin
          order_q[pos]   <= order_q[pos+1];
          order_q[pos+1] <= order_q[pos];
        end
      end
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int peer = 0; peer < NUM_BANKS; peer++) begin
          ahead_q[bank][peer] <= (ahead_q[bank][peer] || passed[bank][peer])
                                 && !passed[peer][bank];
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
  //
  // The wait is taken from a register here rather than from wr_wait_i, which
  // the ingress forms from last cycle's grant and would put the grant
  // register, its fan-out and an OR of eight ahead of every bank state.
  //
  // The register is also set while any ingress FIFO holds three cells. When
  // every bank with a free row is claimed, refusals alone give a port one
  // write every other cycle, less than its link delivers. Each fill_high_i
  // comes from a register of the ingress, so the OR stays off the matching.
  logic                 writes_first_q;
  logic                 fill_high;
  logic [NUM_BANKS-1:0] read_ok;

  assign writes_first = writes_first_q;
  assign fill_high    = |fill_high_i;
  assign read_ok      = writes_first ? ~row_valid_i : '1;

  // ==========================================================================
  // Write matching
  // ==========================================================================

  // Write order. Writes that waited go ahead of the others in every phase,
  // and a port order breaks ties; ahead[port] marks the writes before port.
  //
  // The ports take turns at the head of the port order, one cycle each. With
  // a fixed order the first port always took the top-ranked bank, so that bank
  // kept its rows while the others filled, and the last writes into a nearly
  // full buffer met a single bank. turn_q[port][peer] is set while peer comes
  // before port.
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] turn_q;
  logic [NUM_PORTS-1:0][NUM_PORTS-1:0] ahead;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int peer = 0; peer < NUM_PORTS; peer++) begin
          turn_q[port][peer] <= peer < port;
        end
      end
    end else begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        for (int peer = 0; peer < NUM_PORTS; peer++) begin
          turn_q[port][peer] <= turn_q[(port + NUM_PORTS - 1) % NUM_PORTS]
                                      [(peer + NUM_PORTS - 1) % NUM_PORTS];
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      ahead[port] = wr_wait_i[port] ? (wr_wait_i & turn_q[port])
                                    : (wr_wait_i | turn_q[port]);
    end
  end

  // Shared tails. A bank holds at most two tails, so two link writes can
  // meet on one link RAM. The write later in the order is held back before
  // matching, which keeps the link RAM single-port.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] tail_is;
  logic [NUM_BANKS-1:0]                tail_here;
  logic [NUM_BANKS-1:0]                tail_two;
  logic [NUM_PORTS-1:0]                link_held;
  logic [NUM_PORTS-1:0]                ask;

  always_comb begin
    tail_here = '0;
    tail_two  = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        tail_is[port][bank] = tail_valid_i[port] && tail_bank_i[port] == BANK_W'(bank);
      end
      tail_two  |= tail_here & tail_is[port];
      tail_here |= tail_is[port];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      link_held[port] = 1'b0;
      for (int peer = 0; peer < NUM_PORTS; peer++) begin
        link_held[port] |= ahead[port][peer] && wr_valid_i[peer] && wr_link_i[peer]
                           && tail_valid_i[peer] && tail_bank_i[peer] == tail_bank_i[port];
      end
      link_held[port] &= wr_link_i[port] && tail_valid_i[port];
    end
    ask = wr_valid_i & ~link_held;
  end

  // Bank states of this cycle. A free bank can be written and takes a new
  // tail. Normally that is a bank with no tail. In the cycle after a
  // tail-creating write was refused it is any bank with at most one tail
  // that no write reuses, so a refused write is not pinned until another
  // port's packet ends.
  logic                                share_q;
  logic [NUM_BANKS-1:0]                reuse_here;
  logic [NUM_BANKS-1:0]                blocked;
  logic [NUM_BANKS-1:0]                avail;
  logic [NUM_BANKS-1:0]                free;
  logic [NUM_BANKS-1:0]                other;
  logic [NUM_BANKS-1:0]                avail_blocked;
  logic [NUM_BANKS-1:0]                other_blocked;
  logic [NUM_PORTS-1:0]                tail_ok;
  logic [NUM_PORTS-1:0]                is_tail;
  logic [NUM_PORTS-1:0]                reuse;
  logic [NUM_PORTS-1:0]                fresh;
  logic [NUM_PORTS-1:0]                is_plain;

  always_comb begin
    avail = row_valid_i & (writes_first ? '1 : ~claimed);
    for (int port = 0; port < NUM_PORTS; port++) begin
      tail_ok[port] = |(tail_is[port] & avail);
    end
    is_tail  = ask & wr_tail_i;
    reuse    = is_tail & tail_ok;
    fresh    = is_tail & ~tail_ok;
    is_plain = ask & ~wr_tail_i;
    reuse_here = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      reuse_here |= reuse[port] ? tail_is[port] : '0;
    end
    blocked       = share_q ? (tail_two | reuse_here) : tail_here;
    free          = avail & ~blocked;
    other         = avail & ~reuse_here;
    avail_blocked = avail & blocked;
    other_blocked = other & blocked;
  end

  // Counts over the banks ranked above each bank
  pos_cnt_t [NUM_BANKS-1:0] pre_free;
  pos_cnt_t [NUM_BANKS-1:0] pre_avail;
  pos_cnt_t [NUM_BANKS-1:0] pre_other;
  pos_cnt_t [NUM_BANKS-1:0] pre_avail_blocked;
  pos_cnt_t [NUM_BANKS-1:0] pre_other_blocked;
  pos_cnt_t                 free_total;
  wr_cnt_t                  fresh_count;
  wr_cnt_t                  tail_count;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      pre_free[bank]          = pos_cnt_t'($countones(free & ahead_q[bank]));
      pre_avail[bank]         = pos_cnt_t'($countones(avail & ahead_q[bank]));
      pre_other[bank]         = pos_cnt_t'($countones(other & ahead_q[bank]));
      pre_avail_blocked[bank] = pos_cnt_t'($countones(avail_blocked & ahead_q[bank]));
      pre_other_blocked[bank] = pos_cnt_t'($countones(other_blocked & ahead_q[bank]));
    end
    free_total  = pos_cnt_t'($countones(free));
    fresh_count = wr_cnt_t'($countones(fresh));
    tail_count  = wr_cnt_t'($countones(is_tail));
  end

  // Every tail-creating write takes a tail-free bank when there are enough,
  // otherwise writes that can reuse their own tail bank do so. Both cases are
  // matched in full and all_free picks one at the end, because the total
  // count is as deep as the counts it would otherwise gate.
  logic                 all_free;
  logic [NUM_BANKS-1:0] taken_all;
  logic [NUM_BANKS-1:0] taken_fresh;
  logic [NUM_BANKS-1:0] rest_all;
  logic [NUM_BANKS-1:0] rest_fresh;

  assign all_free = free_total >= pos_cnt_t'(tail_count);

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      taken_all[bank]   = pre_free[bank] < pos_cnt_t'(tail_count);
      taken_fresh[bank] = pre_free[bank] < pos_cnt_t'(fresh_count);
      rest_all[bank]    = avail[bank] && !(free[bank] && taken_all[bank]);
      rest_fresh[bank]  = other[bank] && !(free[bank] && taken_fresh[bank]);
    end
  end

  // Refusals are taken from the counts rather than the grants, which keeps
  // the ranking and the bank picks off the path to the two wait registers.
  // With all_free every tail write is matched and the rest banks number
  // avail less the tail writes. Otherwise reuse writes keep their own bank,
  // fresh writes are refused past free_total and the rest banks number other
  // less the fresh writes.
  pos_cnt_t avail_count;
  pos_cnt_t other_count;
  pos_cnt_t other_blocked_count;
  pos_cnt_t fresh_plain_count;
  wr_cnt_t  ask_count;
  logic     tail_short;
  logic     plain_short;
  logic     link_refused;
  logic     tail_refused;
  logic     any_refused;

  always_comb begin
    avail_count         = pos_cnt_t'($countones(avail));
    other_count         = pos_cnt_t'($countones(other));
    other_blocked_count = pos_cnt_t'($countones(other_blocked));
    fresh_plain_count   = pos_cnt_t'($countones({fresh, is_plain}));
    ask_count           = wr_cnt_t'($countones(ask));
    tail_short          = pos_cnt_t'(fresh_count) > free_total;
    plain_short         = all_free ? pos_cnt_t'(ask_count) > avail_count
                                   : fresh_plain_count > other_count;
    link_refused        = |(wr_valid_i & link_held);
    tail_refused        = |(wr_valid_i & wr_tail_i & link_held) || tail_short;
    any_refused         = link_refused || tail_short || plain_short;
  end

  // Writer banks. A plain write takes the rest bank whose rank among the rest
  // equals its index. While a bank has fewer free banks above it than taken
  // writes, every free bank above it is taken and its rank is the count of
  // blocked banks above. Past that point the rank is the full count less the
  // taken writes, which are added to the index to keep a subtractor off the path.
  logic [NUM_PORTS-1:0][NUM_BANKS-1:0] pick;
  logic [NUM_PORTS-1:0]                own_bank;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      pos_cnt_t tail_index;
      pos_cnt_t plain_index;
      pos_cnt_t past_all;
      pos_cnt_t past_fresh;
      // Each sum is one count over joined vectors, so it is built as one
      // carry-save tree instead of a count followed by an adder
      tail_index  = fresh[port] ? pos_cnt_t'($countones(fresh & ahead[port]))
                                : pos_cnt_t'($countones({fresh, reuse & ahead[port]}));
      plain_index = pos_cnt_t'($countones(is_plain & ahead[port]));
      past_all    = pos_cnt_t'($countones({is_tail, is_plain & ahead[port]}));
      past_fresh  = pos_cnt_t'($countones({fresh, is_plain & ahead[port]}));
      own_bank[port] = reuse[port] && !all_free;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        logic tail_pick;
        logic match_all;
        logic match_fresh;
        tail_pick   = is_tail[port] && !own_bank[port] && free[bank]
                      && pre_free[bank] == tail_index;
        match_all   = taken_all[bank] ? pre_avail_blocked[bank] == plain_index
                                      : pre_avail[bank] == past_all;
        match_fresh = taken_fresh[bank] ? pre_other_blocked[bank] == plain_index
                                        : pre_other[bank] == past_fresh;
        pick[port][bank] = tail_pick
                           || (is_plain[port] && (all_free ? rest_all[bank] && match_all
                                                           : rest_fresh[bank] && match_fresh));
      end
    end
  end

  // Grants come from the same counts, one compare per port, instead of an
  // OR over the bank picks. A tail write is refused only when it is fresh
  // and free_total runs out before it. A plain write is granted while its
  // place among the writes ahead fits in the rest banks.
  logic [NUM_PORTS-1:0]             gnt;
  logic [NUM_PORTS-1:0]             picked;
  logic [NUM_PORTS-1:0][BANK_W-1:0] gnt_bank;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      pos_cnt_t fresh_rank;
      pos_cnt_t plain_rank;
      pos_cnt_t past_all;
      pos_cnt_t past_fresh;
      logic     tail_fits;
      logic     plain_fits;
      fresh_rank = pos_cnt_t'($countones(fresh & ahead[port]));
      plain_rank = pos_cnt_t'($countones(is_plain & ahead[port]));
      past_all   = pos_cnt_t'($countones({is_tail, is_plain & ahead[port]}));
      past_fresh = pos_cnt_t'($countones({fresh, is_plain & ahead[port]}));
      tail_fits  = reuse[port] || fresh_rank < free_total;
      plain_fits = all_free   ? past_all < avail_count
                 : tail_short ? plain_rank < other_blocked_count
                 :              past_fresh < other_count;
      gnt[port]  = is_tail[port] ? tail_fits : is_plain[port] && plain_fits;

      gnt_bank[port] = own_bank[port] ? tail_bank_i[port] : '0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        gnt_bank[port] |= pick[port][bank] ? BANK_W'(bank) : '0;
      end
      picked[port] = own_bank[port] || (|pick[port]);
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
  logic [NUM_PORTS-1:0][BANK_W-1:0]    wr_bank_q;

  always_comb begin
    take   = '0;
    writer = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        bank_hit[bank][port] = pick[port][bank] || (own_bank[port] && tail_is[port][bank]);
        writer[bank]        |= bank_hit[bank][port] ? PORT_W'(port) : '0;
      end
      take[bank] = |bank_hit[bank];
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
      writes_first_q <= 1'b0;
      share_q        <= 1'b0;
      wr_gnt_o       <= '0;
      wr_bank_q      <= '0;
      bank_we_o      <= '0;
      bank_writer_o  <= '0;
      bank_wr_row_o  <= '0;
      bank_re_o      <= '0;
      bank_rd_row_o  <= '0;
    end else begin
      writes_first_q <= any_refused || fill_high;
      share_q        <= tail_refused;
      wr_gnt_o       <= gnt;
      wr_bank_q      <= gnt_bank;
      bank_we_o      <= take;
      bank_writer_o  <= writer;
      bank_re_o      <= read_now;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        bank_wr_row_o[bank] <= next_row_i[bank];
        bank_rd_row_o[bank] <= read_row[bank];
      end
    end
  end

  // The granted row is read back from bank_wr_row_o, which holds the same
  // next_row_i, so the 16-way row mux sits after the register instead of
  // behind the picks.
  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      wr_addr_o[port].bank = wr_bank_q[port];
      wr_addr_o[port].row  = wr_gnt_o[port] ? bank_wr_row_o[wr_bank_q[port]] : '0;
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

  logic [NUM_BANKS-1:0] tail_three;

  always_comb begin
    logic [NUM_BANKS-1:0] seen_one;
    logic [NUM_BANKS-1:0] seen_two;
    seen_one   = '0;
    seen_two   = '0;
    tail_three = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      tail_three |= seen_two & tail_is[port];
      seen_two   |= seen_one & tail_is[port];
      seen_one   |= tail_is[port];
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_check
    logic own_tail_bank;
    logic [NUM_BANKS-1:0] may_use;

    assign own_tail_bank = tail_valid_i[port] && tail_bank_i[port] == gnt_bank[port];
    assign may_use       = wr_tail_i[port] ? free : avail;

    `GSW_ASSERT(tail_write_avoids_tails,
                !(gnt[port] && wr_tail_i[port] && !share_q
                  && tail_here[gnt_bank[port]] && !own_tail_bank))
    `GSW_ASSERT(tail_write_shares_once,
                !(gnt[port] && wr_tail_i[port] && share_q
                  && tail_two[gnt_bank[port]] && !own_tail_bank))
    // A write that waited is refused again only when every bank it may use
    // is taken, or behind an earlier waiting write to the same link RAM
    `GSW_ASSERT(wait_bound,
                !(wr_valid_i[port] && wr_wait_i[port] && !gnt[port] && !link_held[port]
                  && |(may_use & ~take)))
    for (genvar peer = port + 1; peer < NUM_PORTS; peer++) begin : g_pair
      `GSW_ASSERT(link_writes_apart,
                  !(gnt[port] && gnt[peer] && wr_link_i[port] && wr_link_i[peer]
                    && tail_bank_i[port] == tail_bank_i[peer]))
    end
    `GSW_ASSERT(grant_only_valid, !gnt[port] || wr_valid_i[port])
    `GSW_ASSERT(grant_hits_bank, !gnt[port] || bank_hit[gnt_bank[port]][port])
    `GSW_ASSERT(read_grant_requested, !cell_rd_gnt_o[port] || cell_rd_i[port].valid)
  end

  for (genvar pos = 0; pos < NUM_BANKS; pos++) begin : g_rank
    logic [NUM_BANKS-1:0] above;

    always_comb begin
      above = '0;
      for (int upper = 0; upper < pos; upper++) begin
        above[order_q[upper]] = 1'b1;
      end
    end

    `GSW_ASSERT(rank_matches_order, ahead_q[order_q[pos]] == above)
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_turn
    for (genvar peer = 0; peer < NUM_PORTS; peer++) begin : g_peer
      `GSW_ASSERT(turn_strict, port == peer || turn_q[port][peer] != turn_q[peer][port])
    end
    `GSW_ASSERT(turn_irreflexive, !turn_q[port][port])
  end

  `GSW_ASSERT(wait_matches_ingress, writes_first_q == (|wr_wait_i || $past(fill_high)))
  `GSW_ASSERT(fill_high_gives_priority, $past(fill_high) |-> writes_first_q)
  `GSW_ASSERT(grant_matches_picks, gnt == picked)
  `GSW_ASSERT(refusal_matches_grants, any_refused == |(wr_valid_i & ~gnt))
  `GSW_ASSERT(tail_refusal_matches_grants, tail_refused == |(wr_valid_i & wr_tail_i & ~gnt))
  `GSW_ASSERT(tails_at_most_two, tail_three == '0)
  `GSW_COVER(write_waits, |(wr_valid_i & ~gnt))
  `GSW_COVER(tail_reuse, |own_bank)
  `GSW_COVER(tail_shared, |tail_two)
  `GSW_COVER(link_write_held, |link_held)
  `GSW_COVER(eight_writes, &gnt)
  `GSW_COVER(priority_from_fill, writes_first_q && !(|wr_wait_i))

endmodule
