// Result bookkeeping of the array unit testbench
package arrays_tb_pkg;

  int passed = 0;
  int failed = 0;

  function automatic void report(string name, int errors, string note);
    if (errors == 0) begin
      $display("PASS %s %s", name, note);
      passed++;
    end else begin
      $display("FAIL %s: %0d errors %s", name, errors, note);
      failed++;
    end
  endfunction

endpackage
