// CYCLE WATCHDOG
// Every wait on the unit is armed with a cycle limit before it starts, so a unit that stalls ends
// the run at once, naming the wait. A testbench may define EZ_WATCHDOG_DETAIL as a string
// expression that adds what is still open, and set watchdog_verdict to the summary line its
// runner reads.
`ifndef EZ_WATCHDOG_DETAIL
`define EZ_WATCHDOG_DETAIL ""
`endif

longint watchdog_cycle = 0;
string wait_name = "";
longint wait_limit = 0;  // 0 while no wait is armed
longint wait_start = 0;
string watchdog_verdict = "TEST FAILED on the cycle watchdog";

task automatic arm(input string name, input longint limit);
  wait_name = name;
  wait_start = watchdog_cycle;
  wait_limit = limit;
endtask

task automatic disarm();
  wait_limit = 0;
endtask

always @(posedge clk) begin
  watchdog_cycle <= watchdog_cycle + 1;
  if (wait_limit > 0 && watchdog_cycle - wait_start >= wait_limit) begin
    $error("%s: still waiting%s after %0d cycles", wait_name, `EZ_WATCHDOG_DETAIL,
           watchdog_cycle - wait_start);
    $display("%s", watchdog_verdict);
    $finish;
  end
end
