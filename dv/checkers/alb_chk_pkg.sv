// Checker failure count

package alb_chk_pkg;

  // Keep the count in a class, because assertions inside always_ff blocks of many checkers
  // write it, and a package variable written from always_ff may have one writer only.
  class failure_count;
    static int unsigned value = 0;
  endclass

  // Note one failed assertion
  function automatic void note_failure();
    failure_count::value++;
  endfunction

  // Failed assertions of every bound checker, read by the verdict of each testbench
  function automatic int unsigned failures();
    return failure_count::value;
  endfunction

endpackage
