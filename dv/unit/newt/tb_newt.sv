// Starting value unit testbench

module tb_newt;
  import bth_pkg::*;

  localparam int RESET_CYCLES = int'(RESET_CYCLES_MIN) + 2;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int COEFS = int'(CHK_MAX) + 1;
  `include "build_size.svh"

  typedef struct {
    string name;
    int tag;
    int slot;
    int n;
    int check;
    int first_root;
    chk_mask_t punct;
    int budget;
    int op;
    int park;
    int ctx;
    chk_mask_t mask;
    int arrivals;
    resume_lanes_t lanes;
    int tail_count;
    int held;
    sym_t synd[CHK_MAX];
    int tail[CHK_MAX];
    sym_t tau[CHK_MAX];
    sym_t sigma[CHK_MAX];
    sym_t deriv[CHK_MAX];
    sym_t poly[COEFS];
    soft_req_t req;
    pos_t [CHK_MAX-1:0] tail_in;
    rel_t [CHK_MAX-1:0] tail_rel_in;
    rel_sum_t rel_sum;
    int request_cycle;
    int accept_cycle;
    int done_cycle;
  } job_s;

  logic clk;
  logic rst_n;
  logic req_valid;
  logic req_ready;
  soft_req_t req;
  pos_t [CHK_MAX-1:0] tail;
  rel_t [CHK_MAX-1:0] tail_rel;
  chk_t tail_count;
  rel_sum_t rel_sum;
  resume_lanes_t resume;
  logic rec_valid;
  logic rec_ready;
  tail_rec_t rec;
  logic busy;

  // Set being run and its progress
  job_s jobs[$];
  string set_name;
  string vec_dir;
  int running;
  int send_index;
  int expect_index;
  int cycle;
  int mismatches;
  int mismatches_max = 10;
  int checked_jobs;
  int checked_fields;
  int handover_accepts;
  int release_cycle;

  // Traffic knobs, percentages of cycles
  int gap_pct;
  int out_pct;
  int overlap;

  bth_newt u_newt (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_req_valid (req_valid),
      .o_req_ready (req_ready),
      .i_req       (req),
      .i_tail      (tail),
      .i_tail_rel  (tail_rel),
      .i_tail_count(tail_count),
      .i_rel_sum   (rel_sum),
      .i_resume    (resume),
      .o_rec_valid (rec_valid),
      .i_rec_ready (rec_ready),
      .o_rec       (rec),
      .o_busy      (busy)
  );

  `include "set_check.svh"

  // Request with random header fields that must pass through unchanged
  function automatic soft_req_t make_req(job_s job);
    soft_req_t value;
    value = '0;
    value.hdr.tag = tag_t'(job.tag);
    value.hdr.queue_id = queue_t'($urandom);
    value.hdr.op = op_e'(job.op);
    value.hdr.park = job.park[0];
    value.hdr.ctx = ctx_t'(job.ctx);
    value.hdr.mask = job.mask;
    value.hdr.profile.n = len_t'(job.n);
    value.hdr.profile.ext = (job.n == int'(N_MAX));
    value.hdr.profile.check = chk_t'(job.check);
    value.hdr.profile.first_root = sym_t'(job.first_root);
    value.hdr.profile.punct = job.punct;
    value.hdr.profile.policy = policy_e'($urandom_range(2, 0));
    value.hdr.profile.erase_thresh = rel_t'($urandom);
    value.hdr.profile.accept = gd_t'($urandom);
    value.slot = ws_slot_t'(job.slot);
    for (int i = 0; i < int'(CHK_MAX); i++) begin
      value.synd[i] = job.synd[i];
    end
    return value;
  endfunction

  // Tail lanes past d-1 carry noise, because the decoder must ignore them
  function automatic pos_t [CHK_MAX-1:0] make_tail(job_s job);
    pos_t [CHK_MAX-1:0] value;
    for (int i = 0; i < int'(CHK_MAX); i++) begin
      value[i] = (i < job.check) ? pos_t'(job.tail[i]) : pos_t'($urandom);
    end
    return value;
  endfunction

  // Read a list of hex symbols after its key
  task automatic read_symbols(int fd, string key, int count, ref sym_t values[], input string job);
    string token;
    sym_t  value;
    if ($fscanf(fd, "%s", token) != 1 || token != key) begin
      $fatal(1, "FAIL: expected %s in job %s", key, job);
    end
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", value) != 1) begin
        $fatal(1, "FAIL: short %s line in job %s", key, job);
      end
      values[i] = value;
    end
  endtask

  // Check-symbol mask of a job, which must fit the check symbols of this build
  function automatic chk_mask_t check_mask(longint unsigned value, string field, string job);
    if ((value >> CHK_MAX) != 0) begin
      $fatal(1, "FAIL: %s %0h of job %s is beyond the %0d check symbols of this build", field, value,
             job, CHK_MAX);
    end
    return chk_mask_t'(value);
  endfunction

  // Read one vector file
  task automatic load_set(string name);
    int fd;
    int value;
    longint unsigned punct;
    longint unsigned mask;
    longint unsigned arrived;
    string token;
    job_s job;
    sym_t values[];
    jobs.delete();
    set_name = name;
    fd = open_vectors(vec_dir, name);

    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token != "job") begin
        $fatal(1, "FAIL: bad vector line starting with %s", token);
      end
      if ($fscanf(
              fd,
              "%s %d %d %d %d %d %h %d",
              job.name,
              job.tag,
              job.slot,
              job.n,
              job.check,
              job.first_root,
              punct,
              job.budget
          ) != 8) begin
        $fatal(1, "FAIL: bad job line %0d in %s", jobs.size(), name);
      end
      if ($fscanf(
              fd, "%s %d %d %d %h", token, job.op, job.park, job.ctx, mask
          ) != 5 || token != "hdr") begin
        $fatal(1, "FAIL: bad hdr line in job %s", job.name);
      end

      // Refuse vectors of another build size rather than cut them down
      if (job.check > int'(CHK_MAX)) begin
        $fatal(1, "FAIL: job %s has d-1 %0d, beyond the %0d check symbols of this build", job.name,
               job.check, CHK_MAX);
      end
      job.punct = check_mask(punct, "punct", job.name);
      job.mask  = check_mask(mask, "mask", job.name);

      // Lanes of a RESUME: source lane, arrival mask and new symbols
      if ($fscanf(fd, "%s", token) != 1 || token != "source") begin
        $fatal(1, "FAIL: expected source in job %s", job.name);
      end
      for (int i = 0; i < int'(CHK_MAX); i++) begin
        if ($fscanf(fd, "%d", value) != 1) begin
          $fatal(1, "FAIL: short source line in job %s", job.name);
        end
        job.lanes.source[i] = CHK_IDX_W'(value);
      end
      if ($fscanf(fd, "%s %h", token, arrived) != 2 || token != "arrived") begin
        $fatal(1, "FAIL: bad arrived line in job %s", job.name);
      end
      job.lanes.arrived = check_mask(arrived, "arrived", job.name);
      job.arrivals = $countones(job.lanes.arrived);
      values = new[COEFS];
      read_symbols(fd, "value", int'(CHK_MAX), values, job.name);
      foreach (job.lanes.value[i]) job.lanes.value[i] = values[i];

      read_symbols(fd, "synd", int'(CHK_MAX), values, job.name);
      foreach (job.synd[i]) job.synd[i] = values[i];

      if ($fscanf(
              fd, "%s %d", token, job.tail_count
          ) != 2 || token != "tail" || job.tail_count != job.check) begin
        $fatal(1, "FAIL: bad tail line in job %s", job.name);
      end
      foreach (job.tail[i]) job.tail[i] = 0;
      for (int i = 0; i < job.tail_count; i++) begin
        if ($fscanf(fd, "%d", value) != 1) begin
          $fatal(1, "FAIL: short tail in job %s", job.name);
        end
        job.tail[i] = value;
      end

      if ($fscanf(fd, "%s %d", token, job.held) != 2 || token != "held") begin
        $fatal(1, "FAIL: bad held line in job %s", job.name);
      end

      read_symbols(fd, "tau", int'(CHK_MAX), values, job.name);
      foreach (job.tau[i]) job.tau[i] = values[i];
      read_symbols(fd, "sigma", int'(CHK_MAX), values, job.name);
      foreach (job.sigma[i]) job.sigma[i] = values[i];
      read_symbols(fd, "deriv", int'(CHK_MAX), values, job.name);
      foreach (job.deriv[i]) job.deriv[i] = values[i];
      read_symbols(fd, "poly", COEFS, values, job.name);
      foreach (job.poly[i]) job.poly[i] = values[i];

      job.req = make_req(job);
      job.tail_in = make_tail(job);
      for (int i = 0; i < int'(CHK_MAX); i++) begin
        job.tail_rel_in[i] = rel_t'($urandom);
      end
      job.rel_sum = rel_sum_t'($urandom);
      job.request_cycle = -1;
      job.accept_cycle = -1;
      job.done_cycle = -1;
      jobs.push_back(job);
    end
    $fclose(fd);
    $display("tb_newt: loaded %0d jobs of set %s", jobs.size(), name);
  endtask

  // Request driver
  task automatic drive_request();
    if (req_valid && jobs[send_index].request_cycle < 0) begin
      jobs[send_index].request_cycle = cycle;
    end
    if (req_valid && req_ready) begin
      if (rec_valid && rec_ready) begin
        handover_accepts++;
      end
      jobs[send_index].accept_cycle = cycle;
      send_index++;
    end
    if (req_valid && !req_ready) begin
      return;
    end
    if (running == 0 || send_index >= jobs.size() || send_index > expect_index + overlap || chance(
            gap_pct
        )) begin
      req_valid <= 1'b0;
      req <= '0;
      tail <= '0;
      tail_rel <= '0;
      tail_count <= '0;
      rel_sum <= '0;
      resume <= '0;
    end else begin
      req_valid <= 1'b1;
      req <= jobs[send_index].req;
      tail <= jobs[send_index].tail_in;
      tail_rel <= jobs[send_index].tail_rel_in;
      tail_count <= chk_t'(jobs[send_index].check);
      rel_sum <= jobs[send_index].rel_sum;
      resume <= jobs[send_index].lanes;
    end
  endtask

  function automatic void compare(string job, string field, int lane, int got, int want);
    checked_fields++;
    if (got != want) begin
      fail($sformatf("%s: %s lane %0d is %02x, expected %02x", job, field, lane, got, want));
    end
  endfunction

  // Record checker
  task automatic check_output();
    if (rec_valid && expect_index < jobs.size() && jobs[expect_index].done_cycle < 0) begin
      jobs[expect_index].done_cycle = cycle;
    end
    if (rec_valid && rec_ready) begin
      if (expect_index >= jobs.size() || send_index <= expect_index) begin
        fail("record with no job in the decoder");
      end else begin
        job_s job;
        job = jobs[expect_index];
        checked_fields += 3;
        if (rec.hdr != job.req.hdr) begin
          fail($sformatf("%s: header changed on the way through", job.name));
        end
        if (int'(rec.slot) != job.slot) begin
          fail($sformatf("%s: slot %0d, expected %0d", job.name, rec.slot, job.slot));
        end
        if (int'(rec.held) != job.held) begin
          fail($sformatf("%s: held %0d, expected %0d", job.name, rec.held, job.held));
        end
        // The syndromes and reliabilities pass through, with lanes past d-1 cleared
        compare(job.name, "rel_sum", 0, int'(rec.rel_sum), int'(job.rel_sum));
        for (int i = 0; i < int'(CHK_MAX); i++) begin
          compare(job.name, "synd", i, int'(rec.synd[i]), int'(job.synd[i]));
          compare(job.name, "tail_rel", i, int'(rec.tail_rel[i]),
                  (i < job.check) ? int'(job.tail_rel_in[i]) : 0);
          compare(job.name, "tail", i, int'(rec.tail[i]), job.tail[i]);
          compare(job.name, "tau", i, int'(rec.tau[i]), int'(job.tau[i]));
          compare(job.name, "sigma", i, int'(rec.sigma[i]), int'(job.sigma[i]));
          compare(job.name, "tail_deriv", i, int'(rec.tail_deriv[i]), int'(job.deriv[i]));
        end
        for (int i = 0; i < COEFS; i++) begin
          compare(job.name, "tail_poly", i, int'(rec.tail_poly[i]), int'(job.poly[i]));
        end
        expect_index++;
        checked_jobs++;
      end
    end
    rec_ready <= chance(out_pct);
  endtask

  // Clear the driver while reset is held, and check that nothing moves
  task automatic hold_reset();
    if (req_ready || rec_valid || busy) begin
      fail("a port is active during reset");
    end
    req_valid <= 1'b0;
    req <= '0;
    tail <= '0;
    tail_rel <= '0;
    rel_sum <= '0;
    tail_count <= '0;
    resume <= '0;
    rec_ready <= 1'b0;
  endtask

  initial begin
    req_valid = 1'b0;
    req = '0;
    tail = '0;
    tail_rel = '0;
    rel_sum = '0;
    tail_count = '0;
    resume = '0;
    rec_ready = 1'b0;
    running = 0;
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n) begin
        hold_reset();
      end else begin
        drive_request();
        check_output();
      end
    end
  end

  task automatic set_knobs(int gaps, int ready, int next_while_busy);
    gap_pct = gaps;
    out_pct = ready;
    overlap = next_while_busy;
  endtask

  task automatic apply_reset();
    running = 0;
    rst_n   = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    release_cycle = cycle;
  endtask

  // Send a whole set and wait for every record, or reset in the middle of a job
  task automatic run_set(string name, int reset_after_jobs);
    int start;
    int progress;
    load_set(name);
    send_index = 0;
    expect_index = 0;
    start = cycle;
    progress = cycle;
    running = 1;
    while (expect_index < jobs.size()) begin
      int seen_before;
      seen_before = expect_index;
      @(negedge clk);
      if (expect_index != seen_before) begin
        progress = cycle;
        if (expect_index % 100 == 0) begin
          $display("tb_newt: [%s] %0d of %0d records checked", name, expect_index, jobs.size());
        end
      end
      if (cycle - progress > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [%s] no record for %0d cycles (job %0d of %0d)", name, WATCHDOG_CYCLES,
               expect_index, jobs.size());
      end
      if (reset_after_jobs > 0 && expect_index >= reset_after_jobs && busy && !rec_valid &&
          send_index == expect_index + 1 && cycle - jobs[expect_index].accept_cycle > 10) begin
        $display("tb_newt: [%s] reset in the middle of job %s, %0d cycles after its acceptance",
                 name, jobs[expect_index].name, cycle - jobs[expect_index].accept_cycle);
        apply_reset();
        return;
      end
    end
    running = 0;
    repeat (10) @(negedge clk);
    if (busy) begin
      fail("busy after the last record");
    end
    $display("tb_newt: [%s] %0d records out in %0d cycles", name, jobs.size(), cycle - start);
  endtask

  // Cycles from the request to the record against the model's schedule
  task automatic report_timing();
    foreach (jobs[i]) begin
      int cycles;
      cycles = jobs[i].done_cycle - jobs[i].request_cycle;
      $display("tb_newt: [timing] n %3d d-1 %2d: %3d cycles from request to record (schedule %0d)",
               jobs[i].n, jobs[i].check, cycles, jobs[i].budget);
      if (cycles > jobs[i].budget) begin
        fail($sformatf("%s takes %0d cycles, more than %0d", jobs[i].name, cycles, jobs[i].budget));
      end
    end
  endtask

  // Cycles of every RESUME from its request to its record
  task automatic report_resume_timing();
    int resumes;
    int budgeted;
    resumes  = 0;
    budgeted = 0;
    foreach (jobs[i]) begin
      int cycles;
      if (jobs[i].op != int'(OP_RESUME)) begin
        continue;
      end
      resumes++;
      cycles = jobs[i].done_cycle - jobs[i].request_cycle;
      $display(
          "tb_newt: [resume timing] %s n %3d d-1 %2d, %2d arrived: %2d cycles from request to record",
          jobs[i].name, jobs[i].n, jobs[i].check, jobs[i].arrivals, cycles);
      if (jobs[i].check == int'(CHK_MAX) && jobs[i].arrivals == 8) begin
        budgeted++;
        if (cycles > jobs[i].budget) begin
          fail($sformatf("%s takes %0d cycles, more than %0d", jobs[i].name, cycles, jobs[i].budget));
        end
      end
    end
    $display("tb_newt: %0d RESUMEs of d-1 %0d with 8 arrivals checked against their budget",
             budgeted, CHK_MAX);
    if (resumes == 0 || budgeted == 0) begin
      fail("no RESUME, or none of d-1 = CHK_MAX with 8 arrivals, in the resume set");
    end
  endtask

  initial begin
    vec_dir = vector_folder();
    mismatches = 0;
    checked_jobs = 0;
    checked_fields = 0;
    handover_accepts = 0;
    $display("tb_newt: %s size, %0d check symbols on %0d lanes, %0d stream slots", BUILD_SIZE,
             CHK_MAX, CHK_MAX, STREAM_SLOTS);
    apply_reset();

    $display("tb_newt: directed cases, random gaps and backpressure");
    set_knobs(30, 50, 1);
    run_set("directed", 0);

    $display("tb_newt: random jobs, random gaps and backpressure");
    set_knobs(10, 70, 1);
    run_set("random", 0);

    $display("tb_newt: random jobs back to back, output always ready");
    set_knobs(0, 100, 1);
    handover_accepts = 0;
    run_set("random", 0);
    $display("tb_newt: %0d jobs accepted in the cycle the record before them was taken",
             handover_accepts);
    if (handover_accepts < jobs.size() - 1) begin
      fail("the next job waits after the record is taken");
    end

    $display("tb_newt: reset in the middle of a job, then a job right after reset");
    set_knobs(0, 80, 1);
    run_set("random", 5);
    set_knobs(0, 60, 1);
    run_set("directed", 0);
    $display("tb_newt: first job after reset accepted %0d cycles after the release",
             jobs[0].accept_cycle - release_cycle);
    if (jobs[0].accept_cycle - release_cycle > 2) begin
      fail("the first job after reset was not taken at once");
    end

    $display("tb_newt: cycles per job, each sent to an idle decoder with no backpressure");
    set_knobs(0, 100, 0);
    run_set("timing", 0);
    report_timing();

    $display("tb_newt: parked words resumed between other passes, random gaps and backpressure");
    set_knobs(20, 50, 1);
    run_set("resume", 0);

    $display("tb_newt: parked words resumed back to back, output always ready");
    set_knobs(0, 100, 1);
    run_set("resume", 0);

    $display("tb_newt: RESUME cycles, each sent to an idle decoder with no backpressure");
    set_knobs(0, 100, 0);
    run_set("resume", 0);
    report_resume_timing();

    if (mismatches != 0) begin
      $fatal(1, "FAIL: %0d mismatches", mismatches);
    end
    $display("tb_newt: %0d records with %0d fields checked", checked_jobs, checked_fields);
    $display("PASS");
    $finish;
  end

endmodule
