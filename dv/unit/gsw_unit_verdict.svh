// ============================================================================
// gsw_unit_verdict.svh : result line of a unit testbench
// ============================================================================

// Included in the testbench module, which declares errors and test_name
task automatic report_verdict();
  if (errors == 0) begin
    $display("RESULT: PASS %s", test_name);
    $finish;
  end else begin
    $display("RESULT: FAIL %s %0d errors", test_name, errors);
    $fatal(1, "%s failed", test_name);
  end
endtask
