// Failure, watchdog and address helpers of the csr benches; the including
// module declares clk, cycle, test_name and WatchdogCycles

  task automatic fail(input string msg);
    $display("TEST FAILED: [%s] %s (cycle %0d)", test_name, msg, cycle);
    $finish;
  endtask

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("TEST FAILED: [%s] watchdog after %0d cycles", test_name, WatchdogCycles);
      $fatal(1, "watchdog");
    end
  end

  task automatic cycles(input int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic logic [15:0] caddr(input int ctx, input logic [15:0] offset);
    return 16'(32'h100 * (ctx + 1)) + offset;
  endfunction
