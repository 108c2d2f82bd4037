// ============================================================================
// gsw_dll_tb_report.svh : errors, result and watchdog of the DLL testbenches
// ============================================================================

// Included in tb_dll_rx and tb_dll_tx, which declare errors, cycle,
// test_name and WATCHDOG_MAX
function automatic void fail(input string text);
  errors++;
  $display("ERROR: [%0d] %s", cycle, text);
endfunction

`include "gsw_unit_verdict.svh"

// CRC functions against the worked examples. The check waits 1 ns so that the
// result line carries the test name read at time 0.
initial begin
  string problem;
  #1ns;
  problem = crc_example_error();
  if (problem != "") begin
    fail(problem);
    report_verdict();
  end
end

initial begin
  wait (cycle >= WATCHDOG_MAX);
  fail("watchdog expired");
  report_verdict();
end
