// ============================================================================
// gsw_tests_pair.svh : short lists closed back to back by one source
// ============================================================================

localparam int PAIR_SOURCE       = 1;
localparam int PAIR_TARGET       = 4;
localparam int PAIR_NEIGHBOUR    = 2;
localparam int PAIR_ELSEWHERE    = 6;
localparam int PAIR_LENGTH       = 128;
localparam int PAIR_CELL_DWS     = 8;
localparam int PAIR_MAX_SHORT    = 4;
localparam int PAIR_LEAD_TLPS    = 12;
localparam int PAIR_HOLD         = 420;
localparam int PAIR_TAG_GAP      = 24;

// Cycles from the last beat of a TLP at its ingress to the end of its list,
// taken generously from the first two stages of the main path
localparam int PAIR_CLOSE_MARGIN = 20;

typedef enum int {
  PAIR_DROPPED,
  PAIR_RESENT,
  PAIR_BAD_LCRC
} pair_kind_e;

// Module variables, because a forked process may hold its own copy of a local
bit          pair_running;
int          pair_count;
gsw_tlp      pair_short[PAIR_MAX_SHORT];
pair_kind_e  pair_kind[PAIR_MAX_SHORT];
bit [31:0]   pair_tag_dw[PAIR_MAX_SHORT];
longint      pair_open[PAIR_MAX_SHORT];
longint      pair_close[PAIR_MAX_SHORT];
longint      pair_egress[PAIR_MAX_SHORT];
longint      pair_lead_ends[$];
longint      pair_target_ends[$];

// ============================================================================
// Pacing of the busy egress
// ============================================================================
// The PHY of the target holds ready low for the hold after the first TLP
// start of the round, and for the gap after every later start, so the
// records of the read engine stay full behind a long TLP at its head.
task automatic pair_pace(input int gap);
  phys[PAIR_TARGET].tx_gap_cycles = PAIR_HOLD;
  phys[PAIR_TARGET].tx_gap_arm    = 1'b1;
  while (pair_running) begin
    @(posedge clk);
    if (!phys[PAIR_TARGET].tx_gap_arm) begin
      phys[PAIR_TARGET].tx_gap_cycles = gap;
      phys[PAIR_TARGET].tx_gap_arm    = 1'b1;
    end
  end
  phys[PAIR_TARGET].tx_gap_arm = 1'b0;
endtask

// ============================================================================
// Dropped copies
// ============================================================================
// A dropped short TLP is taken off the partner's queue once its nullified
// copy has begun, so the source starts its next TLP right behind the copy
// instead of sending it whole. The check runs on the falling edge, between
// the partner's steps, so it always lands before the next frame starts.
task automatic pair_drop_watch();
  while (pair_running) begin
    @(negedge clk);
    if (partners[PAIR_SOURCE].tx_q.size() != 0) begin
      for (int index = 0; index < pair_count; index++) begin
        if (pair_kind[index] == PAIR_DROPPED &&
            partners[PAIR_SOURCE].tx_q[0] == pair_short[index] &&
            !pair_short[index].tx_nullify) begin
          partners[PAIR_SOURCE].tx_q.delete(0);
          break;
        end
      end
    end
  end
endtask

