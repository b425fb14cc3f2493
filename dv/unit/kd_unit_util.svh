// ERRORS
// Included inside the module of every unit bench. The first error names the failure, and only
// the first 20 are printed.
int errors = 0;
string first_error = "";

function automatic void fail(string why);
  errors++;
  if (first_error == "") first_error = why;
  if (errors <= 20) $display("%0t ERROR %s", $time, why);
endfunction

// RESULT
// Exactly one result line, and a failed run also exits with an error status.
task automatic finish_unit(string name);
  if (errors == 0) $display("TEST PASSED %s", name);
  else $display("TEST FAILED %s: %s (%0d errors)", name, first_error, errors);
  if (errors != 0) $fatal(1);
  $finish;
endtask
