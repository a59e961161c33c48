// Shared testbench bookkeeping: error count and result line.
package hm_tb_pkg;

  int unsigned error_count = 0;
  int unsigned error_print_limit = 20;

  function automatic void tb_error(input string message);
    error_count++;
    if (error_count <= error_print_limit) $display("[%0t] ERROR: %s", $realtime, message);
    if (error_count == error_print_limit) $display("further errors are counted but not printed");
  endfunction

  function automatic void tb_check(input bit condition, input string message);
    if (!condition) tb_error(message);
  endfunction

  function automatic void tb_check_eq(input longint seen, input longint expected,
                                      input string what);
    if (seen != expected)
      tb_error($sformatf("%s: expected 0x%0h, seen 0x%0h", what, expected, seen));
  endfunction

  // One line at the end of every test; a missing line is a failure.
  function automatic void tb_report(input int unsigned extra_errors = 0);
    int unsigned total;
    total = error_count + extra_errors;
    if (total == 0) begin
      $display("TB_RESULT: PASS");
    end else begin
      $display("TB_RESULT: FAIL %0d errors", total);
      $error("test failed with %0d errors", total);
    end
  endfunction

endpackage
