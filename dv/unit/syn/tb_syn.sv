// Syndrome unit testbench: word store writes and RESUME requests

module tb_syn;
  import bth_pkg::*;

  localparam int unsigned RESET_CYCLES = RESET_CYCLES_MIN;
  localparam int unsigned STALL_LIMIT = 4000;
  localparam int unsigned ROW_SYMS = WS_ROW_SYMS;

  // Slot of an expected write that takes the stream slot allocated at its header
  localparam ws_slot_t ALLOCATED = '1;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;

  // Device ports
  logic in_valid;
  logic in_ready;
  in_beat_t in_beat;
  logic alloc_valid;
  logic alloc_ready;
  ws_slot_t alloc_slot;
  logic wr_valid;
  logic wr_ready;
  ws_wr_t wr;
  logic rec_valid;
  logic rec_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the header of a record is checked here, the syndromes in the hard path testbench
  synd_rec_t rec;
  /* verilator lint_on UNUSEDSIGNAL */
  logic res_valid;
  logic res_ready;
  soft_req_t res;
  logic [NUM_CTX-1:0] res_err;
  logic [NUM_TAGS-1:0] abort_tags;
  logic busy;

  // Expected traffic in order
  in_beat_t beats[$];
  ws_wr_t wr_expect[$];
  job_hdr_t rec_expect[$];
  soft_req_t res_expect[$];
  bit res_err_expect[$];
  logic [NUM_CTX-1:0] err_model;
  ws_slot_t alloc_given[$];
  ws_slot_t alloc_current;
  int allocations;

  // Readiness and figures
  int wr_ready_pct;
  int rec_ready_pct;
  int res_ready_pct;
  int gap_pct;
  bit full_rate;
  int last_progress;
  int writes_checked;
  int partial_checked;
  int records_checked;
  int requests_checked;
  int request_errors;
  int resume_beats;
  int resume_stalls;
  bit resume_job;
  int decodes;
  int resumes;

  bth_syn u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_valid   (in_valid),
      .o_in_ready   (in_ready),
      .i_in         (in_beat),
      .o_alloc_valid(alloc_valid),
      .i_alloc_ready(alloc_ready),
      .i_alloc_slot (alloc_slot),
      .o_wr_valid   (wr_valid),
      .i_wr_ready   (wr_ready),
      .o_wr         (wr),
      .o_rec_valid  (rec_valid),
      .i_rec_ready  (rec_ready),
      .o_rec        (rec),
      .o_res_valid  (res_valid),
      .i_res_ready  (res_ready),
      .o_res        (res),
      .o_res_err    (res_err),
      .i_abort_tags (abort_tags),
      .o_busy       (busy)
  );

  `include "error_check.svh"

  function automatic chk_mask_t random_mask(int check);
    chk_mask_t mask;
    mask = chk_mask_t'({$urandom, $urandom}) & ((chk_mask_t'(1) << check) - chk_mask_t'(1));
    if ($urandom % 4 == 0) begin
      mask = mask & chk_mask_t'({$urandom, $urandom});
    end
    return mask;
  endfunction

  // A context holds one job at a time, so no new job names a context whose RESUME request is
  // still expected
  function automatic ctx_t free_ctx();
    ctx_t ctx;
    bit busy_ctx;
    do begin
      ctx = ctx_t'($urandom);
      busy_ctx = 1'b0;
      foreach (res_expect[i]) begin
        if (res_expect[i].hdr.ctx == ctx) begin
          busy_ctx = 1'b1;
        end
      end
    end while (busy_ctx);
    return ctx;
  endfunction

  function automatic job_hdr_t random_hdr(op_e op);
    job_hdr_t hdr;
    int n;
    int check;
    hdr = '0;
    n = ($urandom % 6 == 0) ? 256 : 16 + int'($urandom % 240);
    check = 2 + int'($urandom % 31);
    if (check > n - 1) begin
      check = n - 1;
    end
    hdr.tag = tag_t'($urandom);
    hdr.queue_id = queue_t'($urandom);
    hdr.op = op;
    hdr.profile.n = len_t'(n);
    hdr.profile.ext = n == 256;
    hdr.profile.check = chk_t'(check);
    hdr.profile.first_root = sym_t'($urandom);
    hdr.profile.policy = policy_e'($urandom % 3);
    hdr.profile.erase_thresh = rel_t'($urandom);
    hdr.ctx = free_ctx();
    hdr.park = 1'($urandom);
    return hdr;
  endfunction

  function automatic in_beat_t data_beat(sym_t sym, rel_t rel, bit err, bit last);
    in_sym_t data;
    data.sym = sym;
    data.rel = rel;
    data.err = err;
    return in_data_beat(data, last);
  endfunction

  // A DECODE writes every position, the held-back ones as zero
  task automatic add_decode();
    job_hdr_t hdr;
    int k;
    int received;
    int sent;
    ws_wr_t expect_wr;
    hdr = random_hdr(OP_DECODE);
    hdr.profile.punct = random_mask(int'(hdr.profile.check));
    if (hdr.profile.punct == ((chk_mask_t'(1) << hdr.profile.check) - chk_mask_t'(1))) begin
      hdr.profile.punct[0] = 1'b0;
    end
    k = int'(hdr.profile.n) - int'(hdr.profile.check);
    received = int'(hdr.profile.n) - $countones(hdr.profile.punct);
    beats.push_back(in_hdr_beat(hdr));
    sent = 0;
    for (int t = 0; t < int'(hdr.profile.n); t++) begin
      bit held;
      held = t >= k && hdr.profile.punct[t-k];
      expect_wr = '0;
      expect_wr.slot = hdr.park ? ws_slot_t'(STREAM_SLOTS + int'(hdr.ctx)) : ALLOCATED;
      expect_wr.pos = pos_t'(t);
      expect_wr.last = t == int'(hdr.profile.n) - 1;
      expect_wr.row_last = expect_wr.last || (t % int'(ROW_SYMS) == int'(ROW_SYMS) - 1);
      expect_wr.partial = 1'b0;
      if (!held) begin
        expect_wr.sym = sym_t'($urandom);
        expect_wr.rel = rel_t'($urandom);
        sent++;
        beats.push_back(data_beat(expect_wr.sym, expect_wr.rel, 1'b0, sent == received));
      end
      wr_expect.push_back(expect_wr);
    end
    rec_expect.push_back(hdr);
    decodes++;
  endtask

  // A RESUME writes only the positions of its MASK into its context's slot
  task automatic add_resume();
    job_hdr_t hdr;
    int k;
    int count;
    int first_bad;
    int positions[$];
    ws_wr_t expect_wr;
    bit err;
    hdr = random_hdr(OP_RESUME);
    hdr.park = 1'b0;
    hdr.mask = random_mask(int'(hdr.profile.check));
    if (hdr.mask == '0) begin
      hdr.mask[$urandom%int'(hdr.profile.check)] = 1'b1;
    end
    hdr.profile.punct = random_mask(int'(hdr.profile.check)) & ~hdr.mask;
    k = int'(hdr.profile.n) - int'(hdr.profile.check);
    for (int i = 0; i < int'(CHK_MAX); i++) begin
      if (hdr.mask[i]) begin
        positions.push_back(k + i);
      end
    end
    count = positions.size();
    first_bad = ($urandom % 8 == 0) ? int'($urandom % count) : count;
    beats.push_back(in_hdr_beat(hdr));
    err = 1'b0;
    foreach (positions[j]) begin
      expect_wr = '0;
      expect_wr.slot = ws_slot_t'(STREAM_SLOTS + int'(hdr.ctx));
      expect_wr.pos = pos_t'(positions[j]);
      expect_wr.last = j == count - 1;
      expect_wr.row_last = expect_wr.last ||
          (positions[j+1] / int'(ROW_SYMS) != positions[j] / int'(ROW_SYMS));
      expect_wr.partial = 1'b1;
      expect_wr.sym = sym_t'($urandom);
      expect_wr.rel = rel_t'($urandom);
      err = err || (j >= first_bad);
      beats.push_back(data_beat(expect_wr.sym, expect_wr.rel, j >= first_bad, j == count - 1));
      wr_expect.push_back(expect_wr);
    end
    res_expect.push_back('{hdr: hdr, slot: ws_slot_t'(STREAM_SLOTS + int'(hdr.ctx)), synd: '0});
    res_err_expect.push_back(err);
    resumes++;
  endtask

  // Drive the beats in order with random gaps
  initial
    forever begin
      @(negedge clk);
      if (rst_n && beats.size() != 0 && (full_rate || ($urandom % 100) >= gap_pct)) begin
        in_beat  = beats[0];
        in_valid = 1'b1;
        do begin
          @(posedge clk);
          if (full_rate && !in_beat.is_hdr && resume_job && !in_ready) begin
            resume_stalls++;
          end
        end while (!in_ready);

        // Track the job from its accepted header, so the check also runs on a netlist
        if (in_beat.is_hdr) begin
          resume_job = beat_hdr(in_beat.payload).op == OP_RESUME;
        end else if (resume_job) begin
          resume_beats++;
        end
        void'(beats.pop_front());
        if (beats.size() == 0 || full_rate) begin
          continue;
        end
        @(negedge clk);
        in_valid = 1'b0;
      end else begin
        in_valid = 1'b0;
      end
    end

  // Random readiness, and a stream slot for every allocation
  initial
    forever begin
      @(negedge clk);
      wr_ready = ($urandom % 100) < wr_ready_pct;
      rec_ready = ($urandom % 100) < rec_ready_pct;
      res_ready = ($urandom % 100) < res_ready_pct;
      alloc_ready = full_rate || ($urandom % 100) < 70;
      alloc_slot = ws_slot_t'($urandom % STREAM_SLOTS);
    end

  // Check every output against the expected traffic
  always @(posedge clk) begin
    cycle++;
    if (rst_n) begin
      if (alloc_valid && alloc_ready) begin
        alloc_given.push_back(alloc_slot);
        allocations++;
      end
      if (wr_valid && wr_ready) begin
        last_progress = cycle;
        if (wr_expect.size() == 0) begin
          fail("write with none expected");
        end else begin
          ws_wr_t expect_wr;
          expect_wr = wr_expect.pop_front();
          if (expect_wr.slot == ALLOCATED) begin
            if (expect_wr.pos == '0) begin
              if (alloc_given.size() == 0) begin
                fail("stream slot written before its allocation");
              end else begin
                alloc_current = alloc_given.pop_front();
              end
            end
            expect_wr.slot = alloc_current;
          end
          if (wr != expect_wr) begin
            fail($sformatf("write %h, expected %h", wr, expect_wr));
          end
          writes_checked++;
          if (wr.partial) begin
            partial_checked++;
          end
        end
      end
      if (rec_valid && rec_ready) begin
        last_progress = cycle;
        if (rec_expect.size() == 0) begin
          fail("record with none expected");
        end else if (rec.hdr != rec_expect[0]) begin
          fail($sformatf("record header %h, expected %h", rec.hdr, rec_expect[0]));
          void'(rec_expect.pop_front());
        end else begin
          void'(rec_expect.pop_front());
          records_checked++;
        end
      end
      if (res_valid && res_ready) begin
        last_progress = cycle;
        if (res_expect.size() == 0) begin
          fail("RESUME request with none expected");
        end else begin
          soft_req_t expect_res;
          bit expect_err;
          expect_res = res_expect.pop_front();
          expect_err = res_err_expect.pop_front();
          err_model[expect_res.hdr.ctx] = expect_err;
          if (res != expect_res) begin
            fail($sformatf("RESUME request %h, expected %h", res, expect_res));
          end
          if (res_err != err_model) begin
            fail($sformatf("read errors by context %h, expected %h", res_err, err_model));
          end
          if (wr_expect.size() != 0 && wr_expect[0].slot == expect_res.slot &&
              wr_expect[0].partial) begin
            fail("RESUME request ahead of its last write");
          end
          requests_checked++;
          request_errors += int'(expect_err);
        end
      end
      if (cycle - last_progress > STALL_LIMIT) begin
        $fatal(1, "FAIL: no progress for %0d cycles", STALL_LIMIT);
      end
    end
  end

  task automatic wait_idle();
    while (beats.size() != 0 || wr_expect.size() != 0 || rec_expect.size() != 0 ||
           res_expect.size() != 0) begin
      @(negedge clk);
    end
    repeat (4) @(negedge clk);
    if (busy) begin
      fail("busy with nothing left");
    end
  endtask

  task automatic run_phase(string name, int jobs, int resume_pct);
    $display("tb_syn: %s, %0d jobs", name, jobs);
    for (int j = 0; j < jobs; j++) begin
      if (($urandom % 100) < resume_pct) begin
        add_resume();
      end else begin
        add_decode();
      end
      while (beats.size() > 600 || res_expect.size() >= int'(NUM_CTX) / 2) begin
        @(negedge clk);
      end
    end
    wait_idle();
    $display("tb_syn: %s done, %0d writes, %0d records, %0d RESUME requests checked", name,
             writes_checked, records_checked, requests_checked);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    last_progress = 0;
    writes_checked = 0;
    partial_checked = 0;
    records_checked = 0;
    requests_checked = 0;
    request_errors = 0;
    resume_beats = 0;
    resume_stalls = 0;
    resume_job = 1'b0;
    decodes = 0;
    resumes = 0;
    err_model = '0;
    allocations = 0;
    alloc_current = '0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_beat = '0;
    abort_tags = '0;
    full_rate = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    wr_ready_pct = 100;
    rec_ready_pct = 100;
    res_ready_pct = 100;
    gap_pct = 0;
    full_rate = 1'b1;
    run_phase("back-to-back beats, every port ready", 200, 60);
    full_rate = 1'b0;
    if (resume_stalls != 0) begin
      fail($sformatf("%0d RESUME beats waited at full rate", resume_stalls));
    end
    wr_ready_pct = 60;
    rec_ready_pct = 30;
    res_ready_pct = 30;
    gap_pct = 30;
    run_phase("gaps and backpressure", 300, 50);
    wr_ready_pct = 90;
    rec_ready_pct = 5;
    res_ready_pct = 5;
    gap_pct = 5;
    run_phase("stalled outputs", 150, 70);

    if (allocations == 0 || alloc_given.size() != 0) begin
      fail("no stream slot was allocated, or one was never written");
    end
    $display("tb_syn: %0d DECODEs, %0d RESUMEs, %0d writes (%0d partial), %0d records",
             decodes, resumes, writes_checked, partial_checked, records_checked);
    $display("tb_syn: %0d RESUME requests, %0d with a read error, %0d RESUME beats, %0d waited at full rate",
             requests_checked, request_errors, resume_beats, resume_stalls);
    if (partial_checked == 0 || requests_checked == 0 || request_errors == 0 ||
        records_checked == 0 || requests_checked != resumes || records_checked != decodes) begin
      fail("a test category did not run or a job went missing");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS: tb_syn");
    $finish;
  end

endmodule
