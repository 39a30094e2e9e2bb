// Checker failure count

package alb_chk_pkg;

  // Failed assertions of every bound checker, read by the verdict of each testbench
  int unsigned failures = 0;

endpackage
