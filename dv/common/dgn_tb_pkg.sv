// =============================================================================
// dgn_tb_pkg.sv : shared testbench checks and end-of-test report
// =============================================================================

package dgn_tb_pkg;

  int unsigned checks = 0;
  int unsigned errors = 0;

  // Count one check. A failure stops the run at once through $error.
  function automatic void check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      errors++;
      $error("CHECK FAILED: %s", what);
    end
  endfunction

  // A test that checked nothing fails
  function automatic void finish(input string name);
    if (errors != 0 || checks == 0) begin
      $fatal(1, "%s: FAIL, %0d of %0d checks failed", name, errors, checks);
    end
    $display("%s: PASS, %0d checks", name, checks);
    $finish;
  endfunction

endpackage
