// Encoder unit testbench

module tb_enc;
  import bth_pkg::*;

  localparam int unsigned RESET_CYCLES = RESET_CYCLES_MIN;
  localparam int unsigned WATCHDOG_CYCLES = 20000;

  typedef struct {
    op_e op;
    int n;
    int ext;
    int check;
    int first_root;
    logic [31:0] punct;
    logic [31:0] mask;
    int tag;
    int err_at;
    int abort_at;
    int reset_at;
    int stall;
    int gaps;
    int hit;
    int check_cache;
    int index;
    int seen;
    byte unsigned data[$];
    byte unsigned expected[$];
  } job_s;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  in_beat_t in_beat;
  logic out_valid;
  logic out_ready;
  out_beat_t out_beat;
  logic [NUM_TAGS-1:0] abort_tags;
  logic [NUM_TAGS-1:0] job_abort;
  logic [NUM_TAGS-1:0] noise_abort;
  logic busy;

  job_s jobs[$];
  job_s pending[$];
  int stall_mode;
  int errors;
  int symbols_checked;
  int outcomes_ok;
  int outcomes_aborted;
  int outcomes_read_err;
  int resets_done;
  int cache_checks;
  int idle_cycles;
  int cycle;

  bth_enc u_dut (
      .i_clk       (clk),
      .i_rst_n     (rst_n),
      .i_in_valid  (in_valid),
      .o_in_ready  (in_ready),
      .i_in        (in_beat),
      .o_out_valid (out_valid),
      .i_out_ready (out_ready),
      .o_out       (out_beat),
      .i_abort_tags(abort_tags),
      .o_busy      (busy)
  );

  assign abort_tags = job_abort | noise_abort;

  `include "error_check.svh"

  // Read the vector file
  task automatic load_jobs(string path);
    int fd;
    int count;
    logic [7:0] value;
    logic [3:0] op;
    string word;
    job_s job;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      $fatal(1, "FAIL: cannot open %s", path);
    end
    while ($fscanf(
        fd, "%s", word
    ) == 1) begin
      if (word != "job") begin
        $fatal(1, "FAIL: bad vector line starting with %s", word);
      end
      job.seen = 0;
      job.data.delete();
      job.expected.delete();
      if ($fscanf(
              fd,
              "%d %d %d %d %d %h %h %d %d %d %d %d %d %d %d",
              op,
              job.n,
              job.ext,
              job.check,
              job.first_root,
              job.punct,
              job.mask,
              job.tag,
              job.err_at,
              job.abort_at,
              job.reset_at,
              job.stall,
              job.gaps,
              job.hit,
              job.check_cache
          ) != 15) begin
        $fatal(1, "FAIL: bad job line %0d", jobs.size());
      end
      job.op = op_e'(op);
      void'($fscanf(fd, "%s %d", word, count));
      for (int i = 0; i < count; i++) begin
        void'($fscanf(fd, "%h", value));
        job.data.push_back(value);
      end
      void'($fscanf(fd, "%s %d", word, count));
      for (int i = 0; i < count; i++) begin
        void'($fscanf(fd, "%h", value));
        job.expected.push_back(value);
      end
      if (job.data.size() != job.n - job.check) begin
        $fatal(1, "FAIL: job %0d has %0d data symbols", jobs.size(), job.data.size());
      end
      job.index = jobs.size();
      jobs.push_back(job);
    end
    $fclose(fd);
  endtask

  function automatic job_hdr_t make_hdr(job_s job);
    job_hdr_t hdr;
    hdr = '0;
    hdr.tag = tag_t'(job.tag);
    hdr.op = job.op;
    hdr.profile.n = len_t'(job.n);
    hdr.profile.ext = job.ext[0];
    hdr.profile.check = chk_t'(job.check);
    hdr.profile.first_root = sym_t'(job.first_root);
    hdr.profile.punct = job.punct;
    hdr.mask = (job.op == OP_RELEASE) ? job.mask : '0;
    return hdr;
  endfunction

  // Drive at the falling edge so that the rising edge samples settled inputs
  task automatic wait_accept();
    do begin
      @(posedge clk);
    end while (!in_ready);
    @(negedge clk);
    in_valid = 1'b0;
  endtask

  // Drive one beat, with optional idle cycles ahead of it
  task automatic send_beat(in_beat_t beat, int gaps);
    if (gaps != 0 && ($urandom % 4) == 0) begin
      in_valid = 1'b0;
      repeat (1 + $urandom % 3) @(negedge clk);
    end
    in_valid = 1'b1;
    in_beat  = beat;
    wait_accept();
  endtask

  // Hold reset, checking that no port accepts a transfer
  task automatic apply_reset(int cycles);
    in_valid = 1'b0;
    rst_n = 1'b0;
    @(negedge clk);
    pending.delete();
    job_abort = '0;
    for (int i = 1; i < cycles; i++) begin
      @(negedge clk);
      if (in_ready || out_valid) begin
        fail("port active during reset");
      end
    end
    rst_n = 1'b1;
  endtask

  // Send a job, cutting it short where it asks for a reset
  task automatic send_job(job_s job, logic after_reset);
    int k;
    in_sym_t data;
    k = job.n - job.check;
    stall_mode = job.stall;

    // Send the header, which must be taken in the first cycle after a reset
    in_valid = 1'b1;
    in_beat = in_hdr_beat(make_hdr(job));
    @(posedge clk);
    if (after_reset && !in_ready) begin
      fail($sformatf("job %0d header not accepted right after reset", job.index));
    end
    while (!in_ready) begin
      @(posedge clk);
    end
    pending.push_back(job);
    @(negedge clk);
    in_valid = 1'b0;

    for (int i = 0; i < k; i++) begin
      if (i == job.abort_at) begin
        job_abort[job.tag] = 1'b1;
      end
      if (i == job.reset_at) begin
        resets_done++;
        $display("tb_enc: reset in job %0d at data beat %0d", job.index, i);
        apply_reset(RESET_CYCLES + int'($urandom % 5));
        return;
      end
      data = '0;
      data.sym = job.data[i];
      data.err = (job.err_at >= 0) && (i >= job.err_at);

      // Check the generator cache in the cycle after the header
      if (i == 0 && job.check_cache != 0) begin
        in_valid = 1'b1;
        in_beat  = in_data_beat(data, k == 1);
        @(posedge clk);
        cache_checks++;
        if (in_ready != job.hit[0]) begin
          fail($sformatf(
               "job %0d generator cache %s expected", job.index, job.hit != 0 ? "hit" : "miss"));
        end
        if (!in_ready) begin
          wait_accept();
        end else begin
          @(negedge clk);
          in_valid = 1'b0;
        end
      end else begin
        send_beat(in_data_beat(data, i == k - 1), job.gaps);
      end
    end
    if (job.abort_at == k) begin
      job_abort[job.tag] = 1'b1;
    end
  endtask

  // Compare every output beat with the head job
  initial
    forever begin
      job_s job;
      outcome_t outcome;
      logic [7:0] sym;
      int k;
      @(posedge clk);
      cycle++;
      idle_cycles++;
      if (rst_n && out_valid && out_ready) begin
        idle_cycles = 0;
        if (pending.size() == 0) begin
          fail("output beat with no job pending");
        end else begin
          job = pending[0];
          k   = job.n - job.check;
          if (out_beat.tag != tag_t'(job.tag)) begin
            fail($sformatf("job %0d tag %0d, expected %0d", job.index, out_beat.tag, job.tag));
          end
          if (out_beat.count != (out_beat.is_outcome ? out_count_t'(0) : out_count_t'(1))) begin
            fail($sformatf("job %0d beat of %0d symbols", job.index, out_beat.count));
          end
          if (!out_beat.is_outcome) begin
            sym = out_beat.payload[7:0];
            if (job.seen >= job.expected.size()) begin
              fail($sformatf("job %0d sent too many symbols", job.index));
            end else if (sym != job.expected[job.seen]) begin
              fail($sformatf(
                   "job %0d symbol %0d is %02x, expected %02x",
                   job.index,
                   job.seen,
                   sym,
                   job.expected[job.seen]
                   ));
            end
            if (job.err_at >= 0 && job.abort_at < 0 &&
              (job.op == OP_RELEASE || job.seen >= job.err_at)) begin
              fail($sformatf("job %0d sent data after its read error", job.index));
            end
            pending[0].seen++;
            symbols_checked++;
          end else begin
            outcome = outcome_t'(out_beat.payload);
            if (outcome.errors != 0 || outcome.erasures != 0 || outcome.detail != 0 ||
              outcome.soft_path || outcome.parked || outcome.gd != 0) begin
              fail($sformatf("job %0d outcome fields not zero", job.index));
            end
            if (job.abort_at >= 0 && job.abort_at < k) begin
              if (outcome.result != RES_ABORTED) begin
                fail($sformatf("job %0d result %02x, expected ABORTED", job.index, outcome.result));
              end
            end else if (job.abort_at == k && outcome.result == RES_ABORTED) begin
              // A late abort may or may not catch the outcome
            end else if (job.err_at >= 0) begin
              if (outcome.result != RES_DATA_READ_ERR) begin
                fail($sformatf(
                     "job %0d result %02x, expected DATA_READ_ERR", job.index, outcome.result));
              end
            end else if (outcome.result != RES_OK) begin
              fail($sformatf("job %0d result %02x, expected OK", job.index, outcome.result));
            end else if (job.seen != job.expected.size()) begin
              fail($sformatf(
                   "job %0d sent %0d of %0d symbols", job.index, job.seen, job.expected.size()));
            end
            case (outcome.result)
              RES_OK: outcomes_ok++;
              RES_ABORTED: outcomes_aborted++;
              RES_DATA_READ_ERR: outcomes_read_err++;
              default: ;
            endcase
            job_abort[job.tag] = 1'b0;
            void'(pending.pop_front());
            if ((job.index + 1) % 100 == 0) begin
              $display("tb_enc: %0d jobs done, %0d symbols checked", job.index + 1,
                       symbols_checked);
            end
          end
        end
      end
      if (rst_n && busy) begin
        if (idle_cycles > WATCHDOG_CYCLES) begin
          $fatal(1, "FAIL: no output for %0d cycles", WATCHDOG_CYCLES);
        end
      end else if (!busy) begin
        idle_cycles = 0;
      end
    end

  // Stall the output by the current job's mode
  initial
    forever begin
      @(posedge clk);
      case (stall_mode)
        1: out_ready <= ($urandom % 5) != 0;
        2: out_ready <= ($urandom % 4) == 0;
        3: if (($urandom % 16) == 0) out_ready <= !out_ready;
        default: out_ready <= 1'b1;
      endcase
    end

  // Abort tags of jobs not in flight at random
  initial
    forever begin
      logic [NUM_TAGS-1:0] in_flight;
      @(posedge clk);
      in_flight = '0;
      foreach (pending[i]) in_flight[pending[i].tag] = 1'b1;
      foreach (jobs[i]) begin
        if (i < 3) in_flight[jobs[i].tag] = 1'b1;
      end
      if (($urandom % 32) == 0) begin
        noise_abort <= NUM_TAGS'($urandom) & ~in_flight;
      end else begin
        noise_abort <= noise_abort & ~in_flight;
      end
    end

  initial begin
    string vec_dir;
    job_s job;
    logic after_reset;
    int total;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) begin
      $fatal(1, "FAIL: +VEC_DIR=<folder> is required");
    end
    load_jobs({vec_dir, "/enc_jobs.txt"});
    total = jobs.size();
    $display("tb_enc: %0d jobs loaded", total);
    if (total == 0) begin
      $fatal(1, "FAIL: no jobs in %s", vec_dir);
    end

    errors = 0;
    cycle = 0;
    idle_cycles = 0;
    symbols_checked = 0;
    outcomes_ok = 0;
    outcomes_aborted = 0;
    outcomes_read_err = 0;
    resets_done = 0;
    cache_checks = 0;
    in_valid = 1'b0;
    in_beat = '0;
    out_ready = 1'b1;
    job_abort = '0;
    noise_abort = '0;
    stall_mode = 0;
    rst_n = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    after_reset = 1'b1;

    // Send every job, resetting where a job asks for it
    while (jobs.size() != 0) begin
      job = jobs[0];
      send_job(job, after_reset);
      after_reset = (job.reset_at >= 0);
      void'(jobs.pop_front());
    end

    // Drain the output
    stall_mode = 0;
    while (pending.size() != 0) begin
      @(posedge clk);
    end
    repeat (4) @(posedge clk);
    if (busy) begin
      fail("busy after the last job");
    end

    $display(
        "tb_enc: %0d symbols, %0d OK, %0d ABORTED, %0d DATA_READ_ERR, %0d resets, %0d cache checks",
        symbols_checked, outcomes_ok, outcomes_aborted, outcomes_read_err, resets_done,
        cache_checks);
    if (outcomes_ok == 0 || outcomes_aborted == 0 || outcomes_read_err == 0 || resets_done == 0 ||
        cache_checks == 0) begin
      fail("a test category did not run");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS: tb_enc");
    $finish;
  end

endmodule
