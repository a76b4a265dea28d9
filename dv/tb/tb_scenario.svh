// Scenario runner

localparam int unsigned RUNNER_POLL_GAP = 16;
localparam int unsigned RUNNER_WAIT_STATES = 1;
localparam longint unsigned RUNNER_STALL_LIMIT = 100000;
localparam int unsigned RUNNER_QUEUES = 4;
localparam int unsigned RUNNER_CLASSES = 5;
localparam logic [11:0] RUNNER_REG_CONS = 12'h114;
localparam logic [11:0] RUNNER_QUEUE_STRIDE = 12'h020;

typedef logic [AXI_ADDR_W-1:0] runner_addr_t;

string scenario_dir;
string test_name = "unnamed";
string xfail_reason = "";
int scenario_fd;
int unsigned error_count = 0;
int unsigned case_count = 0;
int unsigned command_count = 0;
longint unsigned watchdog_limit = 64'd20_000_000;
int unsigned saved_seq[RUNNER_QUEUES] = '{default: 0};
int unsigned tally[RUNNER_QUEUES][RUNNER_CLASSES] = '{default: '{default: 0}};
int unsigned last_class = 0;
int unsigned apb_idle_max = 0;
bit apb_right_after_reset = 1'b0;
logic [31:0] apb_rng = 32'h2545_F491;

// Soft pass counts kept by the link monitor bound to bth_gmd
int unsigned link_monitors = 0;
int unsigned link_passes_seen = 0;
int unsigned link_required_seen = 0;
int unsigned link_left_open = 0;
// Longest wait for the soft passes still in the engine, several passes of the worst case
localparam int unsigned LINK_DRAIN_CYCLES = 20000;
int unsigned link_left_unclaimed = 0;

// End beats offered on the bth_gmd links by the queue of their pass, counted by the link monitor
int unsigned link_end_offers[RUNNER_QUEUES];

initial foreach (link_end_offers[q]) link_end_offers[q] = 0;

// Soft clock enable or busy of any soft unit, -1 until the soft idle monitor reports
int soft_activity = -1;
bit soft_guard = 1'b0;
bit soft_guard_failed = 1'b0;

function automatic void fail(string message);
  error_count++;
  $display("[%0d] ERROR %s", cycle, message);
endfunction

// Read the next hex field of the scenario
function automatic logic [63:0] next_hex();
  logic [63:0] value;
  if ($fscanf(scenario_fd, "%h", value) != 1) begin
    fail("scenario file ends inside a command");
    return '0;
  end
  return value;
endfunction

function automatic runner_addr_t next_addr();
  return runner_addr_t'(next_hex());
endfunction

// Known-failing scope, and the errors that were missed throughput targets
string xfail_scope = "";
int unsigned rate_miss_count = 0;

// Print the verdict and end the run. The caller never resumes, because Verilator lets
// the current process run on after $finish until it waits.
task automatic finish_test();
  int unsigned mem_violations = u_mem.violations;
  int unsigned apb_violations = u_apb.violations;
  if (mem_violations != 0) begin
    fail($sformatf("AXI side saw %0d protocol or buffer violations", mem_violations));
  end
  if (apb_violations != 0) begin
    fail($sformatf("APB side saw %0d protocol violations", apb_violations));
  end
  $display("[%0d] %0d commands, %0d cases checked, %0d errors", cycle, command_count, case_count,
           error_count);

  // Print one verdict line, then exit 0 only for PASS and XFAIL
  if (xfail_reason != "") begin
    $display("[%0d] listed as known failing with scope %s: %s", cycle, xfail_scope, xfail_reason);
    if (error_count == 0) begin
      $display("XPASS %s", test_name);
      $fatal(1, "test passed but is listed as known failing");
    end

    // Scope rate covers only missed throughput targets
    if (xfail_scope == "any" || (xfail_scope == "rate" && error_count == rate_miss_count)) begin
      $display("XFAIL %s", test_name);
      $finish;
      forever @(negedge clk);
    end
    $display("[%0d] %0d of %0d errors are not throughput misses, which scope %s does not cover", cycle,
             error_count - rate_miss_count, error_count, xfail_scope);
  end
  if (error_count == 0) begin
    $display("PASS %s", test_name);
    $finish;
    forever @(negedge clk);
  end
  $display("FAIL %s", test_name);
  $fatal(1, "test failed");
