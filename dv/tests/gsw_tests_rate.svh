// ============================================================================
// gsw_tests_rate.svh : issue rate of one queue draining a backlog
// ============================================================================

localparam int RATE_SOURCE       = 0;
localparam int RATE_TARGET       = 1;
localparam int RATE_BACKLOG      = 96;
localparam int RATE_MIN_TLPS     = 65;
localparam int RATE_CREDITS      = 120;
localparam int RATE_ISSUE_CYCLES = 5;
localparam int RATE_QUIET        = 500;
localparam int RATE_FILL_LIMIT   = 20000;
localparam int RATE_DRAIN_LIMIT  = 10000;

// ============================================================================
// Helpers
// ============================================================================
// Sequence DW, three-DW header, payload and LCRC, at the pacing of the PHY
// model, which is the x4 Gen4 rate of 0.547 beats a cycle
function automatic real rate_link_cycles(input int len_dw);
  int beats;
  beats = (1 + 3 + len_dw + 1 + 7) / 8;
  return real'(beats) * real'(phys[RATE_TARGET].rate_den) / real'(phys[RATE_TARGET].rate_num);
endfunction

function automatic int rate_hdr_left();
  return (partners[RATE_TARGET].ca_hdr[0][int'(CLASS_P)] -
          partners[RATE_TARGET].cr_hdr[0][int'(CLASS_P)]) & 'hFF;
endfunction

function automatic int rate_data_left();
  return (partners[RATE_TARGET].ca_data[0][int'(CLASS_P)] -
          partners[RATE_TARGET].cr_data[0][int'(CLASS_P)]) & 'hFFF;
endfunction

// ============================================================================
// Backlog
// ============================================================================
// The target partner stops returning posted credits. The source sends what
// the switch can still forward on the credits it holds, then the backlog,
// and the backlog stays queued behind the missing credits.
task automatic rate_fill(input int len_dw, output int backlog);
  int data_credits;
  int forwarded;
  int total;
  int sent;
  int delivered_start;
  int waited;

  data_credits = (len_dw + 3) / 4;
  partners[RATE_TARGET].withhold[0][int'(CLASS_P)] = 1'b1;
  forwarded = rate_hdr_left();
  if (rate_data_left() / data_credits < forwarded) forwarded = rate_data_left() / data_credits;
  total           = forwarded + RATE_BACKLOG;
  delivered_start = model_env.sb.delivered[RATE_TARGET];

  sent   = 0;
  waited = 0;
  while (waited < RATE_FILL_LIMIT &&
         !(sent == total && partners[RATE_SOURCE].idle() &&
           model_env.sb.delivered[RATE_TARGET] - delivered_start >= forwarded)) begin
    if (sent < total && partners[RATE_SOURCE].tx_q.size() < 8) begin
      partners[RATE_SOURCE].send(make_write(RATE_SOURCE, RATE_TARGET, len_dw));
      sent++;
    end
    @(posedge clk);
    waited++;
  end
  wait_cycles(RATE_QUIET);

  backlog = sent - partners[RATE_SOURCE].tx_q.size() -
            (model_env.sb.delivered[RATE_TARGET] - delivered_start);
  $display("NOTE  %0d-DW writes: %0d forwarded on the credits held, %0d queued in the switch",
           len_dw, model_env.sb.delivered[RATE_TARGET] - delivered_start, backlog);
  if (waited >= RATE_FILL_LIMIT) begin
    tb_error($sformatf("%0d-DW backlog not built within %0d cycles (%0d of %0d sent, %0d waiting at the source)",
                       len_dw, RATE_FILL_LIMIT, sent, total, partners[RATE_SOURCE].tx_q.size()));
  end
  if (backlog < RATE_MIN_TLPS) begin
    tb_error($sformatf("%0d-DW backlog of %0d writes, at least %0d needed", len_dw, backlog,
                       RATE_MIN_TLPS));
  end
endtask

// ============================================================================
// Drain
// ============================================================================
// The partner returns the held credits and enough more for the whole
// backlog in one UpdateFC, staying below half the header field. Starts are
// taken from the partner's receive times. The window may run one cycle over
// the limit, because a start waits for the PHY's next beat slot, which can
// be two cycles after the last.
task automatic rate_drain(input int len_dw, input int backlog);
  int     data_credits;
  int     waited;
  int     count;
  longint span;
  real    mean;
  real    limit;

  data_credits = (len_dw + 3) / 4;
  partners[RATE_TARGET].keep_rx = 1'b1;
  partners[RATE_TARGET].rx_q.delete();

  partners[RATE_TARGET].withhold[0][int'(CLASS_P)] = 1'b0;
  partners[RATE_TARGET].held_hdr[0][int'(CLASS_P)] = RATE_CREDITS - rate_hdr_left();
  if (rate_data_left() + partners[RATE_TARGET].held_data[0][int'(CLASS_P)] <
      backlog * data_credits) begin
    partners[RATE_TARGET].held_data[0][int'(CLASS_P)] = backlog * data_credits - rate_data_left();
  end
  partners[RATE_TARGET].release_held(0, CLASS_P);

  waited = 0;
  while (waited < RATE_DRAIN_LIMIT && partners[RATE_TARGET].rx_q.size() < backlog) begin
    @(posedge clk);
    waited++;
  end
  count = partners[RATE_TARGET].rx_q.size();
  if (count < backlog) begin
    tb_error($sformatf("%0d of %0d queued %0d-DW writes left within %0d cycles", count, backlog,
                       len_dw, RATE_DRAIN_LIMIT));
  end
  if (count < 2) return;

  for (int index = 1; index < count; index++) begin
    if (partners[RATE_TARGET].rx_q[index].first_cycle <=
        partners[RATE_TARGET].rx_q[index-1].first_cycle) begin
      tb_error($sformatf("TLP %0d of the backlog started in cycle %0d, not after %0d", index,
                         partners[RATE_TARGET].rx_q[index].first_cycle,
                         partners[RATE_TARGET].rx_q[index-1].first_cycle));
    end
  end
  span  = partners[RATE_TARGET].rx_q[count-1].first_cycle -
          partners[RATE_TARGET].rx_q[0].first_cycle;
  mean  = real'(span) / real'(count - 1);
  limit = rate_link_cycles(len_dw);
  if (limit < real'(RATE_ISSUE_CYCLES)) limit = real'(RATE_ISSUE_CYCLES);
  $display("FIGURE: one queue draining %0d %0d-DW writes from port %0d to port %0d, one TLP start every %.2f cycles (%0d cycles for %0d gaps, limit %.2f, link time %.2f)",
           count, len_dw, RATE_SOURCE, RATE_TARGET, mean, span, count - 1, limit,
           rate_link_cycles(len_dw));
  if (real'(span) > limit * real'(count - 1) + 1.0) begin
    tb_error($sformatf("%0d-DW writes from one queue started every %.2f cycles, at most %.2f allowed",
                       len_dw, mean, limit));
  end
  partners[RATE_TARGET].rx_q.delete();
endtask

// ============================================================================
// One queue, small posted writes
// ============================================================================
task automatic test_queue_issue_rate();
  int backlog;

  bring_up();
  keep_received(1'b0);
  partners[RATE_SOURCE].keep_rx = 1'b0;

  rate_fill(1, backlog);
  rate_drain(1, backlog);
  rate_fill(16, backlog);
  rate_drain(16, backlog);
  model_close(60000);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_rate_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "queue_issue_rate": `GSW_TEST(test_queue_issue_rate())
    default:            found = 1'b0;
  endcase
endtask
