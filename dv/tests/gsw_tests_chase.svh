// ============================================================================
// gsw_tests_chase.svh : egress reads behind a source that ended early
// ============================================================================

localparam int CHASE_SOURCE        = 1;
localparam int CHASE_TARGET        = 4;
localparam int CHASE_NEIGHBOUR     = 2;
localparam int CHASE_ELSEWHERE     = 6;
localparam int CHASE_LENGTH        = 128;
localparam int CHASE_CELL_DWS      = 8;
localparam int CHASE_ENQUEUE_CELLS = 4;
localparam int CHASE_DELAY_MAX     = 40;
localparam int CHASE_DELAY_STEP    = 8;
localparam int CHASE_WARM_TLPS     = 64;

// Module variables, because a forked process may hold its own copy of a local
bit          chase_watching;
bit [31:0]   chase_tag_dw;
longint      chase_source_start;
longint      chase_source_end;
longint      chase_source_next;
longint      chase_egress_start;
longint      chase_egress_end;

// ============================================================================
// Buffer warm-up
// ============================================================================
// Every port sends 512-byte writes around the ring until the buffer has been
// written over about once, so that a stray read of a cell returns old payload
// rather than zeros.
task automatic chase_warm_buffer();
  int sent[NUM_PORTS];
  int done;

  foreach (sent[port]) sent[port] = 0;
  done = 0;
  while (done < NUM_PORTS) begin
    done = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (sent[port] == CHASE_WARM_TLPS) begin
        done++;
      end else if (partners[port].tx_q.size() < 2) begin
        partners[port].send(make_write(port, (port + 1 + sent[port] % (NUM_PORTS - 1)) % NUM_PORTS,
                                       CHASE_LENGTH));
        sent[port]++;
      end
    end
    @(posedge clk);
  end
  settle(40000);
endtask

