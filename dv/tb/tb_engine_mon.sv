// Soft engine monitor

module tb_engine_mon
  import bth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n
);

  localparam int unsigned ENGINES = SOFT_ENGINES;

  // Cycles from the outcome beat of one engine's job to the first beat of a waiting job
  localparam longint unsigned HANDOVER_CYCLES = 3;

  // Messages of one kind shown before the rest are only counted
  localparam int unsigned SHOWN = 8;

  typedef struct {
    longint unsigned at;
    longint unsigned offered;
    int              engine;
    int              tag;
    int              queue;
    bit              resume;
    bit              pinned;
    int              ctx;
    int              outcome;
    int              seq;
    bit              cut;
  } take_t;

  // DST buffer of a RESUME whose hard write-out is timed against its pass
  typedef struct {
    int              ctx;
    longint unsigned lo;
    longint unsigned hi;
    longint unsigned write;
  } watch_t;

  typedef struct {
    longint unsigned first;
    longint unsigned last;
    int              engine;
    int              tag;
    int              beats;
  } out_job_t;

  // Probes of bth_top, per engine
  logic        [ENGINES-1:0] offered;
  logic        [ENGINES-1:0] taken;
  logic        [ENGINES-1:0] sort_offered;
  logic        [ENGINES-1:0] resume_offered;
  logic        [ENGINES-1:0] gate;
  soft_req_t                 head          [ENGINES];
  pass_count_t               passes        [ENGINES];

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    assign sort_offered[e] = tb_top.u_dut.sort_req_valid[e];
    assign resume_offered[e] = tb_top.u_dut.resume_req_valid[e];
    assign offered[e] = sort_offered[e] || resume_offered[e];
    assign taken[e] = (tb_top.u_dut.sort_req_valid[e] && tb_top.u_dut.sort_req_ready[e]) ||
        (tb_top.u_dut.resume_req_valid[e] && tb_top.u_dut.resume_req_ready[e]);
    assign head[e] = tb_top.u_dut.queue_head[e];
    assign passes[e] = tb_top.u_dut.engine_passes[e];
    assign gate[e] = tb_top.u_dut.g_soft[e].u_soft.clk_enable;
  end

  take_t           takes[$];
  out_job_t        out_jobs[$];
  int              last_take_of_tag[int];
  int unsigned     status_writes[longint unsigned];
  int unsigned     status_expected[longint unsigned];
  int unsigned     take_count[ENGINES];
  int              take_seq[ENGINES];
  longint unsigned ends_at[ENGINES][$];
  watch_t          watches[$];
  longint unsigned offered_since[ENGINES];
  int              offered_tag[ENGINES];
  bit              offered_last[ENGINES];
  int              passes_last[ENGINES];
  bit              taken_last[ENGINES];
  bit              counting;
  bit              first_after_reset;
  longint unsigned both_cycles;
  int              mark_take;
  int              mark_job;
  int unsigned     messages;

  // Output job of bth_sel's arbiter
  bit              job_open;
  out_job_t        job;

  function automatic void report(string message);
    messages++;
    if (messages <= SHOWN) tb_top.fail({"engines: ", message});
    else tb_top.error_count++;
  endfunction

  function automatic int engine_of(int ctx);
    return ctx % int'(ENGINES);
  endfunction

  // Attach an outcome to the pass that took its tag
  function automatic void close_job(out_job_t done);
    int index;
    out_jobs.push_back(done);
    if (!last_take_of_tag.exists(done.tag)) begin
      report($sformatf("outcome of tag %0d on engine %0d at cycle %0d has no take", done.tag, done.engine,
                       done.last));
      return;
    end
    index = last_take_of_tag[done.tag];
    if (takes[index].outcome >= 0) begin
      report($sformatf("second outcome of tag %0d at cycle %0d, the pass taken at %0d already wrote at %0d",
                       done.tag, done.last, takes[index].at, out_jobs[takes[index].outcome].last));
      return;
    end
    if (takes[index].engine != done.engine) begin
      report($sformatf("outcome of tag %0d granted to engine %0d, its pass was taken by engine %0d",
                       done.tag, done.engine, takes[index].engine));
    end
    takes[index].outcome = out_jobs.size() - 1;
  endfunction

  // Sample the probes
  function automatic void sample_reset();
    foreach (takes[i]) if (takes[i].outcome < 0) takes[i].cut = 1'b1;
    last_take_of_tag.delete();
    job_open = 1'b0;
    counting = 1'b0;
    first_after_reset = 1'b1;
    for (int e = 0; e < int'(ENGINES); e++) begin
      offered_last[e] = 1'b0;
      taken_last[e] = 1'b0;
      take_seq[e] = 0;
      ends_at[e].delete();
    end
  endfunction

  function automatic void sample_engine(int e, inout bit all_busy);
    int now = int'(passes[e]);

    // Check the pass count against the takes
    if (first_after_reset && now != 0) begin
      report($sformatf("engine %0d holds %0d passes in the first cycle after reset", e, now));
    end
    if (now > int'(WS_SLOTS)) report($sformatf("engine %0d holds %0d passes", e, now));
    if (counting && now > passes_last[e] + int'(taken_last[e])) begin
      report($sformatf("engine %0d pass count rose from %0d to %0d with %0d takes", e, passes_last[e], now,
                       taken_last[e]));
    end
    if (now == 0) all_busy = 1'b0;

    // Passes end in take order on one engine
    if (counting) begin
      for (int k = now; k < passes_last[e] + int'(taken_last[e]); k++) ends_at[e].push_back(tb_top.cycle);
    end

    // Track how long the head word has been offered
    if (sort_offered[e] && resume_offered[e]) begin
      report($sformatf("engine %0d head offered to bth_sort and bth_ctx_resume at once", e));
    end
    if (offered[e] && (!offered_last[e] || int'(head[e].hdr.tag) != offered_tag[e])) begin
      offered_since[e] = tb_top.cycle;
    end
    for (int f = 0; f < e; f++) begin
      if (offered[e] && offered[f] && head[e].hdr.tag == head[f].hdr.tag) begin
        report($sformatf("tag %0d offered by engines %0d and %0d at once", head[e].hdr.tag, f, e));
      end
    end

    // Record a take
    if (taken[e]) begin
      take_t entry;
      entry.at = tb_top.cycle;
      entry.offered = offered_since[e];
      entry.engine = e;
      entry.tag = int'(head[e].hdr.tag);
      entry.queue = int'(head[e].hdr.queue_id);
      entry.resume = head[e].hdr.op == OP_RESUME;
      entry.pinned = entry.resume || head[e].hdr.park != 0;
      entry.ctx = int'(head[e].hdr.ctx);
      entry.outcome = -1;
      entry.seq = take_seq[e]++;
      entry.cut = 1'b0;
      if (entry.pinned && engine_of(entry.ctx) != e) begin
        report($sformatf("engine %0d took tag %0d of context %0d, which belongs to engine %0d", e, entry.tag,
                         entry.ctx, engine_of(entry.ctx)));
      end
      if (entry.resume != resume_offered[e]) begin
        report($sformatf("engine %0d took tag %0d through the wrong port (RESUME %0d)", e, entry.tag,
                         entry.resume));
      end
      if (!gate[e]) report($sformatf("engine %0d took tag %0d with its clock gate closed", e, entry.tag));
      $display("[%0d] engines: engine %0d took tag %0d of queue %0d%s, offered since %0d, %0d passes held", tb_top.cycle,
               e, entry.tag, entry.queue, entry.pinned ? $sformatf(", context %0d", entry.ctx) : "", entry.offered,
               now);
      takes.push_back(entry);
      last_take_of_tag[entry.tag] = takes.size() - 1;
      take_count[e]++;
    end
    offered_last[e] = offered[e];
    offered_tag[e] = int'(head[e].hdr.tag);
    passes_last[e] = now;
    taken_last[e] = taken[e];
  endfunction

  // Follow the jobs of bth_sel's output arbiter
  function automatic void sample_output();
    int grant = int'(tb_top.u_dut.u_sel_out.grant);
    int tag = int'(tb_top.u_dut.sel_out.tag);
    if (!tb_top.u_dut.sel_out_valid) return;
    if (!job_open) begin
      job_open = 1'b1;
      job.first = tb_top.cycle;
      job.engine = grant;
      job.tag = tag;
      job.beats = 0;
    end else if (grant != job.engine) begin
      report($sformatf("output grant moved from engine %0d to %0d inside the job of tag %0d", job.engine, grant,
                       job.tag));
    end
    if (tag != job.tag) report($sformatf("output beat of tag %0d inside the job of tag %0d", tag, job.tag));
    if (tb_top.u_dut.sel_out_ready) begin
      job.beats++;
      if (tb_top.u_dut.sel_out.is_outcome) begin
        job.last = tb_top.cycle;
        job_open = 1'b0;
        close_job(job);
      end
    end
  endfunction

  function automatic void sample();
    bit all_busy = ENGINES > 1;
    if (!i_rst_n) begin
      sample_reset();
      return;
    end
    for (int e = 0; e < int'(ENGINES); e++) sample_engine(e, all_busy);
    if (all_busy) both_cycles++;

    // Quiescence needs every engine without a pass or a head word
    if (tb_top.qacceptn === 1'b0 && !all_idle()) report("QACCEPTn low while an engine holds a pass or a head word");
    counting = 1'b1;
    first_after_reset = 1'b0;
    sample_output();

    // Count the status record writes by address, and time the first write to each watched buffer
    if (tb_top.awvalid && tb_top.awready) begin
      if (tb_top.u_mem.in_ring(1'b1, tb_top.awaddr)) status_writes[longint'(tb_top.awaddr)]++;
      foreach (watches[i]) begin
        if (watches[i].write == 0 && longint'(tb_top.awaddr) >= (watches[i].lo & ~longint'(7)) &&
            longint'(tb_top.awaddr) < watches[i].hi) begin
          watches[i].write = tb_top.cycle;
        end
      end
    end
  endfunction

  always @(posedge i_clk) sample();

  // Scenario commands
  function automatic int next_int();
    return int'(tb_top.next_hex());
  endfunction

  function automatic void summary();
    string text = "";
    for (int e = 0; e < int'(ENGINES); e++) begin
      text = {text, $sformatf(" engine %0d: %0d takes, %0d passes;", e, take_count[e], passes[e])};
    end
    $display("[%0d] engines:%s %0d cycles with every engine in a pass", tb_top.cycle, text, both_cycles);
  endfunction

  function automatic void mark();
    mark_take = takes.size();
    mark_job = out_jobs.size();
    both_cycles = 0;
    status_writes.delete();
    status_expected.delete();
    for (int e = 0; e < int'(ENGINES); e++) take_count[e] = 0;
    $display("[%0d] engines: mark, %0d engines in the build", tb_top.cycle, ENGINES);
  endfunction

  function automatic void check_context(int ctx, int expected);
    int count = 0;
    for (int i = mark_take; i < takes.size(); i++) begin
      if (takes[i].pinned && takes[i].ctx == ctx && takes[i].engine == engine_of(ctx)) count++;
    end
    $display("[%0d] engines: context %0d, %0d passes on engine %0d", tb_top.cycle, ctx, count, engine_of(ctx));
    if (count != expected) begin
      tb_top.fail($sformatf("engines: context %0d had %0d passes on engine %0d, expected %0d", ctx, count,
                            engine_of(ctx), expected));
    end
  endfunction

  // A pinned word of a higher-priority queue waits while a lower-priority word passes on another engine
  function automatic void check_overtake(int high_queue, int ctx, int low_queue);
    int pinned = -1;
    int passed = 0;
    for (int i = mark_take; i < takes.size(); i++) begin
      if (takes[i].pinned && takes[i].ctx == ctx && takes[i].queue == high_queue) pinned = i;
    end
    if (pinned < 0) begin
      tb_top.fail($sformatf("engines: no take of context %0d from queue %0d", ctx, high_queue));
      return;
    end
    for (int i = mark_take; i < takes.size(); i++) begin
      if (takes[i].engine != takes[pinned].engine && takes[i].queue == low_queue && !takes[i].pinned &&
          takes[i].at >= takes[pinned].offered && takes[i].at < takes[pinned].at) begin
        passed++;
      end
    end
    $display("[%0d] engines: context %0d of queue %0d offered on engine %0d from %0d, taken at %0d, %0d words of queue %0d taken by another engine meanwhile",
             tb_top.cycle, ctx, high_queue, takes[pinned].engine, takes[pinned].offered, takes[pinned].at,
             passed, low_queue);
    if (passed == 0) begin
      tb_top.fail($sformatf("engines: no word of queue %0d passed on another engine while context %0d waited",
                            low_queue, ctx));
    end
  endfunction

  // Pairs of one queue taken in one order by two engines whose outcomes came in the other
  function automatic void check_out_of_order(int queue, int least);
    int pairs = 0;
    for (int i = mark_take; i < takes.size(); i++) begin
      for (int j = i + 1; j < takes.size(); j++) begin
        if (takes[i].queue == queue && takes[j].queue == queue && takes[i].engine != takes[j].engine &&
            takes[i].outcome >= 0 && takes[j].outcome >= 0 && takes[i].at < takes[j].at &&
            out_jobs[takes[j].outcome].last < out_jobs[takes[i].outcome].first) begin
          pairs++;
        end
      end
    end
    $display("[%0d] engines: %0d pairs of queue %0d decided out of their take order", tb_top.cycle, pairs, queue);
    if (pairs < least) begin
      tb_top.fail($sformatf("engines: %0d pairs of queue %0d decided out of order, expected at least %0d", pairs,
                            queue, least));
    end
  endfunction

  // Outcome-only jobs that reached the output right after another engine's job with data
  function automatic void check_held(int least);
    int held = 0;
    for (int i = mark_job + 1; i < out_jobs.size(); i++) begin
      if (out_jobs[i].beats == 1 && out_jobs[i - 1].beats > 1 && out_jobs[i].engine != out_jobs[i - 1].engine &&
          out_jobs[i].first <= out_jobs[i - 1].last + HANDOVER_CYCLES) begin
        held++;
      end
    end
    $display("[%0d] engines: %0d outcome-only jobs handed over right after another engine's data", tb_top.cycle,
             held);
    if (held < least) begin
      tb_top.fail($sformatf("engines: %0d outcome-only jobs waited behind another engine's data, expected at least %0d",
                            held, least));
    end
  endfunction

  // Every take since the mark has its outcome, except the RESUMEs that the hard path completed
  function automatic void check_match(int dropped);
    int missing = 0;
    int resumes = 0;
    for (int i = mark_take; i < takes.size(); i++) begin
      if (takes[i].cut || takes[i].outcome >= 0) continue;
      if (takes[i].resume) begin
        resumes++;
      end else begin
        missing++;
        if (missing <= int'(SHOWN)) begin
          tb_top.fail($sformatf("engines: the pass of tag %0d taken by engine %0d at %0d wrote no outcome",
                                takes[i].tag, takes[i].engine, takes[i].at));
        end
      end
    end
    $display("[%0d] engines: %0d takes and %0d outcomes since the mark, %0d RESUME passes without one",
             tb_top.cycle, takes.size() - mark_take, out_jobs.size() - mark_job, resumes);
    if (missing > int'(SHOWN)) tb_top.error_count += missing - SHOWN;
    if (resumes != dropped) begin
      tb_top.fail($sformatf("engines: %0d RESUME passes wrote no outcome, expected %0d", resumes, dropped));
    end
  endfunction

  // The pass of each watched RESUME must stay open for a while after the hard path starts its write-out
  function automatic void check_watches(int least_cycles, int least_per_engine);
    int late[ENGINES];
    foreach (late[e]) late[e] = 0;
    foreach (watches[i]) begin
      int              found = -1;
      longint unsigned ended;
      for (int k = mark_take; k < takes.size(); k++) begin
        if (takes[k].resume && takes[k].ctx == watches[i].ctx && watches[i].write != 0 &&
            takes[k].at < watches[i].write) begin
          found = k;
        end
      end
      if (found < 0) begin
        tb_top.fail($sformatf("engines: no RESUME pass of context %0d before its write at %0d", watches[i].ctx,
                              watches[i].write));
        continue;
      end
      ended = takes[found].seq < ends_at[takes[found].engine].size() ?
          ends_at[takes[found].engine][takes[found].seq] : tb_top.cycle;
      $display("[%0d] engines: context %0d on engine %0d taken at %0d, hard write-out at %0d, pass ended at %0d",
               tb_top.cycle, watches[i].ctx, takes[found].engine, takes[found].at, watches[i].write, ended);
      if (ended >= watches[i].write + longint'(least_cycles)) late[takes[found].engine]++;
    end
    for (int e = 0; e < int'(ENGINES); e++) begin
      if (late[e] < least_per_engine) begin
        tb_top.fail($sformatf("engines: %0d RESUME passes of engine %0d ran %0d cycles past their hard write-out, expected at least %0d",
                              late[e], e, least_cycles, least_per_engine));
      end
    end
    watches.delete();
  endfunction

  // Status record writes by address against the model's count of jobs at each address
  function automatic void check_status_writes();
    int wrong = 0;
    int records = 0;
    foreach (status_writes[addr]) begin
      if (!status_expected.exists(addr)) status_expected[addr] = 0;
    end
    foreach (status_expected[addr]) begin
      int unsigned seen = status_writes.exists(addr) ? status_writes[addr] : 0;
      records += int'(seen);
      if (seen != status_expected[addr]) begin
        wrong++;
        if (wrong <= int'(SHOWN)) begin
          tb_top.fail($sformatf("engines: status record at %08h written %0d times, expected %0d", addr, seen,
                                status_expected[addr]));
        end
      end
    end
    if (wrong > int'(SHOWN)) tb_top.error_count += wrong - SHOWN;
    $display("[%0d] engines: %0d status records written since the mark, %0d addresses wrong", tb_top.cycle,
             records, wrong);
    status_expected.delete();
  endfunction

  function automatic bit all_idle();
    for (int e = 0; e < int'(ENGINES); e++) begin
      if (passes[e] != 0 || offered[e]) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit all_busy_with(int queue);
    for (int e = 0; e < int'(ENGINES); e++) begin
      bit found = 1'b0;
      if (passes[e] == 0) return 1'b0;
      if (queue < 0) continue;
      for (int i = takes.size() - 1; i >= mark_take; i--) begin
        if (takes[i].engine == e) begin
          found = takes[i].queue == queue;
          break;
        end
      end
      if (!found) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic bit context_taken(int ctx);
    for (int i = mark_take; i < takes.size(); i++) begin
      if (takes[i].pinned && takes[i].ctx == ctx) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_until(string what, int kind, int arg, longint unsigned timeout);
    longint unsigned start = tb_top.cycle;
    forever begin
      bit done;
      case (kind)
        0: done = all_busy_with(arg);
        1: done = context_taken(arg);
        default: done = all_idle();
      endcase
      if (done) break;
      if (tb_top.cycle - start > timeout) begin
        tb_top.fail($sformatf("engines: %s not reached within %0d cycles", what, timeout));
        summary();
        return;
      end
      @(negedge i_clk);
    end
    $display("[%0d] engines: %s after %0d cycles", tb_top.cycle, what, tb_top.cycle - start);
    summary();
  endtask

  task automatic run_command(string command, output bit handled);
    handled = 1'b1;
    case (command)
      "eng_mark": mark();
      "eng_takes": begin
        int engine = next_int();
        int low = next_int();
        int high = next_int();
        summary();
        if (engine >= int'(ENGINES)) begin
          tb_top.fail($sformatf("engines: no engine %0d in the build", engine));
        end else if (int'(take_count[engine]) < low || int'(take_count[engine]) > high) begin
          tb_top.fail($sformatf("engines: engine %0d took %0d words, expected %0d to %0d", engine,
                                take_count[engine], low, high));
        end
      end
      "eng_ctx": begin
        int ctx = next_int();
        check_context(ctx, next_int());
      end
      "eng_both": begin
        int least = next_int();
        summary();
        if (both_cycles < longint'(least)) begin
          tb_top.fail($sformatf("engines: %0d cycles with every engine in a pass, expected at least %0d",
                                both_cycles, least));
        end
      end
      "eng_wait_both": wait_until("every engine in a pass", 0, -1, tb_top.next_hex());
      "eng_wait_queue": begin
        int queue = next_int();
        wait_until($sformatf("every engine in a pass of queue %0d", queue), 0, queue, tb_top.next_hex());
      end
      "eng_wait_take": begin
        int ctx = next_int();
        wait_until($sformatf("a take of context %0d", ctx), 1, ctx, tb_top.next_hex());
      end
      "eng_drain": wait_until("every engine idle", 2, 0, tb_top.next_hex());
      "eng_zero": begin
        summary();
        if (!all_idle()) tb_top.fail("engines: an engine holds a pass or a head word");
      end
      "eng_ctx_busy": begin
        int ctx = next_int();
        summary();
        if (passes[engine_of(ctx)] == 0) begin
          tb_top.fail($sformatf("engines: engine %0d of context %0d holds no pass", engine_of(ctx), ctx));
        end
      end
      "eng_any_busy": begin
        summary();
        if (all_idle()) tb_top.fail("engines: no engine holds a pass");
      end
      "eng_overtake": begin
        int high_queue = next_int();
        int ctx = next_int();
        check_overtake(high_queue, ctx, next_int());
      end
      "eng_out_of_order": begin
        int queue = next_int();
        check_out_of_order(queue, next_int());
      end
      "eng_held":       check_held(next_int());
      "eng_match":      check_match(next_int());
      "eng_watch": begin
        watch_t entry;
        entry.ctx = next_int();
        entry.lo = longint'(tb_top.next_hex());
        entry.hi = longint'(tb_top.next_hex());
        entry.write = 0;
        watches.push_back(entry);
      end
      "eng_watch_check": begin
        int least_cycles = next_int();
        check_watches(least_cycles, next_int());
      end
      "eng_stat": begin
        longint unsigned addr = longint'(tb_top.next_hex());
        status_expected[addr] = 32'(tb_top.next_hex());
      end
      "eng_stat_check": check_status_writes();
      default:          handled = 1'b0;
    endcase
  endtask

  initial begin
    messages = 0;
    both_cycles = 0;
    mark_take = 0;
    mark_job = 0;
    counting = 1'b0;
    first_after_reset = 1'b0;
    job_open = 1'b0;
    for (int e = 0; e < int'(ENGINES); e++) begin
      take_count[e] = 0;
      take_seq[e] = 0;
      offered_last[e] = 1'b0;
      taken_last[e] = 1'b0;
      passes_last[e] = 0;
    end
  end

endmodule
