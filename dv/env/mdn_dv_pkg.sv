package mdn_dv_pkg;

  // advanced by the testbench at every falling edge, so it is stable at the rising edge
  longint      cycle_count;
  int unsigned error_count;
  bit          capture_errors;
  string       captured[$];

  // errors can be captured instead of raised, so the env self-tests can make them fire on purpose
  function automatic void fail(string message);
    if (capture_errors) begin
      captured.push_back(message);
    end else begin
      error_count++;
      $error("%s", message);
    end
  endfunction

  function automatic int unsigned take_captured(string pattern);
    int unsigned count = 0;
    string rest[$];
    foreach (captured[i]) begin
      if (contains(captured[i], pattern)) count++;
      else rest.push_back(captured[i]);
    end
    captured = rest;
    return count;
  endfunction

  function automatic bit contains(string text, string pattern);
    if (pattern.len() == 0) return 1;
    for (int i = 0; i + pattern.len() <= text.len(); i++) begin
      if (text.substr(i, i + pattern.len() - 1) == pattern) return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned random_range(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

endpackage
