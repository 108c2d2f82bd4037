// ============================================================================
// tb_buf_wait.svh : reads that lose their bank to waiting writes
// ============================================================================

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------
  localparam int WAIT_PHASE_CYCLES = 160;
  localparam int WAIT_FILL_MARGIN  = 2 * NUM_PORTS * MAX_TLP_CELLS;
  localparam int WAIT_POOL_TLPS    = SHARED_CELLS / NUM_PORTS / MAX_TLP_CELLS - POOL_FILL;
  localparam int WAIT_WINDOW       = 16;
  localparam int RATE_CYCLES       = 1200;
  localparam int RATE_DEN          = 1440;
  localparam int RATE_X4_GEN4      = 788;
  localparam int HELD_FOREVER      = 32'h7fff_ffff;

  // Writes of each paced cycle come from the next sources in turn
  typedef enum int {
    PACE_ALTERNATE,
    PACE_BURST,
    PACE_PAIR,
    PACE_GANG,
    PACE_EVERY,
    PACE_RATE
  } pace_e;

  bit                   paced;
  pace_e                pace_mode;
  int                   pace_start;
  int                   free_count;
  int                   free_banks [$];
  logic [NUM_BANKS-1:0] free_set;

  // Reserve items per source
  int mix_vc  [NUM_PORTS][$];
  int mix_cls [NUM_PORTS][$];
  int mix_pay [NUM_PORTS][$];

  // Lost reads and their bound
  int lost_cycles  [NUM_PORTS];
  int lost_run     [NUM_PORTS];
  int lost_run_max [NUM_PORTS];
  int lost_at      [NUM_PORTS][$];
  int lost_window_max;
  int lost_total;
  int read_cycles;
  int run_most;
  int window_most;
  int spread_max;
  int spread_phase;

  // Link-rate writes and the data FIFO of each engine
  bit rate_watch;
  int rate_step;
  int fifo_depth;
  int data_cells  [NUM_PORTS];
  int link_empty  [NUM_PORTS];
  int first_full;
  int fill_cycles;
  int fill_run     [NUM_PORTS];
  int fill_run_max;
  int slots;
  int rows_leaked;

  // --------------------------------------------------------------------------
  // Observation points of the read wait
  // --------------------------------------------------------------------------
  logic [NUM_BANKS-1:0]                  row_shown;
  logic [NUM_BANKS-1:0][ROW_W:0]         free_rows;
  logic [NUM_PORTS-1:0]                  tail_shown;
  logic [NUM_PORTS-1:0][BANK_W-1:0]      tail_at;
  logic [NUM_PORTS-1:0]                  fill_flag;
  logic                                  fill_before;
  logic                                  after_fill;
  logic                                  write_priority;
  logic [NUM_PORTS-1:0]                  read_lost;
  logic [NUM_PORTS-1:0]                  grant_clash;
  logic                                  bound_applies;
  logic [WAIT_WINDOW-1:0]                outside_history;
  logic [WAIT_WINDOW-1:0]                fill_history;
  logic [NUM_PORTS-1:0][WAIT_WINDOW-1:0] lost_history;

  always_comb begin
    for (int b = 0; b < NUM_BANKS; b++) begin
      row_shown[b] = u_dut.row_valid[b];
      free_rows[b] = u_dut.free_rows[b];
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      tail_shown[p] = u_dut.tail_valid[p];
      tail_at[p]    = u_dut.tail_bank[p];
      fill_flag[p]  = u_dut.fill_high[p];
    end
  end

  // A write wait or a fill flag in the cycle before gives write priority
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_before <= 1'b0;
      after_fill  <= 1'b0;
    end else begin
      fill_before <= |fill_flag;
      after_fill  <= write_priority && |fill_flag;
    end
  end

  // A request is lost when no request for its bank is granted
  always_comb begin
    write_priority = |write_wait || fill_before;
    for (int e = 0; e < NUM_PORTS; e++) begin
      read_lost[e]   = cell_rd[e].valid;
      grant_clash[e] = 1'b0;
      for (int other = 0; other < NUM_PORTS; other++) begin
        if (cell_rd[other].valid && cell_rd_gnt[other] &&
            cell_rd[other].addr.bank == cell_rd[e].addr.bank) begin
          read_lost[e]   = 1'b0;
          grant_clash[e] = grant_clash[e] || (other != e && cell_rd_gnt[e]);
        end
      end
    end
  end

  // No refusal can follow a write-priority cycle with eight banks showing a
  // free row and no two tails in one bank
  always_comb begin
    bound_applies = $countones(row_shown) >= NUM_PORTS;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int q = p + 1; q < NUM_PORTS; q++) begin
        if (tail_shown[p] && tail_shown[q] && tail_at[p] == tail_at[q]) bound_applies = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outside_history <= '0;
      fill_history    <= '0;
      lost_history    <= '0;
    end else begin
      outside_history <= {outside_history[WAIT_WINDOW-2:0], write_priority && !bound_applies};
      fill_history    <= {fill_history[WAIT_WINDOW-2:0], after_fill};
      for (int e = 0; e < NUM_PORTS; e++) begin
        lost_history[e] <= {lost_history[e][WAIT_WINDOW-2:0], read_lost[e]};
      end
    end
  end

  // --------------------------------------------------------------------------
  // Read wait rules
  // --------------------------------------------------------------------------
  for (genvar e = 0; e < NUM_PORTS; e++) begin : g_read_wait
    lost_only_to_priority: assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_lost[e] |-> write_priority && row_shown[cell_rd[e].addr.bank])
      else fail($sformatf("engine %0d: read of bank %0d lost outside a write-priority cycle on a bank with a free row",
                          e, $sampled(cell_rd[e].addr.bank)));

    priority_refuses: assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_rd[e].valid && write_priority && row_shown[cell_rd[e].addr.bank] |-> !cell_rd_gnt[e])
      else fail($sformatf("engine %0d: read of bank %0d granted in a write-priority cycle", e,
                          $sampled(cell_rd[e].addr.bank)));

    one_grant_a_bank: assert property (@(posedge clk_i) disable iff (!rst_ni)
      cell_rd_gnt[e] |-> cell_rd[e].valid && !grant_clash[e])
      else fail($sformatf("engine %0d: grant without a request or on a bank granted twice", e));

    not_lost_twice: assert property (@(posedge clk_i) disable iff (!rst_ni)
      read_lost[e] && bound_applies && !(|fill_flag) |=> !read_lost[e])
      else fail($sformatf("engine %0d: read lost two cycles in a row with the bound in force and no fill flag",
                          e));

    // Each cycle after a write-priority cycle with a fill flag adds half a
    // lost read cycle to the window
    lost_half_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
      outside_history == '0 |->
        $countones(lost_history[e]) <= (WAIT_WINDOW + 1 + $countones(fill_history)) / 2)
      else fail($sformatf("engine %0d: %0d lost read cycles in %0d, %0d of them after a fill flag, with the bound in force",
                          e, $countones($sampled(lost_history[e])), WAIT_WINDOW,
                          $countones($sampled(fill_history))));
  end

  // --------------------------------------------------------------------------
  // Paced writes
  // --------------------------------------------------------------------------
  function automatic int pace_writers();
    case (pace_mode)
      PACE_PAIR:  return 2 * free_count;
      PACE_GANG:  return NUM_PORTS;
      PACE_EVERY: return 1;
      default:    return free_count;
    endcase
  endfunction

  // All eight sources together, at half the rate the free banks take
  function automatic int gang_period();
    return (2 * NUM_PORTS + free_count - 1) / free_count;
  endfunction

  // The writers of slot n are sources n * w to n * w + w - 1, modulo eight
  function automatic bit write_allowed(int s);
    int t;
    int slot;
    int first;
    if (!paced) return 1'b1;
    t = cyc - pace_start;
    case (pace_mode)
      PACE_ALTERNATE: begin
        if (t % 2 != 0) return 1'b0;
        slot = t / 2;
      end
      PACE_BURST: begin
        if (t % 4 >= 2) return 1'b0;
        slot = t / 4 * 2 + t % 4;
      end
      PACE_PAIR: begin
        if (t % 4 != 0) return 1'b0;
        slot = t / 4;
      end
      PACE_GANG: begin
        if (t % gang_period() != 0) return 1'b0;
        slot = 0;
      end
      PACE_RATE: return link_slot(t);
      default: slot = t;
    endcase
    first = (slot * pace_writers()) % NUM_PORTS;
    return (s - first + NUM_PORTS) % NUM_PORTS < pace_writers();
  endfunction

  // A link beat falls in cycle t when the rate accumulator wraps, so every
  // source of a paced rate writes in the same cycles
  function automatic bit link_slot(int t);
    return (longint'(t + 1) * rate_step) / RATE_DEN > (longint'(t) * rate_step) / RATE_DEN;
  endfunction

  // --------------------------------------------------------------------------
  // Reads: one engine on each bank with free rows, the rest on full banks
  // --------------------------------------------------------------------------
  function automatic logic [NUM_BANKS-1:0] wait_set(ref int banks [$]);
    int                   full [$];
    logic [NUM_BANKS-1:0] set = '0;
    banks = free_banks;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!free_set[b]) full.push_back(b);
    end
    for (int i = 0; banks.size() < NUM_PORTS; i++) begin
      banks.push_back(full[(cyc + i) % full.size()]);
    end
    foreach (banks[i]) set[banks[i]] = 1'b1;
    return set;
  endfunction

  // --------------------------------------------------------------------------
  // Lost reads
  // --------------------------------------------------------------------------
  function automatic void observe_read_wait();
    string text;
    int    spread = free_spread(text);
    if (trace) begin
      $display("[%0d] read wait: priority %0b fill %08b rows shown %04h lost %08b granted %08b bound %0b",
               cyc, write_priority, fill_flag, row_shown, read_lost, cell_rd_gnt, bound_applies);
    end
    if (rate_watch) observe_rate();
    read_cycles++;
    spread_phase = (spread > spread_phase) ? spread : spread_phase;
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (read_lost[e]) begin
        lost_cycles[e]++;
        lost_total++;
        lost_run[e]++;
        lost_run_max[e] = (lost_run[e] > lost_run_max[e]) ? lost_run[e] : lost_run_max[e];
        lost_at[e].push_back(cyc);
      end else begin
        lost_run[e] = 0;
      end
      while (lost_at[e].size() > 0 && lost_at[e][0] <= cyc - WAIT_WINDOW) begin
        void'(lost_at[e].pop_front());
      end
      if (lost_at[e].size() > lost_window_max) lost_window_max = lost_at[e].size();
    end
  endfunction

  function automatic void clear_lost();
    lost_window_max = 0;
    read_cycles     = 0;
    spread_phase    = 0;
    for (int e = 0; e < NUM_PORTS; e++) begin
      lost_cycles[e]  = 0;
      lost_run[e]     = 0;
      lost_run_max[e] = 0;
      lost_at[e].delete();
    end
  endfunction

  // Largest free_rows less the smallest
  function automatic int free_spread(output string text);
    int most  = 0;
    int least = BANK_ROWS;
    text = "";
    for (int b = 0; b < NUM_BANKS; b++) begin
      most  = (int'(free_rows[b]) > most) ? int'(free_rows[b]) : most;
      least = (int'(free_rows[b]) < least) ? int'(free_rows[b]) : least;
      text  = {text, $sformatf(" %0d", free_rows[b])};
    end
    return most - least;
  endfunction

  // With no write in flight and no release, free_rows must equal the rows
  // that no known cell holds
  function automatic void check_free_rows(string phase);
    int count [NUM_BANKS];
    void'(bank_counts(count));
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (int'(free_rows[b]) != BANK_ROWS - count[b]) begin
        fail($sformatf("%s: bank %0d shows %0d free rows, %0d cells are held there", phase, b,
                       free_rows[b], count[b]));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Fill of every bank but the free ones
  // --------------------------------------------------------------------------
  function automatic int item_cells(int s, int i);
    return (mix_pay[s][i] + LANES - 1) / LANES;
  endfunction

  function automatic void mix_add(int s, int vc, int cls, int pay, int count);
    for (int i = 0; i < count; i++) begin
      mix_vc[s].push_back(vc);
      mix_cls[s].push_back(cls);
      mix_pay[s].push_back(pay);
    end
  endfunction

  // The reserve mix of full_load, shuffled, then its four-cell posted writes
  // for the paced phases, then its one-cell items for the last rows
  function automatic void build_mix();
    for (int s = 0; s < NUM_PORTS; s++) begin
      mix_add(s, 0, int'(CLASS_P), 36, 32);
      mix_add(s, 0, int'(CLASS_CPL), 12, 48);
      mix_add(s, 0, int'(CLASS_CPL), 20, 16);
      mix_add(s, 1, int'(CLASS_P), 12, 8);
      mix_add(s, 1, int'(CLASS_CPL), 12, 8);
      for (int i = mix_vc[s].size() - 1; i > 0; i--) begin
        int j   = $urandom_range(i);
        int vc  = mix_vc[s][i];
        int cls = mix_cls[s][i];
        int pay = mix_pay[s][i];
        mix_vc[s][i]  = mix_vc[s][j];
        mix_cls[s][i] = mix_cls[s][j];
        mix_pay[s][i] = mix_pay[s][j];
        mix_vc[s][j]  = vc;
        mix_cls[s][j] = cls;
        mix_pay[s][j] = pay;
      end
      mix_add(s, 0, int'(CLASS_P), 28, 32);
      mix_add(s, 0, int'(CLASS_NP), 1, 32);
      mix_add(s, 1, int'(CLASS_P), 4, 8);
      mix_add(s, 1, int'(CLASS_CPL), 4, 8);
    end
  endfunction

  function automatic void mix_take(int s, int i);
    script_add(s, mix_vc[s][i], mix_cls[s][i], mix_pay[s][i], 1);
    src_target[s]++;
    mix_vc[s].delete(i);
    mix_cls[s].delete(i);
    mix_pay[s].delete(i);
  endfunction

  function automatic int fill_room();
    int count [NUM_BANKS];
    int room = 0;
    void'(bank_counts(count));
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!free_set[b]) room += BANK_ROWS - count[b];
    end
    return room;
  endfunction

  // Reads claim the free banks throughout, so every write of the fill takes
  // one of the others. The shared pool is filled first with maximum writes,
  // the reserves then take the mix up to a margin, and the last rows go a
  // few one-cell items at a time, counted from the known cells.
  task automatic wait_fill();
    int count [NUM_BANKS];
    int quota;
    int room;
    string text;

    plan_mode    = PLAN_STEER;
    open_banks   = free_banks;
    bank_plan    = 1'b1;
    bank_reads   = 1'b1;
    script_mode  = 1'b1;
    src_gap      = 4;
    script_every(MAX_PAYLOAD_DW, WAIT_POOL_TLPS);
    wait_known(40000);

    build_mix();
    quota = (fill_room() - WAIT_FILL_MARGIN) / NUM_PORTS;
    for (int s = 0; s < NUM_PORTS; s++) begin
      int taken = 0;
      while (item_cells(s, 0) > 1 && taken + item_cells(s, 0) <= quota) begin
        taken += item_cells(s, 0);
        mix_take(s, 0);
      end
    end
    wait_known(40000);

    forever begin
      int added = 0;
      room = fill_room();
      if (room == 0) break;
      for (int s = 0; s < NUM_PORTS && added < room; s++) begin
        for (int i = mix_vc[s].size() - 1; i >= 0; i--) begin
          if (added + item_cells(s, i) <= room) begin
            added += item_cells(s, i);
            mix_take(s, i);
            break;
          end
        end
      end
      if (added == 0) begin
        fail($sformatf("no reserve item fits the last %0d rows", room));
        finish_test();
      end
      wait_known(20000);
    end

    void'(bank_counts(count));
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (!free_set[b] && count[b] != BANK_ROWS) begin
        fail($sformatf("bank %0d holds %0d cells after the fill", b, count[b]));
      end
    end
    wait_cycles(DRAIN_SETTLE);
    check_free_rows("fill");
    spread_max = free_spread(text);
    $display("[%0d] fill: %0d cells live, free rows by bank%s", cyc, live_cells, text);
    src_gap = 0;
  endtask

  // --------------------------------------------------------------------------
  // One paced phase
  // --------------------------------------------------------------------------
  task automatic wait_phase(pace_e mode);
    int    waits_before = stress_waits;
    int    writes_before = 0;
    int    writes = 0;
    int    lost = 0;
    int    run_max = 0;
    int    spread;
    string text;

    for (int s = 0; s < NUM_PORTS; s++) writes_before += src_cells[s];
    clear_lost();
    pace_mode  = mode;
    pace_start = cyc + 1;
    paced      = 1'b1;
    wait_watch = 1'b1;
    wait_cycles(WAIT_PHASE_CYCLES);
    wait_watch = 1'b0;
    for (int s = 0; s < NUM_PORTS; s++) writes += src_cells[s];
    writes -= writes_before;
    for (int e = 0; e < NUM_PORTS; e++) begin
      lost   += lost_cycles[e];
      run_max = (lost_run_max[e] > run_max) ? lost_run_max[e] : run_max;
    end
    spread     = free_spread(text);
    spread_max = (spread_phase > spread_max) ? spread_phase : spread_max;
    run_most   = (run_max > run_most) ? run_max : run_most;
    window_most = (lost_window_max > window_most) ? lost_window_max : window_most;
    $display("[%0d] %s: %0d writes, %0d write wait cycles, %0d lost read cycles (%s), longest run %0d, at most %0d in %0d cycles, largest spread %0d, free rows by bank%s",
             cyc, mode.name(), writes, stress_waits - waits_before, lost, lost_text(), run_max,
             lost_window_max, WAIT_WINDOW, spread_phase, text);
    if (stress_waits - waits_before < writes / 2) begin
      fail($sformatf("%s: only %0d write wait cycles for %0d writes, the free banks were not held",
                     mode.name(), stress_waits - waits_before, writes));
    end

    // Alternate writes must show the loss in every other cycle on each free bank
    if (mode == PACE_ALTERNATE) begin
      for (int i = 0; i < free_count; i++) begin
        if (lost_cycles[i] < WAIT_PHASE_CYCLES / 4) begin
          fail($sformatf("%s: the read of bank %0d lost only %0d cycles", mode.name(),
                         free_banks[i], lost_cycles[i]));
        end
      end
    end
  endtask

  function automatic string lost_text();
    string text = "";
    for (int i = 0; i < free_count; i++) begin
      if (i > 0) text = {text, ", "};
      text = {text, $sformatf("bank %0d: %0d", free_banks[i], lost_cycles[i])};
    end
    return text;
  endfunction

  // Banks 0 and up keep free rows, every other bank is filled
  task automatic wait_setup();
    free_set = '0;
    for (int i = 0; i < free_count; i++) begin
      free_banks.push_back(i);
      free_set[i] = 1'b1;
    end

    // Eight writes refused together on one bank take it one at a time
    start_write_track();
    chase_links   = 1'b1;
    waits_allowed = 1'b1;
    wait_limit    = NUM_PORTS;
    hold_fill(POOL_FILL);
    wait_fill();
  endtask

  // ==========================================================================
  // read_wait_bound
  // ==========================================================================
  task automatic test_read_wait_bound();
    int    phase_items = 0;
    string text;

    free_count = 1;
    void'($value$plusargs("FREE_BANKS=%d", free_count));
    wait_setup();

    // Items of at most four cells left in the reserves, paced, so no write
    // creates a tail
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int i = mix_vc[s].size() - 1; i >= 0; i--) begin
        if (item_cells(s, i) <= GROUP_CELLS) begin
          mix_take(s, i);
          phase_items++;
        end
      end
    end
    $display("[%0d] %0d items left for the paced phases", cyc, phase_items);
    plan_mode = PLAN_WAIT;
    stress_on = 1'b1;
    clear_write_stats();
    wait_phase(PACE_ALTERNATE);
    if (free_count > 1) wait_phase(PACE_EVERY);
    wait_phase(PACE_BURST);
    wait_phase(PACE_PAIR);
    if (gang_period() > 2) wait_phase(PACE_GANG);

    // Open TLPs end at the alternate pace, which the free banks take. Unsent
    // items would take the credits of the reload.
    pace_mode  = PACE_ALTERNATE;
    pace_start = cyc + 1;
    for (int s = 0; s < NUM_PORTS; s++) begin
      src_target[s] = src_sent[s];
      script_vc[s].delete();
      script_cls[s].delete();
      script_pay[s].delete();
    end
    wait_known(20000);
    paced     = 1'b0;
    stress_on = 1'b0;
    report_writes("read_wait_bound");
    $display("FIGURE: read_wait_bound, free rows in %0d of %0d banks, %0d lost read cycles, longest run %0d, at most %0d in %0d cycles, largest spread of free rows %0d",
             free_count, NUM_BANKS, lost_total, run_most, window_most, WAIT_WINDOW, spread_max);
    drain_and_reload();
  endtask

  // --------------------------------------------------------------------------
  // Link-rate writes
  // --------------------------------------------------------------------------
  // An engine with a modelled data FIFO requests only while the FIFO has room
  // for the request and every read in flight
  function automatic bit data_room(int e);
    if (!rate_watch || fifo_depth == 0) return 1'b1;
    return data_cells[e] + read_pend[READ_DATA][e].size() < fifo_depth;
  endfunction

  // While TLPs are read through, no two engines ask for one bank: a bank is
  // open unless a lower engine chose it or a higher one still holds a request
  // for it
  function automatic bit bank_open(int e, int bank, logic [NUM_BANKS-1:0] claimed);
    if (!rate_bodies) return 1'b1;
    if (claimed[bank]) return 1'b0;
    for (int other = e + 1; other < NUM_PORTS; other++) begin
      if (cell_cur[other] != NO_TLP &&
          cell_bank(cell_cur[other], cell_index[other]) == bank) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Otherwise a held cell is re-read on the next open bank with free rows,
  // leaving the banks of cells that the other engines can read next. Without
  // that the re-reads of lower engines starve a TLP whose next cell lies in
  // their banks.
  function automatic int open_free_bank(int e, logic [NUM_BANKS-1:0] claimed);
    logic [NUM_BANKS-1:0] wanted = '0;
    for (int other = 0; other < NUM_PORTS; other++) begin
      int id = body_cur[other];
      if (other != e && id != NO_TLP && cell_cur[other] == NO_TLP) begin
        int k = tlps[id].next_cell;
        if (k < tlps[id].cells && tlps[id].addr_known[k] && cells_ready(id, k + 1)) begin
          wanted[cell_bank(id, k)] = 1'b1;
        end
      end
    end
    for (int pass = 0; pass < 2; pass++) begin
      for (int i = 0; i < free_count; i++) begin
        int bank = free_banks[(e + i) % free_count];
        if (bank_open(e, bank, claimed) && (pass == 1 || !wanted[bank])) return bank;
      end
    end
    return -1;
  endfunction

  // Data FIFOs drain at the link pace, overdue cells and the held state
  function automatic void observe_rate();
    int t = cyc - pace_start;
    if (link_slot(t)) slots += NUM_PORTS;
    for (int e = 0; e < NUM_PORTS; e++) begin
      data_cells[e] += cell_rsp[e].valid;
      if (link_slot(t)) begin
        if (data_cells[e] > 0) data_cells[e]--;
        else link_empty[e]++;
      end
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (first_full < 0 && late_peak[s] >= late_limit) begin
        first_full = t;
        $display("[%0d] src %0d: %0d cells overdue %0d cycles into the link-rate writes", cyc, s,
                 late_peak[s], t);
      end
    end
    if ((row_shown & ~free_set) != '0) rows_leaked++;

    // Fill flags of the cycle just ended
    fill_cycles += |fill_flag;
    for (int s = 0; s < NUM_PORTS; s++) begin
      fill_run[s]  = fill_flag[s] ? fill_run[s] + 1 : 0;
      fill_run_max = (fill_run[s] > fill_run_max) ? fill_run[s] : fill_run_max;
    end
  endfunction

  task automatic wait_released(int first_id, int limit);
    int start = cyc;
    for (int id = first_id; id < n_gen; id++) begin
      while (!tlps[id].released) begin
        @(posedge clk_i);
        if (cyc - start > limit) begin
          fail($sformatf("TLP %0d not freed within %0d cycles", id, limit));
          dump_stuck();
          finish_test();
        end
      end
    end
  endtask

  // ==========================================================================
  // read_wait_rate
  // ==========================================================================
  task automatic test_read_wait_rate();
    int    parked [NUM_PORTS][$];
    int    first_id;
    int    phase_tlps;
    int    writes = 0;
    int    lost = 0;
    int    run_max = 0;
    int    late_most = 0;
    int    empty_most = 0;
    string reads;

    rate_step  = RATE_X4_GEN4;
    fifo_depth = 0;
    void'($value$plusargs("RATE=%d", rate_step));
    void'($value$plusargs("READ_FIFO=%d", fifo_depth));
    free_count = NUM_PORTS;
    wait_setup();

    // The held cells stay for the whole phase and only its own TLPs are read
    // through and freed, which keeps banks 8 to 15 full while rows of banks 0
    // to 7 come back
    for (int id = 0; id < n_gen; id++) tlps[id].ready_cycle = HELD_FOREVER;
    for (int e = 0; e < NUM_PORTS; e++) begin
      parked[e] = body_q[e];
      body_q[e].delete();
    end

    // Maximum writes at the link rate, read through or re-read on banks 0 to 7
    first_id   = n_gen;
    phase_tlps = RATE_CYCLES * rate_step / RATE_DEN / MAX_TLP_CELLS + 4;
    script_every(MAX_PAYLOAD_DW, phase_tlps);
    plan_mode      = PLAN_WAIT;
    rate_bodies    = 1'b1;
    releases_run   = 1'b1;
    stress_on      = 1'b1;
    first_full     = -1;
    rows_leaked    = 0;
    fill_cycles    = 0;
    fill_run_max   = 0;
    slots          = 0;
    clear_write_stats();
    clear_lost();
    lost_total = 0;
    for (int s = 0; s < NUM_PORTS; s++) writes -= src_cells[s];
    pace_mode  = PACE_RATE;
    pace_start = cyc + 1;
    paced      = 1'b1;
    wait_watch = 1'b1;
    rate_watch = 1'b1;
    wait_cycles(RATE_CYCLES);

    // Figures of the phase
    for (int s = 0; s < NUM_PORTS; s++) writes += src_cells[s];
    for (int e = 0; e < NUM_PORTS; e++) begin
      lost      += lost_cycles[e];
      run_max    = (lost_run_max[e] > run_max) ? lost_run_max[e] : run_max;
      late_most  = (late_peak[e] > late_most) ? late_peak[e] : late_most;
      empty_most = (link_empty[e] > empty_most) ? link_empty[e] : empty_most;
    end
    reads = (fifo_depth == 0) ? "reads every cycle" :
            $sformatf("reads while a %0d-cell data FIFO has room", fifo_depth);
    $display("[%0d] read_wait_rate: %0d write wait cycles, lost read cycles by engine (%s)", cyc,
             stress_waits, lost_text());
    $display("FIGURE: read_wait_rate, %0d/%0d cells a cycle, %s, %0d cycles, %0d cells written in %0d link slots, %0d lost read cycles, longest run %0d, at most %0d in %0d cycles, at most %0d cells overdue on one source, first at the ingress FIFO limit at cycle %0d, %0d cycles with a fill flag, longest %0d on one source, at most %0d link beats with an empty data FIFO",
             rate_step, RATE_DEN, reads, RATE_CYCLES, writes, slots, lost, run_max, lost_window_max,
             WAIT_WINDOW, late_most, first_full, fill_cycles, fill_run_max, empty_most);

    // The state must have been held: writes refused, full banks never open
    if (stress_waits == 0) fail("no write waited, the read wait was not reached");
    if (rows_leaked != 0) begin
      fail($sformatf("a bank outside 0 to 7 showed a free row in %0d cycles", rows_leaked));
    end

    // Open TLPs end at the same pace and every TLP of the phase is freed
    for (int s = 0; s < NUM_PORTS; s++) begin
      src_target[s] = src_sent[s];
      script_vc[s].delete();
      script_cls[s].delete();
      script_pay[s].delete();
    end
    wait_sent(20000);
    wait_released(first_id, 20000);
    rate_watch  = 1'b0;
    wait_watch  = 1'b0;
    rate_bodies = 1'b0;
    paced       = 1'b0;
    stress_on   = 1'b0;
    report_writes("read_wait_rate");

    // Held TLPs go back to their engines and the buffer drains
    for (int id = 0; id < first_id; id++) tlps[id].ready_cycle = cyc;
    for (int e = 0; e < NUM_PORTS; e++) body_q[e] = {parked[e], body_q[e]};
    drain_and_reload();
  endtask
