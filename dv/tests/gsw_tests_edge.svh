// ============================================================================
// gsw_tests_edge.svh : writes cut at payload cell edges
// ============================================================================

localparam int EDGE_SOURCE    = 1;
localparam int EDGE_TARGET    = 4;
localparam int EDGE_ELSEWHERE = 6;
localparam int EDGE_NEIGHBOUR = 2;
localparam int EDGE_LENGTH    = 128;
localparam int EDGE_HDR_DWS   = 3;
localparam int EDGE_CELL_DWS  = 8;
localparam int EDGE_CELLS     = 15;

// ============================================================================
// Cut write and its followers
// ============================================================================
// Port 1 sends a 512-byte write to port 4 that ends after the given number of
// TLP DWs, with a bad LCRC or nullified, and two whole writes right behind it
// (to port 4 and port 6). The partner replays the cut write after the Nak, or
// sends it whole as its next frame when nullified, so the scoreboard owes
// every write exactly once.
task automatic edge_round(input int written, input bit nullify,
                          input int near_length = 1 + $urandom_range(127),
                          input int far_length = 1 + $urandom_range(127));
  gsw_tlp cut_write;

  cut_write = make_write(EDGE_SOURCE, EDGE_TARGET, EDGE_LENGTH);
  cut_write.tx_truncate_dws = written;
  if (nullify) cut_write.tx_nullify = 1'b1;
  else cut_write.tx_bad_lcrc = 1'b1;

  partners[EDGE_SOURCE].send(cut_write);
  partners[EDGE_SOURCE].send(make_write(EDGE_SOURCE, EDGE_TARGET, near_length));
  partners[EDGE_SOURCE].send(make_write(EDGE_SOURCE, EDGE_ELSEWHERE, far_length));
  chase_settle(20000);
  wait_cycles(2);
  $display("NOTE  cut after %0d DWs, %s, cycle %0d, errors %0d", written,
           nullify ? "nullified" : "bad LCRC", cycle, error_count);
endtask

// ============================================================================
// Cell edge sweep
// ============================================================================
// The two opening rounds broke the ingress write path of port 1 at seed 146:
// a bad LCRC after two whole payload cells (19 DWs), then a copy nullified
// after 22 DWs behind two short writes from port 2 to port 4. Their lengths
// are fixed because the fault needs this exact order of cells. The sweep then
// cuts one DW before, at and after the end of each payload cell, first with
// a bad LCRC and then nullified.
task automatic test_lcrc_cell_edge();
  int rounds;

  bring_up();
  auto_complete_all(1'b1);
  keep_received(1'b0);
  chase_warm_buffer();

  // Opening rounds
  edge_round(EDGE_HDR_DWS + 2 * EDGE_CELL_DWS, 1'b0, 80, 115);
  partners[EDGE_NEIGHBOUR].send(make_write(EDGE_NEIGHBOUR, EDGE_TARGET, 15));
  partners[EDGE_NEIGHBOUR].send(make_write(EDGE_NEIGHBOUR, EDGE_TARGET, 3));
  @(posedge clk);
  edge_round(EDGE_HDR_DWS + 2 * EDGE_CELL_DWS + 3, 1'b1, 100, 83);
  rounds = 2;

  // Sweep
  for (int pass = 0; pass < 2; pass++) begin
    for (int end_cell = 1; end_cell <= EDGE_CELLS; end_cell++) begin
      for (int offset = -1; offset <= 1; offset++) begin
        if (error_count != 0) return;
        edge_round(EDGE_HDR_DWS + EDGE_CELL_DWS * end_cell + offset, pass == 1);
        rounds++;
      end
    end
  end
  if (error_count != 0) return;

  $display("NOTE  %0d cut writes from port %0d to port %0d", rounds, EDGE_SOURCE, EDGE_TARGET);
  model_close(60000);
  check_credits_restored();
endtask

// ============================================================================
// Dispatch
// ============================================================================
task automatic gsw_run_edge_test(input string name, output bit found);
  found = 1'b1;
  case (name)
    "lcrc_cell_edge": `GSW_TEST(test_lcrc_cell_edge())
    default:          found = 1'b0;
  endcase
endtask
