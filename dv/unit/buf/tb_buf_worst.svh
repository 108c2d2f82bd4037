// ============================================================================
// tb_buf_worst.svh : worst-case bank matching tests
// ============================================================================

  // --------------------------------------------------------------------------
  // Limits
  // --------------------------------------------------------------------------
  localparam int FIFO_CELLS    = 4;
  localparam int STRESS_CYCLES = 520;
  localparam int FULL_BANKS    = 9;
  localparam int RETURN_STEPS  = 64;
  localparam int POOL_FILL     = 4;
  localparam int NINE_RATE     = 30;

  // --------------------------------------------------------------------------
  // Write acceptance seen through prog_o
  // --------------------------------------------------------------------------
  int write_drive   [NUM_PORTS][$];
  int src_cells     [NUM_PORTS];
  int src_written   [NUM_PORTS];
  int prog_order    [NUM_PORTS][$];
  int prog_id       [NUM_PORTS];
  int prog_idx      [NUM_PORTS];
  int prog_count    [NUM_PORTS];
  int cell_base     [MAX_TLPS];
  int latency_min   = 1000000;
  int latency_max;
  int late_limit    = FIFO_CELLS - 1;
  int late_peak     [NUM_PORTS];
  int wait_run      [NUM_PORTS];
  int wait_peak     [NUM_PORTS];
  int wait_limit    = 0;
  int stress_waits;
  bit stress_on;

  // Last cell driven per source
  int drive_cycle   [NUM_PORTS];
  int drive_id      [NUM_PORTS];
  int drive_index   [NUM_PORTS];

  function automatic void note_drive(int s, int id, int k);
    if (k == 0) begin
      cell_base[id] = src_cells[s];
      prog_order[s].push_back(id);
    end
    write_drive[s].push_back(cyc);
    src_cells[s]++;
    drive_cycle[s] = cyc;
    drive_id[s]    = id;
    drive_index[s] = k;
  endfunction

  // Progress names the TLP being written, so a new index starts the next TLP
  // of the source that has cells
  function automatic void observe_writes(int s);
    bit fresh;
    int written;
    int late = 0;

    // The last count of a TLP is shown with active already low, and a TLP of
    // one cell shows only that
    fresh = prog_id[s] == NO_TLP || int'(prog[s].idx) != prog_idx[s] ||
            int'(prog[s].cells_written) < prog_count[s];
    if (prog[s].cells_written != 0 && (prog[s].active || int'(prog[s].idx) != prog_idx[s] || !fresh)) begin
      if (fresh) begin
        int owner = idx_owner[s][prog[s].idx];
        if (prog_order[s].size() == 0) begin
          fail($sformatf("src %0d: progress on idx %0d with no TLP driven", s, prog[s].idx));
          return;
        end
        for (int i = 1; i < prog_order[s].size() && owner != NO_TLP; i++) begin
          if (prog_order[s][i] == owner) begin
            prog_order[s] = prog_order[s][i:$];
            break;
          end
        end
        prog_id[s]  = prog_order[s].pop_front();
        prog_idx[s] = int'(prog[s].idx);
      end
      prog_count[s] = int'(prog[s].cells_written);
      written = cell_base[prog_id[s]] + prog_count[s];
      while (src_written[s] < written && write_drive[s].size() > 0) begin
        int latency = cyc - write_drive[s].pop_front();
        src_written[s]++;
        if (latency < latency_min) latency_min = latency;
        if (latency > latency_max) latency_max = latency;
      end
    end

    // Cells still unwritten past the latency of a write that never waits
    for (int i = 0; i < write_drive[s].size(); i++) begin
      if (cyc - write_drive[s][i] <= latency_min) break;
      late++;
    end
    if (late > late_peak[s]) begin
      late_peak[s] = late;
      if (late > late_limit) begin
        fail($sformatf("src %0d: %0d cells overdue, more than the ingress FIFO holds", s, late));
      end
    end

    // Longest run of write waits
    if (write_wait[s]) begin
      wait_run[s]++;
      stress_waits += stress_on;
      wait_peak[s] = (wait_run[s] > wait_peak[s]) ? wait_run[s] : wait_peak[s];
      if (stress_on && wait_run[s] == wait_limit + 1) begin
        fail($sformatf("src %0d: write waited more than %0d cycles in a row", s, wait_limit));
      end
    end else begin
      wait_run[s] = 0;
    end

    if (trace) begin
      $display("[%0d] prog src %0d active %0b idx %0d written %0d wait %0b late %0d", cyc, s,
               prog[s].active, prog[s].idx, prog[s].cells_written, write_wait[s], late);
    end
  endfunction

  function automatic void start_write_track();
    for (int s = 0; s < NUM_PORTS; s++) begin
      prog_id[s] = NO_TLP;
    end
    write_track = 1'b1;
  endfunction

  function automatic void clear_write_stats();
    latency_max  = 0;
    stress_waits = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      late_peak[s] = 0;
      wait_peak[s] = 0;
    end
  endfunction

  function automatic void report_writes(string phase);
    int late = 0;
    int wait_most = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      late      = (late_peak[s] > late) ? late_peak[s] : late;
      wait_most = (wait_peak[s] > wait_most) ? wait_peak[s] : wait_most;
    end
    $display("[%0d] %s: write latency %0d to %0d cycles, at most %0d cells overdue, longest wait %0d cycles, %0d wait cycles",
             cyc, phase, latency_min, latency_max, late, wait_most, stress_waits);
  endfunction

  // --------------------------------------------------------------------------
  // Link chase while the data port re-reads
  // --------------------------------------------------------------------------
  function automatic void chase_queued(int e);
    for (int i = 0; i < body_q[e].size(); i++) begin
      int id = body_q[e][i];
      int g  = tlps[id].next_link;
      if (GROUP_CELLS * (g + 1) < tlps[id].cells &&
          tlps[id].addr_known[GROUP_CELLS * g + GROUP_CELLS - 1] &&
          cells_ready(id, (GROUP_CELLS * (g + 2) < tlps[id].cells) ?
                          GROUP_CELLS * (g + 2) : tlps[id].cells)) begin
        link_cur[e]   = id;
        link_group[e] = g;
        tlps[id].next_link++;
        tlps[id].reads_pending++;
        return;
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Read planning
  // --------------------------------------------------------------------------
  // A cell driven in one cycle meets the claims of the requests driven in the
  // next, because it is matched from the head of the ingress FIFO
  localparam int MATCH_DELAY = 1;

  typedef enum int {
    PLAN_MIXED,
    PLAN_STEER,
    PLAN_NINE,
    PLAN_ROTATE,
    PLAN_WAIT
  } plan_e;

  typedef enum int {
    OWN_CLAIMED,
    OWN_ONLY,
    OWN_HALF
  } tail_plan_e;

  plan_e                plan_mode;
  logic [NUM_BANKS-1:0] plan_last;
  logic [NUM_BANKS-1:0] full_set;
  int                   open_banks [$];
  int                   nine_claims = 3;
  int                   tail_turn;
  int                   tail_cycles;
  int                   tail_writes;
  int                   tail_blocked;
  int                   tail_plans [3];

  // History by cycle: claims, cells driven, tail-creating writes beside an
  // own tail, and the tail plan used
  logic [NUM_BANKS-1:0] plan_hist  [int];
  int                   cells_at   [int][$];
  int                   own_hist   [int];
  tail_plan_e           kind_hist  [int];

  function automatic bit tail_creating(int id, int k);
    return k % GROUP_CELLS == GROUP_CELLS - 1 && k != tlps[id].cells - 1;
  endfunction

  function automatic int cell_bank(int id, int k);
    return int'(tlps[id].addr[k][CELL_ADDR_W-1 -: BANK_W]);
  endfunction

  // Previous tail of cell k, where the link entry of k's group waits, -1
  // while unknown or none
  function automatic int prior_tail_bank(int id, int k);
    int t = (k / GROUP_CELLS) * GROUP_CELLS - 1;
    if (t < 0 || !tlps[id].addr_known[t]) return -1;
    return cell_bank(id, t);
  endfunction

  // Previous tail of the cell a source puts to the claims of this cycle, or
  // of its newest cell when none was driven a cycle earlier
  function automatic int tail_bank(int s);
    int id = src_cur[s];
    int met = cyc - MATCH_DELAY;
    if (cells_at.exists(met)) begin
      for (int i = 0; i < cells_at[met].size(); i++) begin
        int met_id = cells_at[met][i] / MAX_TLP_CELLS;
        if (tlps[met_id].src == s) return prior_tail_bank(met_id, cells_at[met][i] % MAX_TLP_CELLS);
      end
    end
    if (id == NO_TLP || tlps[id].driven == 0) return -1;
    return prior_tail_bank(id, tlps[id].driven - 1);
  endfunction

  function automatic void shuffle_banks(ref int banks [$]);
    for (int i = banks.size() - 1; i > 0; i--) begin
      int j    = $urandom_range(i);
      int bank = banks[i];
      banks[i] = banks[j];
      banks[j] = bank;
    end
  endfunction

  // count banks picked at random from those set in pool
  function automatic logic [NUM_BANKS-1:0] random_set(int count,
                                                     logic [NUM_BANKS-1:0] pool = '1);
    int                   banks [$];
    logic [NUM_BANKS-1:0] set = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (pool[b]) banks.push_back(b);
    end
    shuffle_banks(banks);
    for (int i = 0; i < count && i < banks.size(); i++) set[banks[i]] = 1'b1;
    return set;
  endfunction

  // Eight distinct banks a cycle, never the set of the cycle before: random,
  // the complement of the last set, random, the last set moved by one bank
  function automatic logic [NUM_BANKS-1:0] mixed_set();
    logic [NUM_BANKS-1:0] set;
    case (cyc % 4)
      1:       set = ~plan_last;
      3:       set = {plan_last[NUM_BANKS-2:0], plan_last[NUM_BANKS-1]};
      default: set = random_set(NUM_PORTS);
    endcase
    while (set == plan_last) set = random_set(NUM_PORTS);
    return set;
  endfunction

  // When all eight writes meeting these claims create tails beside tails of
  // their own, the own tail banks are the eight left open four cycles before.
  // They are claimed in turn all, none or half, so every write must take a
  // tail-free bank, its own tail bank, or a mix.
  function automatic logic [NUM_BANKS-1:0] worst_set();
    int                   met = cyc - MATCH_DELAY;
    logic [NUM_BANKS-1:0] own;
    logic [NUM_BANKS-1:0] set;
    tail_plan_e           kind;

    if (own_hist.exists(met) && own_hist[met] == NUM_PORTS &&
        cells_at.exists(met - GROUP_CELLS) && cells_at[met - GROUP_CELLS].size() == NUM_PORTS &&
        plan_hist.exists(cyc - GROUP_CELLS)) begin
      own  = ~plan_hist[cyc - GROUP_CELLS];
      kind = tail_plan_e'(tail_turn % 3);
      tail_turn++;
      case (kind)
        OWN_CLAIMED: set = own;
        OWN_ONLY:    set = ~own;
        default:     set = random_set(NUM_PORTS / 2, own) | random_set(NUM_PORTS / 2, ~own);
      endcase
      if (set != plan_last) begin
        kind_hist[cyc] = kind;
        tail_plans[kind]++;
        return set;
      end
    end
    return mixed_set();
  endfunction

  // Own tail banks of the tail-creating writes meeting these claims go
  // first, then the previous tails of the other sources, then rotation
  function automatic logic [NUM_BANKS-1:0] nine_set();
    logic [NUM_BANKS-1:0] set = '0;
    logic [NUM_BANKS-1:0] seen = '0;
    int                   count = 0;
    int                   met = cyc - MATCH_DELAY;
    int                   owns [$];
    int                   tails [$];

    // Previous tail banks, those of tail-creating writes apart
    for (int s = 0; s < NUM_PORTS; s++) begin
      int bank = tail_bank(s);
      if (bank >= 0 && !full_set[bank] && !seen[bank]) begin
        seen[bank] = 1'b1;
        tails.push_back(bank);
      end
    end
    if (cells_at.exists(met)) begin
      for (int i = 0; i < cells_at[met].size(); i++) begin
        int id   = cells_at[met][i] / MAX_TLP_CELLS;
        int k    = cells_at[met][i] % MAX_TLP_CELLS;
        int bank = prior_tail_bank(id, k);
        if (tail_creating(id, k) && bank >= 0 && !full_set[bank]) owns.push_back(bank);
      end
    end
    shuffle_banks(owns);
    shuffle_banks(tails);

    // Claims in order of the list
    owns = {owns, tails};
    foreach (owns[i]) begin
      if (count < nine_claims && !set[owns[i]]) begin
        set[owns[i]] = 1'b1;
        count++;
      end
    end
    for (int i = 0; i < open_banks.size() && count < nine_claims; i++) begin
      int bank = open_banks[(cyc + i) % open_banks.size()];
      if (!set[bank]) begin
        set[bank] = 1'b1;
        count++;
      end
    end
    return set;
  endfunction

  function automatic void plan_reads();
    logic [NUM_BANKS-1:0] set = '0;
    int                   banks [$];
    int                   met = cyc - MATCH_DELAY;

    // Cells driven this cycle
    own_hist[cyc] = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (drive_cycle[s] == cyc) begin
        int id = drive_id[s];
        int k  = drive_index[s];
        cells_at[cyc].push_back(id * MAX_TLP_CELLS + k);
        if (tail_creating(id, k) && k >= 2 * GROUP_CELLS - 1) own_hist[cyc]++;
      end
    end

    case (plan_mode)
      PLAN_MIXED: set = worst_set();
      PLAN_STEER: for (int i = 0; i < open_banks.size(); i++) set[open_banks[i]] = 1'b1;
      PLAN_NINE:  set = nine_set();
      PLAN_WAIT:  set = wait_set(banks);
      default:    for (int e = 0; e < NUM_PORTS; e++) set[(e + cyc) % NUM_BANKS] = 1'b1;
    endcase
    plan_last      = set;
    plan_hist[cyc] = set;
    if (plan_mode != PLAN_WAIT) begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (set[b]) banks.push_back(b);
      end
      shuffle_banks(banks);
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      read_bank[e] = (e < banks.size()) ? banks[e] : -1;
    end

    // Tail-creating writes that meet these claims
    if (cells_at.exists(met)) begin
      int tails = 0;
      for (int i = 0; i < cells_at[met].size(); i++) begin
        int id  = cells_at[met][i] / MAX_TLP_CELLS;
        int k   = cells_at[met][i] % MAX_TLP_CELLS;
        int own = k - GROUP_CELLS;
        if (tail_creating(id, k)) begin
          tails++;
          if (own > 0 && tlps[id].addr_known[own]) begin
            tail_blocked += full_set[cell_bank(id, own)] || set[cell_bank(id, own)];
          end
        end
      end
      tail_writes += tails;
      tail_cycles += (tails == NUM_PORTS && banks.size() == NUM_PORTS);
    end

    if (trace) begin
      string text = "";
      for (int s = 0; s < NUM_PORTS; s++) text = {text, $sformatf(" %0d", tail_bank(s))};
      $display("[%0d] plan: claims %04h, tail banks%s", cyc, set, text);
    end
  endfunction

  // Once every address is known: the eight writes of a cycle took exactly the
  // eight open banks, and where only own tail banks were open each write took
  // its own
  function automatic void check_worst_cycles(int first, int last);
    int checked    = 0;
    int mismatched = 0;
    int reused     = 0;
    int left_own   = 0;
    for (int c = first; c < last; c++) begin
      logic [NUM_BANKS-1:0] written = '0;
      if (!cells_at.exists(c) || cells_at[c].size() != NUM_PORTS ||
          !plan_hist.exists(c + MATCH_DELAY)) continue;
      for (int i = 0; i < NUM_PORTS; i++) begin
        int id = cells_at[c][i] / MAX_TLP_CELLS;
        int k  = cells_at[c][i] % MAX_TLP_CELLS;
        written[cell_bank(id, k)] = 1'b1;
        if (kind_hist.exists(c + MATCH_DELAY) && kind_hist[c + MATCH_DELAY] == OWN_ONLY) begin
          reused++;
          left_own += (cell_bank(id, k) != cell_bank(id, k - GROUP_CELLS));
        end
      end
      checked++;
      mismatched += (written != ~plan_hist[c + MATCH_DELAY]);
    end
    $display("[%0d] %0d cycles of eight writes checked against the open banks, %0d writes with only own tail banks open",
             cyc, checked, reused);
    if (mismatched != 0) begin
      fail($sformatf("%0d cycles: the eight writes did not take the eight unclaimed banks", mismatched));
    end
    if (left_own != 0) begin
      fail($sformatf("%0d tail-creating writes left their own tail bank while every other open bank held a tail",
                     left_own));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Cells by bank
  // --------------------------------------------------------------------------
  // Live cells per bank as far as their addresses are known; returns the
  // number of live cells not known yet
  function automatic int bank_counts(output int count [NUM_BANKS]);
    int unknown = 0;
    for (int b = 0; b < NUM_BANKS; b++) count[b] = 0;
    for (int id = 0; id < n_gen; id++) begin
      if (!tlps[id].released) begin
        for (int k = 0; k < tlps[id].driven; k++) begin
          if (tlps[id].addr_known[k]) begin
            count[cell_bank(id, k)]++;
          end else begin
            unknown++;
          end
        end
      end
    end
    return unknown;
  endfunction

  task automatic wait_known(int limit);
    int count [NUM_BANKS];
    int start = cyc;
    wait_sent(limit);
    while (bank_counts(count) != 0) begin
      wait_cycles(10);
      if (cyc - start > limit) begin
        fail($sformatf("cell addresses not all read within %0d cycles", limit));
        dump_stuck();
        finish_test();
      end
    end
  endtask

  function automatic void print_banks(string phase);
    int    count [NUM_BANKS];
    string text = "";
    void'(bank_counts(count));
    for (int b = 0; b < NUM_BANKS; b++) text = {text, $sformatf(" %0d", count[b])};
    $display("[%0d] %s: live cells by bank%s", cyc, phase, text);
  endfunction

  // Readback, release and drain, then the whole buffer by credits once more
  task automatic drain_and_reload();
    bank_reads   = 1'b0;
    bank_plan    = 1'b0;
    script_mode  = 1'b0;
    releases_run = 1'b1;
    wait_drained(60000);
    void'(credit_mismatches(1'b1));
    full_load(60000);
    if (live_cells != NUM_CELLS) begin
      fail($sformatf("reload placed %0d cells of %0d", live_cells, NUM_CELLS));
    end
    wait_drained(100000);
  endtask

  // ==========================================================================
  // match_worst
  // ==========================================================================
  task automatic test_match_worst();
    int stream = STRESS_CYCLES / MAX_TLP_CELLS + 2;
    int start;

    start_write_track();
    chase_links = 1'b1;
    max_lag     = 0;
    hold_fill(POOL_FILL);

    // Aligned maximum writes, so all eight sources create tails together
    plan_mode  = PLAN_MIXED;
    bank_plan  = 1'b1;
    bank_reads = 1'b1;
    rw_track   = 1'b1;
    stress_on  = 1'b1;
    clear_write_stats();
    script_every(MAX_PAYLOAD_DW, stream);
    start = cyc;
    while (!sources_idle()) begin
      @(posedge clk_i);
      if (cyc - start > 20000) begin
        fail("sources did not finish the stream within 20000 cycles");
        finish_test();
      end
    end
    stress_on = 1'b0;
    rw_track  = 1'b0;
    $display("[%0d] %0d cycles with eight writes and eight reads, longest run %0d, %0d cycles with eight tail-creating writes",
             cyc, rw_cycles, rw_best, tail_cycles);
    report_writes("match_worst");
    print_banks("match_worst");
    if (rw_best < STRESS_CYCLES) begin
      fail($sformatf("longest run of eight writes and eight reads %0d cycles, %0d needed", rw_best,
                     STRESS_CYCLES));
    end
    if (tail_cycles < 3 * (stream - 2)) begin
      fail($sformatf("only %0d cycles had eight tail-creating writes", tail_cycles));
    end

    // Every address read back before any release
    bank_reads = 1'b0;
    bank_plan  = 1'b0;
    wait_bodies(20000);
    check_worst_cycles(start, cyc);
    $display("[%0d] eight tail-creating writes beside own tails: own tail banks all claimed %0d, none claimed %0d, half %0d cycles",
             cyc, tail_plans[OWN_CLAIMED], tail_plans[OWN_ONLY], tail_plans[OWN_HALF]);
    for (int kind = 0; kind < 3; kind++) begin
      if (tail_plans[kind] < stream / 2) begin
        fail($sformatf("%s planned on only %0d cycles", tail_plan_e'(kind), tail_plans[kind]));
      end
    end
    drain_and_reload();
  endtask

  // ==========================================================================
  // banks_nine_full
  // ==========================================================================
  task automatic test_banks_nine_full();
    int count [NUM_BANKS];
    int room;
    int per_source;
    int step = 0;
    int start;

    start_write_track();
    chase_links   = 1'b1;
    waits_allowed = 1'b1;
    wait_limit    = FIFO_CELLS - 1;
    hold_fill(POOL_FILL);

    // Nine banks filled while reads hold the other seven
    full_set = '0;
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (b < FULL_BANKS) full_set[b] = 1'b1;
      else open_banks.push_back(b);
    end
    plan_mode  = PLAN_STEER;
    bank_plan  = 1'b1;
    bank_reads = 1'b1;
    void'(bank_counts(count));
    room = 0;
    for (int b = 0; b < FULL_BANKS; b++) room += BANK_ROWS - count[b];
    per_source = (room - 2 * NUM_PORTS * MAX_TLP_CELLS) / (NUM_PORTS * MAX_TLP_CELLS);
    script_every(MAX_PAYLOAD_DW, per_source);
    wait_known(20000);

    // The last rows one TLP at a time, sized from the known cells
    forever begin
      void'(bank_counts(count));
      room = 0;
      for (int b = 0; b < FULL_BANKS; b++) room += BANK_ROWS - count[b];
      if (room == 0) break;
      script_add(step % NUM_PORTS, 0, int'(CLASS_P),
                 ((room < MAX_TLP_CELLS) ? room : MAX_TLP_CELLS) * LANES, 1);
      src_target[step % NUM_PORTS]++;
      step++;
      wait_known(20000);
    end
    print_banks("nine full");
    void'(bank_counts(count));
    for (int b = 0; b < NUM_BANKS; b++) begin
      if ((count[b] == BANK_ROWS) != full_set[b]) begin
        fail($sformatf("bank %0d holds %0d cells after the fill", b, count[b]));
      end
    end

    // Maximum writes on every source against three claimed open banks,
    // the tail banks first
    script_mode  = 1'b0;
    src_rate     = NINE_RATE;
    void'($value$plusargs("SRC_RATE=%d", src_rate));
    pct_hdr_only = 0;
    pct_internal = 0;
    min_pay      = MAX_PAYLOAD_DW;
    max_pay      = MAX_PAYLOAD_DW;
    plan_mode    = PLAN_NINE;
    stress_on    = 1'b1;
    tail_writes  = 0;
    tail_blocked = 0;
    clear_write_stats();
    for (int s = 0; s < NUM_PORTS; s++) src_target[s] = src_sent[s] + STRESS_CYCLES;
    start = cyc;
    wait_cycles(STRESS_CYCLES);
    for (int s = 0; s < NUM_PORTS; s++) src_target[s] = src_sent[s];
    wait_sent(20000);
    stress_on = 1'b0;
    $display("[%0d] %0d cycles with nine banks full, %0d tail-creating writes, %0d of them with the own tail bank full or claimed",
             cyc, cyc - start, tail_writes, tail_blocked);
    report_writes("banks_nine_full");
    print_banks("banks_nine_full");
    if (tail_blocked < STRESS_CYCLES / 10) begin
      fail($sformatf("only %0d tail-creating writes met their own tail bank full or claimed",
                     tail_blocked));
    end
    drain_and_reload();
  endtask

  // ==========================================================================
  // fill_and_drain
  // ==========================================================================
  task automatic test_fill_and_drain();
    int count [NUM_BANKS];
    int steps   = 0;
    int gap_min = 1000000;
    int gap_max = 0;

    start_write_track();
    chase_links   = 1'b1;
    waits_allowed = 1'b1;
    wait_limit    = FIFO_CELLS - 1;
    hold_fill(POOL_FILL);

    // Whole buffer by credits while eight reads move round the banks
    plan_mode  = PLAN_ROTATE;
    bank_plan  = 1'b1;
    bank_reads = 1'b1;
    stress_on  = 1'b1;
    clear_write_stats();
    full_load(60000, POOL_FILL);
    stress_on  = 1'b0;
    bank_reads = 1'b0;
    bank_plan  = 1'b0;
    report_writes("fill");

    // Read everything once, then count the rows by bank
    hold_min = 1000000;
    hold_max = 1000000;
    wait_sent(20000);
    wait_bodies(40000);
    print_banks("full");
    if (bank_counts(count) != 0) begin
      fail("cells of the full buffer not all known");
    end
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (count[b] != BANK_ROWS) begin
        fail($sformatf("bank %0d holds %0d cells in the full buffer", b, count[b]));
      end
    end

    // One-cell TLPs released one at a time. Each returned row is the only
    // free row, so the write that its credit allows must take it at once.
    for (int id = 0; id < n_gen; id++) tlps[id].ready_cycle = cyc + 1000000;
    script_mode  = 1'b1;
    releases_run = 1'b1;
    wait_limit   = 0;
    stress_on    = 1'b1;
    clear_write_stats();
    for (int step = 0; step < RETURN_STEPS; step++) begin
      int bank = step % NUM_BANKS;
      int id   = NO_TLP;
      int s;
      int returned;
      int freed_at;
      int credit_at;
      int start;
      int fresh;

      for (int i = 0; i < n_gen && id == NO_TLP; i++) begin
        if (tlps[i].cells == 1 && tlps[i].body_done && !tlps[i].released &&
            tlps[i].addr_known[0] && cell_bank(i, 0) == bank) begin
          id = i;
        end
      end
      if (id == NO_TLP) continue;
      s        = tlps[id].src;
      returned = hdr_returned(s);
      start    = cyc;
      tlps[id].ready_cycle = cyc;
      while (!tlps[id].released) begin
        @(posedge clk_i);
        if (cyc - start > 1000) begin
          fail($sformatf("one-cell TLP %0d not released", id));
          finish_test();
        end
      end
      freed_at = cyc;
      while (hdr_returned(s) == returned) begin
        @(posedge clk_i);
        if (cyc - start > 1000) begin
          fail($sformatf("src %0d: no credit returned for TLP %0d", s, id));
          finish_test();
        end
      end
      credit_at = cyc;
      gap_min   = (credit_at - freed_at < gap_min) ? credit_at - freed_at : gap_min;
      gap_max   = (credit_at - freed_at > gap_max) ? credit_at - freed_at : gap_max;

      // The write goes a cycle after the credit, so it reaches the matching
      // at least four cycles after the row came back
      @(posedge clk_i);
      fresh = n_gen;
      script_add(s, int'(tlps[id].desc.vc), int'(tlps[id].desc.cls), int'(tlps[id].desc.pay_dw), 1);
      src_target[s]++;
      wait_sent(1000);
      start = cyc;
      while (!tlps[fresh].addr_known[0]) begin
        @(posedge clk_i);
        if (cyc - start > 1000) begin
          fail($sformatf("cell of TLP %0d not read", fresh));
          finish_test();
        end
      end
      if (cell_bank(fresh, 0) != bank) begin
        fail($sformatf("TLP %0d written to bank %0d, the only free row was in bank %0d", fresh,
                       cell_bank(fresh, 0), bank));
      end
      steps++;
    end
    stress_on = 1'b0;
    $display("[%0d] %0d cells returned one at a time, release to credit %0d to %0d cycles",
             cyc, steps, gap_min, gap_max);
    report_writes("fill_and_drain");
    if (steps < RETURN_STEPS / 2) begin
      fail($sformatf("only %0d one-cell TLPs found to return", steps));
    end

    // Everything back, then the whole buffer again
    for (int id = 0; id < n_gen; id++) tlps[id].ready_cycle = cyc;
    hold_min = 0;
    hold_max = 20;
    drain_and_reload();
  endtask
