// Every bin keeps its own count, because the simulators' coverage totals read zero. The counts
// are shared by every cover module of a run and printed once at its end, each bin by name.
package hoh_cover_pkg;

  int unsigned counts[string];
  bit printed = 1'b0;

  function automatic void declare(string name);
    if (!counts.exists(name)) counts[name] = 0;
  endfunction

  // a name outside the declared bins becomes a bin of its own
  function automatic void hit(string name);
    declare(name);
    counts[name]++;
  endfunction

  function automatic void print_once();
    if (printed) return;
    printed = 1'b1;
    foreach (counts[name]) $display("COVER %s %0d", name, counts[name]);
  endfunction

endpackage