endtask

// Watchdog
always @(posedge clk) begin
  if (cycle == watchdog_limit) begin
    fail($sformatf("watchdog expired after %0d cycles, the design hangs", cycle));
    finish_test();
  end
end

// With the guard armed, the core clock must never be stopped while the soft path works
task automatic guard_soft_path();
  forever begin
    @(negedge clk);
    if (soft_guard && rst_n && qacceptn === 1'b0 && soft_activity != 0 && !soft_guard_failed) begin
      soft_guard_failed = 1'b1;
      fail($sformatf("QACCEPTn low with the soft path active (activity %0d, %0d passes open on the link)",
                     soft_activity, link_left_open));
    end
  end
endtask

initial guard_soft_path();

// Insert random idle cycles between APB accesses, never right after a reset
task automatic apb_gap();
  int unsigned cycles;
  if (apb_right_after_reset || apb_idle_max == 0) begin
    apb_right_after_reset = 1'b0;
    return;
  end
  apb_rng ^= apb_rng << 13;
  apb_rng ^= apb_rng >> 17;
  apb_rng ^= apb_rng << 5;
  cycles = apb_rng % (apb_idle_max + 1);
  repeat (cycles) @(negedge clk);
endtask

// The BFM takes any number of wait states, and this check holds the block to exactly one
function automatic void check_wait_states(logic [11:0] addr, int unsigned waited);
  if (waited != RUNNER_WAIT_STATES) begin
    fail($sformatf(
         "APB access to %03h took %0d wait states, expected exactly %0d",
         addr,
         waited,
         RUNNER_WAIT_STATES
         ));
  end
endfunction

// APB access with the bus error and timeout handled
task automatic apb_write(logic [11:0] addr, logic [31:0] data, logic [3:0] strb,
                         logic expect_error);
  logic        error;
  bit          done;
  int unsigned waited;
  apb_gap();
  u_apb.write(addr, data, strb, error, done, waited);
  if (!done) begin
    fail($sformatf("APB write %03h timed out, PREADY never rose", addr));
    finish_test();
  end
  check_wait_states(addr, waited);
  if (error !== expect_error) begin
    fail($sformatf(
         "APB write %03h <= %08h strb %1h: PSLVERR %0d, expected %0d",
         addr,
         data,
         strb,
         error,
         expect_error
         ));
  end
endtask

task automatic apb_read(logic [11:0] addr, output logic [31:0] data, output logic error);
  bit          done;
  int unsigned waited;
  apb_gap();
  u_apb.read(addr, data, error, done, waited);
  if (!done) begin
    fail($sformatf("APB read %03h timed out, PREADY never rose", addr));
    finish_test();
  end
  check_wait_states(addr, waited);
endtask

task automatic apb_check(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask,
                         logic expect_error);
  logic [31:0] data;
  logic        error;
  apb_read(addr, data, error);
  if (error !== expect_error) begin
    fail($sformatf("APB read %03h: PSLVERR %0d, expected %0d", addr, error, expect_error));
  end
  if (expect_error && data != 0) begin
    fail($sformatf("APB read %03h with PSLVERR returned %08h instead of 0", addr, data));
  end
  if (!expect_error && ((data ^ expected) & mask) != 0) begin
    fail($sformatf("APB read %03h = %08h, expected %08h under mask %08h", addr, data, expected, mask
         ));
  end
endtask

task automatic apb_poll(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask,
                        longint unsigned timeout);
  logic [31:0] data;
  logic error;
  longint unsigned start = cycle;
  forever begin
    apb_read(addr, data, error);
    if (!error && (data & mask) == (expected & mask)) return;
    if (cycle - start > timeout) begin
      fail($sformatf(
           "poll of %03h timed out after %0d cycles: %08h, waiting for %08h under mask %08h",
           addr,
           cycle - start,
           data,
           expected,
           mask
           ));
      finish_test();
    end
    if (cycle - start > RUNNER_STALL_LIMIT && cycle - u_mem.last_handshake > RUNNER_STALL_LIMIT) begin
      fail($sformatf(
           "no AXI progress for %0d cycles while %03h reads %08h, the design hangs",
           RUNNER_STALL_LIMIT,
           addr,
           data
           ));
      finish_test();
    end
    repeat (RUNNER_POLL_GAP) @(negedge clk);
  end
endtask

task automatic apply_reset(int unsigned cycles);
  rst_n = 1'b0;
  repeat (cycles) @(negedge clk);
  rst_n = 1'b1;
  apb_right_after_reset = 1'b1;
endtask

function automatic string result_text(logic [63:0] word0, logic [63:0] word1);
  return $sformatf(
      {
        "result %02h detail %02h tag %04h errors %0d erasures %0d ctx %0d soft %0d parked %0d ",
        "gd %0d index %0d reserved %03h %08h"
      },
      word0[7:0],
      word0[15:8],
      word0[31:16],
      word0[39:32],
      word0[47:40],
      word0[51:48],
      word0[52],
      word0[53],
      word1[15:0],
      word1[31:16],
      word0[63:54],
      word1[63:32]
  );
endfunction

// One descriptor: the status record and DST must match one of the alternatives
task automatic run_case();
  string               label;
  string               token;
  string               misses = "";
  logic         [ 1:0] queue;
  int unsigned         seq;
  runner_addr_t        stat_addr;
  runner_addr_t        dst;
  int unsigned         length;
  logic         [63:0] word0;
  logic         [63:0] word1;
  bit                  matched = 1'b0;
  void'($fscanf(scenario_fd, "%s", label));
  queue     = 2'(next_hex());
  seq       = 32'(next_hex());
  stat_addr = next_addr();
  dst       = next_addr();
  length    = 32'(next_hex());
  word0     = u_mem.peek_word(stat_addr);
  word1     = u_mem.peek_word(stat_addr + 8);
  case_count++;
  forever begin
    logic [ 2:0] alt_class;
    logic [ 1:0] cond;
    logic [63:0] exp0;
    logic [63:0] exp1;
    logic [63:0] mask0;
    logic [63:0] mask1;
    bit          check_dst;
    bit          applies;
    int          first_bad = -1;
    logic [ 7:0] bad_expected = '0;
    logic [ 7:0] bad_observed = '0;
    void'($fscanf(scenario_fd, "%s", token));
    if (token == "endcase") break;
    if (token != "alt") begin
      fail($sformatf("%s: unexpected '%s' inside a case", label, token));
      finish_test();
    end
    alt_class = 3'(next_hex());
    cond      = 2'(next_hex());
    exp0      = next_hex();
    exp1      = next_hex();
    mask0     = next_hex();
    mask1     = next_hex();
    check_dst = next_hex() != 0;
    if (check_dst) begin
      for (int i = 0; i < int'(length); i++) begin
        logic [7:0] expected = 8'(next_hex());
        logic [7:0] observed = u_mem.peek(dst + runner_addr_t'(i));
        if (first_bad < 0 && observed != expected) begin
          first_bad    = i;
          bad_expected = expected;
          bad_observed = observed;
        end
      end
    end
    case (cond)
      2'd1: applies = seq < saved_seq[queue];
      2'd2: applies = seq >= saved_seq[queue];
      default: applies = 1'b1;
    endcase
    if (!applies) continue;
    if (((word0 ^ exp0) & mask0) != 0 || ((word1 ^ exp1) & mask1) != 0) begin
      misses = {misses, $sformatf("\n    class %0d wants %s", alt_class, result_text(exp0, exp1))};
    end else if (first_bad >= 0) begin
      misses = {
        misses,
        $sformatf(
            "\n    class %0d: DST byte %0d is %02h, expected %02h",
            alt_class,
            first_bad,
            bad_observed,
            bad_expected
        )
      };
    end else if (!matched) begin
      matched = 1'b1;
      last_class = 32'(alt_class);
      tally[queue][alt_class]++;
    end
  end
  if (!matched) begin
    fail($sformatf(
         "%s: status at %08h has %s%s", label, stat_addr, result_text(word0, word1), misses));
  end
endtask

task automatic run_load();
  runner_addr_t addr = next_addr();
  int unsigned  count = 32'(next_hex());
  for (int unsigned i = 0; i < count; i++) begin
    u_mem.poke(addr + runner_addr_t'(i), 8'(next_hex()));
  end
endtask

task automatic run_perf(longint unsigned symbols, longint unsigned min_milli);
  longint unsigned span;
  longint unsigned rate_milli;
  if (!u_mem.perf_seen_read || u_mem.perf_last_write <= u_mem.perf_first_read) begin
    fail("throughput window saw no descriptor read or no status write");
    return;
  end
  span = u_mem.perf_last_write - u_mem.perf_first_read;
  rate_milli = symbols * 1000 / span;

  // Print the rate, and with a target of zero say that none applies
  if (min_milli == 0) begin
    $display("[%0d] throughput: %0d symbols in %0d cycles, %0d.%03d symbols per cycle (no target)", cycle,
             symbols, span, rate_milli / 1000, rate_milli % 1000);
    return;
  end
  $display(
      "[%0d] throughput: %0d symbols in %0d cycles, %0d.%03d symbols per cycle (target %0d.%03d)",
      cycle, symbols, span, rate_milli / 1000, rate_milli % 1000, min_milli / 1000,
      min_milli % 1000);
  if (rate_milli < min_milli) begin
    rate_miss_count++;
    fail("throughput below target");
  end
endtask

// Wait for the soft passes still in the engine. The soft pass of a RESUME that the hard path
// completed ends after its status record, so nothing else in the scenario waits for it.
task automatic drain_link(int unsigned required);
  int unsigned waited = 0;
  while ((link_left_open != 0 || link_left_unclaimed != 0 || link_required_seen < required) &&
         waited < LINK_DRAIN_CYCLES) begin
    @(posedge clk);
    waited++;
  end
endtask

// Every soft pass the model requires must have crossed the link
function automatic void check_link(int unsigned required, int unsigned total);
  $display("[%0d] link: %0d soft passes matched, %0d of %0d required ones, %0d monitors", cycle,
           link_passes_seen, link_required_seen, required, link_monitors);
  if (link_monitors == 0 && total != 0) begin
    fail($sformatf("no link monitor is bound, bth_gmd is not in the design, %0d soft passes unchecked",
                   total));
  end
  if (link_required_seen != required) begin
    fail($sformatf("the link carried %0d of the %0d soft passes the model requires", link_required_seen,
                   required));
  end
  if (link_left_open != 0 || link_left_unclaimed != 0) begin
    fail($sformatf("the link ended with %0d passes open and %0d beats that no pass claimed",
                   link_left_open, link_left_unclaimed));
  end
endfunction

task automatic run_command(string command);
  string text;
  command_count++;
  case (command)
    "name": begin
      void'($fscanf(scenario_fd, "%s", test_name));
      $display("[%0d] test %s", cycle, test_name);
    end
    "note": begin
      void'($fgets(text, scenario_fd));
      $write("[%0d] %s", cycle, text);
    end
    "xfail": begin
      void'($fscanf(scenario_fd, "%s", xfail_scope));
      void'($fgets(text, scenario_fd));
      xfail_reason = text.substr(1, text.len() - 2);
      $display("[%0d] expected to fail with scope %s: %s", cycle, xfail_scope, xfail_reason);
      if (xfail_scope != "rate" && xfail_scope != "any") begin
        fail($sformatf("known-failing scope '%s' is neither rate nor any", xfail_scope));
      end
    end
    "timeout":   watchdog_limit = next_hex();
    "mem_latency": begin
      int unsigned read_cycles = 32'(next_hex());
      int unsigned write_cycles = 32'(next_hex());
      u_mem.set_latency(read_cycles, write_cycles, 32'(next_hex()));
    end
    "mem_stall": begin
      int unsigned aw_pct = 32'(next_hex());
      int unsigned w_pct = 32'(next_hex());
      u_mem.set_stalls(aw_pct, w_pct, 32'(next_hex()));
    end
    "mem_gap": begin
      int unsigned r_pct = 32'(next_hex());
      u_mem.set_gaps(r_pct, 32'(next_hex()));
    end
    "mem_seed":  u_mem.set_seed(32'(next_hex()));
    "load":      run_load();
    "win_add": begin
      runner_addr_t lo = next_addr();
      u_mem.add_window(lo, next_addr());
    end
    "rwin_add": begin
      runner_addr_t lo = next_addr();
      u_mem.add_read_window(lo, next_addr());
    end
    "win_clear": u_mem.clear_windows();
    "ring_add": begin
      bit           is_status = next_hex() != 0;
      runner_addr_t lo = next_addr();
      u_mem.add_ring(is_status, lo, next_addr());
    end
    "err_add": begin
      bit           is_write = next_hex() != 0;
      runner_addr_t lo = next_addr();
      runner_addr_t hi = next_addr();
      u_mem.add_error(is_write, lo, hi, 2'(next_hex()));
    end
    "err_clear": u_mem.clear_errors();
    "wlat_add": begin
      runner_addr_t lo = next_addr();
      runner_addr_t hi = next_addr();
      u_mem.add_slow_write(lo, hi, 32'(next_hex()));
    end
    "apb_prot":  u_apb.set_prot(3'(next_hex()));
    "apb_idle":  apb_idle_max = 32'(next_hex());
    "apbw": begin
      logic [11:0] addr = 12'(next_hex());
      logic [31:0] data = 32'(next_hex());
      logic [ 3:0] strb = 4'(next_hex());
      apb_write(addr, data, strb, next_hex() != 0);
    end
    "apbw_held": begin
      logic [11:0] addr = 12'(next_hex());
      logic [31:0] data = 32'(next_hex());
      int unsigned hold = 32'(next_hex());
      logic        error;
      bit          done;
      bit          finished;
      int unsigned waited;
      finished = 1'b0;
      fork
        begin
          u_apb.write(addr, data, 4'hF, error, done, waited);
          finished = 1'b1;
        end
        begin
          repeat (hold) @(negedge clk);
          if (finished) fail($sformatf("APB write %03h completed while the core clock was stopped", addr));
          if (qactive !== 1'b1) fail("o_qactive low while a core write waits");
          qreqn = 1'b1;
          $display("[%0d] QREQn driven 1 to release the held write", cycle);
        end
      join
      if (!done) fail($sformatf("held APB write %03h never completed", addr));
      else if (error) fail($sformatf("held APB write %03h got PSLVERR", addr));
      else if (waited < hold) fail($sformatf("held APB write %03h took only %0d cycles", addr, waited));
    end
    "apbr": begin
      logic [11:0] addr = 12'(next_hex());
      logic [31:0] expected = 32'(next_hex());
      logic [31:0] mask = 32'(next_hex());
      apb_check(addr, expected, mask, next_hex() != 0);
    end
    "poll": begin
      logic [11:0] addr = 12'(next_hex());
      logic [31:0] expected = 32'(next_hex());
      logic [31:0] mask = 32'(next_hex());
      apb_poll(addr, expected, mask, next_hex());
    end
    "idle": begin
      int unsigned cycles = 32'(next_hex());
      repeat (cycles) @(negedge clk);
    end
    "reset": begin
      int unsigned cycles = 32'(next_hex());
      $display("[%0d] reset for %0d cycles", cycle, cycles);
      apply_reset(cycles);
    end
    "mark":      u_mem.mark();
    "wait_write": begin
      longint unsigned start = cycle;
      runner_addr_t addr = next_addr();
      longint unsigned timeout = next_hex();
      while (u_mem.written_order(
          addr
      ) == 0) begin
        if (cycle - start > timeout) begin
          fail($sformatf("no write to %08h within %0d cycles", addr, timeout));
          finish_test();
        end
        @(negedge clk);
      end
    end
    "wait_read": begin
      longint unsigned start = cycle;
      runner_addr_t lo = next_addr();
      runner_addr_t hi = next_addr();
      longint unsigned timeout = next_hex();
      while (u_mem.reads_in(lo, hi) == 0) begin
        if (cycle - start > timeout) begin
          fail($sformatf("no read of %08h..%08h within %0d cycles", lo, hi, timeout));
          finish_test();
        end
        @(negedge clk);
      end
    end
    "order": begin
      runner_addr_t first_addr = next_addr();
      runner_addr_t second_addr = next_addr();
      int unsigned  first = u_mem.written_order(first_addr);
      int unsigned  second = u_mem.written_order(second_addr);
      if (first == 0 || second == 0 || first >= second) begin
        fail($sformatf(
             "write to %08h (order %0d) should come before write to %08h (order %0d)",
             first_addr,
             first,
             second_addr,
             second
             ));
      end
    end
    "before": begin
      runner_addr_t lo = next_addr();
      runner_addr_t hi = next_addr();
      runner_addr_t stat_addr = next_addr();
      int unsigned  status_order = u_mem.written_order(stat_addr);
      for (runner_addr_t beat = lo & ~runner_addr_t'(7); beat < hi; beat += 8) begin
        if (u_mem.written_order(beat) > status_order) begin
          fail($sformatf("data write to %08h came after the status record at %08h", beat, stat_addr
               ));
          break;
        end
      end
    end
    "nowrite": begin
      runner_addr_t lo = next_addr();
      runner_addr_t hi = next_addr();
      if (u_mem.writes_in(lo, hi) != 0)
        fail($sformatf("design wrote to %08h..%08h after the mark", lo, hi));
    end
    "noread": begin
      runner_addr_t lo = next_addr();
      runner_addr_t hi = next_addr();
      if (u_mem.reads_in(lo, hi) != 0)
        fail($sformatf("design read %08h..%08h after the mark", lo, hi));
    end
    "save_cons": begin
      logic [ 1:0] queue = 2'(next_hex());
      logic [31:0] base = 32'(next_hex());
      logic [31:0] size = 32'(next_hex());
      logic [31:0] data;
      logic        error;
      apb_read(RUNNER_REG_CONS + RUNNER_QUEUE_STRIDE * 12'(queue), data, error);
      if (error) fail($sformatf("CONS of queue %0d read with PSLVERR", queue));
      saved_seq[queue] = (data - base) & (size - 1);
      $display("[%0d] queue %0d stopped with %0d descriptors consumed", cycle, queue,
               saved_seq[queue]);
    end
    "case":      run_case();
    "tally_clear": begin
      foreach (tally[q, c]) tally[q][c] = 0;
    end
    "tally": begin
      logic [1:0] queue = 2'(next_hex());
      logic [2:0] alt_class = 3'(next_hex());
      int unsigned low = 32'(next_hex());
      int unsigned high = 32'(next_hex());
      if (tally[queue][alt_class] < low || tally[queue][alt_class] > high) begin
        fail($sformatf(
             "queue %0d has %0d results of class %0d, expected %0d..%0d",
             queue,
             tally[queue][alt_class],
             alt_class,
             low,
             high
             ));
      end
    end
    "qreq": begin
      logic level = 1'(next_hex());
      qreqn = level;
      $display("[%0d] QREQn driven %0d", cycle, level);
    end
    "qwait": begin
      logic        accept_n = 1'(next_hex());
      logic        deny = 1'(next_hex());
      int unsigned limit = 32'(next_hex());
      int unsigned waited = 0;
      while (!(qacceptn === accept_n && qdeny === deny)) begin
        if (waited == limit) begin
          fail($sformatf("QACCEPTn %0d QDENY %0d after %0d cycles, expected %0d %0d", qacceptn, qdeny,
                         waited, accept_n, deny));
          break;
        end
        @(negedge clk);
        waited++;
      end
    end
    "qactive": begin
      logic expected = 1'(next_hex());
      if (qactive !== expected) fail($sformatf("o_qactive is %0d, expected %0d", qactive, expected));
    end
    "soft_guard": begin
      soft_guard = next_hex() != 0;
      soft_guard_failed = 1'b0;
      if (soft_guard) $display("[%0d] soft path guard armed", cycle);
      else $display("[%0d] soft path guard off", cycle);
    end
    "soft_check": begin
      int expected = int'(next_hex());
      $display("[%0d] soft path activity %0d, %0d passes open on the link", cycle, soft_activity,
               link_left_open);
      if (soft_activity != expected) begin
        fail($sformatf("soft path activity is %0d, expected %0d", soft_activity, expected));
      end
    end
    "soft_wait": begin
      int              expected = int'(next_hex());
      longint unsigned timeout = next_hex();
      longint unsigned start = cycle;
      while (soft_activity != expected) begin
        if (soft_activity < 0 || cycle - start > timeout) begin
          fail($sformatf("soft path activity %0d after %0d cycles, expected %0d", soft_activity,
                         cycle - start, expected));
          break;
        end
        @(negedge clk);
      end
      $display("[%0d] soft path activity %0d after %0d cycles", cycle, soft_activity, cycle - start);
    end
    "link_open": begin
      int unsigned expected = 32'(next_hex());
      $display("[%0d] %0d passes open on the link", cycle, link_left_open);
      if (link_left_open != expected) begin
        fail($sformatf("%0d passes open on the link, expected %0d", link_left_open, expected));
      end
    end
    "link_wait_offer": begin
      int unsigned     queue = 32'(next_hex());
      int unsigned     count = 32'(next_hex());
      longint unsigned timeout = next_hex();
      longint unsigned start = cycle;
      int unsigned     base = link_end_offers[queue];

      // Fail at once without a link monitor, because nothing counts the end beats then
      if (link_monitors == 0) begin
        fail($sformatf("link_wait_offer of queue %0d needs the link monitor of bth_gmd, which this build leaves out",
                       queue));
      end else begin
        while (link_end_offers[queue] - base < count) begin
          if (cycle - start > timeout) begin
            fail($sformatf("%0d of %0d end beats of queue %0d offered on the link after %0d cycles",
                           link_end_offers[queue] - base, count, queue, cycle - start));
            break;
          end
          @(negedge clk);
        end
        $display("[%0d] %0d end beats of queue %0d offered on the link after %0d cycles", cycle,
                 link_end_offers[queue] - base, queue, cycle - start);
      end
    end
    "link_wait": begin
      int unsigned     expected = 32'(next_hex());
      longint unsigned timeout = next_hex();
      longint unsigned start = cycle;
      while (link_left_open != expected) begin
        if (cycle - start > timeout) begin
          fail($sformatf("%0d passes open on the link after %0d cycles, expected %0d", link_left_open,
                         cycle - start, expected));
          break;
        end
        @(negedge clk);
      end
      $display("[%0d] %0d passes open on the link after %0d cycles", cycle, link_left_open,
               cycle - start);
    end
    "irq": begin
      logic expected = 1'(next_hex());
      if (irq !== expected) fail($sformatf("o_irq is %0d, expected %0d", irq, expected));
    end
    "perf_window": begin
      runner_addr_t read_lo = next_addr();
      runner_addr_t read_hi = next_addr();
      runner_addr_t write_lo = next_addr();
      u_mem.set_perf_window(read_lo, read_hi, write_lo, next_addr());
    end
    "perf": begin
      longint unsigned symbols = next_hex();
      run_perf(symbols, next_hex());
    end
    "perf_engines": begin
      longint unsigned symbols = next_hex();
      longint unsigned engines = next_hex();
      longint unsigned target = next_hex();
      longint unsigned other_target = next_hex();
      $display("[%0d] throughput of %0d soft engines, the target of %0d engines is %0d.%03d", cycle,
               SOFT_ENGINES, engines, target / 1000, target % 1000);
      run_perf(symbols, (longint'(SOFT_ENGINES) == engines) ? target : other_target);
    end
    "soft_gaps": soft_gaps(32'(next_hex()));
    "eng_need": begin
      int unsigned wanted = 32'(next_hex());
      if (SOFT_ENGINES < wanted) begin
        fail($sformatf("engines: the test needs %0d soft engines, the build has %0d", wanted, SOFT_ENGINES));
      end
    end
    "link": begin
      int unsigned required = 32'(next_hex());
      int unsigned total = 32'(next_hex());
      drain_link(required);
      check_link(required, total);
    end
    "lat_arm":   latency_arm();
    "lat_add": begin
      string        label;
      runner_addr_t bounds[7];
      void'($fscanf(scenario_fd, "%s", label));
      foreach (bounds[i]) bounds[i] = next_addr();
      latency_add(label, bounds[0], bounds[1], bounds[2], bounds[3], bounds[4], bounds[5], bounds[6]);
    end
    "lat_check": latency_check(next_hex());
    "lat_check_spread": begin
      longint unsigned target = next_hex();
      latency_check_spread(target, next_hex());
    end
    "lat_check_io": latency_check_io(next_hex());
    "lat_posted": latency_posted();
    "lat_check_posted": latency_check_posted(next_hex());
    "stat_lat_add": begin
      string label;
      void'($fscanf(scenario_fd, "%s", label));
      status_latency_add(label, next_addr());
    end
    "stat_lat_posted": status_latency_posted();
    "stat_lat_check": status_latency_check(next_hex());
    "race_clear": race_clear();
    "w1c_race": begin
      logic [11:0] addr = 12'(next_hex());
      race_w1c_write(addr, 32'(next_hex()));
    end
    "w1c_check": begin
      logic [11:0] addr = 12'(next_hex());
      race_w1c_check(addr, 32'(next_hex()));
    end
    "w1c_span":  race_w1c_span();
    "copy_check": race_copy_check();
    "copy_span": race_copy_span();
    "complete_span": race_complete_span(32'(next_hex()));
    default: begin
      bit handled;
      u_engine_mon.run_command(command, handled);
      if (!handled) begin
        fail($sformatf("unknown scenario command '%s'", command));
        finish_test();
      end
    end
  endcase
endtask

initial begin
  string command;
  rst_n = 1'b0;
  if (!$value$plusargs("SCENARIO=%s", scenario_dir)) begin
    $display("FAIL no +SCENARIO=<dir> given");
    $fatal(1, "missing scenario");
  end
  scenario_fd = $fopen({scenario_dir, "/scenario.txt"}, "r");
  if (scenario_fd == 0) begin
    $display("FAIL cannot open %s/scenario.txt", scenario_dir);
    $fatal(1, "missing scenario file");
  end
  if (!$value$plusargs("APB_IDLE=%d", apb_idle_max)) apb_idle_max = 3;

  // Hold reset for the minimum length, then leave it on a falling edge
  repeat (RESET_CYCLES_MIN + 2) @(negedge clk);
  rst_n = 1'b1;

  forever begin
    if ($fscanf(scenario_fd, "%s", command) != 1) begin
      fail("scenario ended without an end command");
      break;
    end
    if (command.len() > 0 && command[0] == "#") begin
      void'($fgets(command, scenario_fd));
      continue;
    end
    if (command == "end") break;
    run_command(command);
  end
  $fclose(scenario_fd);
  finish_test();
end
