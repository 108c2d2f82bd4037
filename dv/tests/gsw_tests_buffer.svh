// ============================================================================
// gsw_tests_buffer.svh : top-level tests of the shared buffer and its banks
// ============================================================================

/* verilator lint_off IMPURE */

// ============================================================================
// Header partition under held credits
// ============================================================================
// Reads from drive 3 to a host that withholds non-posted credits. The drive must
// be stopped by credits before its header partition fills, and its writes still
// get through.
task automatic test_hdr_partition();
  int  reads;
  int  worst_held;
  int  writes_passed;
  bit  stalled;
  partners[0].set_credits(0, CLASS_NP, 4, 8);
  partners[0].withhold[0][int'(CLASS_NP)] = 1'b1;
  bring_up();
  keep_received(1'b0);
  reads      = 400;
  worst_held = 0;
  stalled    = 1'b0;

  // The reads back up until the drive runs out of non-posted header credits
  for (int count = 0; count < reads; count++) begin
    partners[3].send(make_read(3, 0, 1));
  end
  for (int step = 0; step < 12000 && !stalled; step += 8) begin
    watch_partition(worst_held);
    stalled = partners[3].stall_cycles[0][int'(CLASS_NP)] > 100;
  end
  if (!stalled) tb_error("drive 3 was never stopped by non-posted header credits");

  // The drive's own posted queue bypasses its stalled reads, as a real device's would
  for (int count = 0; count < 40; count++) begin
    gsw_tlp write;
    write      = make_write(3, 0, 8);
    write.port = 3;
    partners[3].tx_q.push_front(write);
  end
  for (int step = 0; step < 6000; step += 8) begin
    watch_partition(worst_held);
  end
  writes_passed = count_class(0, CLASS_P, 3);
  $display("FIGURE: header partition of port 3 held %0d reads at most, %0d of 40 writes passed them",
           worst_held, writes_passed);
  if (writes_passed != 40) begin
    tb_error($sformatf("%0d of 40 writes from drive 3 passed its stalled reads", writes_passed));
  end

  partners[0].withhold[0][int'(CLASS_NP)] = 1'b0;
  partners[0].release_held(0, CLASS_NP);
  model_close(200000);
endtask

// Reads of drive 3 held in the switch plus the header credits the drive still holds
// must fit the 256 entries of its partition
bit partition_overrun;

task automatic watch_partition(inout int worst_held);
  int held;
  int outstanding;
  wait_cycles(8);
  held = 0;
  for (int index = 0; index < model_env.ingress_log[3].size(); index++) begin
    if (model_env.ingress_log[3][index].klass() == CLASS_NP) held++;
  end
  held -= count_class(0, CLASS_NP, 3);
  outstanding = 0;
  for (int cls = 0; cls < NUM_CLASSES; cls++) begin
    if (!partners[3].inf_hdr[0][cls]) begin
      outstanding += (partners[3].cl_hdr[0][cls] - partners[3].cc_hdr[0][cls]) & 'hFF;
    end
  end
  if (held > worst_held) worst_held = held;
  if (held + outstanding > HDR_ENTRIES + 2 && !partition_overrun) begin
    partition_overrun = 1'b1;
    tb_error($sformatf("drive 3 holds %0d entries with %0d header credits outstanding", held,
                       outstanding));
  end
endtask

// ============================================================================
// Link-down under congestion (R11)
// ============================================================================
task automatic test_linkdown_congestion();
  int held;

  partners[7].set_credits(0, CLASS_P, 8, 128);
  partners[7].withhold[0][int'(CLASS_P)] = 1'b1;
  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);

  // Writes to port 7 fill the shared pool and then the reserves
  for (int round = 0; round < 110; round++) begin
    for (int port = 0; port < 7; port++) begin
      partners[port].send(make_write(port, 7, 64));
    end
  end
  wait_cycles(20000);

  // Port 2 drops its link with writes still charged to its reserve
  held = 0;
  for (int index = 0; index < model_env.sb.pending[7].size(); index++) begin
    if (model_env.sb.pending[7][index].src == 2) held++;
  end
  $display("NOTE  port 2 has %0d writes queued for port 7 at its link-down", held);
  phys[2].link_down(200);
  for (int port = 0; port < 7; port++) partners[port].tx_q.delete();
  wait_cycles(3000);
  $display("NOTE  port 2 relinked with PH %0d PD %0d advertised", partners[2].init_hdr[0][0],
           partners[2].init_data[0][0]);

  // New traffic from port 2 flows under its reduced advertisement, also into the
  // congested port, which must not take more than the buffer backs
  for (int index = 0; index < 60; index++) partners[2].send(make_write(2, 3, 64));
  for (int index = 0; index < 80; index++) partners[2].send(make_write(2, 7, 64));
  wait_cycles(8000);

  // Port 7 takes its writes, and every credit returns
  partners[7].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[7].release_held(0, CLASS_P);
  model_close(200000);
  check_err_regs(2);
  check_credits_restored();
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int          BANK_HELD         = 7;
localparam int          BANK_HELD_HDR     = 2;
localparam int          BANK_HELD_DATA    = 64;
localparam int          BANK_CELL_DWS     = 8;
localparam int          BANK_BUFFER_CELLS = 8192;
localparam int          BANK_SHARED_CELLS = 4096;
localparam int          BANK_LONG_DWS     = 128;
localparam int          BANK_QUEUE_DEPTH  = 4;
localparam int          BANK_WARM         = 1000;
localparam int          BANK_WINDOW       = 3000;
localparam int          BANK_FILL_KEEP    = 256;
localparam int          BANK_FILL_QUIET   = 600;
localparam int          BANK_FILL_LIMIT   = 20000;
localparam int          BANK_CLOSE_LIMIT  = 80000;
localparam int          BANK_PRESS_PORTS  = 4;
localparam logic [15:0] BANK_WRITE_WAIT   = 16'h0080;

// Payload lengths in DWs, taken in the same order by every source
localparam int BANK_MIXED[8]  = '{128, 16, 16, 128, 16, 128, 128, 16};
localparam int BANK_PRESS[12] = '{1, 128, 2, 33, 8, 128, 16, 1, 64, 9, 128, 4};

// Cells of accepted and delivered writes, summed from the model's logs
int     bank_in_mark[NUM_PORTS];
int     bank_out_mark[NUM_PORTS];
longint bank_cells_in;
longint bank_cells_out;
longint bank_cells_peak;
longint bank_bytes_in;
longint bank_bytes_out;
bit     bank_counting;
int     bank_sent[NUM_PORTS];
int     bank_press_cycles;
int     bank_press_most;

// Read wait, seen at the buffer's nets inside the core slice
longint bank_read_requests;
longint bank_lost_reads;
longint bank_fill_cycles;
int     bank_lost_engine[NUM_PORTS];
int     bank_lost_misplaced;
int     bank_spread_most;

// ============================================================================
// Helpers
// ============================================================================
function automatic int bank_cells(gsw_model_pkg::gsw_ref_tlp tlp);
  if (!tlp.is_mem() || !tlp.has_data()) return 0;
  return (tlp.payload_dws() + BANK_CELL_DWS - 1) / BANK_CELL_DWS;
endfunction

function automatic int bank_bytes(gsw_model_pkg::gsw_ref_tlp tlp);
  if (!tlp.is_mem() || !tlp.has_data()) return 0;
  return tlp.payload_dws() * 4;
endfunction

function automatic void bank_start_count();
  for (int port = 0; port < NUM_PORTS; port++) begin
    bank_in_mark[port]  = model_env.ingress_log[port].size();
    bank_out_mark[port] = model_env.egress_log[port].size();
    bank_sent[port]     = 0;
  end
  bank_cells_in     = 0;
  bank_cells_out    = 0;
  bank_cells_peak   = 0;
  bank_bytes_in     = 0;
  bank_bytes_out    = 0;
  bank_counting     = 1'b0;
  bank_press_cycles = 0;
  bank_press_most   = 0;
  bank_clear_reads();
endfunction

function automatic void bank_clear_reads();
  bank_read_requests  = 0;
  bank_lost_reads     = 0;
  bank_fill_cycles    = 0;
  bank_lost_misplaced = 0;
  bank_spread_most    = 0;
  for (int engine = 0; engine < NUM_PORTS; engine++) bank_lost_engine[engine] = 0;
endfunction

// Cells written and not yet sent, a close upper estimate of the cells the
// buffer holds, because a sent TLP returns its cells soon after its end
function automatic longint bank_held_cells();
  return bank_cells_in - bank_cells_out;
endfunction

function automatic void bank_sample();
  for (int port = 0; port < NUM_PORTS; port++) begin
    while (bank_in_mark[port] < model_env.ingress_log[port].size()) begin
      bank_cells_in += bank_cells(model_env.ingress_log[port][bank_in_mark[port]]);
      if (bank_counting) begin
        bank_bytes_in += bank_bytes(model_env.ingress_log[port][bank_in_mark[port]]);
      end
      bank_in_mark[port]++;
    end
    while (bank_out_mark[port] < model_env.egress_log[port].size()) begin
      bank_cells_out += bank_cells(model_env.egress_log[port][bank_out_mark[port]]);
      if (bank_counting) begin
        bank_bytes_out += bank_bytes(model_env.egress_log[port][bank_out_mark[port]]);
      end
      bank_out_mark[port]++;
    end
  end
  if (bank_held_cells() > bank_cells_peak) bank_cells_peak = bank_held_cells();
  bank_count_starts();
  bank_watch_reads();
endfunction

// Fill flags of the cycle before
`ifndef GSW_GATE_NETLIST
logic bank_fill_before;

always @(posedge clk or negedge rst_n) begin
  if (!rst_n) bank_fill_before <= 1'b0;
  else bank_fill_before <= (|u_dut.u_core.u_buf.fill_high) === 1'b1;
end
`endif

// A read request is lost in a cycle in which no request for its bank is
// granted, which may happen only in a write-priority cycle on a bank that
// shows a free row. A cycle is a write-priority cycle when a write waits in it
// or when a fill flag was set in the cycle before. The spread is the most free
// rows of a bank less the fewest. A netlist of the core slice has none of
// these nets.
function automatic void bank_watch_reads();
`ifndef GSW_GATE_NETLIST
  bit                write_first;
  bit                granted;
  logic [BANK_W-1:0] bank;
  int                rows;
  int                most;
  int                least;

  write_first = (|u_dut.u_core.write_wait) === 1'b1 || bank_fill_before === 1'b1;
  if (bank_fill_before === 1'b1) bank_fill_cycles++;
  for (int engine = 0; engine < NUM_PORTS; engine++) begin
    if (u_dut.u_core.cell_rd_req[engine].valid !== 1'b1) continue;
    bank_read_requests++;
    bank    = u_dut.u_core.cell_rd_req[engine].addr.bank;
    granted = 1'b0;
    for (int other = 0; other < NUM_PORTS; other++) begin
      if (u_dut.u_core.cell_rd_req[other].valid === 1'b1 &&
          u_dut.u_core.cell_rd_gnt[other] === 1'b1 &&
          u_dut.u_core.cell_rd_req[other].addr.bank === bank) begin
        granted = 1'b1;
      end
    end
    if (!granted) begin
      bank_lost_reads++;
      bank_lost_engine[engine]++;
      if (!(write_first && u_dut.u_core.u_buf.row_valid[bank] === 1'b1)) begin
        bank_lost_misplaced++;
        if (bank_lost_misplaced == 1) begin
          tb_error($sformatf("engine %0d: read of bank %0d refused outside a write-priority cycle or on a bank with no free row",
                             engine, bank));
        end
      end
    end
  end

  most  = 0;
  least = BANK_ROWS;
  for (int b = 0; b < NUM_BANKS; b++) begin
    rows  = int'(u_dut.u_core.u_buf.free_rows[b]);
    most  = (rows > most) ? rows : most;
    least = (rows < least) ? rows : least;
  end
  if (most - least > bank_spread_most) bank_spread_most = most - least;
`endif
endfunction

// Ends with the condition of model_close, which then waits no longer
task automatic bank_watch_drain(input int unsigned timeout);
  /*verilator no_inline_task*/
  int unsigned waited;
  waited = 0;
  while (waited < timeout && !(model_env.sb.total_outstanding() == 0 && partners_quiet())) begin
    @(posedge clk);
    bank_watch_reads();
    waited++;
  end
endtask

// Reads are refused only in cycles that some port counts in WRITE_WAIT and in
// cycles after a fill flag, which no counter shows. Each egress engine
// therefore loses at most one read cycle for each of these.
function automatic void bank_report_reads(input string label, input longint waits);
  int most;
  most = 0;
  for (int engine = 0; engine < NUM_PORTS; engine++) begin
    if (bank_lost_engine[engine] > most) most = bank_lost_engine[engine];
    if (longint'(bank_lost_engine[engine]) > waits + bank_fill_cycles) begin
      tb_error($sformatf("%s: engine %0d lost %0d read cycles, more than the %0d write wait cycles and %0d cycles after a fill flag",
                         label, engine, bank_lost_engine[engine], waits, bank_fill_cycles));
    end
  end
`ifndef GSW_GATE_NETLIST
  $display("FIGURE: %s, %0d lost read cycles of %0d read requests (at most %0d on one egress engine) against %0d write wait cycles and %0d cycles after a fill flag, largest spread of free rows between banks %0d",
           label, bank_lost_reads, bank_read_requests, most, waits, bank_fill_cycles,
           bank_spread_most);
`endif
  if (bank_lost_misplaced != 0) begin
    tb_error($sformatf("%s: %0d lost read cycles outside the rule", label, bank_lost_misplaced));
  end
endfunction

// TLP starts entering the switch in one cycle, over the measured window
function automatic void bank_count_starts();
  int starts;
  if (!bank_counting) return;
  starts = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (phy_rx[port].valid === 1'b1 && phy_rx[port].tlp_start === 1'b1) starts++;
  end
  if (starts >= BANK_PRESS_PORTS) bank_press_cycles++;
  if (starts > bank_press_most) bank_press_most = starts;
endfunction

// Ring of the first ring ports: the k-th TLP of every source in the ring
// goes k + 1 places on, skipping itself, so each round is a permutation. A
// source outside the ring goes round it in turn.
function automatic int bank_target(input int source, input int index, input int ring);
  if (source >= ring) return index % ring;
  return (source + 1 + index % (ring - 1)) % ring;
endfunction

function automatic int bank_credits_left(input int port);
  if (partners[port].inf_data[0][int'(CLASS_P)]) return 4096;
  return (partners[port].cl_data[0][int'(CLASS_P)] -
          partners[port].cc_data[0][int'(CLASS_P)]) & 'hFFF;
endfunction

task automatic bank_write_waits(output bit [31:0] waits[NUM_PORTS]);
  for (int port = 0; port < NUM_PORTS; port++) begin
    axi_read(AXI_PORT_BASE + 16'(port) * 16'h0100 + BANK_WRITE_WAIT, waits[port]);
  end
endtask

function automatic longint bank_wait_total(input bit [31:0] first[NUM_PORTS],
                                           input bit [31:0] last[NUM_PORTS]);
  longint total;
  total = 0;
  for (int port = 0; port < NUM_PORTS; port++) total += longint'(last[port] - first[port]);
  return total;
endfunction

// ============================================================================
// Load
// ============================================================================
// Every source keeps its partner's queue topped up, so each link runs at its
// own rate, and all sources take the same lengths in the same order. In
// lockstep the next TLP goes to every source once each partner has taken its
// last one, so a source held by credits holds back the others and the starts
// line up again. The PHY pacing of every port is in phase under the
// four-state start, so TLPs then start and end in the same cycles.
task automatic bank_load(input int cycles, input int ring, input bit [NUM_PORTS-1:0] sources,
                         input int lengths[$], input bit lockstep);
  bit all_taken;
  for (int step = 0; step < cycles; step++) begin
    all_taken = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (sources[port] && partners[port].tx_q.size() != 0) all_taken = 1'b0;
    end
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (sources[port] && (lockstep ? all_taken :
                            partners[port].tx_q.size() < BANK_QUEUE_DEPTH)) begin
        partners[port].send(make_write(port, bank_target(port, bank_sent[port], ring),
                                       lengths[bank_sent[port] % lengths.size()]));
        bank_sent[port]++;
      end
    end
    @(posedge clk);
    bank_sample();
  end
endtask

// Warm-up, then a window in which delivered payload bytes are compared with
// the payload bytes the ingresses accepted, and the egress beats that carry
// TLP bytes with the beats the PHYs offered
task automatic bank_measure(input string label, input int ring,
                            input bit [NUM_PORTS-1:0] sources, input int lengths[$],
                            input bit lockstep = 1'b0);
  real worst;
  real ratio;
  real delivered;
  int  worst_port;

  for (int port = 0; port < NUM_PORTS; port++) bank_sent[port] = 0;
  bank_load(BANK_WARM, ring, sources, lengths, lockstep);

  model_env.clear_figures();
  model_env.measuring = 1'b1;
  bank_bytes_in       = 0;
  bank_bytes_out      = 0;
  bank_press_cycles   = 0;
  bank_press_most     = 0;
  bank_counting       = 1'b1;
  bank_load(BANK_WINDOW, ring, sources, lengths, lockstep);
  model_env.measuring = 1'b0;
  bank_counting       = 1'b0;

  worst      = 2.0;
  worst_port = 0;
  for (int port = 0; port < ring; port++) begin
    ratio = (model_env.offered_beats[port] == 0) ? 0.0 :
            real'(model_env.tlp_beats[port]) / real'(model_env.offered_beats[port]);
    $display("NOTE  %s, port %0d: %0d TLP beats of %0d offered, %0d TLPs", label, port,
             model_env.tlp_beats[port], model_env.offered_beats[port],
             model_env.tlps_sent[port]);
    if (ratio < worst) begin
      worst      = ratio;
      worst_port = port;
    end
  end
  delivered = (bank_bytes_in == 0) ? 0.0 : real'(bank_bytes_out) / real'(bank_bytes_in);
  $display("FIGURE: %s, %.2f%% of offered bytes delivered (%0d of %0d in %0d cycles), worst egress %.2f%% of offered beats carry TLP bytes (port %0d), at most %0d cells held",
           label, delivered * 100.0, bank_bytes_out, bank_bytes_in, BANK_WINDOW, worst * 100.0,
           worst_port, bank_cells_peak);
  $display("NOTE  %s: TLPs started on %0d or more ports at once in %0d cycles, on %0d at most",
           label, BANK_PRESS_PORTS, bank_press_cycles, bank_press_most);
  if (bank_bytes_in == 0 || bank_bytes_out == 0) begin
    tb_error($sformatf("%s: no payload moved in the window", label));
  end
endtask

// ============================================================================
// Fill
// ============================================================================
// The held destination's partner takes two writes and returns no posted
// credits. Every other source sends it 512-byte writes while its own posted
// data credits stay above BANK_FILL_KEEP. Credits of writes moved to the
// shared pool come back at once, so a source stops for good only once the
// pool is full and its later writes sit in its reserve. The fill ends when
// no source has sent for BANK_FILL_QUIET cycles, which is longer than the
// UpdateFC timer.
task automatic bank_fill();
  int  quiet;
  int  waited;
  bit  sent_any;

  partners[BANK_HELD].withhold[0][int'(CLASS_P)] = 1'b1;
  quiet  = 0;
  waited = 0;
  while (quiet < BANK_FILL_QUIET && waited < BANK_FILL_LIMIT) begin
    sent_any = 1'b0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port != BANK_HELD && partners[port].tx_q.size() == 0 &&
          bank_credits_left(port) > BANK_FILL_KEEP) begin
        partners[port].send(make_write(port, BANK_HELD, BANK_LONG_DWS));
        sent_any = 1'b1;
      end
    end
    @(posedge clk);
    bank_sample();
    waited++;
    quiet = sent_any ? 0 : quiet + 1;
  end

  $display("NOTE  fill: %0d cells held for port %0d after %0d cycles", bank_held_cells(),
           BANK_HELD, waited);
  if (waited >= BANK_FILL_LIMIT) begin
    tb_error($sformatf("sources still sending to port %0d after %0d cycles, %0d cells held",
                       BANK_HELD, BANK_FILL_LIMIT, bank_held_cells()));
  end
  if (bank_held_cells() < BANK_SHARED_CELLS) begin
    tb_error($sformatf("fill stopped at %0d cells, below the %0d of the shared pool",
                       bank_held_cells(), BANK_SHARED_CELLS));
  end
endtask

task automatic bank_release();
  partners[BANK_HELD].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[BANK_HELD].release_held(0, CLASS_P);
endtask

task automatic bank_bring_up(input bit hold);
  if (hold) partners[BANK_HELD].set_credits(0, CLASS_P, BANK_HELD_HDR, BANK_HELD_DATA);
  bring_up();
  keep_received(1'b0);
  partners[0].keep_rx = 1'b0;
  bank_start_count();
endtask

// ============================================================================
// Reads and writes on every port at link rate
// ============================================================================
// The buffer holds a few hundred cells at most under this load, so every
// bank has a free row throughout and no write may wait.
task automatic test_bank_worst_rw();
  bit [31:0] waits_before[NUM_PORTS];
  bit [31:0] waits_after[NUM_PORTS];
  int        long_only[$];
  int        mixed[$];

  bank_bring_up(1'b0);
  bank_write_waits(waits_before);
  long_only.push_back(BANK_LONG_DWS);
  foreach (BANK_MIXED[index]) mixed.push_back(BANK_MIXED[index]);

  bank_measure("all-to-all 512-byte writes", NUM_PORTS, '1, long_only);
  bank_measure("all-to-all 64- and 512-byte writes", NUM_PORTS, '1, mixed);
  model_close(BANK_CLOSE_LIMIT);

  bank_write_waits(waits_after);
  $display("FIGURE: all-to-all writes, %0d write wait cycles on all ports, at most %0d cells held",
           bank_wait_total(waits_before, waits_after), bank_cells_peak);
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (waits_after[port] != waits_before[port]) begin
      tb_error($sformatf("port %0d: buffer writes waited %0d cycles with at most %0d cells held",
                         port, waits_after[port] - waits_before[port], bank_cells_peak));
    end
  end
endtask

// ============================================================================
// All-to-all load on a nearly full buffer
// ============================================================================
task automatic test_bank_near_full();
  bit [31:0] waits_before[NUM_PORTS];
  bit [31:0] waits_after[NUM_PORTS];
  int        long_only[$];
  int        mixed[$];

  bank_bring_up(1'b1);
  bank_write_waits(waits_before);
  long_only.push_back(BANK_LONG_DWS);
  foreach (BANK_MIXED[index]) mixed.push_back(BANK_MIXED[index]);

  bank_fill();
  bank_measure("all-to-all 512-byte writes on a nearly full buffer", BANK_HELD,
               ~(NUM_PORTS'(1) << BANK_HELD), long_only);
  bank_measure("all-to-all 64- and 512-byte writes on a nearly full buffer", BANK_HELD,
               ~(NUM_PORTS'(1) << BANK_HELD), mixed);
  $display("NOTE  %0d cells held before the release, %0d at most (%0d in the buffer)",
           bank_held_cells(), bank_cells_peak, BANK_BUFFER_CELLS);

  bank_release();
  bank_watch_drain(BANK_CLOSE_LIMIT);
  model_close(BANK_CLOSE_LIMIT);
  bank_write_waits(waits_after);
  $display("FIGURE: nearly full buffer, %0d write wait cycles on all ports, at most %0d of %0d cells held",
           bank_wait_total(waits_before, waits_after), bank_cells_peak, BANK_BUFFER_CELLS);
  bank_report_reads("nearly full buffer", bank_wait_total(waits_before, waits_after));
endtask

// ============================================================================
// Tail-creating writes of many ports at once on a nearly full buffer
// ============================================================================
// Every port, the held one included, sends the same run of short and long
// writes to the seven other destinations. Eight sources on seven egresses
// back up until each is held by its credits, so the buffer stays nearly full
// while TLPs start and end on several ports in the same cycles.
task automatic test_bank_tail_press();
  bit [31:0] waits_before[NUM_PORTS];
  bit [31:0] waits_after[NUM_PORTS];
  int        press[$];

  bank_bring_up(1'b1);
  bank_write_waits(waits_before);
  foreach (BANK_PRESS[index]) press.push_back(BANK_PRESS[index]);

  bank_fill();
  bank_measure("short and long writes of eight ports on a nearly full buffer", BANK_HELD, '1,
               press, 1'b1);
  if (bank_press_cycles == 0) begin
    tb_error($sformatf("TLPs never started on %0d ports in one cycle", BANK_PRESS_PORTS));
  end
  $display("NOTE  %0d cells held before the release, %0d at most (%0d in the buffer)",
           bank_held_cells(), bank_cells_peak, BANK_BUFFER_CELLS);

  bank_release();
  model_close(BANK_CLOSE_LIMIT);
  bank_write_waits(waits_after);
  $display("FIGURE: tail press, %0d write wait cycles on all ports, at most %0d of %0d cells held",
           bank_wait_total(waits_before, waits_after), bank_cells_peak, BANK_BUFFER_CELLS);
`ifndef GSW_GATE_NETLIST
  $display("NOTE  tail press, %0d lost read cycles of %0d read requests, %0d cycles after a fill flag",
           bank_lost_reads, bank_read_requests, bank_fill_cycles);
`endif
endtask

// ============================================================================
// Settings
// ============================================================================
localparam int HELD_HOST          = 0;
localparam int HELD_STOPPED       = 2;
localparam int HELD_SINK          = 6;
localparam int HELD_WRITES        = 32;
localparam int HELD_STREAM        = 600;
localparam int HELD_HOST_START    = 1100;
localparam int HELD_DRIVE_START   = 1900;
localparam int HELD_QUIET         = 1000;
localparam int HELD_SOAK          = 1500;
localparam int HELD_FILL_LIMIT    = 40000;
localparam int HELD_DRAIN_LIMIT   = 150000;
localparam int HELD_CELL_BYTES    = 32;
localparam int HELD_BUFFER_CELLS  = 8192;
localparam int HELD_CFG_OFFSET    = 'h40;

// Accumulator start of every PHY model, 0.844 of a beat slot
localparam int unsigned HELD_RATE_PHASE = 6861;

typedef enum int {
  HELD_WRITE,
  HELD_WRITE_VC1,
  HELD_CPL,
  HELD_CPL_VC1,
  HELD_READ,
  HELD_CFG
} held_kind_e;

typedef struct {
  held_kind_e kind;
  int         bytes;
  int         target;
  longint     start;
  bit         fill;
} held_item_t;

// Module variables, because a forked process may hold its own copy of a local
held_item_t held_plan[NUM_PORTS][$];
bit         held_released;
bit         held_done[NUM_PORTS];
int         held_fill_left[NUM_PORTS];
longint     held_waiting_since[NUM_PORTS];
longint     held_fill_end[NUM_PORTS];
int         held_cells[NUM_PORTS];
int         held_sent[NUM_PORTS];

// ============================================================================
// Plan
// ============================================================================
function automatic void held_add(input int port, input held_kind_e kind, input int bytes,
                                 input int count, input int target, input longint start,
                                 input bit fill = 1'b1);
  held_item_t item;
  item.kind   = kind;
  item.bytes  = bytes;
  item.target = target;
  item.start  = start;
  item.fill   = fill;
  repeat (count) held_plan[port].push_back(item);
  if (fill) held_fill_left[port] += count;
endfunction

// Small TLPs take whole cells for fewer credits, so a reserve runs out of
// cells and credits together. The drives add four 496-byte writes and
// completions at the end, which are cut to whatever credits are left.
function automatic void held_add_vc1(input int port, input int target, input longint start);
  for (int pair = 0; pair < 8; pair++) begin
    held_add(port, HELD_WRITE_VC1, 16, 1, target, start);
    held_add(port, HELD_WRITE_VC1, 48, 1, target, start);
  end
  for (int pair = 0; pair < 8; pair++) begin
    held_add(port, HELD_CPL_VC1, 16, 1, target, start);
    held_add(port, HELD_CPL_VC1, 48, 1, target, start);
  end
endfunction

function automatic void held_add_posted(input int port, input int target, input longint start,
                                        input int long_writes);
  held_add(port, HELD_WRITE, 16, 36, target, start);
  held_add(port, HELD_WRITE, 48, 14, target, start);
  held_add(port, HELD_WRITE, 496, long_writes, target, start);
endfunction

function automatic void held_add_host(input longint start);
  held_add_posted(HELD_HOST, HELD_STOPPED, start, 14);
  held_add(HELD_HOST, HELD_CFG, 4, 32, HELD_STOPPED, start);
  held_add_vc1(HELD_HOST, HELD_STOPPED, start);
endfunction

function automatic void held_add_drive(input int port, input longint start);
  held_add(port, HELD_CPL, 80, 16, HELD_HOST, start);
  held_add(port, HELD_CPL, 48, 48, HELD_HOST, start);
  // The switch completes AtomicOps with UR, so the drives hold one-DW reads
  // in their place. These take header entries but no cells.
  held_add(port, HELD_READ, 4, 32, HELD_HOST, start);
  held_add_vc1(port, HELD_HOST, start);
  held_add_posted(port, HELD_HOST, start, 18);
  held_add(port, HELD_CPL, 496, 4, HELD_HOST, start);
endfunction

task automatic held_build_plan(input longint start);
  for (int port = 0; port < NUM_PORTS; port++) begin
    held_plan[port].delete();
    held_fill_left[port] = 0;
  end

  // Every port fills the shared pool behind a stopped partner
  held_add(HELD_HOST, HELD_WRITE, 512, HELD_WRITES, HELD_STOPPED, start);
  for (int port = 1; port < NUM_PORTS; port++) begin
    held_add(port, HELD_WRITE, 512, HELD_WRITES, HELD_HOST, start);
  end

  // Host reserve towards drive 2, then its completion stream to drive 6
  held_add_host(start + HELD_HOST_START);
  held_add(HELD_HOST, HELD_CPL, 512, HELD_STREAM, HELD_SINK, start, 1'b0);

  // Drive reserves towards the host
  for (int port = 1; port < NUM_PORTS; port++) begin
    held_add_drive(port, start + HELD_DRIVE_START);
  end
endtask

// ============================================================================
// Credits
// ============================================================================
function automatic void held_class(input held_kind_e kind, output int vc, output int cls);
  case (kind)
    HELD_WRITE:     begin vc = 0; cls = int'(CLASS_P);   end
    HELD_WRITE_VC1: begin vc = 1; cls = int'(CLASS_P);   end
    HELD_CPL:       begin vc = 0; cls = int'(CLASS_CPL); end
    HELD_CPL_VC1:   begin vc = 1; cls = int'(CLASS_CPL); end
    default:               begin vc = 0; cls = int'(CLASS_NP);  end
  endcase
endfunction

// Switch credits left to a partner, less what waits in its queue
function automatic void held_left(input int port, input int vc, input int cls,
                                  output int hdr_left, output int data_left);
  gsw_partner partner = partners[port];
  hdr_left  = partner.inf_hdr[vc][cls] ? 255 :
              ((partner.cl_hdr[vc][cls] - partner.cc_hdr[vc][cls]) & 'hFF);
  data_left = partner.inf_data[vc][cls] ? 4095 :
              ((partner.cl_data[vc][cls] - partner.cc_data[vc][cls]) & 'hFFF);
  foreach (partner.tx_q[index]) begin
    if (partner.vc_of(partner.tx_q[index]) == vc && int'(partner.tx_q[index].tclass()) == cls)
    begin
      hdr_left--;
      data_left -= partner.tx_q[index].data_credits();
    end
  end
endfunction

// A stopped partner advertises one header and one data credit of a class
function automatic void held_stop(input int port, input int vc, input tlp_class_e cls);
  partners[port].set_credits(vc, cls, 1, 1);
endfunction

// Returns what was held and raises the limit to the default advertisement.
// The raise stays below half of each counter, so it is a legal UpdateFC.
function automatic void held_release(input int port, input int vc, input tlp_class_e cls,
                                     input int hdr, input int data);
  int index = int'(cls);
  partners[port].withhold[vc][index] = 1'b0;
  partners[port].release_held(vc, cls);
  partners[port].ca_hdr[vc][index]  = (partners[port].ca_hdr[vc][index] + hdr - 1) & 'hFF;
  partners[port].ca_data[vc][index] = (partners[port].ca_data[vc][index] + data - 1) & 'hFFF;
  partners[port].update_pending[vc][index] = 1'b1;
endfunction

// ============================================================================
// Senders
// ============================================================================
function automatic gsw_tlp held_make(input int port, input held_kind_e kind, input int bytes,
                                     input int target);
  gsw_tlp tlp;
  int     tc;
  tc = (kind == HELD_WRITE_VC1 || kind == HELD_CPL_VC1) ? 7 : 0;
  case (kind)
    HELD_WRITE, HELD_WRITE_VC1: tlp = make_write(port, target, bytes / 4, tc);
    HELD_READ:                  tlp = make_read(port, target, 1);
    HELD_CFG: begin
      tlp = tlp_cfg(1'b1, 1'b1, port_bus(target), 5'd0, 3'd0, HELD_CFG_OFFSET, source_rid(port),
                    next_tag(port), payload_seed);
      payload_seed += 32'h0001_0003;
    end
    default:               begin
      tlp = tlp_completion(source_rid(port), STATUS_SC, source_rid(target), next_tag(port),
                           7'h0, 12'(bytes), pattern(bytes / 4, payload_seed), tc);
      payload_seed += 32'h0001_0003;
    end
  endcase
  return tlp;
endfunction

// One port sends its plan in order at link rate, keeping two TLPs queued. A
// TLP waits for its header credit, and a write or completion is cut to the
// data credits left when it does not fit, as the drives do at the end of a
// buffer.
task automatic held_feed(input int port);
  held_item_t item;
  int         vc;
  int         cls;
  int         hdr_left;
  int         data_left;
  int         bytes;
  bit         pushed;

  held_waiting_since[port] = -1;
  while (held_plan[port].size() != 0) begin
    item = held_plan[port][0];
    while (longint'(cycle) < item.start) @(posedge clk);
    held_class(item.kind, vc, cls);

    pushed = 1'b0;
    while (!pushed) begin
      if (partners[port].tx_q.size() < 2) begin
        held_left(port, vc, cls, hdr_left, data_left);
        bytes = item.bytes;
        if (item.kind != HELD_READ && item.kind != HELD_CFG && data_left > 0 &&
            (bytes + 15) / 16 > data_left) begin
          bytes = data_left * 16;
        end
        if (hdr_left >= 1 && (item.kind == HELD_READ || (bytes + 15) / 16 <= data_left)) begin
          partners[port].send(held_make(port, item.kind, bytes, item.target));
          pushed = 1'b1;
        end
      end
      if (!pushed) begin
        if (held_waiting_since[port] < 0) held_waiting_since[port] = longint'(cycle);
        @(posedge clk);
      end
    end

    held_waiting_since[port] = -1;
    void'(held_plan[port].pop_front());
    held_sent[port]++;
    if (!held_released && item.fill) begin
      if (item.kind != HELD_READ) begin
        held_cells[port] += (bytes + HELD_CELL_BYTES - 1) / HELD_CELL_BYTES;
      end
      held_fill_end[port] = longint'(cycle);
    end
    if (item.fill) held_fill_left[port]--;
  end
  held_done[port] = 1'b1;
endtask

// Every port has sent its fill or has been out of credits for a while
function automatic bit held_filled();
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (held_fill_left[port] != 0 &&
        !(held_waiting_since[port] >= 0 &&
          longint'(cycle) - held_waiting_since[port] >= HELD_QUIET)) begin
      return 1'b0;
    end
  end
  return 1'b1;
endfunction

// Cycles of the test thread, each with the read wait sampled
task automatic held_watch(input int cycles);
  /*verilator no_inline_task*/
  repeat (cycles) begin
    @(posedge clk);
    bank_watch_reads();
  end
endtask

// ============================================================================
// Test
// ============================================================================
// The host stops posted and completion credits and drive 2 stops every
// class. Every port writes 512-byte TLPs into the shared pool, the host fills
// its reserve towards drive 2 and then streams completions to drive 6, and
// the drives fill their reserves towards the host until credits run out.
task automatic test_bank_held_fill();
  bit     aligned;
  bit     ok;
  longint start;
  longint filled_at;
  int     stream_at_release;
  int     cells;
  int     sent;
  int     delivered;
  bit [31:0] waits[NUM_PORTS];
  bit [31:0] waits_before[NUM_PORTS];

  // Beat slots on the same cycles at every port, from one reset of all PHY models
  aligned = 1'b1;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (phys[port].rate_phase != HELD_RATE_PHASE) aligned = 1'b0;
    phys[port].rate_phase = HELD_RATE_PHASE;
  end
  if (!aligned) reset_dut();

  // Stopped partners
  for (int vc = 0; vc < 2; vc++) begin
    held_stop(HELD_HOST, vc, CLASS_P);
    held_stop(HELD_HOST, vc, CLASS_CPL);
    held_stop(HELD_STOPPED, vc, CLASS_P);
    held_stop(HELD_STOPPED, vc, CLASS_CPL);
  end
  held_stop(HELD_STOPPED, 0, CLASS_NP);
  bring_up('1);
  for (int port = 1; port < NUM_PORTS; port++) partners[port].auto_complete = 1'b1;
  partners[HELD_HOST].auto_complete = 1'b0;
  keep_received(1'b0);
  for (int vc = 0; vc < 2; vc++) begin
    partners[HELD_HOST].withhold[vc][int'(CLASS_P)]      = 1'b1;
    partners[HELD_HOST].withhold[vc][int'(CLASS_CPL)]    = 1'b1;
    partners[HELD_STOPPED].withhold[vc][int'(CLASS_P)]   = 1'b1;
    partners[HELD_STOPPED].withhold[vc][int'(CLASS_CPL)] = 1'b1;
  end
  partners[HELD_STOPPED].withhold[0][int'(CLASS_NP)] = 1'b1;

  // Traffic
  start         = longint'(cycle) + 2;
  held_released = 1'b0;
  held_build_plan(start);
  for (int port = 0; port < NUM_PORTS; port++) begin
    held_done[port]     = 1'b0;
    held_cells[port]    = 0;
    held_sent[port]     = 0;
    held_fill_end[port] = start;
  end
  for (int port = 0; port < NUM_PORTS; port++) begin
    automatic int source = port;
    fork
      held_feed(source);
    join_none
  end

  // Fill to the last cells
  bank_clear_reads();
  held_watch(HELD_DRIVE_START);
  ok = 1'b0;
  for (int waited = 0; waited < HELD_FILL_LIMIT && !ok; waited++) begin
    @(posedge clk);
    bank_watch_reads();
    ok = held_filled();
  end
  if (!ok) tb_error($sformatf("the reserves were not filled within %0d cycles", HELD_FILL_LIMIT));
  filled_at = start;
  cells     = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    if (held_fill_end[port] > filled_at) filled_at = held_fill_end[port];
    cells += held_cells[port];
  end
  held_watch(HELD_SOAK);

  // Release and drain
  stream_at_release = model_env.sb.delivered[HELD_SINK];
  held_released     = 1'b1;
  for (int vc = 0; vc < 2; vc++) begin
    held_release(HELD_HOST, vc, CLASS_P, (vc == 0) ? 64 : 16, (vc == 0) ? 512 : 32);
    held_release(HELD_HOST, vc, CLASS_CPL, (vc == 0) ? 64 : 16, (vc == 0) ? 224 : 32);
    held_release(HELD_STOPPED, vc, CLASS_P, (vc == 0) ? 64 : 16, (vc == 0) ? 512 : 32);
    held_release(HELD_STOPPED, vc, CLASS_CPL, (vc == 0) ? 64 : 16, (vc == 0) ? 224 : 32);
  end
  held_release(HELD_STOPPED, 0, CLASS_NP, 32, 8);
  ok = 1'b0;
  for (int waited = 0; waited < HELD_DRAIN_LIMIT && !ok; waited++) begin
    @(posedge clk);
    bank_watch_reads();
    ok = 1'b1;
    for (int port = 0; port < NUM_PORTS; port++) if (!held_done[port]) ok = 1'b0;
  end
  if (!ok) tb_error("the senders did not finish after the release");
  bank_watch_drain(HELD_DRAIN_LIMIT);
  model_close(HELD_DRAIN_LIMIT);
  check_credits_restored();

  sent      = 0;
  delivered = 0;
  for (int port = 0; port < NUM_PORTS; port++) begin
    sent      += held_sent[port];
    delivered += model_env.sb.delivered[port];
    $display("NOTE  port %0d: %0d cells sent before the release, last fill TLP at cycle %0d",
             port, held_cells[port], held_fill_end[port] - start);
  end
  $display("FIGURE: held-bank fill, reserves full %0d cycles after the first write, %0d of %0d cells sent towards the stopped ports",
           filled_at - start, cells, HELD_BUFFER_CELLS);
  $display("FIGURE: held-bank fill, %0d stream completions delivered before the release, %0d TLPs sent, %0d delivered",
           stream_at_release, sent, delivered);
  if (stream_at_release == 0) tb_error("the completion stream never ran while the buffer filled");

  // WRITE_WAIT counts from the reset before the fill
  bank_write_waits(waits);
  for (int port = 0; port < NUM_PORTS; port++) waits_before[port] = 0;
  bank_report_reads("held-bank fill", bank_wait_total(waits_before, waits));
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_buffer_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "hdr_partition":       `GSW_TEST(test_hdr_partition())
    "linkdown_congestion": `GSW_TEST(test_linkdown_congestion())
    "bank_worst_rw":       `GSW_TEST(test_bank_worst_rw())
    "bank_near_full":      `GSW_TEST(test_bank_near_full())
    "bank_tail_press":     `GSW_TEST(test_bank_tail_press())
    "bank_held_fill":      `GSW_TEST(test_bank_held_fill())
    default:               found = 1'b0;
  endcase
endtask