// ============================================================================
// Window watch
// ============================================================================
// The short copy is known by its inverted tag in the second header DW (lane 2
// of its first beat). The watch ends the source's pause once that beat has
// left, and records when the source ends the copy and starts its next TLP,
// and when the egress PHY takes the first and last beat of the copy.
task automatic chase_watch();
  bit source_open;
  bit egress_open;

  source_open = 1'b0;
  egress_open = 1'b0;
  while (chase_watching) begin
    @(posedge clk);

    // Source side
    if (phy_rx[CHASE_SOURCE].valid && phy_rx[CHASE_SOURCE].tlp_start) begin
      if (chase_source_end >= 0 && chase_source_next < 0) chase_source_next = cycle;
      if (phy_rx[CHASE_SOURCE].data[2] == chase_tag_dw && chase_source_end < 0) begin
        source_open        = 1'b1;
        chase_source_start = cycle;
      end
    end
    if (source_open && phy_rx[CHASE_SOURCE].valid && phy_rx[CHASE_SOURCE].tlp_end) begin
      source_open      = 1'b0;
      chase_source_end = cycle;
    end

    // Egress side
    if (phy_tx[CHASE_TARGET].valid === 1'b1 && phy_tx_ready[CHASE_TARGET] === 1'b1) begin
      if (phy_tx[CHASE_TARGET].tlp_start === 1'b1 &&
          phy_tx[CHASE_TARGET].data[2] === chase_tag_dw && chase_egress_start < 0) begin
        egress_open        = 1'b1;
        chase_egress_start = cycle;
      end
      if (egress_open && phy_tx[CHASE_TARGET].tlp_end === 1'b1) begin
        egress_open      = 1'b0;
        chase_egress_end = cycle;
      end
    end
  end
endtask

// ============================================================================
// Settle
// ============================================================================
// As settle, but a round ends at the first error, because a failing
// assertion repeats on every cycle and the later rounds add nothing.
task automatic chase_settle(input int unsigned timeout);
  int          errors_before;
  int unsigned waited;

  errors_before = error_count;
  waited        = 0;
  wait_cycles(20);
  while (waited < timeout && error_count == errors_before &&
         !(partners_quiet() && model_env.sb.total_outstanding() == 0)) begin
    @(posedge clk);
    waited++;
  end
  for (int index = 0; index < 100 && error_count == errors_before; index++) @(posedge clk);
endtask

// ============================================================================
// Copy check
// ============================================================================
// Up to the written count a DW of the nullified copy holds what the source
// sent, or zero once the copy has stopped carrying cells. Past it every DW is
// zero. The DW at the written count is where the source's LCRC arrived, which
// the ingress may have stored as data.
function automatic int chase_check_copy(input dw_q_t frame, input gsw_tlp sent,
                                        input int written);
  dw_q_t body;
  int    dws;
  int    faults;

  sent.to_dws(body);
  body[1][15:8] = ~body[1][15:8];
  dws           = frame.size() - 2;
  faults        = 0;
  if (dws > body.size()) begin
    tb_error($sformatf("port %0d: nullified copy of %0d DWs, the TLP has %0d", CHASE_TARGET, dws,
                       body.size()));
    faults++;
  end
  for (int index = 0; index < dws; index++) begin
    bit [31:0] value;
    value = frame[1+index];
    if (index < written && value != 32'h0 && value != body[index]) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h, sent %08h", CHASE_TARGET,
                         index, value, body[index]));
      faults++;
    end
    if (index > written && value != 32'h0) begin
      tb_error($sformatf("port %0d: nullified copy has DW %0d = %08h past the %0d DWs written",
                         CHASE_TARGET, index, value, written));
      faults++;
    end
    if (faults > 4) break;
  end
  return faults;
endfunction

// ============================================================================
// Short TLP chased by its egress
// ============================================================================
// Port 1 sends a 512-byte write to port 4 that ends in a chosen cell,
// nullified or with a bad LCRC, and its next TLPs right behind it. Each end
// cell and delay is run in three ways, which move the egress from the front
// of the ingress to behind it:
//   0  the source pauses for the delay after its fourth cell (after its first
//      beat when it ends sooner), so the egress has the write before it ends
//   1  port 2 sends a 512-byte write to port 4 first and the short write
//      follows after the delay, so it is read once the write ahead has been
//   2  as 0, and the PHY of port 4 holds ready low for the delay after the
//      first start of the round
task automatic chase_round(input int end_cell, input int delay, input int mix, input int round,
                           inout int copies, inout longint closest);
  gsw_tlp short_write;
  int     written;
  int     frames_before;

  // The inverted tag of the short copy must not be the tag of the writes after it
  do begin
    short_write = make_write(CHASE_SOURCE, CHASE_TARGET, CHASE_LENGTH);
  end while (((~short_write.tag() - short_write.tag()) & 8'hFF) < 8);
  written = short_write.hdr_dws() + CHASE_CELL_DWS * (end_cell - 1) + 1 +
            (round * 3) % CHASE_CELL_DWS;
  short_write.tx_truncate_dws = written;
  if (round % 2 == 0) short_write.tx_nullify = 1'b1;
  else short_write.tx_bad_lcrc = 1'b1;

  chase_tag_dw = {short_write.hdr[1][31:16], ~short_write.hdr[1][15:8], short_write.hdr[1][7:0]};
  chase_source_start = -1;
  chase_source_end   = -1;
  chase_source_next  = -1;
  chase_egress_start = -1;
  chase_egress_end   = -1;
  chase_watching     = 1'b1;
  fork
    chase_watch();
  join_none

  frames_before = partners[CHASE_TARGET].nullified_frames.size();
  if (mix == 2) begin
    phys[CHASE_TARGET].tx_gap_cycles = delay;
    phys[CHASE_TARGET].tx_gap_arm    = 1'b1;
  end
  if (mix == 1) begin
    partners[CHASE_NEIGHBOUR].send(make_write(CHASE_NEIGHBOUR, CHASE_TARGET, CHASE_LENGTH));
    wait_cycles(delay);
  end else begin
    partners[CHASE_SOURCE].tx_pause_dws    = end_cell > CHASE_ENQUEUE_CELLS ?
        1 + short_write.hdr_dws() + CHASE_CELL_DWS * CHASE_ENQUEUE_CELLS : 1;
    partners[CHASE_SOURCE].tx_pause_cycles = delay * phys[CHASE_SOURCE].rate_num /
                                             phys[CHASE_SOURCE].rate_den;
  end

  // Short write and the TLPs behind it
  partners[CHASE_SOURCE].send(short_write);
  partners[CHASE_SOURCE].send(make_write(CHASE_SOURCE, CHASE_TARGET, 1 + $urandom_range(127)));
  partners[CHASE_SOURCE].send(make_write(CHASE_SOURCE, CHASE_ELSEWHERE, 1 + $urandom_range(127)));
  chase_settle(20000);
  chase_watching                = 1'b0;
  phys[CHASE_TARGET].tx_gap_arm = 1'b0;
  wait_cycles(2);

  for (int frame = frames_before; frame < partners[CHASE_TARGET].nullified_frames.size();
       frame++) begin
    dw_q_t copy;
    copy = partners[CHASE_TARGET].nullified_frames[frame];
    if (copy.size() >= 5 && copy[2] == chase_tag_dw) begin
      void'(chase_check_copy(copy, short_write, written));
      copies++;
    end
  end
  $display("NOTE  round %0d: cell %0d, delay %0d, mode %0d, %s: source %0d to %0d, next TLP %0d, egress %0d to %0d",
           round, end_cell, delay, mix, round % 2 == 0 ? "nullified" : "bad LCRC", chase_source_start, chase_source_end, chase_source_next,
           chase_egress_start, chase_egress_end);
  if (chase_egress_start >= 0 && chase_source_end >= 0 &&
      (closest < 0 || chase_egress_start - chase_source_end < closest)) begin
    closest = chase_egress_start - chase_source_end;
  end
endtask

task automatic test_short_list_chase();
  int     end_cells[6] = '{15, 12, 7, 5, 3, 1};
  int     copies;
  longint closest;
  int     round;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  partners[CHASE_TARGET].keep_nullified = 1'b1;
  chase_warm_buffer();

  copies  = 0;
  closest = -1;
  round   = 0;
  foreach (end_cells[index]) begin
    int end_cell;
    end_cell = end_cells[index];
    for (int delay = 0; delay <= CHASE_DELAY_MAX; delay += CHASE_DELAY_STEP) begin
      for (int mix = 0; mix < 3; mix++) begin
        if (error_count == 0) chase_round(end_cell, delay, mix, round, copies, closest);
        round++;
      end
    end
  end
  if (error_count != 0) return;

  $display("NOTE  port %0d received %0d nullified copies of %0d writes ended early", CHASE_TARGET,
           copies, round);
  $display("NOTE  closest egress start of a short copy: %0d cycles after its ingress end", closest);
  if (copies == 0) tb_error("no write ended early was cut through to the egress");

  random_traffic(200, 20);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_chase_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "short_list_chase": `GSW_TEST(test_short_list_chase())
    default:            found = 1'b0;
  endcase
endtask
