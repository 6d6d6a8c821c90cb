// Check and measurement log of one test

class tk_scoreboard;

  int unsigned checks;
  int unsigned errors;
  string failures[$];

  function void check(bit condition, string name, string message = "");
    checks++;
    if (!condition) begin
      errors++;
      failures.push_back($sformatf("%s %s", name, message));
      $display("[%0t] CHECK FAILED %s %s", $time, name, message);
    end
  endfunction

  // A figure with its upper or lower bound, printed in one greppable line
  function void measure_max(string name, real value, real limit, string unit);
    $display("MEASURE %s %.4f %s limit <= %.4f %s", name, value, unit, limit,
             value <= limit ? "PASS" : "FAIL");
    check(value <= limit, name, $sformatf("%.4f %s above %.4f", value, unit, limit));
  endfunction

  function void measure_min(string name, real value, real limit, string unit);
    $display("MEASURE %s %.4f %s limit >= %.4f %s", name, value, unit, limit,
             value >= limit ? "PASS" : "FAIL");
    check(value >= limit, name, $sformatf("%.4f %s below %.4f", value, unit, limit));
  endfunction

  function void measure_band(string name, real value, real low, real high, string unit);
    bit inside_band;
    inside_band = value >= low && value <= high;
    $display("MEASURE %s %.4f %s limit [%.4f, %.4f] %s", name, value, unit, low, high,
             inside_band ? "PASS" : "FAIL");
    check(inside_band, name, $sformatf("%.4f %s outside [%.4f, %.4f]", value, unit, low, high));
  endfunction

  function void info(string name, real value, string unit);
    $display("MEASURE %s %.4f %s (no limit)", name, value, unit);
  endfunction

  function bit passed();
    return errors == 0 && checks > 0;
  endfunction

  // A test that checked nothing has not passed
  function void final_report(string test_name);
    $display("SUMMARY %s: %0d checks, %0d failed", test_name, checks, errors);
    foreach (failures[i]) $display("  failed: %s", failures[i]);
    if (checks == 0) $display("  no check ran");
    if (passed()) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
      $error("%s failed", test_name);
    end
  endfunction

endclass
