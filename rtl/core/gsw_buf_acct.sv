// ============================================================================
// gsw_buf_acct.sv : buffer accounting, frees and credit release
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf_acct
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
(
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // Ingress
  input  logic         [NUM_PORTS-1:0]           cell_written_i,
  input  tlp_end_t     [NUM_PORTS-1:0]           tlp_end_i,
  input  entry_cnt_t   [NUM_PORTS-1:0]           free_entries_i,
  output fc_release_t  [NUM_PORTS-1:0]           fc_release_o,

  // Releases from the engines and the discard walker
  input  free_req_t    [NUM_ENGINES-1:0]         free_i,
  input  free_req_t                              walk_free_i,
  output logic                                   walk_free_ready_o,

  // Cell count lookup for the discard walker
  input  acct_rd_req_t                           walk_acct_rd_i,
  output logic                                   walk_acct_gnt_o,
  output acct_rd_rsp_t                           walk_acct_rd_o,

  // Returns to the header store and the free maps
  output entry_free_t  [NUM_PORTS-1:0]           entry_free_o,
  output logic         [NUM_FREES-1:0]           drain_valid_o,
  output cell_addr_t   [NUM_FREES-1:0]           drain_addr_o
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned ACCT_W      = $bits(acct_rec_t);
  localparam int unsigned HDR_OUT_W   = HDR_CREDIT_W + 1;
  localparam int unsigned HDR_TOTAL   = total_hdr_credits();

  typedef logic [MAX_TLP_CELLS-1:0] cell_mask_t;
  typedef logic [HDR_OUT_W-1:0]     hdr_out_t;

  logic                                      shared_room;
  logic       [NUM_PORTS-1:0]             end_valid;
  logic       [NUM_PORTS-1:0]             end_credited;
  logic       [NUM_PORTS-1:0]             end_shared;
  logic       [NUM_PORTS-1:0]             end_reserve;
  logic       [NUM_PORTS-1:0]             end_dead;
  logic       [NUM_PORTS-1:0]             end_hdr_now;
  logic       [NUM_PORTS-1:0]             end_data_now;
  logic       [SHARED_W-1:0]              shared_q;
  logic       [NUM_PORTS-1:0][RESERVE_W-1:0] active_q;
  logic       [NUM_PORTS-1:0][RESERVE_W-1:0] reserve_q;
  logic       [NUM_PORTS-1:0][RESERVE_W-1:0] dead_q;
  hdr_out_t   [NUM_PORTS-1:0]             hdr_out_q;
  fc_release_t [NUM_PORTS-1:0]            release_q;

  // ==========================================================================
  // Release queues
  // ==========================================================================

  free_req_t  [FREE_PORTS-1:0] req_in;
  logic       [FREE_PORTS-1:0] req_push;
  free_req_t  [FREE_PORTS-1:0] head;
  logic       [FREE_PORTS-1:0] empty;
  logic       [FREE_PORTS-1:0] full;
  logic       [FREE_PORTS-1:0] pop;
  logic       [FREE_PORTS-1:0] loaded_q;
  cell_mask_t [FREE_PORTS-1:0] rem_q;
  logic       [FREE_PORTS-1:0] done_q;
  cell_mask_t [FREE_PORTS-1:0] rem;
  cell_mask_t [FREE_PORTS-1:0] rem_next;
  logic       [FREE_PORTS-1:0] acct_gnt;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      req_in[engine]   = free_i[engine];
      req_push[engine] = free_i[engine].valid;
    end
    req_in[WALK_PORT]   = walk_free_i;
    req_push[WALK_PORT] = walk_free_i.valid && !full[WALK_PORT];
  end

  assign walk_free_ready_o = !full[WALK_PORT];

  for (genvar req = 0; req < FREE_PORTS; req++) begin : g_queue
    // The queue occupancy is not needed.
    /* verilator lint_off PINCONNECTEMPTY */
    gsw_fifo #(
      .DEPTH(QUEUE_DEPTH),
      .T    (free_req_t)
    ) u_fifo (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .flush_i(1'b0),
      .push_i (req_push[req]),
      .data_i (req_in[req]),
      .full_o (full[req]),
      .pop_i  (pop[req]),
      .data_o (head[req]),
      .empty_o(empty[req]),
      .count_o()
    );
    /* verilator lint_on PINCONNECTEMPTY */

    // Drain the two lowest remaining cells a cycle
    cell_mask_t first;
    cell_mask_t second;

    assign rem[req]      = loaded_q[req] ? rem_q[req] : head[req].cell_valid;
    assign first         = rem[req] & (~rem[req] + 1'b1);
    assign second        = (rem[req] & ~first) & (~(rem[req] & ~first) + 1'b1);
    assign rem_next[req] = rem[req] & ~first & ~second;
    assign pop[req]      = !empty[req] && (done_q[req] || acct_gnt[req]) && rem_next[req] == '0;

    always_comb begin
      drain_valid_o[req*DRAIN_PER_CYCLE]   = !empty[req] && (first != '0);
      drain_valid_o[req*DRAIN_PER_CYCLE+1] = !empty[req] && (second != '0);
      drain_addr_o[req*DRAIN_PER_CYCLE]    = '0;
      drain_addr_o[req*DRAIN_PER_CYCLE+1]  = '0;
      for (int member = 0; member < MAX_TLP_CELLS; member++) begin
        if (first[member]) begin
          drain_addr_o[req*DRAIN_PER_CYCLE] = head[req].cells[member];
        end
        if (second[member]) begin
          drain_addr_o[req*DRAIN_PER_CYCLE+1] = head[req].cells[member];
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        loaded_q[req] <= 1'b0;
        rem_q[req]    <= '0;
        done_q[req]   <= 1'b0;
      end else if (pop[req]) begin
        loaded_q[req] <= 1'b0;
        done_q[req]   <= 1'b0;
      end else if (!empty[req]) begin
        loaded_q[req] <= 1'b1;
        rem_q[req]    <= rem_next[req];
        done_q[req]   <= done_q[req] || acct_gnt[req];
      end
    end

    `GSW_ASSERT(queue_room, !(req_in[req].valid && full[req]) || req == WALK_PORT)
  end

  // ==========================================================================
  // Accounting record lookup per partition
  // ==========================================================================

  logic      [NUM_PORTS-1:0][FREE_PORTS-1:0] part_req;
  logic      [NUM_PORTS-1:0][FREE_PORTS-1:0] part_pick;
  logic      [NUM_PORTS-1:0]                 walk_take;
  acct_rec_t [NUM_PORTS-1:0]                 rec;
  logic      [NUM_PORTS-1:0]                 look_q;
  logic      [NUM_PORTS-1:0]                 walk_look_q;
  hdr_idx_t  [NUM_PORTS-1:0]                 look_idx_q;
  cell_cnt_t [NUM_PORTS-1:0]                 look_cells_q;

  always_comb begin
    part_req = '0;
    for (int req = 0; req < FREE_PORTS; req++) begin
      if (!empty[req] && !done_q[req]) begin
        part_req[head[req].src][req] = 1'b1;
      end
    end
  end

  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_part
    logic                 any;
    hdr_idx_t             winner_idx;
    cell_cnt_t            winner_cells;
    logic                 look;
    hdr_idx_t             look_idx;
    acct_rec_t            end_rec;

    assign walk_take[part] = walk_acct_rd_i.valid && walk_acct_rd_i.src == PORT_W'(part);

    // The grant is used as a one-hot vector, so its index stays open.
    /* verilator lint_off PINCONNECTEMPTY */
    gsw_rr_arb #(
      .N(FREE_PORTS)
    ) u_arb (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .req_i      (part_req[part]),
      .advance_i  (!walk_take[part]),
      .gnt_o      (part_pick[part]),
      .gnt_idx_o  (),
      .gnt_valid_o(any)
    );
    /* verilator lint_on PINCONNECTEMPTY */

    assign look     = any && !walk_take[part];
    always_comb begin
      winner_idx   = '0;
      winner_cells = '0;
      for (int req = 0; req < FREE_PORTS; req++) begin
        if (part_pick[part][req]) begin
          winner_idx   |= head[req].idx;
          winner_cells |= cell_cnt_t'($countones(head[req].cell_valid));
        end
      end
    end

    assign look_idx = walk_take[part] ? walk_acct_rd_i.idx : winner_idx;

    gsw_ram_1r1w #(
      .DEPTH(HDR_ENTRIES),
      .WIDTH(ACCT_W)
    ) u_ram (
      .clk_i    (clk_i),
      .wr_en_i  (tlp_end_i[part].valid),
      .wr_addr_i(tlp_end_i[part].idx),
      .wr_data_i(end_rec),
      .rd_en_i  (look || walk_take[part]),
      .rd_addr_i(look_idx),
      .rd_data_o(rec[part])
    );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        look_q[part]       <= 1'b0;
        walk_look_q[part]  <= 1'b0;
        look_idx_q[part]   <= '0;
        look_cells_q[part] <= '0;
      end else begin
        look_q[part]      <= look;
        walk_look_q[part] <= walk_take[part];
        if (look) begin
          look_idx_q[part]   <= winner_idx;
          look_cells_q[part] <= winner_cells;
        end
      end
    end

    // End decision
    logic good;
    logic credited;
    logic has_cells;
    logic to_shared;
    logic data_now;
    logic hdr_now;

    assign good      = tlp_end_i[part].status == END_GOOD;
    assign credited  = good || tlp_end_i[part].status == END_MALFORMED;
    assign has_cells = tlp_end_i[part].cells != '0;
    assign to_shared = good && has_cells && shared_room;
    assign data_now  = good && (!has_cells || to_shared);
    assign hdr_now   = data_now && (hdr_out_t'(free_entries_i[part]) > hdr_out_q[part]);

    assign end_rec.cells        = tlp_end_i[part].cells;
    assign end_rec.in_shared    = to_shared;
    assign end_rec.dead         = !credited;
    assign end_rec.vc           = tlp_end_i[part].vc;
    assign end_rec.cls          = tlp_end_i[part].cls;
    assign end_rec.data_credits = tlp_end_i[part].data_credits;
    assign end_rec.hdr_due      = credited && !hdr_now;
    assign end_rec.data_due     = credited && !data_now;

    assign end_valid[part]     = tlp_end_i[part].valid;
    assign end_credited[part]  = tlp_end_i[part].valid && credited;
    assign end_shared[part]    = tlp_end_i[part].valid && to_shared;
    assign end_reserve[part]   = tlp_end_i[part].valid && credited && !to_shared;
    assign end_dead[part]      = tlp_end_i[part].valid && !credited;
    assign end_hdr_now[part]   = tlp_end_i[part].valid && hdr_now;
    assign end_data_now[part]  = tlp_end_i[part].valid && data_now;

    `GSW_ASSERT(free_matches_record, !look_q[part] || look_cells_q[part] == rec[part].cells)
    `GSW_ASSERT(free_of_ended_tlp, !look_q[part] || !$isunknown(rec[part]))
  end

  always_comb begin
    acct_gnt = '0;
    for (int part = 0; part < NUM_PORTS; part++) begin
      if (!walk_take[part]) begin
        acct_gnt |= part_pick[part];
      end
    end
  end

  assign walk_acct_gnt_o       = walk_acct_rd_i.valid;
  assign walk_acct_rd_o.valid  = |walk_look_q;
  always_comb begin
    walk_acct_rd_o.cells = '0;
    for (int part = 0; part < NUM_PORTS; part++) begin
      if (walk_look_q[part]) begin
        walk_acct_rd_o.cells = rec[part].cells;
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

  assign shared_room = shared_q <= SHARED_W'(SHARED_LIMIT);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shared_q  <= '0;
      active_q  <= '0;
      reserve_q <= '0;
      dead_q    <= '0;
      for (int part = 0; part < NUM_PORTS; part++) begin
        hdr_out_q[part] <= hdr_out_t'(HDR_TOTAL);
      end
    end else begin
      logic [SHARED_W-1:0] shared_next;
      shared_next = shared_q;
      for (int part = 0; part < NUM_PORTS; part++) begin
        logic [RESERVE_W-1:0] end_cells;
        logic [RESERVE_W-1:0] rec_cells;
        logic                 freed;
        end_cells = RESERVE_W'(tlp_end_i[part].cells);
        rec_cells = RESERVE_W'(rec[part].cells);
        freed     = look_q[part];

        active_q[part] <= active_q[part] + RESERVE_W'(cell_written_i[part])
                          - (end_valid[part] ? end_cells : '0);
        reserve_q[part] <= reserve_q[part]
                           + (end_reserve[part] ? end_cells : '0)
                           - ((freed && !rec[part].in_shared && !rec[part].dead) ? rec_cells : '0);
        dead_q[part] <= dead_q[part]
                        + (end_dead[part] ? end_cells : '0)
                        - ((freed && rec[part].dead) ? rec_cells : '0);
        hdr_out_q[part] <= hdr_out_q[part]
                           - hdr_out_t'(end_credited[part])
                           + hdr_out_t'(end_hdr_now[part])
                           + hdr_out_t'(freed && rec[part].hdr_due);
        shared_next = shared_next
                      + (end_shared[part] ? SHARED_W'(tlp_end_i[part].cells) : '0)
                      - ((freed && rec[part].in_shared) ? SHARED_W'(rec[part].cells) : '0);
      end
      shared_q <= shared_next;
    end
  end

  // ==========================================================================
  // Credit release
  // ==========================================================================

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= '0;
    end else begin
      for (int part = 0; part < NUM_PORTS; part++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            logic end_here;
            logic rec_here;
            end_here = tlp_end_i[part].vc == vc_id_t'(vc)
                       && tlp_end_i[part].cls == tlp_class_e'(cls);
            rec_here = look_q[part] && rec[part].vc == vc_id_t'(vc)
                       && rec[part].cls == tlp_class_e'(cls);
            release_q[part].hdr[vc][cls] <=
                REL_HDR_W'(end_hdr_now[part] && end_here)
                + REL_HDR_W'(rec_here && rec[part].hdr_due);
            release_q[part].data[vc][cls] <= '0;
            if (DATA_FINITE[vc][cls]) begin
              release_q[part].data[vc][cls] <=
                  ((end_data_now[part] && end_here) ? REL_DATA_W'(tlp_end_i[part].data_credits) : '0)
                  + ((rec_here && rec[part].data_due) ? REL_DATA_W'(rec[part].data_credits) : '0);
            end
          end
        end
      end
    end
  end

  assign fc_release_o = release_q;

  always_comb begin
    for (int part = 0; part < NUM_PORTS; part++) begin
      entry_free_o[part].valid = look_q[part];
      entry_free_o[part].idx   = look_idx_q[part];
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GSW_ASSERT(shared_bound, shared_q <= SHARED_W'(SHARED_CELLS))

`ifndef SYNTHESIS
  // Credits held by buffered TLPs, per source, VC and class
  int held_hdr  [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  int held_data [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  int backing_need [NUM_PORTS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int part = 0; part < NUM_PORTS; part++) begin
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            held_hdr[part][vc][cls]  <= 0;
            held_data[part][vc][cls] <= 0;
          end
        end
      end
    end else begin
      for (int part = 0; part < NUM_PORTS; part++) begin
        vc_id_t     end_vc;
        tlp_class_e end_cls;
        vc_id_t     rec_vc;
        tlp_class_e rec_cls;
        int hdr_delta [NUM_VCS][NUM_CLASSES];
        int data_delta [NUM_VCS][NUM_CLASSES];
        end_vc  = tlp_end_i[part].vc;
        end_cls = tlp_end_i[part].cls;
        rec_vc  = rec[part].vc;
        rec_cls = rec[part].cls;
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            hdr_delta[vc][cls]  = 0;
            data_delta[vc][cls] = 0;
          end
        end
        if (end_credited[part] && int'(end_cls) < NUM_CLASSES) begin
          if (!end_hdr_now[part]) begin
            hdr_delta[end_vc][end_cls] += 1;
          end
          if (!end_data_now[part]) begin
            data_delta[end_vc][end_cls] += int'(tlp_end_i[part].data_credits);
          end
        end
        if (look_q[part] && int'(rec_cls) < NUM_CLASSES) begin
          if (rec[part].hdr_due) begin
            hdr_delta[rec_vc][rec_cls] -= 1;
          end
          if (rec[part].data_due) begin
            data_delta[rec_vc][rec_cls] -= int'(rec[part].data_credits);
          end
        end
        for (int vc = 0; vc < NUM_VCS; vc++) begin
          for (int cls = 0; cls < NUM_CLASSES; cls++) begin
            held_hdr[part][vc][cls]  <= held_hdr[part][vc][cls] + hdr_delta[vc][cls];
            held_data[part][vc][cls] <= held_data[part][vc][cls] + data_delta[vc][cls];
          end
        end
      end
    end
  end

  // Twice the cells that the credits still at the partner can fill
  always_comb begin
    for (int part = 0; part < NUM_PORTS; part++) begin
      backing_need[part] = 0;
      for (int vc = 0; vc < NUM_VCS; vc++) begin
        for (int cls = 0; cls < NUM_CLASSES; cls++) begin
          int hdr_left;
          int data_left;
          hdr_left  = int'(INIT_HDR_CREDITS[vc][cls]) - held_hdr[part][vc][cls];
          data_left = int'(INIT_DATA_CREDITS[vc][cls]) - held_data[part][vc][cls];
          if (DATA_FINITE[vc][cls]) begin
            backing_need[part] += data_left + ((hdr_left < data_left) ? hdr_left : data_left);
          end
        end
      end
    end
  end

  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_backing
    `GSW_ASSERT(credit_backing,
                backing_need[part] <= 2 * (int'(RESERVE_CELLS) - int'(reserve_q[part])))
  end
`endif

endmodule
