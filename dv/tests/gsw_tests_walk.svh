// ============================================================================
// gsw_tests_walk.svh : VC1 leaving with records in the read engine
// ============================================================================

localparam int          WALK_ROUNDS       = 6;
localparam int          WALK_LONG_DWS     = 128;
localparam int          WALK_LONG_CREDITS = WALK_LONG_DWS / 4;
localparam int          WALK_VC1_BACKLOG  = 16;
localparam int          WALK_VC0_BACKLOG  = 12;
localparam int          WALK_VC1_BUILT    = 12;
localparam int          WALK_VC0_BUILT    = 4;
localparam int          WALK_VC1_AT_LEAVE = 4;
localparam int          WALK_ROUTE_MARGIN = 64;
localparam int          WALK_PATH_BEATS   = 16;
localparam int          WALK_HELD_CYCLES  = 140;
localparam int          WALK_HELD_LEAD    = 20;
localparam int          WALK_DISABLED     = 1500;
localparam int          WALK_COUNT_WAIT   = 2500;
localparam int          WALK_LIMIT        = 20000;
localparam int unsigned WALK_HALF_RATE    = 2222;
localparam int unsigned WALK_LINE_RATE    = 4444;

localparam int WALK_SOURCES[5]            = '{0, 1, 2, 4, 6};
localparam int WALK_VC1_HDR[WALK_ROUNDS]  = '{4, 8, 3, 6, 5, 7};
localparam int WALK_VC1_DATA[WALK_ROUNDS] = '{128, 192, 512, 192, 160, 224};

typedef enum int {
  WALK_STEADY,
  WALK_HELD,
  WALK_BURSTS
} walk_shape_e;

// Module variables, because a forked process may hold its own copy of a local
bit          walk_streaming;
bit          walk_vc1;
int          walk_target;
walk_shape_e walk_shape;
longint      walk_held_until;
int          walk_vc1_sent[NUM_PORTS];

