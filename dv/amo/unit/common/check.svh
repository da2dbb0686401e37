  // CHECK
  // Every failure is counted. Only the first FAIL_LINES are printed, or all of them when
  // FAIL_LINES is 0.
  task automatic check(input logic condition, input string what);
    if (!condition) begin
      errors++;
      if (FAIL_LINES == 0 || errors <= FAIL_LINES) begin
        $display("FAIL cycle %0d: %s", cycle, what);
      end
    end
  endtask
