// Q-Channel unit testbench

module tb_qch;

  import bth_pkg::*;

  localparam int unsigned ANSWER_CYCLES_MAX = 8;
  // Two synchronizer flops and an output flop
  localparam int unsigned ANSWER_CYCLES_MIN = 3;
  localparam int unsigned RANDOM_ROUNDS = 300;
  localparam realtime HALF_PERIOD = 5ns;

  // Clock and reset
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #(HALF_PERIOD) clk = ~clk;
  end

  // Controller and core side
  logic qreqn = 1'b1;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic core_busy = 1'b0;
  logic apb_active = 1'b0;
  logic core_clk_enable;
  logic core_clk;

  bth_regs_qch u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_qreqn          (qreqn),
      .o_qacceptn       (qacceptn),
      .o_qdeny          (qdeny),
      .o_qactive        (qactive),
      .i_core_busy      (core_busy),
      .i_apb_active     (apb_active),
      .o_core_clk_enable(core_clk_enable)
  );

  // Gate the core clock as the top level does
  bth_clock_gate u_gate (
      .i_clk       (clk),
      .i_enable    (core_clk_enable),
      .i_force_open(!rst_n),
      .o_gclk      (core_clk)
  );

  int core_edges;

  initial begin
    core_edges = 0;
    forever begin
      @(posedge core_clk);
      core_edges++;
    end
  end

  // Bookkeeping
  int errors = 0;
  int checks = 0;
  int cycle;

  task automatic fail(input string message);
    errors++;
    $display("[tb_qch] ERROR at cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $display("[tb_qch] FAIL: too many errors");
      $fatal(1);
    end
  endtask

  task automatic check(input string what, input logic actual, input logic expected);
    checks++;
    if (actual !== expected) begin
      fail($sformatf("%s: got %b, expected %b", what, actual, expected));
    end
  endtask

  // Advance to just after the next falling edge, where the testbench drives
  task automatic tick(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      #1ns;
    end
  endtask

  // Change the request at a random point of the cycle, away from the rising edge
  task automatic drive_qreqn(input logic value);
    int offset;
    offset = $urandom_range(0, 7);
    if (offset >= 4) offset++;
    repeat (offset) #1ns;
    qreqn = value;
  endtask

  // ---------------------------------------------------------------------------
  // Cycle monitor, sampling on the falling edge
  // ---------------------------------------------------------------------------

  // The rising edge between two samples sees the enable of the earlier sample and the
  // testbench inputs of the later one, because inputs change just after a falling edge.
  logic prev_valid;
  logic prev_enable;
  int   prev_edges;

  initial begin
    cycle = 0;
    prev_valid = 1'b0;
    forever begin
      @(negedge clk);
      cycle++;
      if (prev_valid) begin
        monitor_cycle();
      end
      prev_valid  = 1'b1;
      prev_enable = core_clk_enable;
      prev_edges  = core_edges;
    end
  end

  task automatic monitor_cycle();
    int edges;

    // Count a core edge exactly when the gate held the enable or reset forced it open
    edges = core_edges - prev_edges;
    checks++;
    if (edges != ((prev_enable || !rst_n) ? 1 : 0)) begin
      fail($sformatf("%0d core edges with enable %b and reset %b", edges, prev_enable, !rst_n));
    end

    // Check the run state in reset and QACTIVE out of it
    if (!rst_n) begin
      check("QACCEPTn in reset", qacceptn, 1'b1);
      check("QDENY in reset", qdeny, 1'b0);
      check("clock enable in reset", core_clk_enable, 1'b1);
      check("QACTIVE in reset", qactive, 1'b0);
    end else begin
      check("QACTIVE after core work or APB activity", qactive, core_busy || apb_active);
    end

    // Stop the clock only while accepted, and never give both answers
    if (!core_clk_enable && qacceptn) fail("core clock stopped with QACCEPTn high");
    if (!qacceptn && qdeny) fail("QACCEPTn low with QDENY high");
  endtask

  // ---------------------------------------------------------------------------
  // Controller
  // ---------------------------------------------------------------------------

  // Drop the request and return 1 when it is accepted, 0 when it is denied
  task automatic request(input string what, output logic accepted);
    int waited;
    drive_qreqn(1'b0);
    waited = 0;
    while (qacceptn && !qdeny) begin
      tick();
      waited++;
      if (waited > ANSWER_CYCLES_MAX) begin
        fail($sformatf("%s: no answer within %0d cycles", what, ANSWER_CYCLES_MAX));
        accepted = 1'b0;
        return;
      end
    end
    if (waited < ANSWER_CYCLES_MIN) begin
      fail($sformatf("%s: answered after %0d cycles, faster than the synchronizer", what, waited));
    end
    accepted = !qacceptn;
    if (accepted) begin
      check($sformatf("%s: QDENY with the accept", what), qdeny, 1'b0);
      check($sformatf("%s: clock enable with the accept", what), core_clk_enable, 1'b0);
    end else begin
      check($sformatf("%s: clock enable with the deny", what), core_clk_enable, 1'b1);
    end
  endtask

  // Raise the request from STOPPED and wait for the accept to rise
  task automatic wake(input string what);
    int waited;
    int enable_cycle;
    drive_qreqn(1'b1);
    waited = 0;
    enable_cycle = -1;
    while (!qacceptn) begin
      if (qdeny) fail($sformatf("%s: QDENY during the exit", what));
      if (core_clk_enable && enable_cycle < 0) enable_cycle = cycle;
      tick();
      waited++;
      if (waited > ANSWER_CYCLES_MAX) begin
        fail($sformatf("%s: QACCEPTn did not rise within %0d cycles", what, ANSWER_CYCLES_MAX));
        return;
      end
    end
    if (waited < ANSWER_CYCLES_MIN) begin
      fail($sformatf("%s: exit after %0d cycles, faster than the synchronizer", what, waited));
    end
    if (enable_cycle < 0 || enable_cycle >= cycle) begin
      fail($sformatf("%s: core clock not running before QACCEPTn rose", what));
    end
    check($sformatf("%s: clock enable after the exit", what), core_clk_enable, 1'b1);
  endtask

  // Raise the request after a deny and wait for QDENY to fall
  task automatic withdraw(input string what);
    int waited;
    drive_qreqn(1'b1);
    waited = 0;
    while (qdeny) begin
      if (!qacceptn) fail($sformatf("%s: QACCEPTn fell during the continue", what));
      tick();
      waited++;
      if (waited > ANSWER_CYCLES_MAX) begin
        fail($sformatf("%s: QDENY did not fall within %0d cycles", what, ANSWER_CYCLES_MAX));
        return;
      end
    end
    if (waited < ANSWER_CYCLES_MIN) begin
      fail($sformatf("%s: continue after %0d cycles, faster than the synchronizer", what, waited));
    end
    check($sformatf("%s: QACCEPTn after the continue", what), qacceptn, 1'b1);
  endtask

  // Stay in STOPPED and check that the core sees no edge
  task automatic hold_stopped(input string what, input int count);
    int edges_before;
    edges_before = core_edges;
    repeat (count) begin
      tick();
      check($sformatf("%s: QACCEPTn while stopped", what), qacceptn, 1'b0);
      check($sformatf("%s: QDENY while stopped", what), qdeny, 1'b0);
      check($sformatf("%s: clock enable while stopped", what), core_clk_enable, 1'b0);
    end
    checks++;
    if (core_edges != edges_before) begin
      fail($sformatf("%s: %0d core edges while stopped", what, core_edges - edges_before));
    end
  endtask

  // Stay in DENIED and check that the core keeps running
  task automatic hold_denied(input string what, input int count);
    int edges_before;
    edges_before = core_edges;
    repeat (count) begin
      tick();
      check($sformatf("%s: QACCEPTn while denied", what), qacceptn, 1'b1);
      check($sformatf("%s: QDENY while denied", what), qdeny, 1'b1);
    end
    checks++;
    if (core_edges != edges_before + count) begin
      fail($sformatf(
           "%s: %0d core edges in %0d denied cycles", what, core_edges - edges_before, count));
    end
  endtask

  task automatic apply_reset(input int count);
    rst_n = 1'b0;
    tick(count);
    rst_n = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_accept_idle();
    logic accepted;
    $display("[tb_qch] quiescence granted when idle");
    for (int round = 0; round < 8; round++) begin
      tick($urandom_range(1, 6));
      request("idle request", accepted);
      check("idle request accepted", accepted, 1'b1);
      hold_stopped("idle request", $urandom_range(1, 12));
      wake("idle request");
    end
  endtask

  task automatic test_deny_busy();
    logic accepted;
    $display("[tb_qch] denied with work pending, then withdrawn");
    for (int round = 0; round < 6; round++) begin
      tick($urandom_range(1, 6));
      core_busy = 1'b1;
      request("busy request", accepted);
      check("busy request denied", accepted, 1'b0);
      hold_denied("busy request", $urandom_range(1, 6));

      // Stay denied after the work drains, until the request is withdrawn
      core_busy = 1'b0;
      hold_denied("drained while denied", $urandom_range(1, 6));
      withdraw("busy request");
      tick($urandom_range(0, 3));

      // Accept the next request now that the core is idle
      request("request after the deny", accepted);
      check("request after the deny accepted", accepted, 1'b1);
      hold_stopped("request after the deny", 2);
      wake("request after the deny");
    end
  endtask

  task automatic test_wake_by_qactive();
    logic accepted;
    int   waited;
    $display("[tb_qch] wake-up through QACTIVE and QREQn rising");
    for (int round = 0; round < 4; round++) begin
      tick(2);
      request("request before the wake", accepted);
      check("request before the wake accepted", accepted, 1'b1);
      hold_stopped("before the wake", $urandom_range(1, 5));

      // Flag work while stopped, which must not open the clock by itself
      core_busy = 1'b1;
      tick();
      check("QACTIVE with work while stopped", qactive, 1'b1);
      hold_stopped("work waiting for the controller", $urandom_range(1, 5));
      check("QACTIVE held while stopped", qactive, 1'b1);

      // Wake as a controller would on QACTIVE
      wake("wake on QACTIVE");
      waited = 0;
      while (waited < 3) begin
        tick();
        waited++;
      end
      core_busy = 1'b0;
      tick(2);
      check("QACTIVE after the work", qactive, 1'b0);
    end
  endtask

  task automatic test_apb_while_stopped();
    logic accepted;
    $display("[tb_qch] APB accesses and a held write while stopped");
    tick(2);
    request("request before the APB access", accepted);
    check("request before the APB access accepted", accepted, 1'b1);

    // Serve a read, which raises QACTIVE only while it lasts
    apb_active = 1'b1;
    hold_stopped("APB read while stopped", 3);
    apb_active = 1'b0;
    hold_stopped("after the APB read", 2);
    check("QACTIVE after the APB read", qactive, 1'b0);

    // Keep a held write pending until the controller wakes the core
    apb_active = 1'b1;
    hold_stopped("write held while stopped", 6);
    check("QACTIVE with a held write", qactive, 1'b1);
    wake("wake for the held write");
    tick();
    apb_active = 1'b0;
    tick(2);
    check("QACTIVE after the held write", qactive, 1'b0);

    // A write in the accept cycle does not stop the accept, and it raises QACTIVE
    tick(2);
    apb_active = 1'b1;
    request("request with an APB write", accepted);
    check("request with an APB write accepted", accepted, 1'b1);
    check("QACTIVE with the write at the accept", qactive, 1'b1);
    hold_stopped("write at the accept", 3);
    wake("wake for the write at the accept");
    apb_active = 1'b0;
    tick(2);
  endtask

  task automatic test_reset_during_handshake();
    logic accepted;
    int   edges_before;
    $display("[tb_qch] QREQn toggling across reset");

    // Reset while stopped, with the request toggling in reset and low at its end
    tick(2);
    request("request before reset", accepted);
    check("request before reset accepted", accepted, 1'b1);
    rst_n = 1'b0;
    for (int i = 0; i < int'(RESET_CYCLES_MIN); i++) begin
      tick();
      qreqn = 1'(i % 2);
    end
    qreqn = 1'b0;
    tick();
    rst_n = 1'b1;
    request("request held across reset", accepted);
    check("request held across reset accepted", accepted, 1'b1);
    hold_stopped("after reset", 2);
    wake("after reset");

    // Reset while denied, released with the request withdrawn
    tick(2);
    core_busy = 1'b1;
    request("busy request before reset", accepted);
    check("busy request before reset denied", accepted, 1'b0);
    rst_n = 1'b0;
    tick(2);
    qreqn = 1'b1;
    tick(int'(RESET_CYCLES_MIN));
    rst_n = 1'b1;
    core_busy = 1'b0;
    edges_before = core_edges;
    for (int i = 0; i < 10; i++) begin
      tick();
      check("QACCEPTn after reset", qacceptn, 1'b1);
      check("QDENY after reset", qdeny, 1'b0);
    end
    checks++;
    if (core_edges != edges_before + 10) fail("core clock not running after reset");
  endtask

  task automatic test_first_cycle_request();
    logic accepted;
    $display("[tb_qch] request in the first cycle after reset");
    for (int busy = 0; busy < 2; busy++) begin
      core_busy = 1'(busy);
      apply_reset(int'(RESET_CYCLES_MIN));
      qreqn = 1'b0;
      request("first-cycle request", accepted);
      check("first-cycle request answer", accepted, !core_busy);
      if (accepted) begin
        hold_stopped("first-cycle request", 2);
        wake("first-cycle request");
      end else begin
        withdraw("first-cycle request");
      end
      core_busy = 1'b0;
    end
  endtask

  task automatic test_random();
    logic accepted;
    logic busy;
    int   changes;
    $display("[tb_qch] %0d random requests", RANDOM_ROUNDS);
    for (int round = 0; round < int'(RANDOM_ROUNDS); round++) begin
      // Hold the core state across the decision, with random APB traffic
      busy = ($urandom_range(0, 2) == 0);
      core_busy = busy;
      apb_active = ($urandom_range(0, 3) == 0);
      tick($urandom_range(0, 4));
      request("random request", accepted);
      check("random request answer", accepted, !busy);

      // Change the inputs freely before the request is withdrawn
      changes = $urandom_range(0, 6);
      repeat (changes) begin
        core_busy  = ($urandom_range(0, 1) == 0);
        apb_active = ($urandom_range(0, 1) == 0);
        tick();
        check("QACCEPTn until withdrawn", qacceptn, !accepted);
        check("QDENY until withdrawn", qdeny, !accepted);
      end
      if (accepted) begin
        wake("random request");
      end else begin
        withdraw("random request");
      end
    end
    core_busy  = 1'b0;
    apb_active = 1'b0;
  endtask

  initial begin
    $display("[tb_qch] start");
    tick();
    apply_reset(int'(RESET_CYCLES_MIN));
    tick(2);

    test_accept_idle();
    test_deny_busy();
    test_wake_by_qactive();
    test_apb_while_stopped();
    test_reset_during_handshake();
    test_first_cycle_request();
    test_random();

    tick(4);
    if (errors != 0) begin
      $display("[tb_qch] FAIL: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $display("[tb_qch] PASS: %0d checks", checks);
    $finish;
  end

  // Stop a hung run
  initial begin
    #5ms;
    $display("[tb_qch] FAIL: timeout");
    $fatal(1);
  end

endmodule
