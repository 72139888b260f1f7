// A test passes only when no check failed and every check it declared as required ran, so a
// component that silently did nothing fails the test.
class hoh_tb_log;
  static int errors = 0;
  static int passes[string];
  static int failures[string];
  static bit required[string];
  static int max_messages = 20;
  static int armed[string];
  static int caught[string];

  // the next failure of this check is wanted, for tests that show a check can fail
  static function void expect_failure(string name, int times = 1);
    armed[name] = armed.exists(name) ? armed[name] + times : times;
  endfunction

  static function void require(string name);
    required[name] = 1'b1;
  endfunction

  static function void pass(string name);
    if (passes.exists(name)) passes[name]++;
    else passes[name] = 1;
  endfunction

  static function void fail(string name, string message);
    if (armed.exists(name) && armed[name] > 0) begin
      armed[name]--;
      caught[name] = caught.exists(name) ? caught[name] + 1 : 1;
      $display("[%0t] expected failure of %s: %s", $time, name, message);
      return;
    end
    errors++;
    if (failures.exists(name)) failures[name]++;
    else failures[name] = 1;
    if (failures[name] <= max_messages) $error("%s: %s", name, message);
  endfunction

  static function bit check(bit ok, string name, string message = "");
    if (ok) pass(name);
    else fail(name, message);
    return ok;
  endfunction

  static function int count(string name);
    return passes.exists(name) ? passes[name] : 0;
  endfunction

  static function void note(string message);
    $display("[%0t] %s", $time, message);
  endfunction

  // summary and the final verdict line
  static function bit report();
    bit ok;
    ok = (errors == 0);
    foreach (passes[name]) $display("check %s: %0d passed", name, passes[name]);
    foreach (failures[name]) $display("check %s: %0d FAILED", name, failures[name]);
    foreach (caught[name]) $display("check %s: %0d failed as planted", name, caught[name]);
    foreach (armed[name]) begin
      if (armed[name] > 0) begin
        $error("check %s did not fail as planted", name);
        ok = 1'b0;
      end
    end
    foreach (required[name]) begin
      if (!passes.exists(name) && !failures.exists(name)) begin
        $error("check %s never ran", name);
        ok = 1'b0;
      end
    end
    if (ok) $display("TEST PASSED");
    else $display("TEST FAILED, %0d errors", errors);
    return ok;
  endfunction
endclass
