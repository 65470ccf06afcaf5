// Failure count of the bound checkers

package jc_sva_pkg;

  // Raised in every checker's failure action, so that a test can end on it
  int unsigned failures = 0;

endpackage
