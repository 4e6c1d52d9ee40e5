// Failure count of the bound checkers

package sam_check_pkg;
  int failures;
  int corrections_checked;
  int descriptors_checked;
  int print_limit = 40;

  // print the first failures only, count all of them
  function automatic void fail(string message);
    failures++;
    if (failures <= print_limit) $display("ASSERTION at time %0t: %s", $time, message);
    if (failures == print_limit) $display("further assertion failures not printed");
  endfunction
endpackage
