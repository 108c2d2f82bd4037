// ============================================================================
// tb_bfm_loop.sv : two link partners back to back
// ============================================================================

module tb_bfm_loop;

  timeunit 1ns;
  timeprecision 1ps;

  import gsw_pkg::*;
  import gsw_tb_pkg::*;

  logic      clk = 1'b0;
  logic      rst_n = 1'b0;
  string     test_name = "loop_basic";
  phy_beat_t wire_beat[2];

  always #1.111ns clk = ~clk;
  always @(negedge clk) cycle++;

  // ==========================================================================
  // Two sides, each a PHY model and a partner
  // ==========================================================================
  // The switch side of one PHY model feeds the other, both at full rate, so
  // every beat offered is also taken.
  for (genvar side = 0; side < 2; side++) begin : g_side
    phy_beat_t  partner_tx;
    phy_beat_t  partner_rx;
    logic       partner_up;
    logic       partner_take;
    logic [4:0] partner_inject;
    logic       ready;
    logic       link;

    gsw_phy_model #(
      .PORT(side)
    ) u_phy (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .phy_rx_o         (wire_beat[side]),
      .link_up_o        (link),
      .phy_tx_i         (wire_beat[1-side]),
      .phy_tx_ready_o   (ready),
      .retrain_req_i    (1'b0),
      .link_disable_i   (1'b0),
      .partner_link_up_o(partner_up),
      .partner_take_o   (partner_take),
      .partner_beat_i   (partner_tx),
      .partner_beat_o   (partner_rx),
      .partner_inject_o (partner_inject)
    );

    gsw_partner_bfm #(
      .PORT(side)
    ) u_partner (
      .clk_i      (clk),
      .link_up_i  (partner_up),
      .rx_beat_i  (partner_rx),
      .rx_inject_i(partner_inject),
      .tx_take_i  (partner_take),
      .tx_beat_o  (partner_tx)
    );
  end

  // ==========================================================================
  // Traffic and checks
  // ==========================================================================
  gsw_tlp expected[2][$];

  task automatic wait_active();
    while (!(partners[0].active() && partners[1].active())) @(posedge clk);
  endtask

  task automatic queue_traffic(input int count);
    for (int side = 0; side < 2; side++) begin
      for (int index = 0; index < count; index++) begin
        gsw_tlp tlp;
        case ($urandom_range(3))
          0: tlp = tlp_mem_write(64'h1000 + 64'(index * 64), pattern(1 + $urandom_range(127),
                                 32'(index)), 16'(side), 8'(index));
          1: tlp = tlp_mem_read(64'h1_0000_2000 + 64'(index * 64), 1 + $urandom_range(127),
                                16'(side), 8'(index));
          2: tlp = tlp_completion(16'h0100, STATUS_SC, 16'h0200, 8'(index), 7'h0, 12'd64,
                                  pattern($urandom_range(16), 32'(index)));
          default: tlp = tlp_message(8'h20, ROUTE_LOCAL, 16'(side), 8'(index));
        endcase
        partners[side].send(tlp);
        expected[side].push_back(tlp);
      end
    end
  endtask

  // Every TLP arrives once, in order, and every partner drains
  task automatic check_delivery(input int unsigned timeout);
    repeat (timeout) begin
      @(posedge clk);
      for (int side = 0; side < 2; side++) begin
        gsw_tlp seen;
        string  diff;
        while (partners[1-side].pop_rx(seen)) begin
          gsw_tlp want = expected[side].pop_front();
          if (want == null) begin
            tb_error($sformatf("side %0d: unexpected %s", side, seen.sprint()));
          end else if (!want.compare(seen, diff)) begin
            tb_error($sformatf("side %0d seq %0d: %s", side, seen.seq, diff));
          end
        end
      end
      if (expected[0].size() == 0 && expected[1].size() == 0 && partners[0].idle() &&
          partners[1].idle()) begin
        return;
      end
    end
    tb_error($sformatf("%0d and %0d TLPs not delivered", expected[0].size(),
                       expected[1].size()));
  endtask

  // 0x66 non-posted header credits: request 102 goes out, 103 waits for the
  // UpdateFC that the release sends
  task automatic worked_example();
    gsw_tlp seen;
    int     received = 0;

    for (int index = 0; index < 103; index++) begin
      gsw_tlp tlp = tlp_mem_read(64'h4000 + 64'(index * 4), 1, 16'h0000, 8'(index));
      partners[0].send(tlp);
      expected[0].push_back(tlp);
    end
    repeat (3000) @(posedge clk);
    received = partners[1].rx_q.size();
    if (received != 102) tb_error($sformatf("%0d requests before the UpdateFC", received));
    partners[1].release_held(0, CLASS_NP);
  endtask

  initial begin
    build_env();
    void'($value$plusargs("TEST=%s", test_name));
    for (int side = 0; side < 2; side++) phys[side].set_rate(1'b1);

    // Tight credits on some types so that UpdateFC gates traffic
    partners[0].set_credits(0, CLASS_P, 8, 40);
    partners[0].release_delay = 30;
    partners[1].set_credits(0, CLASS_NP, 4, 0);
    partners[1].set_credits(0, CLASS_CPL, 6, 20);

    if (test_name == "loop_worked") partners[1].set_worked_example();

    #5ns;
    rst_n = 1'b1;
    wait_active();

    if (test_name == "loop_worked") begin
      worked_example();
    end else begin
      queue_traffic(200);
    end

    if (test_name == "loop_errors") begin
      for (int side = 0; side < 2; side++) begin
        phys[side].tx_lcrc_per_mille = 20;
        phys[side].tx_bad_dllp       = 30;
      end
      partners[0].tx_q[5].tx_nullify = 1'b1;
    end
    check_delivery(200000);

    // Link down with traffic queued, then clean traffic after retraining
    if (test_name == "loop_errors") begin
      queue_traffic(50);
      repeat (300) @(posedge clk);
      for (int side = 0; side < 2; side++) begin
        partners[side].hold_tx = 1'b1;
        phys[side].link_down(20);
      end
      repeat (50) @(posedge clk);
      wait_active();
      for (int side = 0; side < 2; side++) begin
        expected[side].delete();
        partners[side].rx_q.delete();
        partners[side].tx_q.delete();
        partners[side].hold_tx          = 1'b0;
        phys[side].tx_lcrc_per_mille    = 0;
      end
      queue_traffic(100);
      check_delivery(200000);
    end

    if (partners[0].replays + partners[1].replays == 0 && test_name == "loop_errors") begin
      tb_error("no replay seen");
    end
    if (error_count == 0) begin
      $display("RESULT: PASS %s", test_name);
      $finish;
    end else begin
      $display("RESULT: FAIL %s %0d errors", test_name, error_count);
      $fatal(1, "%0d errors", error_count);
    end
  end

  initial begin
    #2ms;
    $display("RESULT: FAIL %s %0d errors", test_name, error_count + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
