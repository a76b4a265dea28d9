// Unit testbench clock and error count

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string message);
    $display("FAIL: %s (cycle %0d)", message, cycle);
    errors++;
    if (errors >= 10) begin
      $fatal(1, "FAIL: too many mismatches");
    end
  endfunction