// ============================================================================
// Window watch
// ============================================================================
// Records when each short TLP starts and ends at the source, when the long
// writes of port 2 end at their ingress, and when TLPs and short copies are
// taken by the target's PHY.
task automatic pair_watch();
  int open_short;

  open_short = -1;
  while (pair_running) begin
    @(posedge clk);

    // Source side
    if (phy_rx[PAIR_SOURCE].valid && phy_rx[PAIR_SOURCE].tlp_start) begin
      for (int index = 0; index < pair_count; index++) begin
        if (phy_rx[PAIR_SOURCE].data[2] == pair_tag_dw[index] && pair_close[index] < 0) begin
          open_short       = index;
          pair_open[index] = cycle;
        end
      end
    end
    if (open_short >= 0 && phy_rx[PAIR_SOURCE].valid && phy_rx[PAIR_SOURCE].tlp_end) begin
      pair_close[open_short] = cycle;
      open_short             = -1;
    end
    if (phy_rx[PAIR_NEIGHBOUR].valid && phy_rx[PAIR_NEIGHBOUR].tlp_end) begin
      pair_lead_ends.push_back(cycle);
    end

    // Egress side
    if (phy_tx[PAIR_TARGET].valid === 1'b1 && phy_tx_ready[PAIR_TARGET] === 1'b1) begin
      if (phy_tx[PAIR_TARGET].tlp_start === 1'b1) begin
        for (int index = 0; index < pair_count; index++) begin
          if (phy_tx[PAIR_TARGET].data[2] === pair_tag_dw[index] && pair_egress[index] < 0) begin
            pair_egress[index] = cycle;
          end
        end
      end
      if (phy_tx[PAIR_TARGET].tlp_end === 1'b1) pair_target_ends.push_back(cycle);
    end
  end
endtask

// ============================================================================
// Copy check
// ============================================================================
// A nullified copy carries what the source sent up to the written count, or
// zero once it has stopped carrying cells, and zero past that count. The DW
// at the written count held the source's LCRC, which the ingress may have
// stored as data.
function automatic int pair_check_copy(input int port, input dw_q_t frame, input gsw_tlp sent,
                                       input int written);
  dw_q_t body;
  int    dws;
  int    faults;

  sent.to_dws(body);
  body[1][15:8] = ~body[1][15:8];
  dws           = frame.size() - 2;
  faults        = 0;
  if (dws > body.size()) begin
    tb_error($sformatf("port %0d: nullified copy of %0d DWs, the TLP has %0d", port, dws,
                       body.size()));
    faults++;
  end
  for (int index = 0; index < dws && faults <= 4; index++) begin
    bit [31:0] value;
    value = frame[1+index];
    if (index < written && value != 32'h0 && value != body[index]) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h, sent %08h", port, index,
                         value, body[index]));
      faults++;
    end
    if (index > written && value != 32'h0) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h past the %0d DWs written",
                         port, index, value, written));
      faults++;
    end
  end
  return faults;
endfunction

