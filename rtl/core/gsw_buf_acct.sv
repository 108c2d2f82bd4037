// ============================================================================
// gsw_buf_acct.sv : buffer accounting, frees and credit release
// ============================================================================

`include "gsw_assert.svh"

module gsw_buf_acct
  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_pkg::*;
#(
  parameter int unsigned PARTS = NUM_PORTS
) (
  input  logic                                   clk_i,
  input  logic                                   rst_ni,

  // Ingress
  input  logic         [NUM_PORTS-1:0]           cell_written_i,
  input  list_wr_t     [NUM_PORTS-1:0]           list_wr_i,
  input  tlp_end_t     [NUM_PORTS-1:0]           tlp_end_i,
  input  cell_cnt_t    [NUM_PORTS-1:0]           charge_i,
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

  localparam int unsigned ACCT_W     = $bits(acct_rec_t);
  localparam int unsigned HDR_OUT_W  = HDR_CREDIT_W + 1;
  localparam int unsigned HDR_TOTAL  = total_hdr_credits();
  localparam int unsigned PREFIX_W   = CELL_CNT_W + PORT_W;
  localparam int unsigned PICK_CHUNK = 16;

  typedef logic [MAX_TLP_CELLS-1:0] cell_mask_t;
  typedef logic [HDR_OUT_W-1:0]     hdr_out_t;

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
  // Freed entries
  // ==========================================================================

  // A free only marks its entry, and the buffer drains the cells from its own
  // copy of the list. Every engine can free a TLP of the same source in one
  // cycle, and one bit per entry absorbs any such burst without a queue.
  logic      [NUM_PORTS-1:0][HDR_ENTRIES-1:0] pending_q;
  logic      [NUM_PORTS-1:0][HDR_ENTRIES-1:0] pending_set;
  logic      [NUM_PORTS-1:0][HDR_ENTRIES-1:0] pending_clear;
  logic      [NUM_PORTS-1:0][HDR_ENTRIES-1:0] due_q;
  logic      [NUM_PORTS-1:0][HDR_ENTRIES-1:0] due_set;
  free_req_t [FREE_PORTS-1:0]                 req;

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      req[engine] = free_i[engine];
    end
    req[WALK_PORT] = walk_free_i;
    pending_set    = '0;
    for (int port = 0; port < FREE_PORTS; port++) begin
      if (req[port].valid) begin
        pending_set[req[port].src][req[port].idx] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      due_q     <= '0;
    end else begin
      pending_q <= (pending_q & ~pending_clear) | pending_set;
      due_q     <= (due_q & ~pending_clear) | due_set;
    end
  end

  assign walk_free_ready_o = 1'b1;

  for (genvar port = 0; port < FREE_PORTS; port++) begin : g_free_check
    `GSW_ASSERT(no_double_free, !req[port].valid || !pending_q[req[port].src][req[port].idx])
    for (genvar other = port + 1; other < FREE_PORTS; other++) begin : g_pair
      `GSW_ASSERT(one_free_per_entry, !(req[port].valid && req[other].valid
                                        && req[port].src == req[other].src
                                        && req[port].idx == req[other].idx))
    end
  end

  // ==========================================================================
  // Record lookup and cell drain per partition
  // ==========================================================================

  logic       [NUM_PORTS-1:0]                      walk_take;
  acct_rec_t  [NUM_PORTS-1:0]                      rec;
  logic       [NUM_PORTS-1:0]                      walk_look_q;
  logic       [NUM_PORTS-1:0]                      pool_fit;
  logic       [NUM_PORTS-1:0]                      freed;
  acct_rec_t  [NUM_PORTS-1:0]                      freed_rec;
  hdr_idx_t   [NUM_PORTS-1:0]                      freed_idx;
  logic       [NUM_PORTS-1:0][DRAIN_PER_CYCLE-1:0] drain_valid_q;
  cell_addr_t [NUM_PORTS-1:0][DRAIN_PER_CYCLE-1:0] drain_addr_q;

  // Pool room by a registered prefix over the charges of the ends of one
  // cycle, so eight charges together cannot oversubscribe the pool. The
  // prefix grows with the source number, so the sources that fit are a
  // leading set and the pool grows by the last prefix that fits.
  typedef logic [PREFIX_W-1:0] prefix_t;

  logic    [SHARED_W-1:0]  pool_room;
  prefix_t [NUM_PORTS-1:0] prefix_q;
  prefix_t                 pool_add;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prefix_q <= '0;
    end else begin
      for (int part = 0; part < NUM_PORTS; part++) begin
        prefix_t sum;
        sum = '0;
        for (int lower = 0; lower <= part; lower++) begin
          sum += prefix_t'(charge_i[lower]);
        end
        prefix_q[part] <= sum;
      end
    end
  end

  assign pool_room = SHARED_W'(SHARED_CELLS) - shared_q;

  always_comb begin
    pool_add = '0;
    for (int part = 0; part < NUM_PORTS; part++) begin
      pool_fit[part] = SHARED_W'(prefix_q[part]) <= pool_room;
      if (pool_fit[part]) begin
        pool_add = prefix_q[part];
      end
    end
  end

  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_part
    if (part < PARTS) begin : g_live
      logic      any;
      logic      urgent_any;
      logic      plain_any;
      hdr_idx_t  urgent_idx;
      hdr_idx_t  plain_idx;
      hdr_idx_t  pick_idx;
      logic      sel_valid_q;
      hdr_idx_t  sel_idx_q;
      logic      look;
      logic      load;
      hdr_idx_t  look_idx;
      acct_rec_t end_rec;

      assign walk_take[part] = walk_acct_rd_i.valid && walk_acct_rd_i.src == PORT_W'(part);

      // TLPs that still owe credits drain first. Both searches run side by side
      // and the selection is registered, to keep them off the RAM address. A
      // fixed order is enough because the drain outpaces any one source.
      gsw_buf_first #(
        .WIDTH(HDR_ENTRIES),
        .CHUNK(PICK_CHUNK)
      ) u_urgent (
        .bits_i (pending_q[part] & due_q[part]),
        .any_o  (urgent_any),
        .index_o(urgent_idx)
      );

      gsw_buf_first #(
        .WIDTH(HDR_ENTRIES),
        .CHUNK(PICK_CHUNK)
      ) u_plain (
        .bits_i (pending_q[part]),
        .any_o  (plain_any),
        .index_o(plain_idx)
      );

      assign any      = urgent_any || plain_any;
      assign pick_idx = urgent_any ? urgent_idx : plain_idx;

      always_comb begin
        pending_clear[part] = '0;
        if (load) begin
          pending_clear[part][pick_idx] = 1'b1;
        end
      end

      assign load     = any && (!sel_valid_q || look);
      assign look_idx = walk_take[part] ? walk_acct_rd_i.idx : sel_idx_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          sel_valid_q <= 1'b0;
          sel_idx_q   <= '0;
        end else if (load) begin
          sel_valid_q <= 1'b1;
          sel_idx_q   <= pick_idx;
        end else if (look) begin
          sel_valid_q <= 1'b0;
        end
      end

      // Accounting record and cell list
      cell_mask_t                                list_mask;
      logic [MAX_TLP_CELLS-1:0][CELL_ADDR_W-1:0] list;

      gsw_ram_1r1w #(
        .DEPTH(HDR_ENTRIES),
        .WIDTH(ACCT_W)
      ) u_ram (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .wr_en_i  (tlp_end_i[part].valid),
        .wr_addr_i(tlp_end_i[part].idx),
        .wr_data_i(end_rec),
        .rd_en_i  (look || walk_take[part]),
        .rd_addr_i(look_idx),
        .rd_data_o(rec[part])
      );

      for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_list
        gsw_ram_1r1w #(
          .DEPTH(HDR_ENTRIES),
          .WIDTH($bits(group_t))
        ) u_list (
          .clk_i    (clk_i),
          .rst_ni   (rst_ni),
          .wr_en_i  (list_wr_i[part].valid && list_wr_i[part].group == GROUP_IDX_W'(group)),
          .wr_addr_i(list_wr_i[part].idx),
          .wr_data_i(list_wr_i[part].cells),
          .rd_en_i  (look),
          .rd_addr_i(sel_idx_q),
          .rd_data_o(list[group*GROUP_CELLS+:GROUP_CELLS])
        );
      end

      always_comb begin
        for (int member = 0; member < MAX_TLP_CELLS; member++) begin
          list_mask[member] = cell_cnt_t'(member) < rec[part].cells;
        end
      end

      // A lookup is issued only when the drain will be idle as its record
      // arrives. The cell count of a lookup in flight therefore sits on the path
      // to the next read enable, so it is compared directly.
      logic                                      look_q;
      hdr_idx_t                                  look_idx_q;
      logic                                      busy_q;
      cell_mask_t                                rem_q;
      cell_cnt_t                                 left_q;
      logic [MAX_TLP_CELLS-1:0][CELL_ADDR_W-1:0] cells_q;
      acct_rec_t                                 rec_q;
      hdr_idx_t                                  idx_q;
      logic                                      cur_valid;
      cell_mask_t                                cur_rem;
      cell_cnt_t                                 cur_left;
      cell_mask_t                                rem_next;
      logic                                      busy_next;
      logic       [DRAIN_PER_CYCLE-1:0]          slot_valid;
      cell_addr_t [DRAIN_PER_CYCLE-1:0]          slot_addr;

      assign cur_valid = busy_q || look_q;
      assign cur_rem   = busy_q ? rem_q : (look_q ? list_mask : '0);
      assign cur_left  = busy_q ? left_q : (look_q ? rec[part].cells : '0);
      assign busy_next = cur_left > cell_cnt_t'(DRAIN_PER_CYCLE);
      assign look      = sel_valid_q && !walk_take[part] && !busy_next;

      assign freed[part]     = cur_valid && !busy_next;
      assign freed_rec[part] = busy_q ? rec_q : rec[part];
      assign freed_idx[part] = busy_q ? idx_q : look_idx_q;

      // Lowest remaining cells, one per drain slot. A record fresh from the
      // RAM lists its cells from member 0 up, so its first slots are taken in
      // place, which keeps the priority search off the RAM output.
      always_comb begin
        cell_mask_t left;
        left = rem_q;
        for (int slot = 0; slot < DRAIN_PER_CYCLE; slot++) begin
          cell_mask_t lowest;
          lowest = left & (~left + 1'b1);
          left   = left & ~lowest;
          if (busy_q) begin
            slot_valid[slot] = lowest != '0;
            slot_addr[slot]  = '0;
            for (int member = 0; member < MAX_TLP_CELLS; member++) begin
              if (lowest[member]) begin
                slot_addr[slot] = cells_q[member];
              end
            end
          end else begin
            slot_valid[slot] = look_q && list_mask[slot];
            slot_addr[slot]  = list[slot];
          end
        end
        if (busy_q) begin
          rem_next = left;
        end else begin
          rem_next = look_q ? (list_mask & ~cell_mask_t'((1 << DRAIN_PER_CYCLE) - 1)) : '0;
        end
      end

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          look_q            <= 1'b0;
          look_idx_q        <= '0;
          walk_look_q[part] <= 1'b0;
          busy_q            <= 1'b0;
          rem_q             <= '0;
          left_q            <= '0;
          cells_q           <= '0;
          rec_q             <= '0;
          idx_q             <= '0;
        end else begin
          look_q            <= look;
          walk_look_q[part] <= walk_take[part];
          busy_q            <= busy_next;
          rem_q             <= rem_next;
          left_q            <= busy_next ? cur_left - cell_cnt_t'(DRAIN_PER_CYCLE) : '0;
          if (look) begin
            look_idx_q <= sel_idx_q;
          end
          if (look_q) begin
            cells_q <= list;
            rec_q   <= rec[part];
            idx_q   <= look_idx_q;
          end
        end
      end

      // Returns to the free maps leave from flops, off the matching path
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          drain_valid_q[part] <= '0;
          drain_addr_q[part]  <= '0;
        end else begin
          drain_valid_q[part] <= slot_valid;
          drain_addr_q[part]  <= slot_addr;
        end
      end

      // End decision
      logic credited;
      logic has_cells;
      logic to_shared;
      logic data_now;
      logic hdr_now;

      assign credited  = tlp_end_i[part].status == END_GOOD
                         || tlp_end_i[part].status == END_MALFORMED;
      assign has_cells = tlp_end_i[part].cells != '0;
      assign to_shared = credited && has_cells && pool_fit[part];
      assign data_now  = credited && (!has_cells || to_shared);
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

      always_comb begin
        due_set[part] = '0;
        if (tlp_end_i[part].valid && (end_rec.hdr_due || end_rec.data_due)) begin
          due_set[part][tlp_end_i[part].idx] = 1'b1;
        end
      end

  `ifndef SYNTHESIS
      // Cells listed by the free of each entry, for the record and list checks
      int        listed_cells [HDR_ENTRIES];
      free_req_t listed_req   [HDR_ENTRIES];
      logic      list_matches;

      always_ff @(posedge clk_i) begin
        for (int port = 0; port < FREE_PORTS; port++) begin
          if (req[port].valid && req[port].src == PORT_W'(part)) begin
            listed_cells[req[port].idx] <= $countones(req[port].cell_valid);
            listed_req[req[port].idx]   <= req[port];
          end
        end
      end

      always_comb begin
        list_matches = 1'b1;
        for (int member = 0; member < MAX_TLP_CELLS; member++) begin
          if (list_mask[member] && listed_req[look_idx_q].cells[member] != list[member]) begin
            list_matches = 1'b0;
          end
        end
      end

      `GSW_ASSERT(free_matches_record,
                  !look_q || listed_cells[look_idx_q] == int'(rec[part].cells))
      `GSW_ASSERT(free_matches_list, !look_q || list_matches)
  `endif
      `GSW_ASSERT(free_of_ended_tlp, !look_q || !$isunknown(rec[part]))
      `GSW_ASSERT(selected_not_pending, !sel_valid_q || !pending_q[part][sel_idx_q])
      `GSW_ASSERT(record_into_idle_drain, !(look_q && busy_q))
      `GSW_ASSERT(count_matches_mask, !cur_valid || $countones(cur_rem) == int'(cur_left))
    end else begin : g_idle
      assign walk_take[part]     = 1'b0;
      assign rec[part]           = '0;
      assign walk_look_q[part]   = 1'b0;
      assign freed[part]         = 1'b0;
      assign freed_rec[part]     = '0;
      assign freed_idx[part]     = '0;
      assign drain_valid_q[part] = '0;
      assign drain_addr_q[part]  = '0;
      assign pending_clear[part] = '0;
      assign due_set[part]       = '0;
      assign end_valid[part]     = 1'b0;
      assign end_credited[part]  = 1'b0;
      assign end_shared[part]    = 1'b0;
      assign end_reserve[part]   = 1'b0;
      assign end_dead[part]      = 1'b0;
      assign end_hdr_now[part]   = 1'b0;
      assign end_data_now[part]  = 1'b0;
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
  // Drain ends
  // ==========================================================================

  // The record of a drained entry is registered before it reaches the
  // counters, the credit release and the entry return, which keeps the record
  // RAM off the pool count. Everything a drain gives back therefore arrives a
  // cycle later, and the pool and the reserve only look full for that cycle.
  logic      [NUM_PORTS-1:0] done_q;
  acct_rec_t [NUM_PORTS-1:0] done_rec_q;
  hdr_idx_t  [NUM_PORTS-1:0] done_idx_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q     <= '0;
      done_rec_q <= '0;
      done_idx_q <= '0;
    end else begin
      done_q <= freed;
      for (int part = 0; part < NUM_PORTS; part++) begin
        if (freed[part]) begin
          done_rec_q[part] <= freed_rec[part];
          done_idx_q[part] <= freed_idx[part];
        end
      end
    end
  end

  // ==========================================================================
  // Counters
  // ==========================================================================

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
      shared_next = shared_next + SHARED_W'(pool_add);
      for (int part = 0; part < NUM_PORTS; part++) begin
        logic [RESERVE_W-1:0] end_cells;
        logic [RESERVE_W-1:0] rec_cells;
        end_cells = RESERVE_W'(tlp_end_i[part].cells);
        rec_cells = RESERVE_W'(done_rec_q[part].cells);

        active_q[part] <= active_q[part] + RESERVE_W'(cell_written_i[part])
                          - (end_valid[part] ? end_cells : '0);
        reserve_q[part] <= reserve_q[part]
                           + (end_reserve[part] ? end_cells : '0)
                           - ((done_q[part] && !done_rec_q[part].in_shared && !done_rec_q[part].dead) ? rec_cells : '0);
        dead_q[part] <= dead_q[part]
                        + (end_dead[part] ? end_cells : '0)
                        - ((done_q[part] && done_rec_q[part].dead) ? rec_cells : '0);
        hdr_out_q[part] <= hdr_out_q[part]
                           - hdr_out_t'(end_credited[part])
                           + hdr_out_t'(end_hdr_now[part])
                           + hdr_out_t'(done_q[part] && done_rec_q[part].hdr_due);
        shared_next = shared_next
                      - ((done_q[part] && done_rec_q[part].in_shared) ? SHARED_W'(done_rec_q[part].cells) : '0);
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
            rec_here = done_q[part] && done_rec_q[part].vc == vc_id_t'(vc)
                       && done_rec_q[part].cls == tlp_class_e'(cls);
            release_q[part].hdr[vc][cls] <=
                REL_HDR_W'(end_hdr_now[part] && end_here)
                + REL_HDR_W'(rec_here && done_rec_q[part].hdr_due);
            release_q[part].data[vc][cls] <= '0;
            if (DATA_FINITE[vc][cls]) begin
              release_q[part].data[vc][cls] <=
                  ((end_data_now[part] && end_here) ? REL_DATA_W'(tlp_end_i[part].data_credits) : '0)
                  + ((rec_here && done_rec_q[part].data_due) ? REL_DATA_W'(done_rec_q[part].data_credits) : '0);
            end
          end
        end
      end
    end
  end

  assign fc_release_o = release_q;

  // Entry returns
  entry_free_t [NUM_PORTS-1:0] entry_free_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_free_q <= '0;
    end else begin
      for (int part = 0; part < NUM_PORTS; part++) begin
        entry_free_q[part].valid <= done_q[part];
        entry_free_q[part].idx   <= done_idx_q[part];
      end
    end
  end

  assign entry_free_o = entry_free_q;
  assign drain_valid_o = drain_valid_q;
  assign drain_addr_o  = drain_addr_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================

  `GSW_ASSERT(shared_bound, shared_q <= SHARED_W'(SHARED_CELLS))

`ifndef SYNTHESIS
  // Pool charges against the ends they were summed for
  int shared_added;
  int end_charge [NUM_PORTS];

  always_comb begin
    shared_added = 0;
    for (int part = 0; part < NUM_PORTS; part++) begin
      end_charge[part] = end_credited[part] ? int'(tlp_end_i[part].cells) : 0;
      if (end_shared[part]) begin
        shared_added += int'(tlp_end_i[part].cells);
      end
    end
  end

  for (genvar part = 0; part < NUM_PORTS; part++) begin : g_prefix_check
    if (part == 0) begin : g_first
      `GSW_ASSERT(prefix_matches_ends, int'(prefix_q[part]) == end_charge[part])
    end else begin : g_next
      `GSW_ASSERT(prefix_matches_ends,
                  int'(prefix_q[part]) - int'(prefix_q[part-1]) == end_charge[part])
    end
  end

  `GSW_ASSERT(pool_add_matches, shared_added == int'(pool_add))
`endif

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
        rec_vc  = done_rec_q[part].vc;
        rec_cls = done_rec_q[part].cls;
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
        if (done_q[part] && int'(rec_cls) < NUM_CLASSES) begin
          if (done_rec_q[part].hdr_due) begin
            hdr_delta[rec_vc][rec_cls] -= 1;
          end
          if (done_rec_q[part].data_due) begin
            data_delta[rec_vc][rec_cls] -= int'(done_rec_q[part].data_credits);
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
