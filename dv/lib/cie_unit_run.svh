// Unit testbench run control

// Stop a run that keeps failing or never ends, with a FAIL line the make target counts
function automatic void stop_run(string reason);
  $display("[%s] ERROR cycle %0d: %s", UNIT_NAME, cycle, reason);
  $display("FAIL run stopped: %s", reason);
  $display("[%s] %0d passed, %0d failed", UNIT_NAME, passed, failed + 1);
  $finish;
endfunction

always @(posedge clk) begin
  if (cycle > CYCLE_LIMIT) begin
    stop_run($sformatf("cycle watchdog, no end after %0d cycles", CYCLE_LIMIT));
  end
end

function automatic void fail(string message);
  errors++;
  if (errors >= ERROR_LIMIT) begin
    stop_run($sformatf("more than %0d errors", ERROR_LIMIT));
  end
  if (errors <= ERRORS_SHOWN) begin
    $display("[%s] ERROR cycle %0d: %s", UNIT_NAME, cycle, message);
  end
endfunction

// Count a finished test, which fails when it checked nothing
function automatic void count_test(string name, int unsigned errors_before,
                                   int unsigned checks_before);
  if (checks == checks_before) begin
    fail("no result was checked");
  end
  if (errors == errors_before) begin
    passed++;
    $display("PASS %s (%0d checks)", name, checks - checks_before);
  end else begin
    failed++;
    $display("FAIL %s (%0d errors)", name, errors - errors_before);
  end
endfunction
