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
  // Bank choice for the next cycle
  // ==========================================================================

  // A refused read request is presented again unchanged, so the banks
  // requested now are claimed in the next cycle. Slots are chosen both with
  // and without the claims. The second list is taken when a write asks while
  // fewer than eight slots are usable, which covers every refusal and keeps
  // the matching out of the choice.
  localparam int unsigned NUM_SLOTS = NUM_PORTS;

  typedef logic [NUM_SLOTS-1:0][BANK_W-1:0]    slot_bank_t;
  typedef logic [NUM_SLOTS-1:0][NUM_BANKS-1:0] slot_hot_t;

  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] rd_req;
  logic [NUM_BANKS-1:0]                claimed;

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

  function automatic slot_hot_t choose(logic [NUM_BANKS-1:0] eligible,
                                       logic [NUM_BANKS-1:0][BANK_W-1:0] order);
    slot_hot_t            hot;
    logic [NUM_BANKS-1:0] ranked;
    hot = '0;
    for (int pos = 0; pos < NUM_BANKS; pos++) begin
      ranked[pos] = eligible[order[pos]];
    end
    for (int pos = 0; pos < NUM_BANKS; pos++) begin
      logic [NUM_BANKS-1:0] below;
      pos_cnt_t             rank;
      below = (NUM_BANKS'(1) << pos) - 1'b1;
      rank  = pos_cnt_t'($countones(ranked & below));
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (ranked[pos] && rank == pos_cnt_t'(slot)) begin
          hot[slot][order[pos]] = 1'b1;
        end
      end
    end
    return hot;
  endfunction

  typedef struct packed {
    slot_hot_t            hot;
    slot_bank_t           bank;
    logic [NUM_SLOTS-1:0] valid;
    logic [NUM_BANKS-1:0] closed;
  } slot_list_t;

  function automatic slot_list_t list_of(slot_hot_t hot);
    slot_list_t list;
    list.hot    = hot;
    list.bank   = '0;
    list.closed = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      list.valid[slot] = |hot[slot];
      list.closed     |= hot[slot];
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        list.bank[slot] |= hot[slot][bank] ? BANK_W'(bank) : '0;
      end
    end
    return list;
  endfunction

  slot_list_t           shared_list;
  slot_list_t           first_list;
  logic                 writes_first;
  slot_hot_t            slot_hot_q;
  slot_bank_t           slot_bank_q;
  logic [NUM_SLOTS-1:0] slot_valid_q;
  logic [NUM_BANKS-1:0] closed_q;
  logic [NUM_SLOTS-1:0] usable;
  logic [NUM_PORTS-1:0] refused;
  logic [NUM_PORTS-1:0] refused_q;

  assign shared_list  = list_of(choose(row_valid_i & ~claimed, order_q));
  assign first_list   = list_of(choose(row_valid_i, order_q));
  assign writes_first = (|wr_valid_i) && !(&usable);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_hot_q   <= '0;
      slot_bank_q  <= '0;
      slot_valid_q <= '0;
      closed_q     <= '0;
      refused_q    <= '0;
    end else begin
      {slot_hot_q, slot_bank_q, slot_valid_q, closed_q} <= writes_first ? first_list : shared_list;
      refused_q <= refused;
    end
  end

  // ==========================================================================
  // Write matching
  // ==========================================================================

  logic [NUM_SLOTS-1:0]                tail_free;
  logic [NUM_SLOTS-1:0]                held;
  logic [NUM_SLOTS-1:0][NUM_PORTS-1:0] holds;
  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] own;
  logic [NUM_SLOTS-1:0]                owned;
  logic [NUM_PORTS-1:0]                is_tail;
  logic [NUM_PORTS-1:0]                reuse;
  logic [NUM_PORTS-1:0]                fresh;
  logic [NUM_PORTS-1:0]                is_plain;

  always_comb begin
    is_tail  = wr_valid_i & wr_tail_i;
    is_plain = wr_valid_i & ~wr_tail_i;
    owned    = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      usable[slot] = slot_valid_q[slot] && |(slot_hot_q[slot] & row_valid_i);
      for (int port = 0; port < NUM_PORTS; port++) begin
        holds[slot][port] = tail_valid_i[port] && slot_hot_q[slot][tail_bank_i[port]];
        own[port][slot]   = is_tail[port] && usable[slot] && holds[slot][port];
        owned[slot]      |= own[port][slot];
      end
      tail_free[slot] = usable[slot] && !(|holds[slot]);
      held[slot]      = usable[slot] && (|holds[slot]) && !owned[slot];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      reuse[port] = |own[port];
    end
    fresh = is_tail & ~reuse;
  end

  // Group 2 takes tail-free slots from the top of the ranking. Group 3 takes
  // slots holding other tails first and then tail-free slots from the bottom,
  // so it does not wait for the count of group 2 and meets it only when
  // fewer than eight slots are usable.
  localparam int unsigned ORDER_LEN = 2 * NUM_SLOTS;

  typedef logic [$clog2(ORDER_LEN+1)-1:0] plain_cnt_t;

  wr_cnt_t    [NUM_SLOTS-1:0] pre_free;
  logic       [NUM_SLOTS-1:0] fresh_taken;
  wr_cnt_t                    fresh_count;
  logic       [ORDER_LEN-1:0] plain_order;
  plain_cnt_t [ORDER_LEN-1:0] pre_plain;

  always_comb begin
    fresh_count = wr_cnt_t'($countones(fresh));
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      logic [NUM_SLOTS-1:0] below;
      below             = (NUM_SLOTS'(1) << slot) - 1'b1;
      pre_free[slot]    = wr_cnt_t'($countones(tail_free & below));
      fresh_taken[slot] = tail_free[slot] && pre_free[slot] < fresh_count;
      plain_order[slot]                 = held[slot];
      plain_order[ORDER_LEN - 1 - slot] = tail_free[slot];
    end
    for (int pos = 0; pos < ORDER_LEN; pos++) begin
      logic [ORDER_LEN-1:0] below;
      below          = (ORDER_LEN'(1) << pos) - 1'b1;
      pre_plain[pos] = plain_cnt_t'($countones(plain_order & below));
    end
  end

  logic [NUM_PORTS-1:0][NUM_SLOTS-1:0] pick;

  always_comb begin
    for (int port = 0; port < NUM_PORTS; port++) begin
      logic [NUM_PORTS-1:0] lower;
      wr_cnt_t              fresh_index;
      plain_cnt_t           plain_index;
      lower       = (NUM_PORTS'(1) << port) - 1'b1;
      fresh_index = wr_cnt_t'($countones(fresh & lower));
      plain_index = plain_cnt_t'($countones(is_plain & lower));
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        logic plain_pick;
        plain_pick = (held[slot] && pre_plain[slot] == plain_index)
                     || (tail_free[slot] && !fresh_taken[slot]
                         && pre_plain[ORDER_LEN-1-slot] == plain_index);
        pick[port][slot] = own[port][slot]
                           || (fresh[port] && tail_free[slot] && pre_free[slot] == fresh_index)
                           || (is_plain[port] && plain_pick);
      end
    end
  end

  // Grants and rows by slot
  logic       [NUM_SLOTS-1:0][ROW_W-1:0] slot_row;
  logic       [NUM_PORTS-1:0]            gnt;
  cell_addr_t [NUM_PORTS-1:0]            gnt_addr;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      slot_row[slot] = next_row_i[slot_bank_q[slot]];
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      gnt[port]      = |pick[port];
      gnt_addr[port] = '0;
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (pick[port][slot]) begin
          gnt_addr[port].bank |= slot_bank_q[slot];
          gnt_addr[port].row  |= slot_row[slot];
        end
      end
    end
    refused = wr_valid_i & ~gnt;
  end

  // ==========================================================================
  // Bank controls
  // ==========================================================================

  // Grants and read picks of this cycle drive the banks in the next cycle,
  // so the 256-bit write mux and the RAM pins start from registers. Writes
  // go only to banks of this cycle's slots and reads only to the others.
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] bank_hit;
  logic [NUM_BANKS-1:0]                take;
  logic [NUM_BANKS-1:0][PORT_W-1:0]    writer;
  logic [NUM_BANKS-1:0][NUM_PORTS-1:0] rd_pick;
  logic [NUM_BANKS-1:0]                read_ok;
  logic [NUM_BANKS-1:0]                read_now;
  logic [NUM_BANKS-1:0][ROW_W-1:0]     read_row;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      take[bank]   = 1'b0;
      writer[bank] = '0;
      for (int port = 0; port < NUM_PORTS; port++) begin
        bank_hit[bank][port] = 1'b0;
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          bank_hit[bank][port] |= pick[port][slot] && slot_hot_q[slot][bank];
        end
        take[bank]   |= bank_hit[bank][port];
        writer[bank] |= bank_hit[bank][port] ? PORT_W'(port) : '0;
      end
    end
  end

  assign read_ok = ~closed_q;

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
    `GSW_ASSERT(write_in_slot, !take[bank] || closed_q[bank])
    `GSW_ASSERT(read_or_write, !(take[bank] && read_now[bank]))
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

  logic [NUM_BANKS-1:0] tail_here;
  logic                 rows_all_q;

  always_comb begin
    tail_here = '0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (tail_valid_i[port]) begin
        tail_here[tail_bank_i[port]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rows_all_q <= 1'b0;
    end else begin
      rows_all_q <= &row_valid_i;
    end
  end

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
  `GSW_ASSERT(wait_after_refusal, wr_wait_i == refused_q)
  `GSW_ASSERT(no_refusal_with_rows, !(rows_all_q && (&row_valid_i) && (|refused)))
  `GSW_COVER(write_waits, |refused)
  `GSW_COVER(tail_reuse, |reuse)
  `GSW_COVER(tail_fresh, |fresh)
  `GSW_COVER(eight_writes, &gnt)
  `GSW_COVER(read_held_by_slot, |(claimed & closed_q))

endmodule
