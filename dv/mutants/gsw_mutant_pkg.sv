// ============================================================================
// gsw_mutant_pkg.sv : planted fault chosen at run time
// ============================================================================

package gsw_mutant_pkg;

  function automatic int unsigned fault_from_plusarg();
    int unsigned id = 0;
    void'($value$plusargs("MUTANT=%d", id));
    return id;
  endfunction

  // Row of the fault table that the shared copy applies, 0 for none
  int unsigned fault = fault_from_plusarg();

endpackage
