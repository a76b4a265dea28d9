// Set-driven unit testbench checks

  initial clk = 1'b0;
  always #5 clk = ~clk;

  function automatic void fail(string message);
    $display("FAIL: [%s] %s (cycle %0d)", set_name, message, cycle);
    mismatches++;
    if (mismatches >= mismatches_max) begin
      $fatal(1, "FAIL: too many mismatches");
    end
  endfunction

  function automatic bit chance(int percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic string vector_folder();
    string folder;
    if (!$value$plusargs("VEC_DIR=%s", folder)) begin
      $fatal(1, "FAIL: +VEC_DIR=<folder> not given");
    end
    return folder;
  endfunction