// ============================================================================
// Traffic and link pace
// ============================================================================
// TLPs of one TC still owed at a port; optional ones count only when asked
function automatic int walk_owed(input int port, input int tc, input bit all = 1'b0);
  int count;
  count = 0;
  for (int index = 0; index < model_env.sb.pending[port].size(); index++) begin
    if ((all || !model_env.sb.pending[port][index].optional) &&
        int'(model_env.sb.pending[port][index].tc()) == tc) begin
      count++;
    end
  end
  return count;
endfunction

function automatic void walk_send_long(input int source, input int target);
  partners[source].send(make_write(source, target, WALK_LONG_DWS, 7));
  walk_vc1_sent[target]++;
endfunction

// Five sources keep a backlog of 512-byte VC1 writes and VC0 writes of 64 to
// 512 bytes at the target
task automatic walk_stream();
  int source;
  int vc1_owed;
  int vc0_owed;
  while (walk_streaming) begin
    vc1_owed = walk_owed(walk_target, 7);
    vc0_owed = walk_owed(walk_target, 0);
    foreach (WALK_SOURCES[index]) begin
      source = WALK_SOURCES[index];
      if (partners[source].tx_q.size() < 2) begin
        if (walk_vc1 && vc1_owed < WALK_VC1_BACKLOG &&
            ($urandom_range(1) == 1 || vc0_owed >= WALK_VC0_BACKLOG)) begin
          walk_send_long(source, walk_target);
          vc1_owed++;
        end else if (vc0_owed < WALK_VC0_BACKLOG) begin
          partners[source].send(make_write(source, walk_target,
                                           16 + $urandom_range(WALK_LONG_DWS - 16)));
          vc0_owed++;
        end
      end
    end
    @(posedge clk);
  end
endtask

// PHY of the target at half the line rate, held, or in bursts of ready low
task automatic walk_shaper();
  bit     low;
  longint burst_end;
  low       = 1'b0;
  burst_end = 0;
  while (walk_streaming) begin
    case (walk_shape)
      WALK_STEADY: phys[walk_target].rate_num = WALK_HALF_RATE;
      WALK_HELD: begin
        phys[walk_target].rate_num = (longint'(cycle) < walk_held_until) ? 0 : WALK_HALF_RATE;
      end
      default: begin
        if (longint'(cycle) >= burst_end) begin
          low       = !low;
          burst_end = longint'(cycle) + 2 + $urandom_range(12);
        end
        phys[walk_target].rate_num = low ? 0 : WALK_LINE_RATE;
      end
    endcase
    @(posedge clk);
  end
endtask

// Every VC1 write sent to the port has been routed by the switch
task automatic walk_wait_routed(input int port);
  int mark;
  int delivered;
  int waited;
  mark      = model_env.egress_log[port].size();
  delivered = weak_count_tc(port, 0, 7);
  waited    = 0;
  while (delivered + weak_count_tc(port, mark, 7) + walk_owed(port, 7, 1'b1) <
         walk_vc1_sent[port] && waited < WALK_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= WALK_LIMIT) begin
    tb_error($sformatf("port %0d: VC1 writes not all received in %0d cycles", port, waited));
  end
  wait_cycles(WALK_ROUTE_MARGIN);
endtask

task automatic walk_set_vc1(input int port, input bit enable, input bit management);
  if (management) begin
    err_cfg_write(port, CFG_VC1_CTRL, {enable, 23'h0, VC1_TCS}, 4'hF);
  end else begin
    host_cfg_write(port, CFG_VC1_CTRL, {enable, 23'h0, VC1_TCS});
  end
endtask

// ============================================================================
// One leave and return of VC1
// ============================================================================
// Rounds alternate between ports 5 and 3. The PHY of the target runs at half
// the line rate (round 0 and 3), is held for 140 cycles across the disable
// (rounds 1 and 4), or runs in bursts (rounds 2 and 5). The disable goes by
// configuration request or through the management window in turn.
task automatic walk_round(input int round);
  int              target;
  int              previous;
  int              variant;
  int              vc1_owed;
  int              vc0_owed;
  int              waited;
  int              mark;
  int              path_vc1;
  int              vc0_seen;
  int              vc1_seen;
  int              allowed;
  longint unsigned beats;
  longint unsigned disabled_at;
  longint unsigned nullified;
  logic [31:0]     status;
  bit              ok;

  target  = (round % 2 == 0) ? 5 : 3;
  variant = round % 3;
  if (walk_target != target) begin
    previous                = walk_target;
    walk_target             = target;
    phys[previous].rate_num = WALK_LINE_RATE;
  end
  walk_shape = (variant == 2) ? WALK_BURSTS : WALK_STEADY;
  walk_vc1   = 1'b1;

  // Backlog of both VCs
  waited = 0;
  while (!(walk_owed(target, 7) >= WALK_VC1_BUILT && walk_owed(target, 0) >= WALK_VC0_BUILT) &&
         waited < WALK_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  if (waited >= WALK_LIMIT) begin
    tb_error($sformatf("port %0d: no backlog of both VCs in %0d cycles", target, waited));
    return;
  end

  // Last VC1 writes routed while VC1 is still enabled
  walk_vc1 = 1'b0;
  walk_wait_routed(target);
  wait_cycles(23 * round);
  if (variant == 1) begin
    walk_held_until = longint'(cycle) + WALK_HELD_CYCLES;
    walk_shape      = WALK_HELD;
    wait_cycles(WALK_HELD_LEAD);
  end

  // Disable
  vc1_owed  = walk_owed(target, 7);
  vc0_owed  = walk_owed(target, 0);
  nullified = partners[target].rx_nullified;
  if (vc1_owed < WALK_VC1_AT_LEAVE) begin
    tb_error($sformatf("port %0d: only %0d VC1 writes held when VC1 was disabled", target,
                       vc1_owed));
  end
  walk_set_vc1(target, 1'b0, variant == 1);
  disabled_at = cycle;
  beats       = phys[target].tx_tlp_beats;
  mark  = model_env.egress_log[target].size();
  axi_read(port_reg(target, 16'h0000), status);
  if (status[5]) tb_error($sformatf("port %0d: VC1_READY set after VC1 was disabled", target));

  // The partner drops VC1 once the transmit path has passed on what it held
  waited = 0;
  while (phys[target].tx_tlp_beats < beats + WALK_PATH_BEATS && waited < WALK_LIMIT) begin
    @(negedge clk);
    waited++;
  end
  if (waited >= WALK_LIMIT) begin
    tb_error($sformatf("port %0d: the PHY took %0d TLP beats in the %0d cycles after the disable",
                       target, phys[target].tx_tlp_beats - beats, waited));
  end
  @(posedge clk);
  @(negedge clk);
  partners[target].vc1_enable = 1'b0;
  partners[target].leave_vc(1);
  path_vc1 = weak_count_tc(target, mark, 7);
  $display("NOTE  port %0d: VC1 disabled by cycle %0d with %0d VC1 and %0d VC0 writes held, left at the partner at cycle %0d, %0d VC1 writes from the transmit path",
           target, disabled_at, vc1_owed, vc0_owed, cycle, path_vc1);
  if (path_vc1 > 1) begin
    tb_error($sformatf("port %0d: %0d VC1 writes sent after VC1 was disabled", target,
                       path_vc1));
  end

  // VC0 goes on, nothing on VC1
  mark = model_env.egress_log[target].size();
  wait_cycles(WALK_DISABLED);
  walk_shape = WALK_STEADY;
  vc0_seen   = weak_count_tc(target, mark, 0);
  vc1_seen   = weak_count_tc(target, mark, 7);
  $display("NOTE  port %0d: %0d VC0 and %0d VC1 TLPs sent while VC1 was disabled, %0d nullified",
           target, vc0_seen, vc1_seen, partners[target].rx_nullified - nullified);
  if (vc0_seen == 0) tb_error($sformatf("port %0d: no VC0 TLP while VC1 was disabled", target));
  if (vc1_seen != 0) begin
    tb_error($sformatf("port %0d: %0d VC1 TLPs while VC1 was disabled", target, vc1_seen));
  end

  // VC1 initialized again on new credits, which the partner holds back
  allowed = WALK_VC1_HDR[round];
  if (WALK_VC1_DATA[round] / WALK_LONG_CREDITS < allowed) begin
    allowed = WALK_VC1_DATA[round] / WALK_LONG_CREDITS;
  end
  partners[target].set_credits(1, CLASS_P, WALK_VC1_HDR[round], WALK_VC1_DATA[round]);
  partners[target].withhold[1][int'(CLASS_P)] = 1'b1;
  mark = model_env.egress_log[target].size();
  walk_set_vc1(target, 1'b1, variant == 2);
  partners[target].vc1_enable = 1'b1;
  wait_links_active(8'(1 << target), WALK_LIMIT, ok);
  if (!ok) return;

  // The switch ends its VC1 init on the partner's InitFC2, which the slowed
  // PHY passes on after the partner has finished
  waited = 0;
  do begin
    axi_read(port_reg(target, 16'h0000), status);
    waited++;
  end while (!status[5] && waited < 200);
  if (!status[5]) tb_error($sformatf("port %0d: VC1_READY clear after VC1 returned", target));

  // Exactly the new credits are used
  for (int index = 0; index < allowed + 2; index++) begin
    walk_send_long(WALK_SOURCES[index % 5], target);
  end
  waited = 0;
  while (weak_count_tc(target, mark, 7) < allowed && waited < WALK_LIMIT) begin
    @(posedge clk);
    waited++;
  end
  wait_cycles(WALK_COUNT_WAIT);
  vc1_seen = weak_count_tc(target, mark, 7);
  $display("NOTE  port %0d: %0d VC1 writes sent on %0d posted header and %0d data credits",
           target, vc1_seen, WALK_VC1_HDR[round], WALK_VC1_DATA[round]);
  if (vc1_seen != allowed) begin
    tb_error($sformatf("port %0d: %0d VC1 writes sent after VC1 returned, %0d allowed", target,
                       vc1_seen, allowed));
  end
  partners[target].withhold[1][int'(CLASS_P)] = 1'b0;
  partners[target].release_held(1, CLASS_P);
endtask

// ============================================================================
// VC1 leave walk
// ============================================================================
// Six disables of VC1, three on port 5 and three on port 3, each while the
// read engine of the port holds VC1 writes issued and not started and one in
// transmission. Nothing may reach the partner on VC1 while it is disabled,
// except what the transmit path held, VC0 goes on, and once VC1 is
// initialized again exactly its new credits are used. Every write is
// delivered once.
task automatic test_vc_leave_walk();
  partners[5].set_credits(1, CLASS_P, 6, 6 * WALK_LONG_CREDITS);
  partners[3].set_credits(1, CLASS_P, 6, 6 * WALK_LONG_CREDITS);
  bring_up(8'hFF);
  auto_complete_all(1'b1);
  keep_received(1'b0);
  for (int port = 0; port < NUM_PORTS; port++) walk_vc1_sent[port] = 0;

  walk_target    = 5;
  walk_shape     = WALK_STEADY;
  walk_vc1       = 1'b1;
  walk_streaming = 1'b1;
  fork
    walk_stream();
    walk_shaper();
  join_none

  for (int round = 0; round < WALK_ROUNDS; round++) begin
    walk_round(round);
    if (error_count != 0) break;
  end

  walk_streaming = 1'b0;
  @(posedge clk);
  phys[3].rate_num = WALK_LINE_RATE;
  phys[5].rate_num = WALK_LINE_RATE;
  model_close(60000);
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_walk_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "vc_leave_walk": `GSW_TEST(test_vc_leave_walk())
    default:         found = 1'b0;
  endcase
endtask