// The tag of a short TLP is inverted in its copies, and the inverted tag must
// stay clear of the tags of the source's other TLPs in the round
function automatic gsw_tlp pair_make_short(input int target, input int length);
  gsw_tlp tlp;
  do begin
    tlp = make_write(PAIR_SOURCE, target, length);
  end while (((~tlp.tag() - tlp.tag()) & 8'hFF) < PAIR_TAG_GAP ||
             ((tlp.tag() - ~tlp.tag()) & 8'hFF) < PAIR_TAG_GAP);
  return tlp;
endfunction

// ============================================================================
// Round
// ============================================================================
// Port 2 sends twelve 512-byte writes to port 4, whose PHY holds ready low
// after the first start and then leaves a gap after every start. After the
// delay, port 1 sends its short TLPs back to back: the first a 512-byte write
// to port 4, the later ones 512, 384 or 256 bytes to port 4 or port 6, each
// ended in its own cell. A short TLP is nullified and dropped, nullified and
// sent whole as the next frame, or (the last one only) cut with a bad LCRC and
// replayed after the Nak. Whole writes from port 1 follow. With the longer
// delays the first short TLP is issued behind a full read engine, and chased
// once the source has closed the later short lists.
task automatic pair_round(input int shorts, input int first_cell, input int gap,
                          input int delay, input int round, inout int copies,
                          inout int windows);
  int     written[PAIR_MAX_SHORT];
  int     targets[PAIR_MAX_SHORT];
  int     frames_before[NUM_PORTS];
  int     lead_before;
  int     ended_before;
  bit     held;

  // Short TLPs
  pair_count = shorts;
  for (int index = 0; index < shorts; index++) begin
    int length;
    int cells;
    int end_cell;
    length  = (index == 0) ? PAIR_LENGTH : PAIR_LENGTH - 32 * ((round + index) % 3);
    cells   = length / PAIR_CELL_DWS;
    targets[index] = (index == 0 || (round + index) % 2 == 0) ? PAIR_TARGET : PAIR_ELSEWHERE;
    end_cell = (index == 0) ? first_cell : 1 + (first_cell + 5 * index + round) % (cells - 1);
    pair_short[index] = pair_make_short(targets[index], length);
    written[index] = pair_short[index].hdr_dws() + PAIR_CELL_DWS * (end_cell - 1) + 1 +
                     (round * 3 + index * 5) % PAIR_CELL_DWS;
    pair_short[index].tx_truncate_dws = written[index];
    if (index == shorts - 1 && round % 3 == 2) pair_kind[index] = PAIR_BAD_LCRC;
    else pair_kind[index] = pair_kind_e'((round + index) % 2);
    if (pair_kind[index] == PAIR_BAD_LCRC) pair_short[index].tx_bad_lcrc = 1'b1;
    else pair_short[index].tx_nullify = 1'b1;
    pair_tag_dw[index] = {pair_short[index].hdr[1][31:16], ~pair_short[index].hdr[1][15:8],
                          pair_short[index].hdr[1][7:0]};
    pair_open[index]   = -1;
    pair_close[index]  = -1;
    pair_egress[index] = -1;
  end
  pair_lead_ends.delete();
  pair_target_ends.delete();
  foreach (frames_before[port]) frames_before[port] = partners[port].nullified_frames.size();

  pair_running = 1'b1;
  fork
    pair_pace(gap);
    pair_drop_watch();
    pair_watch();
  join_none

  // Long writes ahead, then the short TLPs and whole writes behind them
  for (int index = 0; index < PAIR_LEAD_TLPS; index++) begin
    partners[PAIR_NEIGHBOUR].send(make_write(PAIR_NEIGHBOUR, PAIR_TARGET, PAIR_LENGTH));
  end
  wait_cycles(delay);
  for (int index = 0; index < shorts; index++) partners[PAIR_SOURCE].send(pair_short[index]);
  partners[PAIR_SOURCE].send(make_write(PAIR_SOURCE, PAIR_TARGET,
                                        1 + $urandom_range(PAIR_LENGTH - 1)));
  partners[PAIR_SOURCE].send(make_write(PAIR_SOURCE, PAIR_ELSEWHERE,
                                        1 + $urandom_range(PAIR_LENGTH - 1)));
  partners[PAIR_SOURCE].send(make_write(PAIR_SOURCE, PAIR_TARGET, PAIR_LENGTH));
  chase_settle(40000);
  pair_running = 1'b0;
  wait_cycles(2);

  // Copies of the short TLPs
  for (int index = 0; index < shorts; index++) begin
    int port;
    port = targets[index];
    for (int frame = frames_before[port]; frame < partners[port].nullified_frames.size();
         frame++) begin
      dw_q_t copy;
      copy = partners[port].nullified_frames[frame];
      if (copy.size() >= 5 && copy[2] == pair_tag_dw[index]) begin
        void'(pair_check_copy(port, copy, pair_short[index], written[index]));
        copies++;
      end
    end
  end

  // The read engine holds eight records, so a first short TLP that starts
  // after nine long writes have ended at their ingress sits ninth or later.
  // The transmit path holds up to one long TLP that its head handed on, so
  // with at most two TLPs ended at the target before the last close, the
  // first short TLP was still beyond the head and the four records after it.
  lead_before = 0;
  foreach (pair_lead_ends[index]) begin
    if (pair_lead_ends[index] < pair_open[0]) lead_before++;
  end
  ended_before = 0;
  foreach (pair_target_ends[index]) begin
    if (pair_target_ends[index] <= pair_close[shorts-1] + PAIR_CLOSE_MARGIN) ended_before++;
  end
  held = pair_close[shorts-1] >= 0 && lead_before >= 9 && ended_before <= 2;
  if (held) windows++;
  $display("NOTE  round %0d: %0d short, first cell %0d, gap %0d, delay %0d: source %0d to %0d, %0d long writes in, %0d TLPs out by the last close, first copy out %0d%s",
           round, shorts, first_cell, gap, delay, pair_open[0], pair_close[shorts-1],
           lead_before, ended_before, pair_egress[0], held ? ", held" : "");
endtask

// ============================================================================
// Sweep
// ============================================================================
task automatic test_short_list_pair();
  int first_cells[7] = '{15, 9, 5, 12, 3, 7, 1};
  int gaps[3]        = '{6, 30, 70};
  int delays[4]      = '{20, 120, 300, 340};
  int copies;
  int windows;
  int round;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  partners[PAIR_TARGET].keep_nullified    = 1'b1;
  partners[PAIR_ELSEWHERE].keep_nullified = 1'b1;
  chase_warm_buffer();

  copies  = 0;
  windows = 0;
  round   = 0;
  for (int shorts = 2; shorts <= PAIR_MAX_SHORT; shorts++) begin
    foreach (gaps[gap]) begin
      foreach (delays[delay]) begin
        if (error_count == 0) begin
          pair_round(shorts, first_cells[round % $size(first_cells)], gaps[gap], delays[delay],
                     round, copies, windows);
        end
        round++;
      end
    end
  end
  if (error_count != 0) return;

  $display("NOTE  %0d rounds, %0d held the first short TLP past the head and four records at the last close, %0d short copies seen",
           round, windows, copies);
  if (windows == 0) tb_error("no round held the first short TLP back until the last close");

  random_traffic(200, 20);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_pair_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "short_list_pair": `GSW_TEST(test_short_list_pair())
    default:           found = 1'b0;
  endcase
endtask
