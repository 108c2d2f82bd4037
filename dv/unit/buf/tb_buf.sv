// ============================================================================
// tb_buf.sv : shared buffer unit testbench
// ============================================================================

module tb_buf;

  import gsw_pkg::*;
  import gsw_core_pkg::*;
  import gsw_buf_tb_pkg::*;

  localparam int WATCHDOG_MAX  = 400000;
  localparam int ERROR_PRINTS  = 40;
  localparam int DRAIN_SETTLE  = 40;
  localparam int SPARE_ENTRIES = HDR_ENTRIES - total_hdr_credits();

  // --------------------------------------------------------------------------
  // Clock, reset and DUT
  // --------------------------------------------------------------------------
  logic clk_i  = 1'b0;
  logic rst_ni = 1'b0;

  always #1 clk_i = ~clk_i;

  ing_cell_t    [NUM_PORTS-1:0]   ing_cell;
  ing_desc_t    [NUM_PORTS-1:0]   ing_desc;
  ing_end_t     [NUM_PORTS-1:0]   ing_end;
  fc_release_t  [NUM_PORTS-1:0]   fc_release;
  enq_t         [NUM_PORTS-1:0]   enq;
  ing_prog_t    [NUM_PORTS-1:0]   prog;
  ing_fin_t     [NUM_PORTS-1:0]   fin;
  hdr_rd_req_t  [NUM_ENGINES-1:0] hdr_rd;
  logic         [NUM_ENGINES-1:0] hdr_rd_gnt;
  hdr_rd_rsp_t  [NUM_ENGINES-1:0] hdr_rsp;
  cell_req_t    [NUM_ENGINES-1:0] link_rd;
  logic         [NUM_ENGINES-1:0] link_rd_gnt;
  link_rd_rsp_t [NUM_ENGINES-1:0] link_rsp;
  cell_req_t    [NUM_PORTS-1:0]   cell_rd;
  logic         [NUM_PORTS-1:0]   cell_rd_gnt;
  cell_rd_rsp_t [NUM_PORTS-1:0]   cell_rsp;
  free_req_t    [NUM_ENGINES-1:0] free_req;
  discard_req_t [NUM_ENGINES-1:0] discard_req;
  logic         [NUM_ENGINES-1:0] discard_ready;
  logic         [NUM_PORTS-1:0]   write_wait;

  gsw_buf u_dut (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .ing_cell_i      (ing_cell),
    .ing_desc_i      (ing_desc),
    .ing_end_i       (ing_end),
    .fc_release_o    (fc_release),
    .enq_o           (enq),
    .prog_o          (prog),
    .fin_o           (fin),
    .hdr_rd_i        (hdr_rd),
    .hdr_rd_gnt_o    (hdr_rd_gnt),
    .hdr_rd_o        (hdr_rsp),
    .link_rd_i       (link_rd),
    .link_rd_gnt_o   (link_rd_gnt),
    .link_rd_o       (link_rsp),
    .cell_rd_i       (cell_rd),
    .cell_rd_gnt_o   (cell_rd_gnt),
    .cell_rd_o       (cell_rsp),
    .free_i          (free_req),
    .discard_i       (discard_req),
    .discard_ready_o (discard_ready),
    .write_wait_o    (write_wait)
  );

  // --------------------------------------------------------------------------
  // Knobs
  // --------------------------------------------------------------------------
  string test_name;
  bit    trace         = 1'b0;
  int    src_rate      = 100;
  int    src_gap       = 0;
  int    pct_hdr_only  = 20;
  int    min_pay       = 1;
  int    max_pay       = MAX_PAYLOAD_DW;
  int    pct_vc1       = 15;
  int    pct_bad       = 0;
  int    pct_mal       = 0;
  int    pct_abort     = 0;
  int    pct_internal  = 5;
  int    pct_drop      = 0;
  int    max_lag       = 4;
  int    eng_rate      = 100;
  int    hold_min      = 0;
  int    hold_max      = 20;
  bit    adversarial   = 1'b0;
  bit    waits_allowed = 1'b0;
  bit    script_mode   = 1'b0;
  bit    engines_run   = 1'b1;
  bit    releases_run  = 1'b1;
  bit    bank_reads    = 1'b0;
  bit    rate_bodies   = 1'b0;
  bit    rw_track      = 1'b0;

  // --------------------------------------------------------------------------
  // Shared state
  // --------------------------------------------------------------------------
  int       cyc;
  int       errors;
  tlp_rec_t tlps [MAX_TLPS];
  int       n_gen;
  int       n_released;

  // Sources
  int src_cur        [NUM_PORTS];
  int src_pend_end   [NUM_PORTS][$];
  bit src_wait_abort [NUM_PORTS];
  int src_next_start [NUM_PORTS];
  int src_sent       [NUM_PORTS];
  int src_target     [NUM_PORTS];
  int await_enq      [NUM_PORTS][$];
  int await_fin      [NUM_PORTS][$];
  int script_vc      [NUM_PORTS][$];
  int script_cls     [NUM_PORTS][$];
  int script_pay     [NUM_PORTS][$];

  // Credits: partner view, owed by the buffer and returned by it
  int cred_hdr   [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  int cred_data  [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  int owed_hdr   [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  int owed_data  [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  int rel_hdr    [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  int rel_data   [NUM_PORTS][NUM_VCS][NUM_CLASSES];
  int freed_good [NUM_PORTS];
  int freed_data [NUM_PORTS];
  bit over_release_seen;
  bit entry_bound_seen;
  bit pool_bound_seen;

  // Partition drains, cycle by which each has returned its released cells
  int drain_end [NUM_PORTS];

  // Engines
  int        tq          [NUM_ENGINES][$];
  int        hdr_cur     [NUM_ENGINES];
  int        body_q      [NUM_ENGINES][$];
  int        body_cur    [NUM_ENGINES];
  int        link_cur    [NUM_ENGINES];
  int        link_group  [NUM_ENGINES];
  int        cell_cur    [NUM_PORTS];
  int        cell_index  [NUM_PORTS];
  int        rel_list    [NUM_ENGINES][$];
  int        hold_pool   [NUM_PORTS][$];
  int        free_cur    [NUM_ENGINES];

  // Reads granted and not yet answered, by read port and engine
  localparam int READ_HEADER = 0;
  localparam int READ_LINK   = 1;
  localparam int READ_DATA   = 2;
  read_tag_t read_pend [3][NUM_ENGINES][$];
  int        discard_cur [NUM_ENGINES];

  // Held cells by bank, and the bank rotation of the engines
  int bank_id    [NUM_BANKS][$];
  int bank_item  [NUM_BANKS][$];
  int bank_shift;

  // Worst-case tests: bank read by each engine (-1 for none), link chase
  // during those reads, write timing
  bit bank_plan;
  bit chase_links;
  int read_bank [NUM_PORTS];
  bit write_track;

  // Lost reads counted while the free banks are held
  bit wait_watch;

  // Cycles with eight writes and eight reads on distinct banks
  int rw_run;
  int rw_best;
  int rw_cycles;

  // Ownership of cells and entries
  int cell_owner [NUM_CELLS];
  int idx_owner  [NUM_PORTS][HDR_ENTRIES];

  // Statistics
  int live_cells;
  int peak_cells;
  int live_entries      [NUM_PORTS];
  int peak_entries      [NUM_PORTS];
  int n_waits;
  int n_cell_reads;
  int n_cell_refused;
  int n_link_refused;
  int n_hdr_refused;
  int n_rereads;

  // Next values of the DUT inputs
  ing_cell_t    [NUM_PORTS-1:0]   nxt_cell;
  ing_desc_t    [NUM_PORTS-1:0]   nxt_desc;
  ing_end_t     [NUM_PORTS-1:0]   nxt_end;
  hdr_rd_req_t  [NUM_ENGINES-1:0] nxt_hdr;
  cell_req_t    [NUM_ENGINES-1:0] nxt_link;
  cell_req_t    [NUM_PORTS-1:0]   nxt_cell_rd;
  free_req_t    [NUM_ENGINES-1:0] nxt_free;
  discard_req_t [NUM_ENGINES-1:0] nxt_discard;

  // --------------------------------------------------------------------------
  // Reporting
  // --------------------------------------------------------------------------
  function automatic void fail(input string text);
    errors++;
    if (errors <= ERROR_PRINTS) begin
      $error("[%0d] %s", cyc, text);
    end
  endfunction

  `include "gsw_unit_verdict.svh"

  task automatic finish_test();
    $display("stats: tlps %0d released %0d peak_cells %0d cell_reads %0d refused %0d link_refused %0d hdr_refused %0d rereads %0d waits %0d",
             n_gen, n_released, peak_cells, n_cell_reads, n_cell_refused, n_link_refused,
             n_hdr_refused, n_rereads, n_waits);
    report_verdict();
  endtask

  initial begin
    wait (cyc >= WATCHDOG_MAX);
    fail("watchdog expired");
    finish_test();
  end

  // ==========================================================================
  // Traffic generation
  // ==========================================================================
  function automatic bit credit_ok(int s, int vc, int cls, int data);
    if (cred_hdr[s][vc][cls] < 1) begin
      return 1'b0;
    end
    if (!data_infinite(vc, cls) && cred_data[s][vc][cls] < data) begin
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic end_status_e pick_bad();
    case ($urandom_range(2))
      0:       return END_BAD;
      1:       return END_NULLIFIED;
      default: return END_SQUASHED;
    endcase
  endfunction

  function automatic int pick_dest(int s, bit allow_internal);
    int dest;
    if (allow_internal && $urandom_range(99) < pct_internal) begin
      return INTERNAL_DEST;
    end
    dest = $urandom_range(NUM_PORTS - 2);
    if (dest >= s) begin
      dest++;
    end
    return dest;
  endfunction

  function automatic int gen_tlp(int s);
    int          vc;
    int          cls;
    int          pay;
    int          dest;
    int          id;
    int          credits;
    end_status_e status;
    tlp_desc_t   desc;

    if (n_gen >= MAX_TLPS) begin
      return NO_TLP;
    end

    // Shape and credits
    if (script_mode) begin
      if (script_vc[s].size() == 0) begin
        return NO_TLP;
      end
      vc     = script_vc[s][0];
      cls    = script_cls[s][0];
      pay    = script_pay[s][0];
      status = END_GOOD;
      dest   = pick_dest(s, 1'b0);
    end else begin
      vc  = ($urandom_range(99) < pct_vc1) ? 1 : 0;
      cls = $urandom_range(NUM_CLASSES - 1);
      if (min_pay > 1 && cls == int'(CLASS_NP)) begin
        cls = int'(CLASS_P);
      end
      if (cls == int'(CLASS_NP)) begin
        pay = (vc == 1 || $urandom_range(99) < 50 || $urandom_range(99) < pct_hdr_only) ? 0 : 1;
      end else if ($urandom_range(99) < pct_hdr_only) begin
        pay = 0;
      end else begin
        pay = $urandom_range(max_pay, min_pay);
      end
      status = END_GOOD;
      if ($urandom_range(99) < pct_mal) begin
        status = END_MALFORMED;
      end else if ($urandom_range(99) < pct_bad) begin
        status = pick_bad();
      end
      dest = pick_dest(s, 1'b1);
    end
    credits = (pay + 3) / 4;
    if (!credit_ok(s, vc, cls, credits)) begin
      return NO_TLP;
    end
    if (script_mode) begin
      void'(script_vc[s].pop_front());
      void'(script_cls[s].pop_front());
      void'(script_pay[s].pop_front());
    end

    // Descriptor
    desc              = '0;
    desc.dws          = {$urandom, $urandom, $urandom, $urandom, $urandom};
    desc.dest         = dest_id_t'(dest);
    desc.vc           = vc_id_t'(vc);
    desc.egr_vc       = vc_id_t'($urandom_range(1));
    desc.cls          = tlp_class_e'(cls);
    desc.pay_dw       = pay_dw_t'(pay);
    desc.data_credits = tlp_credit_t'(credits);
    desc.inline_data  = (dest == INTERNAL_DEST && pay == 1);
    desc.relaxed      = 1'($urandom_range(1));
    desc.id_ordered   = 1'($urandom_range(1));
    desc.order_id     = 16'($urandom);
    desc.poisoned     = ($urandom_range(99) < 3);

    // Record
    id                     = n_gen;
    n_gen++;
    tlps[id].src           = s;
    tlps[id].engine        = dest;
    tlps[id].desc          = desc;
    tlps[id].cells         = cells_of(desc);
    tlps[id].stop_at       = tlps[id].cells;
    tlps[id].status        = status;
    tlps[id].idx           = -1;
    tlps[id].fin_idx       = -1;
    tlps[id].end_lag       = $urandom_range(max_lag);
    tlps[id].addr_known    = '0;
    tlps[id].addr          = '0;
    if (!script_mode && tlps[id].cells >= 2 && $urandom_range(99) < pct_abort) begin
      tlps[id].stop_at = $urandom_range(tlps[id].cells - 1, 1);
      tlps[id].status  = pick_bad();
      tlps[id].end_lag = $urandom_range(max_lag + 1, 1);
    end
    if (tlps[id].cells > 0) begin
      tlps[id].desc_at = $urandom_range((tlps[id].stop_at < 4) ? tlps[id].stop_at - 1 : 3);
    end
    tlps[id].drop     = (dest == INTERNAL_DEST && tlps[id].cells > 0) ||
                        (!script_mode && $urandom_range(99) < pct_drop);
    tlps[id].use_free = credited(tlps[id].status) || 1'($urandom_range(1));

    // A failed copy holds its credits until it is dropped, as its replay
    // would, so the buffer never holds more than the credits allow.
    cred_hdr[s][vc][cls]--;
    if (!data_infinite(vc, cls)) begin
      cred_data[s][vc][cls] -= credits;
    end
    return id;
  endfunction

  // ==========================================================================
  // Source drivers
  // ==========================================================================
  function automatic bit aborted(int id);
    return tlps[id].stop_at < tlps[id].cells;
  endfunction

  function automatic void emit_end(int s, int id);
    int vc  = int'(tlps[id].desc.vc);
    int cls = int'(tlps[id].desc.cls);
    nxt_end[s].valid  = 1'b1;
    nxt_end[s].status = tlps[id].status;
    tlps[id].end_sent  = 1'b1;
    tlps[id].end_cycle = cyc;
    await_fin[s].push_back(id);
    if (credited(tlps[id].status)) begin
      owed_hdr[s][vc][cls]++;
      if (!data_infinite(vc, cls)) begin
        owed_data[s][vc][cls] += int'(tlps[id].desc.data_credits);
      end
    end
    if (aborted(id)) begin
      src_wait_abort[s] = 1'b0;
    end
    if (trace) begin
      $display("[%0d] end src %0d TLP %0d %s vc %0d class %0d credits %0d cells %0d/%0d", cyc, s, id,
               tlps[id].status.name(), vc, cls, tlps[id].desc.data_credits, tlps[id].stop_at, tlps[id].cells);
    end
  endfunction

  function automatic void source_step(int s);
    int id;
    int pend;
    int k;
    bit desc_now = 1'b0;
    bit end_done = 1'b0;

    nxt_cell[s] = '0;
    nxt_desc[s] = '0;
    nxt_end[s]  = '0;

    // Start a TLP
    if (src_cur[s] == NO_TLP && !src_wait_abort[s] && cyc >= src_next_start[s] &&
        src_sent[s] < src_target[s]) begin
      id = gen_tlp(s);
      if (id != NO_TLP) begin
        src_cur[s] = id;
        src_sent[s]++;
        src_next_start[s] = cyc + src_gap;
      end
    end

    // One cell, or a header-only descriptor
    id = src_cur[s];
    if (id != NO_TLP) begin
      if (tlps[id].cells == 0) begin
        desc_now = 1'b1;
      end else if ($urandom_range(99) < src_rate && write_allowed(s)) begin
        k = tlps[id].driven;
        nxt_cell[s].valid = 1'b1;
        nxt_cell[s].first = (k == 0);
        nxt_cell[s].last  = (k == tlps[id].cells - 1);
        nxt_cell[s].data  = cell_data(id, k, int'(tlps[id].desc.pay_dw));
        desc_now = (k == tlps[id].desc_at);
        if (write_track) begin
          note_drive(s, id, k);
        end
        tlps[id].driven++;
        tlps[id].last_cell_cycle = cyc;
        live_cells++;
        if (live_cells > peak_cells) begin
          peak_cells = live_cells;
        end
      end
    end

    // A pending end goes when due, and at the latest with the next descriptor
    if (src_pend_end[s].size() > 0) begin
      pend = src_pend_end[s][0];
      if (desc_now || cyc >= tlps[pend].end_cycle) begin
        emit_end(s, pend);
        void'(src_pend_end[s].pop_front());
        end_done = 1'b1;
      end
    end

    if (desc_now) begin
      nxt_desc[s].valid = 1'b1;
      nxt_desc[s].desc  = tlps[id].desc;
      tlps[id].desc_sent = 1'b1;
      await_enq[s].push_back(id);
      live_entries[s]++;
      if (live_entries[s] > peak_entries[s]) begin
        peak_entries[s] = live_entries[s];
      end
    end

    // TLP fully driven
    if (id != NO_TLP && tlps[id].desc_sent && tlps[id].driven == tlps[id].stop_at) begin
      src_cur[s] = NO_TLP;
      tlps[id].end_cycle = cyc + tlps[id].end_lag;
      if (aborted(id)) begin
        src_wait_abort[s] = 1'b1;
        src_pend_end[s].push_back(id);
      end else if (!end_done && tlps[id].end_lag == 0) begin
        emit_end(s, id);
      end else begin
        src_pend_end[s].push_back(id);
      end
    end

    if (trace && (nxt_cell[s].valid || nxt_desc[s].valid || nxt_end[s].valid)) begin
      $display("[%0d] src %0d drive: cell %0b%s desc %0b end %0b %s (TLP %0d cells %0d)", cyc, s,
               nxt_cell[s].valid, nxt_cell[s].last ? "L" : "", nxt_desc[s].valid, nxt_end[s].valid,
               nxt_end[s].status.name(), id, (id == NO_TLP) ? 0 : tlps[id].cells);
    end
  endfunction

  // ==========================================================================
  // Engines
  // ==========================================================================
  function automatic bit cells_ready(int id, int need);
    int s = tlps[id].src;
    if (need > tlps[id].driven) begin
      return 1'b0;
    end
    if (prog[s].active && int'(prog[s].idx) == tlps[id].idx) begin
      return int'(prog[s].cells_written) >= need;
    end
    return tlps[id].last_cell_cycle + 1 < cyc;
  endfunction

  function automatic void push_release(int e, int id);
    tlps[id].ready_cycle = cyc + $urandom_range(hold_max, hold_min);
    rel_list[e].push_back(id);
    if (e < NUM_PORTS && tlps[id].cells > 0 && tlps[id].next_cell == tlps[id].cells) begin
      hold_pool[e].push_back(id);
    end
  endfunction

  function automatic void learn_cell(int id, int k, logic [CELL_ADDR_W-1:0] addr);
    int a = int'(addr);
    if (tlps[id].addr_known[k]) begin
      if (tlps[id].addr[k] != addr) begin
        fail($sformatf("TLP %0d cell %0d listed at %0h and at %0h", id, k, tlps[id].addr[k], addr));
      end
      return;
    end
    if (cell_owner[a] != NO_TLP && cell_owner[a] != id) begin
      fail($sformatf("cell %0h of TLP %0d (src %0d idx %0d) is also cell of live TLP %0d (src %0d idx %0d)",
                     a, id, tlps[id].src, tlps[id].idx, cell_owner[a], tlps[cell_owner[a]].src,
                     tlps[cell_owner[a]].idx));
    end
    cell_owner[a]          = id;
    tlps[id].addr[k]       = addr;
    tlps[id].addr_known[k] = 1'b1;
  endfunction

  function automatic void release_done(int id, bit discarded);
    int s = tlps[id].src;
    int listed;
    tlps[id].released = 1'b1;
    for (int k = 0; k < MAX_TLP_CELLS; k++) begin
      if (tlps[id].addr_known[k] && cell_owner[int'(tlps[id].addr[k])] == id) begin
        cell_owner[int'(tlps[id].addr[k])] = NO_TLP;
      end
    end
    idx_owner[s][tlps[id].idx] = NO_TLP;
    live_entries[s]--;
    live_cells -= tlps[id].driven;
    n_released++;
    if (credited(tlps[id].status)) begin
      freed_good[s]++;
      freed_data[s] += int'(tlps[id].desc.data_credits);
    end else begin
      cred_hdr[s][tlps[id].desc.vc][tlps[id].desc.cls]++;
      if (!data_infinite(int'(tlps[id].desc.vc), int'(tlps[id].desc.cls))) begin
        cred_data[s][tlps[id].desc.vc][tlps[id].desc.cls] += int'(tlps[id].desc.data_credits);
      end
    end

    // The partition returns one listed cell a cycle, or spends one cycle on a
    // TLP without cells, and a discard takes its record port for one more.
    listed = tlps[id].driven + (aborted(id) ? 1 : 0);
    drain_end[s] = ((drain_end[s] > cyc) ? drain_end[s] : cyc) + ((listed > 0) ? listed : 1) +
                   (discarded ? 1 : 0);

    if (trace) begin
      $display("[%0d] released TLP %0d src %0d idx %0d, drain ends by %0d", cyc, id, s, tlps[id].idx,
               drain_end[s]);
    end
  endfunction

  function automatic void drop_hold(int e, int id);
    if (e >= NUM_PORTS) begin
      return;
    end
    for (int i = 0; i < hold_pool[e].size(); i++) begin
      if (hold_pool[e][i] == id) begin
        hold_pool[e].delete(i);
        return;
      end
    end
  endfunction

  function automatic void engine_step(int e, ref logic [NUM_BANKS-1:0] claimed);
    int id;
    int k;
    int g;

    nxt_hdr[e]     = '0;
    nxt_link[e]    = '0;
    nxt_free[e]    = '0;
    nxt_discard[e] = '0;
    if (e < NUM_PORTS) begin
      nxt_cell_rd[e] = '0;
    end

    // Header reads
    if (hdr_cur[e] == NO_TLP && engines_run && tq[e].size() > 0) begin
      hdr_cur[e] = tq[e].pop_front();
    end
    if (hdr_cur[e] != NO_TLP) begin
      nxt_hdr[e].valid = 1'b1;
      nxt_hdr[e].src   = port_id_t'(tlps[hdr_cur[e]].src);
      nxt_hdr[e].idx   = hdr_idx_t'(tlps[hdr_cur[e]].idx);
    end

    // Body: link chase and data reads of one TLP at a time
    if (e < NUM_PORTS) begin
      if (body_cur[e] == NO_TLP && body_q[e].size() > 0 && (!bank_reads || rate_bodies)) begin
        body_cur[e] = body_q[e].pop_front();
      end
      id = body_cur[e];
      if (id != NO_TLP && (!bank_reads || rate_bodies)) begin
        if (tlps[id].fin_seen && aborted(id)) begin
          if (tlps[id].reads_pending == 0) begin
            tlps[id].body_done = 1'b1;
            body_cur[e] = NO_TLP;
            push_release(e, id);
          end
        end else if (engines_run) begin
          if (link_cur[e] == NO_TLP) begin
            g = tlps[id].next_link;
            if (GROUP_CELLS * (g + 1) < tlps[id].cells &&
                tlps[id].addr_known[GROUP_CELLS * g + GROUP_CELLS - 1] &&
                cells_ready(id, (GROUP_CELLS * (g + 2) < tlps[id].cells) ?
                                GROUP_CELLS * (g + 2) : tlps[id].cells)) begin
              link_cur[e]   = id;
              link_group[e] = g;
              tlps[id].next_link++;
              tlps[id].reads_pending++;
            end
          end
          if (cell_cur[e] == NO_TLP && $urandom_range(99) < eng_rate && data_room(e)) begin
            k = tlps[id].next_cell;
            if (k < tlps[id].cells && tlps[id].addr_known[k] && cells_ready(id, k + 1) &&
                bank_open(e, tlps[id].addr[k][CELL_ADDR_W-1 -: BANK_W], claimed)) begin
              cell_cur[e]   = id;
              cell_index[e] = k;
              tlps[id].next_cell++;
              tlps[id].reads_pending++;
            end
          end
          if (tlps[id].next_cell == tlps[id].cells && tlps[id].reads_pending == 0) begin
            tlps[id].body_done = 1'b1;
            body_cur[e] = NO_TLP;
            push_release(e, id);
          end
        end
      end

      // Re-read a held cell in a bank that no lower engine claims this cycle
      if (adversarial && engines_run && cell_cur[e] == NO_TLP && hold_pool[e].size() > 0) begin
        for (int tries = 0; tries < 4; tries++) begin
          int pick = hold_pool[e][$urandom_range(hold_pool[e].size() - 1)];
          int cell_num = $urandom_range(tlps[pick].cells - 1);
          if (cyc + 2 * BUF_RD_LATENCY < tlps[pick].ready_cycle &&
              !claimed[tlps[pick].addr[cell_num][CELL_ADDR_W-1 -: BANK_W]]) begin
            cell_cur[e]   = pick;
            cell_index[e] = cell_num;
            tlps[pick].reads_pending++;
            n_rereads++;
            break;
          end
        end
      end

      // Links of queued TLPs are still chased while the data port re-reads
      if (bank_reads && chase_links && engines_run && link_cur[e] == NO_TLP) begin
        chase_queued(e);
      end

      // Re-read a held cell in the bank given to this engine, so the eight
      // engines read eight distinct banks
      if (bank_reads && cell_cur[e] == NO_TLP && data_room(e)) begin
        int bank = bank_plan ? read_bank[e] : (e + bank_shift) % NUM_BANKS;
        if (rate_bodies) bank = open_free_bank(e, claimed);
        if (bank >= 0) begin
          int pick = $urandom_range(bank_id[bank].size() - 1);
          cell_cur[e]   = bank_id[bank][pick];
          cell_index[e] = bank_item[bank][pick];
          tlps[cell_cur[e]].reads_pending++;
          n_rereads++;
        end
      end

      if (link_cur[e] != NO_TLP) begin
        nxt_link[e].valid = 1'b1;
        nxt_link[e].addr  = tlps[link_cur[e]].addr[GROUP_CELLS * link_group[e] + GROUP_CELLS - 1];
      end
      if (cell_cur[e] != NO_TLP) begin
        nxt_cell_rd[e].valid = 1'b1;
        nxt_cell_rd[e].addr  = tlps[cell_cur[e]].addr[cell_index[e]];
        claimed[nxt_cell_rd[e].addr.bank] = 1'b1;
      end
    end

    // Free or discard, one a cycle
    if (discard_cur[e] != NO_TLP) begin
      nxt_discard[e].valid = 1'b1;
      nxt_discard[e].src   = port_id_t'(tlps[discard_cur[e]].src);
      nxt_discard[e].idx   = hdr_idx_t'(tlps[discard_cur[e]].idx);
    end else if (releases_run) begin
      for (int i = 0; i < rel_list[e].size(); i++) begin
        id = rel_list[e][i];
        if (tlps[id].fin_seen && cyc >= tlps[id].ready_cycle && tlps[id].reads_pending == 0 &&
            !(e < NUM_PORTS && cell_cur[e] == id)) begin
          rel_list[e].delete(i);
          drop_hold(e, id);
          if (tlps[id].use_free && !tlps[id].drop && !aborted(id) &&
              tlps[id].next_cell == tlps[id].cells) begin
            free_cur[e]          = id;
            nxt_free[e].valid    = 1'b1;
            nxt_free[e].src      = port_id_t'(tlps[id].src);
            nxt_free[e].idx      = hdr_idx_t'(tlps[id].idx);
            for (int c = 0; c < tlps[id].cells; c++) begin
              nxt_free[e].cell_valid[c] = 1'b1;
              nxt_free[e].cells[c]      = tlps[id].addr[c];
            end
          end else begin
            discard_cur[e]       = id;
            nxt_discard[e].valid = 1'b1;
            nxt_discard[e].src   = port_id_t'(tlps[id].src);
            nxt_discard[e].idx   = hdr_idx_t'(tlps[id].idx);
          end
          break;
        end
      end
    end
  endfunction

  // ==========================================================================
  // Observation of the DUT outputs of the cycle just ended
  // ==========================================================================
  function automatic void check_hdr_rsp(int id, hdr_rd_rsp_t rsp);
    int group_cells;
    if (rsp.desc !== tlps[id].desc) begin
      fail($sformatf("TLP %0d src %0d idx %0d: header read returned a different descriptor",
                     id, tlps[id].src, tlps[id].idx));
    end
    group_cells = (tlps[id].stop_at < GROUP_CELLS) ? tlps[id].stop_at : GROUP_CELLS;
    for (int k = 0; k < group_cells; k++) begin
      learn_cell(id, k, rsp.group0[k]);
    end
    tlps[id].hdr_done = 1'b1;
    if (tlps[id].engine < NUM_PORTS && tlps[id].cells > 0 && !tlps[id].drop) begin
      body_q[tlps[id].engine].push_back(id);
    end else begin
      push_release(tlps[id].engine, id);
    end
  endfunction

  function automatic void check_end_idx(int s, int id);
    if (tlps[id].fin_idx != tlps[id].idx) begin
      fail($sformatf("src %0d TLP %0d: finished as idx %0d, enqueued as idx %0d",
                     s, id, tlps[id].fin_idx, tlps[id].idx));
    end
  endfunction

  function automatic void observe_source(int s);
    int id;

    // New entry
    if (enq[s].valid) begin
      if (await_enq[s].size() == 0) begin
        fail($sformatf("src %0d: entry %0d enqueued with no descriptor outstanding", s, enq[s].idx));
      end else begin
        id = await_enq[s].pop_front();
        if (enq[s].desc !== tlps[id].desc) begin
          fail($sformatf("src %0d TLP %0d: enqueued descriptor differs from the one written (xor %0h)",
                         s, id, enq[s].desc ^ tlps[id].desc));
        end
        if (idx_owner[s][enq[s].idx] != NO_TLP) begin
          fail($sformatf("src %0d: entry %0d given to TLP %0d while TLP %0d holds it",
                         s, enq[s].idx, id, idx_owner[s][enq[s].idx]));
        end
        idx_owner[s][enq[s].idx] = id;
        tlps[id].idx      = int'(enq[s].idx);
        tlps[id].enq_seen = 1'b1;
        if (tlps[id].fin_seen) begin
          check_end_idx(s, id);
        end
        tq[tlps[id].engine].push_back(id);
        if (trace) begin
          $display("[%0d] enq src %0d idx %0d TLP %0d cells %0d", cyc, s, tlps[id].idx, id, tlps[id].cells);
        end
      end
    end

    // End status
    if (fin[s].valid) begin
      if (await_fin[s].size() == 0) begin
        fail($sformatf("src %0d: end reported for idx %0d with no end outstanding", s, fin[s].idx));
      end else begin
        id = await_fin[s].pop_front();
        if (fin[s].status !== tlps[id].status) begin
          fail($sformatf("src %0d TLP %0d: end status %s, driven %s", s, id,
                         fin[s].status.name(), tlps[id].status.name()));
        end
        tlps[id].fin_idx  = int'(fin[s].idx);
        tlps[id].fin_seen = 1'b1;
        if (tlps[id].enq_seen) begin
          check_end_idx(s, id);
        end
      end
    end

    // Progress never runs ahead of the cells driven
    if (prog[s].active) begin
      id = idx_owner[s][prog[s].idx];
      if (id != NO_TLP && tlps[id].cells > 0 &&
          int'(prog[s].cells_written) > tlps[id].driven + (aborted(id) ? 1 : 0)) begin
        fail($sformatf("src %0d idx %0d: progress shows %0d cells, %0d driven",
                       s, prog[s].idx, prog[s].cells_written, tlps[id].driven));
      end
    end

    // Credit returns
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        int h = int'(fc_release[s].hdr[v][c]);
        int d = int'(fc_release[s].data[v][c]);
        if (h != 0 || d != 0) begin
          rel_hdr[s][v][c]   += h;
          rel_data[s][v][c]  += d;
          cred_hdr[s][v][c]  += h;
          cred_data[s][v][c] += d;
          if (trace) begin
            $display("[%0d] release src %0d vc %0d class %0d hdr %0d data %0d", cyc, s, v, c, h, d);
          end
        end
        if ((rel_hdr[s][v][c] > owed_hdr[s][v][c] || rel_data[s][v][c] > owed_data[s][v][c]) &&
            !over_release_seen) begin
          over_release_seen = 1'b1;
          fail($sformatf("src %0d vc %0d class %0d: released %0d/%0d credits, only %0d/%0d owed",
                         s, v, c, rel_hdr[s][v][c], rel_data[s][v][c],
                         owed_hdr[s][v][c], owed_data[s][v][c]));
        end
      end
    end

    // Write waits: a write may only wait once most banks are full, taken here
    // as more than seven eighths of the cells live
    if (write_wait[s]) begin
      n_waits++;
      if (!waits_allowed && live_cells <= (NUM_CELLS * 7) / 8) begin
        fail($sformatf("src %0d: write waited with %0d cells live", s, live_cells));
      end
    end
  endfunction

  // Early header credits never exceed the spare entries of the partition, and
  // early data credits never exceed what the shared pool can hold.
  function automatic void check_backing();
    int pool_credits = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      int hdr_sum  = 0;
      int data_sum = 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          hdr_sum  += rel_hdr[s][v][c];
          data_sum += rel_data[s][v][c];
        end
      end
      if (hdr_sum > HDR_ENTRIES - total_hdr_credits() + freed_good[s] && !entry_bound_seen) begin
        entry_bound_seen = 1'b1;
        fail($sformatf("src %0d: %0d header credits returned with %0d credited TLPs freed, more than the partition backs",
                       s, hdr_sum, freed_good[s]));
      end
      if (data_sum > freed_data[s]) begin
        pool_credits += data_sum - freed_data[s];
      end
    end
    if (pool_credits > 2 * SHARED_CELLS && !pool_bound_seen) begin
      pool_bound_seen = 1'b1;
      fail($sformatf("%0d data credits returned for TLPs still held, beyond the shared pool", pool_credits));
    end
  endfunction

  // A read granted BUF_RD_LATENCY cycles earlier is answered in this cycle.
  // An overdue read leaves its queue, and the TLP's count of reads in
  // flight where that count includes it.
  function automatic void expire_read(input int port, input int e, input string port_name,
                                      input bit counted);
    if (read_pend[port][e].size() > 0 && read_pend[port][e][0].due < cyc) begin
      fail($sformatf("engine %0d: %s response missing for TLP %0d", e, port_name,
                     read_pend[port][e][0].id));
      if (counted) tlps[read_pend[port][e][0].id].reads_pending--;
      void'(read_pend[port][e].pop_front());
    end
  endfunction

  // A granted read waits for its response, and the TLP leaves the engine.
  // Returns 1 for a refused request.
  function automatic bit request_read(input int port, input int e, input string port_name,
                                      input logic valid, input logic granted, input int item,
                                      inout int id);
    if (granted && !valid) begin
      fail($sformatf("engine %0d: %s grant without request", e, port_name));
    end
    if (valid) begin
      if (granted) begin
        read_pend[port][e].push_back('{due: cyc + BUF_RD_LATENCY, id: id, item: item});
        id = NO_TLP;
      end else begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit take_response(input int port, input int e, input string port_name,
                                       output read_tag_t tag);
    if (read_pend[port][e].size() == 0 || read_pend[port][e][0].due != cyc) begin
      fail($sformatf("engine %0d: %s response without a read granted %0d cycles before", e,
                     port_name, BUF_RD_LATENCY));
      return 1'b0;
    end
    tag = read_pend[port][e].pop_front();
    return 1'b1;
  endfunction

  function automatic void observe_engine(int e);
    read_tag_t tag;

    // Header port
    n_hdr_refused += request_read(READ_HEADER, e, "header", hdr_rd[e].valid, hdr_rd_gnt[e], 0,
                                  hdr_cur[e]);
    expire_read(READ_HEADER, e, "header", 1'b0);
    if (hdr_rsp[e].valid && take_response(READ_HEADER, e, "header", tag)) begin
      check_hdr_rsp(tag.id, hdr_rsp[e]);
    end

    // Link port
    n_link_refused += request_read(READ_LINK, e, "link", link_rd[e].valid, link_rd_gnt[e],
                                   link_group[e], link_cur[e]);
    expire_read(READ_LINK, e, "link", 1'b1);
    if (link_rsp[e].valid && take_response(READ_LINK, e, "link", tag)) begin
      for (int j = 0; j < GROUP_CELLS; j++) begin
        int k = GROUP_CELLS * (tag.item + 1) + j;
        if (k < tlps[tag.id].stop_at) begin
          learn_cell(tag.id, k, link_rsp[e].next[j]);
        end
      end
      tlps[tag.id].reads_pending--;
    end

    // Data port
    if (e < NUM_PORTS) begin
      n_cell_reads += cell_rd[e].valid;
      if (request_read(READ_DATA, e, "data", cell_rd[e].valid, cell_rd_gnt[e], cell_index[e],
                       cell_cur[e])) begin
        n_cell_refused++;
        if (bank_reads && !waits_allowed) begin
          fail($sformatf("engine %0d: read of bank %0d refused while eight distinct banks are read",
                         e, cell_rd[e].addr.bank));
        end
      end
      expire_read(READ_DATA, e, "data", 1'b1);
      if (cell_rsp[e].valid && take_response(READ_DATA, e, "data", tag)) begin
        int bad;
        bad = bad_lanes(cell_rsp[e].data, tag.id, tag.item, int'(tlps[tag.id].desc.pay_dw));
        if (bad != 0) begin
          fail($sformatf("engine %0d: TLP %0d src %0d idx %0d cell %0d at %0h: %0d lanes wrong",
                         e, tag.id, tlps[tag.id].src, tlps[tag.id].idx, tag.item,
                         tlps[tag.id].addr[tag.item], bad));
        end
        tlps[tag.id].reads_pending--;
      end
    end

    // Release handshakes
    if (free_req[e].valid) begin
      release_done(free_cur[e], 1'b0);
      free_cur[e] = NO_TLP;
    end
    if (discard_req[e].valid && discard_ready[e]) begin
      release_done(discard_cur[e], 1'b1);
      discard_cur[e] = NO_TLP;
    end
  endfunction

  function automatic void rw_tally();
    logic [NUM_BANKS-1:0] banks = '0;
    int                   writes = 0;
    int                   reads = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      writes += nxt_cell[s].valid;
    end
    for (int e = 0; e < NUM_PORTS; e++) begin
      if (nxt_cell_rd[e].valid && !banks[nxt_cell_rd[e].addr.bank]) begin
        banks[nxt_cell_rd[e].addr.bank] = 1'b1;
        reads++;
      end
    end
    if (writes == NUM_PORTS && reads == NUM_PORTS) begin
      rw_run++;
      rw_cycles++;
      if (rw_run > rw_best) begin
        rw_best = rw_run;
      end
    end else begin
      rw_run = 0;
    end
  endfunction

  // ==========================================================================
  // Cycle loop
  // ==========================================================================
  always @(posedge clk_i) begin
    logic [NUM_BANKS-1:0] claimed;
    if (!rst_ni) begin
      ing_cell    <= '0;
      ing_desc    <= '0;
      ing_end     <= '0;
      hdr_rd      <= '0;
      link_rd     <= '0;
      cell_rd     <= '0;
      free_req    <= '0;
      discard_req <= '0;
    end else begin
      cyc++;
      for (int s = 0; s < NUM_PORTS; s++) begin
        observe_source(s);
        if (write_track) begin
          observe_writes(s);
        end
      end
      for (int e = 0; e < NUM_ENGINES; e++) begin
        observe_engine(e);
      end
      if (wait_watch) begin
        observe_read_wait();
      end
      check_backing();

      for (int s = 0; s < NUM_PORTS; s++) begin
        source_step(s);
      end
      if (bank_plan) begin
        plan_reads();
      end
      claimed = '0;
      for (int e = 0; e < NUM_ENGINES; e++) begin
        engine_step(e, claimed);
      end
      if (rw_track) begin
        rw_tally();
      end

      ing_cell    <= nxt_cell;
      ing_desc    <= nxt_desc;
      ing_end     <= nxt_end;
      hdr_rd      <= nxt_hdr;
      link_rd     <= nxt_link;
      cell_rd     <= nxt_cell_rd;
      free_req    <= nxt_free;
      discard_req <= nxt_discard;
    end
  end

  // ==========================================================================
  // Phase control
  // ==========================================================================
  function automatic bit sources_idle();
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (src_sent[s] < src_target[s] || src_cur[s] != NO_TLP || src_pend_end[s].size() > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic bit all_seen();
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (await_enq[s].size() > 0 || await_fin[s].size() > 0) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Knob overrides from the command line, applied over the test's own values
  task automatic apply_overrides();
    void'($value$plusargs("SRC_RATE=%d", src_rate));
    void'($value$plusargs("SRC_GAP=%d", src_gap));
    void'($value$plusargs("HDR_ONLY=%d", pct_hdr_only));
    void'($value$plusargs("MIN_PAY=%d", min_pay));
    void'($value$plusargs("MAX_PAY=%d", max_pay));
    void'($value$plusargs("VC1=%d", pct_vc1));
    void'($value$plusargs("BAD=%d", pct_bad));
    void'($value$plusargs("MAL=%d", pct_mal));
    void'($value$plusargs("ABORT=%d", pct_abort));
    void'($value$plusargs("INTERNAL=%d", pct_internal));
    void'($value$plusargs("DROP=%d", pct_drop));
    void'($value$plusargs("MAX_LAG=%d", max_lag));
    void'($value$plusargs("ENG_RATE=%d", eng_rate));
    void'($value$plusargs("HOLD_MIN=%d", hold_min));
    void'($value$plusargs("HOLD_MAX=%d", hold_max));
  endtask

  task automatic run_sources(int count);
    int override;
    apply_overrides();
    if ($value$plusargs("TLPS=%d", override)) begin
      count = override;
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      src_target[s] = src_sent[s] + count;
    end
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(posedge clk_i);
  endtask

  // Sources that run out of credits stop here, with their targets cut back
  task automatic wait_sent(int limit, bit stop_on_credit = 1'b0);
    int start = cyc;
    int quiet = 0;
    int last_gen = n_gen;
    while (!(sources_idle() && all_seen())) begin
      @(posedge clk_i);
      if (n_gen != last_gen) begin
        last_gen = n_gen;
        quiet    = 0;
      end else begin
        quiet++;
      end
      if (stop_on_credit && quiet > 300) begin
        for (int s = 0; s < NUM_PORTS; s++) begin
          if (src_cur[s] == NO_TLP) begin
            src_target[s] = src_sent[s];
          end
        end
      end
      if (cyc - start > limit) begin
        give_up("traffic not accepted", limit);
      end
    end
  endtask

  function automatic void dump_stuck();
    int shown = 0;
    for (int id = 0; id < n_gen && shown < 12; id++) begin
      if (!tlps[id].released) begin
        shown++;
        $display("stuck TLP %0d: src %0d engine %0d idx %0d cells %0d/%0d driven %0d desc %0b end %0b enq %0b fin %0b hdr %0b body %0b next_cell %0d next_link %0d pending %0d",
                 id, tlps[id].src, tlps[id].engine, tlps[id].idx, tlps[id].stop_at, tlps[id].cells,
                 tlps[id].driven, tlps[id].desc_sent, tlps[id].end_sent, tlps[id].enq_seen,
                 tlps[id].fin_seen, tlps[id].hdr_done, tlps[id].body_done, tlps[id].next_cell,
                 tlps[id].next_link, tlps[id].reads_pending);
      end
    end
  endfunction

  task automatic give_up(string what, int limit);
    fail($sformatf("%s within %0d cycles (%0d of %0d TLPs released)", what, limit, n_released,
                   n_gen));
    dump_stuck();
    finish_test();
  endtask

  task automatic wait_drained(int limit);
    int start = cyc;
    int last_drain;
    wait_sent(limit);
    while (n_released != n_gen) begin
      @(posedge clk_i);
      if (cyc - start > limit) begin
        give_up("buffer not drained", limit);
      end
    end

    // Credits still owed come back only as their partition's drain reaches
    // them, which can be hundreds of cycles after the last release.
    last_drain = cyc;
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (drain_end[s] > last_drain) begin
        last_drain = drain_end[s];
      end
    end
    wait_cycles(last_drain - cyc + DRAIN_SETTLE);
  endtask

  function automatic int credit_mismatches(bit report);
    int count = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          if (rel_hdr[s][v][c] != owed_hdr[s][v][c] || rel_data[s][v][c] != owed_data[s][v][c]) begin
            count++;
            if (report) begin
              fail($sformatf("src %0d vc %0d class %0d: returned %0d hdr %0d data, owed %0d hdr %0d data",
                             s, v, c, rel_hdr[s][v][c], rel_data[s][v][c],
                             owed_hdr[s][v][c], owed_data[s][v][c]));
            end
          end
        end
      end
    end
    return count;
  endfunction

  task automatic final_checks();
    void'(credit_mismatches(1'b1));
    for (int s = 0; s < NUM_PORTS; s++) begin
      if (live_entries[s] != 0) begin
        fail($sformatf("src %0d: %0d entries still live", s, live_entries[s]));
      end
    end
    if (live_cells != 0) begin
      fail($sformatf("%0d cells still live", live_cells));
    end
  endtask

  function automatic void expect_returned(int s, int v, int c, int hdr, int data);
    if (rel_hdr[s][v][c] != hdr || rel_data[s][v][c] != data) begin
      fail($sformatf("src %0d vc %0d class %0d: returned %0d hdr %0d data, expected %0d hdr %0d data",
                     s, v, c, rel_hdr[s][v][c], rel_data[s][v][c], hdr, data));
    end
  endfunction

  function automatic int hdr_returned(int s);
    int sum = 0;
    for (int v = 0; v < NUM_VCS; v++) begin
      for (int c = 0; c < NUM_CLASSES; c++) begin
        sum += rel_hdr[s][v][c];
      end
    end
    return sum;
  endfunction

  function automatic void script_add(int s, int vc, int cls, int pay, int count);
    for (int i = 0; i < count; i++) begin
      script_vc[s].push_back(vc);
      script_cls[s].push_back(cls);
      script_pay[s].push_back(pay);
    end
  endfunction

  // The same posted writes queued on every source
  function automatic void script_every(int pay, int count);
    for (int s = 0; s < NUM_PORTS; s++) begin
      script_add(s, 0, int'(CLASS_P), pay, count);
      src_target[s] = src_sent[s] + count;
    end
  endfunction

  function automatic void script_shuffle(int s);
    for (int i = script_vc[s].size() - 1; i > 0; i--) begin
      int j   = $urandom_range(i);
      int vc  = script_vc[s][i];
      int cls = script_cls[s][i];
      int pay = script_pay[s][i];
      script_vc[s][i]  = script_vc[s][j];
      script_cls[s][i] = script_cls[s][j];
      script_pay[s][i] = script_pay[s][j];
      script_vc[s][j]  = vc;
      script_cls[s][j] = cls;
      script_pay[s][j] = pay;
    end
  endfunction

  function automatic int script_left();
    int sum = 0;
    for (int s = 0; s < NUM_PORTS; s++) begin
      sum += script_vc[s].size();
    end
    return sum;
  endfunction

  // ==========================================================================
  // Test phases
  // ==========================================================================

  // Whole buffer by credits alone: 32 maximum writes per source fill the
  // shared pool, then a mix of odd data credits fills every reserve. TLP
  // starts are spaced by four cycles to keep clear of the descriptor burst
  // failure that desc_burst covers. Maximum writes already held in the pool
  // (pool_held per source) count against the 32.
  task automatic full_load(int limit, int pool_held = 0);
    int pool_tlps = SHARED_CELLS / NUM_PORTS / MAX_TLP_CELLS - pool_held;
    bit saved_run = engines_run;
    bit saved_rel = releases_run;
    int saved_gap = src_gap;
    src_gap      = 4;
    engines_run  = 1'b0;
    releases_run = 1'b0;
    script_mode  = 1'b1;
    for (int s = 0; s < NUM_PORTS; s++) begin
      script_add(s, 0, int'(CLASS_P), MAX_PAYLOAD_DW, pool_tlps);
    end
    run_sources(pool_tlps);
    wait_sent(limit, 1'b1);
    wait_cycles(50);
    for (int s = 0; s < NUM_PORTS; s++) begin
      script_add(s, 0, int'(CLASS_P), 28, 32);
      script_add(s, 0, int'(CLASS_P), 36, 32);
      script_add(s, 0, int'(CLASS_NP), 1, 32);
      script_add(s, 0, int'(CLASS_CPL), 12, 48);
      script_add(s, 0, int'(CLASS_CPL), 20, 16);
      script_add(s, 1, int'(CLASS_P), 4, 8);
      script_add(s, 1, int'(CLASS_P), 12, 8);
      script_add(s, 1, int'(CLASS_CPL), 4, 8);
      script_add(s, 1, int'(CLASS_CPL), 12, 8);
      script_shuffle(s);
      src_target[s] = src_sent[s] + script_vc[s].size();
    end
    wait_sent(limit, 1'b1);
    wait_cycles(100);
    $display("[%0d] full load: %0d cells and %0d TLPs live, %0d script TLPs not sent for credits",
             cyc, live_cells, n_gen - n_released, script_left());
    if (script_left() != 0) begin
      fail($sformatf("full load: %0d TLPs found no credits although the reserve backs them", script_left()));
    end
    for (int s = 0; s < NUM_PORTS; s++) begin
      script_vc[s].delete();
      script_cls[s].delete();
      script_pay[s].delete();
    end
    script_mode  = 1'b0;
    src_gap      = saved_gap;
    engines_run  = saved_run;
    releases_run = saved_rel;
  endtask

  // Every TLP sent and held, then all credits owed must be back
  task automatic check_held_credits(string situation);
    wait_sent(20000);
    wait_cycles(100);
    if (credit_mismatches(1'b0) != 0) begin
      $display("[%0d] %s:", cyc, situation);
      void'(credit_mismatches(1'b1));
    end
  endtask

  // Returns are exact while the shared pool and the partitions have room
  task automatic test_credit_early();
    pct_hdr_only = 0;
    pct_internal = 0;
    min_pay      = 9;
    max_pay      = 64;
    pct_bad      = 15;
    pct_mal      = 5;
    pct_abort    = 5;
    releases_run = 1'b0;
    run_sources(40);
    check_held_credits("credits not returned early while every TLP is held");
    releases_run = 1'b1;
    wait_drained(20000);
  endtask

  // Shared pool filled exactly: later writes keep their credits until freed
  task automatic test_credit_pool_full();
    int per_source = SHARED_CELLS / NUM_PORTS / MAX_TLP_CELLS - 1;
    int room       = NUM_PORTS;
    int held       = 6;
    void'($value$plusargs("POOL_FILL=%d", per_source));
    void'($value$plusargs("POOL_ROOM=%d", room));
    releases_run = 1'b0;
    script_mode  = 1'b1;
    src_gap      = 40;
    for (int s = 0; s < NUM_PORTS; s++) begin
      script_add(s, 0, int'(CLASS_P), MAX_PAYLOAD_DW, per_source);
    end
    run_sources(per_source);
    check_held_credits("pool below full, yet credits held");

    script_add(0, 0, int'(CLASS_P), MAX_PAYLOAD_DW, room + held);
    script_add(0, 0, int'(CLASS_NP), 0, 4);
    src_target[0] = src_sent[0] + room + held + 4;
    wait_sent(20000);
    wait_cycles(100);
    expect_returned(0, 0, int'(CLASS_P), per_source + room,
                    (per_source + room) * MAX_DATA_CREDITS);
    expect_returned(0, 0, int'(CLASS_NP), 4, 0);
    script_mode  = 1'b0;
    releases_run = 1'b1;
    wait_drained(20000);
  endtask

  // One source alone may take more than its share of the shared pool
  task automatic test_pool_one_source();
    int count = 3 * SHARED_CELLS / NUM_PORTS / MAX_TLP_CELLS / 2;
    releases_run = 1'b0;
    script_mode  = 1'b1;
    src_gap      = 40;
    script_add(0, 0, int'(CLASS_P), MAX_PAYLOAD_DW, count);
    src_target[0] = count;
    wait_sent(20000);
    wait_cycles(100);
    expect_returned(0, 0, int'(CLASS_P), count, count * MAX_DATA_CREDITS);
    script_mode  = 1'b0;
    releases_run = 1'b1;
    wait_drained(20000);
  endtask

  // Header credits come back early only while the free entries, counting the
  // TLP's own entry as used, exceed the 200 advertised header credits: 55 TLPs.
  task automatic test_hdr_hold();
    int total = 80;
    int early = SPARE_ENTRIES - 1;
    releases_run = 1'b0;
    pct_hdr_only = 100;
    pct_internal = 0;
    src_gap      = 12;
    src_target[3] = total;
    wait_sent(20000);
    wait_cycles(100);
    if (hdr_returned(3) != early) begin
      fail($sformatf("src 3: %0d header credits returned early with %0d held TLPs, expected %0d",
                     hdr_returned(3), total, early));
    end

    // Free the early ones first: nothing more may come back
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int i = 0; i < rel_list[e].size(); i++) begin
        tlps[rel_list[e][i]].ready_cycle = (rel_list[e][i] < early) ? cyc : cyc + 1000000;
      end
    end
    releases_run = 1'b1;
    for (int wait_count = 0; wait_count < 4000 && n_released < early; wait_count++) begin
      @(posedge clk_i);
    end
    wait_cycles(100);
    if (hdr_returned(3) != early) begin
      fail($sformatf("src 3: %0d header credits returned after freeing the early TLPs, expected %0d",
                     hdr_returned(3), early));
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      for (int i = 0; i < rel_list[e].size(); i++) begin
        tlps[rel_list[e][i]].ready_cycle = cyc;
      end
    end
    wait_drained(20000);
  endtask

  // Every TLP so far read through once, with its cells known
  task automatic wait_bodies(int limit);
    int start = cyc;
    for (int id = 0; id < n_gen; id++) begin
      while (!tlps[id].body_done && tlps[id].cells > 0 && !tlps[id].drop) begin
        @(posedge clk_i);
        if (cyc - start > limit) begin
          fail($sformatf("TLP %0d not read within %0d cycles", id, limit));
          dump_stuck();
          finish_test();
        end
      end
    end
  endtask

  // Maximum writes from every source, read once and held, give the engines
  // cells in every bank to re-read
  task automatic hold_fill(int fill);
    releases_run = 1'b0;
    script_mode  = 1'b1;
    script_every(MAX_PAYLOAD_DW, fill);
    wait_sent(20000);
    wait_bodies(20000);

    // Held cells by bank
    for (int id = 0; id < n_gen; id++) begin
      for (int k = 0; k < tlps[id].cells; k++) begin
        int bank = int'(tlps[id].addr[k][CELL_ADDR_W-1 -: BANK_W]);
        bank_id[bank].push_back(id);
        bank_item[bank].push_back(k);
      end
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (bank_id[bank].size() == 0) begin
        fail($sformatf("the fill left no cell in bank %0d to read", bank));
        finish_test();
      end
    end
  endtask

  // Eight sources write a cell every cycle while the eight engines read eight
  // distinct banks, banks 0 to 7 for 192 cycles and then a set that moves by
  // one bank a cycle. The reads are of cells held from a first fill, so every
  // write must find one of the other banks, and each of banks 8 to 15 is
  // written every cycle across several hundred rows. No write may wait, no
  // read may be refused, and a whole-buffer load afterwards shows that no row
  // was lost.
  task automatic test_rw_every_cycle();
    int fill   = 4;
    int stream = 16;
    int fixed  = 192;
    int start;

    hold_fill(fill);

    // Writes and reads every cycle
    bank_shift = 0;
    bank_reads = 1'b1;
    rw_track   = 1'b1;
    script_every(MAX_PAYLOAD_DW, stream);
    start = cyc;
    while (!sources_idle()) begin
      @(posedge clk_i);
      if (cyc - start >= fixed) begin
        bank_shift = cyc % NUM_BANKS;
      end
      if (cyc - start > 20000) begin
        fail("sources did not finish the stream within 20000 cycles");
        finish_test();
      end
    end
    bank_reads = 1'b0;
    rw_track   = 1'b0;
    $display("[%0d] %0d cycles with eight writes and eight reads on distinct banks, longest run %0d",
             cyc, rw_cycles, rw_best);
    if (rw_best < 50) begin
      fail($sformatf("only %0d cycles in a row had eight writes and eight reads, 50 needed", rw_best));
    end

    // Drain, then the whole buffer by credits
    script_mode  = 1'b0;
    releases_run = 1'b1;
    wait_drained(40000);
    void'(credit_mismatches(1'b1));
    full_load(60000);
    wait_drained(100000);
  endtask

  `include "tb_buf_worst.svh"

  // ==========================================================================
  // Main
  // ==========================================================================
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) begin
      test_name = "integrity";
    end
    trace = $test$plusargs("TRACE");

    // Model state
    for (int s = 0; s < NUM_PORTS; s++) begin
      src_cur[s]        = NO_TLP;
      src_target[s]     = 0;
      src_sent[s]       = 0;
      src_next_start[s] = 0;
      for (int v = 0; v < NUM_VCS; v++) begin
        for (int c = 0; c < NUM_CLASSES; c++) begin
          cred_hdr[s][v][c]  = INIT_HDR_CREDITS[v][c];
          cred_data[s][v][c] = INIT_DATA_CREDITS[v][c];
        end
      end
      for (int i = 0; i < HDR_ENTRIES; i++) begin
        idx_owner[s][i] = NO_TLP;
      end
    end
    for (int e = 0; e < NUM_ENGINES; e++) begin
      hdr_cur[e]     = NO_TLP;
      body_cur[e]    = NO_TLP;
      link_cur[e]    = NO_TLP;
      free_cur[e]    = NO_TLP;
      discard_cur[e] = NO_TLP;
      if (e < NUM_PORTS) begin
        cell_cur[e] = NO_TLP;
      end
    end
    for (int a = 0; a < NUM_CELLS; a++) begin
      cell_owner[a] = NO_TLP;
    end

    // Reset
    rst_ni = 1'b0;
    repeat (8) @(posedge clk_i);
    rst_ni <= 1'b1;
    repeat (2) @(posedge clk_i);

    case (test_name)
      // Every payload read back by cut-through behind prog_o
      "integrity": begin
        src_rate  = 70;
        eng_rate  = 90;
        pct_bad   = 5;
        pct_mal   = 3;
        pct_abort = 3;
        pct_drop  = 3;
        max_lag   = 6;
        hold_max  = 40;
        run_sources(300);
        wait_drained(60000);
      end

      // The same with every TLP at least two cells long
      "integrity_long": begin
        src_rate     = 70;
        eng_rate     = 90;
        pct_hdr_only = 0;
        pct_internal = 0;
        min_pay      = 9;
        pct_bad      = 5;
        pct_mal      = 3;
        pct_abort    = 3;
        pct_drop     = 3;
        max_lag      = 6;
        hold_max     = 40;
        run_sources(300);
        wait_drained(60000);
      end

      // Eight writers at line rate against eight readers that spread their
      // banks, re-reading held cells whenever they have nothing new
      "bank_contention": begin
        src_rate     = 100;
        pct_hdr_only = 0;
        pct_internal = 0;
        min_pay      = 9;
        eng_rate     = 100;
        adversarial  = 1'b1;
        hold_min     = 20;
        hold_max     = 200;
        run_sources(250);
        wait_drained(80000);
      end

      // The buffer filled by credits, then slow engines keep it near full
      // while every source writes at line rate; writes may wait, none is lost
      "full_buffer": begin
        waits_allowed = 1'b1;
        src_rate      = 100;
        pct_hdr_only  = 0;
        pct_internal  = 0;
        min_pay       = 9;
        eng_rate      = 15;
        hold_min      = 50;
        hold_max      = 600;
        full_load(60000);
        run_sources(150);
        wait_drained(150000);
      end

      // One descriptor and one end a cycle on every source
      "flood": begin
        src_rate     = 100;
        pct_hdr_only = 90;
        max_pay      = LANES;
        max_lag      = 1;
        pct_internal = 10;
        hold_min     = 150;
        hold_max     = 300;
        run_sources(1500);
        wait_drained(100000);
        for (int s = 0; s < NUM_PORTS; s++) begin
          $display("src %0d: peak live entries %0d", s, peak_entries[s]);
          if (peak_entries[s] < HDR_ENTRIES - 32) begin
            fail($sformatf("src %0d: header store reached only %0d entries", s, peak_entries[s]));
          end
        end
      end

      // Churn with aborts and discards, then the whole buffer, twice
      "cell_conservation": begin
        int peak_first;
        pct_hdr_only = 0;
        pct_internal = 0;
        min_pay      = 33;
        pct_bad      = 10;
        pct_abort    = 10;
        pct_drop     = 10;
        for (int round = 0; round < 2; round++) begin
          run_sources(150);
          wait_drained(60000);
          void'(credit_mismatches(1'b1));
          peak_cells = 0;
          full_load(60000);
          if (round == 0) begin
            peak_first = peak_cells;
          end else if (peak_cells != peak_first) begin
            fail($sformatf("full load reached %0d cells, first round %0d", peak_cells, peak_first));
          end
          wait_drained(100000);
        end
      end

      "credit_conservation": begin
        pct_hdr_only = 0;
        pct_internal = 0;
        min_pay      = 9;
        src_rate     = 80;
        pct_bad      = 15;
        pct_mal      = 10;
        pct_abort    = 5;
        pct_drop     = 5;
        hold_max     = 300;
        eng_rate     = 60;
        run_sources(400);
        wait_drained(100000);
      end

      // Aborted and bad TLPs are discarded, then the buffer takes a full load
      "bad_discard": begin
        pct_hdr_only = 0;
        pct_internal = 0;
        min_pay      = 33;
        pct_bad      = 35;
        pct_abort    = 25;
        pct_drop     = 10;
        max_lag      = 8;
        run_sources(300);
        wait_drained(60000);
        void'(credit_mismatches(1'b1));
        full_load(60000);
        wait_drained(100000);
      end

      // Two one-cell TLPs and two header-only TLPs in four cycles
      "desc_burst": begin
        script_mode = 1'b1;
        max_lag     = 0;
        script_add(0, 0, int'(CLASS_P), 1, 2);
        script_add(0, 0, int'(CLASS_CPL), 0, 2);
        src_target[0] = 4;
        wait_drained(2000);
      end

      // Malformed TLPs return their credits early, as good ones do
      "malformed_early": begin
        pct_hdr_only  = 0;
        pct_internal  = 0;
        min_pay       = 9;
        max_pay       = 32;
        pct_mal       = 100;
        src_gap       = 20;
        releases_run  = 1'b0;
        apply_overrides();
        src_target[0] = 4;
        wait_sent(2000);
        wait_cycles(100);
        void'(credit_mismatches(1'b1));
        releases_run = 1'b1;
        wait_drained(2000);
      end

      "credit_early":    test_credit_early();
      "credit_pool_full": test_credit_pool_full();
      "hdr_hold":        test_hdr_hold();
      "pool_one_source": test_pool_one_source();
      "rw_every_cycle":  test_rw_every_cycle();
      "match_worst":     test_match_worst();
      "banks_nine_full": test_banks_nine_full();
      "fill_and_drain":  test_fill_and_drain();
      "read_wait_bound": test_read_wait_bound();
      "read_wait_rate":  test_read_wait_rate();

      default: begin
        fail($sformatf("unknown test %s", test_name));
      end
    endcase

    final_checks();
    finish_test();
  end

  // Its processes come after the main block, which keeps the random streams
  // of the other tests
  `include "tb_buf_wait.svh"

endmodule
