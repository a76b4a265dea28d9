// Context resume unit testbench

// Vector fields are read as int and only their low bits are used
/* verilator lint_off UNUSEDSIGNAL */
module tb_ctxres;
  import bth_pkg::*;

  localparam int unsigned RESET_CYCLES = RESET_CYCLES_MIN;
  localparam int unsigned STALL_LIMIT = 5000;
  localparam int unsigned BUSY_AFTER_MAX = 24;
  localparam int unsigned ROW_SYMS = WS_ROW_SYMS;

  // Abort modes of a resume
  localparam int ABORT_NONE = 0;
  localparam int ABORT_AT_HEADER = 1;
  localparam int ABORT_AFTER_DATA = 2;
  localparam int ABORT_AFTER_REQUEST = 3;
  localparam int ABORT_AT_TAKE = 4;
  localparam int ABORT_AT_COMMIT = 5;

  typedef pos_t [CHK_MAX-1:0] tail_t;
  typedef rel_t [CHK_MAX-1:0] tail_rel_t;

  // One record on the tail stream
  typedef struct {
    soft_req_t     req;
    tail_t         tail;
    tail_rel_t     tail_rel;
    chk_t          count;
    rel_sum_t      rel_sum;
    resume_lanes_t lanes;
  } tail_rec_s;

  // One resume job with its beats and expected result
  typedef struct {
    int        abort_mode;
    bit        reset;
    int        reset_after;
    bit        measure;
    job_hdr_t  hdr;
    int        beats;
    in_sym_t   data[CHK_MAX];
    bit        last[CHK_MAX];
    int        expect_kind;
    tail_rec_s expect_req;
    result_e   expect_result;
  } resume_s;

  localparam int EXPECT_NONE = 0;
  localparam int EXPECT_REQ = 1;
  localparam int EXPECT_OUT = 2;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;

  // Device ports
  logic req_valid;
  logic req_ready;
  soft_req_t req;
  logic [NUM_CTX-1:0] req_err;
  logic rd_valid;
  logic rd_ready;
  ws_rd_req_t rd;
  logic rd_rsp_valid;
  ws_row_data_t rd_rsp_data;
  logic hard_valid;
  logic hard_ready;
  resume_hard_t hard;
  logic sort_valid;
  logic sort_ready;
  tail_rec_s sort_drive;
  logic tail_valid;
  logic tail_ready;
  soft_req_t tail_req;
  tail_t tail;
  tail_rel_t tail_rel;
  chk_t tail_count;
  rel_sum_t rel_sum;
  resume_lanes_t resume_lanes;
  logic out_valid;
  logic out_ready;
  out_beat_t out_beat;
  logic [NUM_TAGS-1:0] abort_tags;
  logic busy;

  // Expected outputs in order, per kind
  tail_rec_s sort_expect[$];
  tail_rec_s resume_expect[$];
  out_beat_t out_expect[$];
  tail_rec_s sort_send[$];
  resume_hard_t hard_expect[$];

  // Context slots of the word store, and reads in flight
  sym_t slot_sym[NUM_CTX][N_MAX];
  rel_t slot_rel[NUM_CTX][N_MAX];
  ws_rd_req_t rd_pipe[2];
  logic rd_pipe_valid[2];
  int outputs_due;
  int outputs_seen;
  int last_progress;

  // Backpressure and figures
  int tail_ready_pct;
  int out_ready_pct;
  int hard_ready_pct;
  int rd_ready_pct;
  int hard_checked;
  int hard_before_reset;
  int hard_latency_min;
  int hard_latency_max;
  int cut_tag;
  int rows_read;
  int gap_pct;
  bit measuring;
  int request_cycle;
  logic tail_valid_q;
  int latency_min;
  int latency_max;
  int latency_sum;
  int latency_count;
  int all_latency_max;
  int sorts_checked;
  int requests_checked;
  int outcomes_checked;
  int aborted_seen;
  int read_errors_seen;
  int late_aborts;
  int take_aborts;
  int hard_commit_aborts;
  int pass_commit_aborts;
  int resets_done;
  int both_waiting;

  bth_ctx_resume u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_req_valid      (req_valid),
      .o_req_ready      (req_ready),
      .i_req            (req),
      .i_req_err        (req_err),
      .o_rd_valid       (rd_valid),
      .i_rd_ready       (rd_ready),
      .o_rd             (rd),
      .i_rd_rsp_valid   (rd_rsp_valid),
      .i_rd_rsp_data    (rd_rsp_data),
      .i_sort_valid     (sort_valid),
      .o_sort_ready     (sort_ready),
      .i_sort_req       (sort_drive.req),
      .i_sort_tail      (sort_drive.tail),
      .i_sort_tail_rel  (sort_drive.tail_rel),
      .i_sort_tail_count(sort_drive.count),
      .i_sort_rel_sum   (sort_drive.rel_sum),
      .o_tail_valid     (tail_valid),
      .i_tail_ready     (tail_ready),
      .o_tail_req       (tail_req),
      .o_tail           (tail),
      .o_tail_rel       (tail_rel),
      .o_tail_count     (tail_count),
      .o_rel_sum        (rel_sum),
      .o_resume         (resume_lanes),
      .o_hard_valid     (hard_valid),
      .i_hard_ready     (hard_ready),
      .o_hard           (hard),
      .o_out_valid      (out_valid),
      .i_out_ready      (out_ready),
      .o_out            (out_beat),
      .i_abort_tags     (abort_tags),
      .o_busy           (busy)
  );

  `include "error_check.svh"

  function automatic tail_rec_s seen_tail();
    tail_rec_s rec;
    rec.req = tail_req;
    rec.tail = tail;
    rec.tail_rel = tail_rel;
    rec.count = tail_count;
    rec.rel_sum = rel_sum;
    rec.lanes = resume_lanes;
    return rec;
  endfunction

  // Compare a tail record field by field
  function automatic void compare_tail(string name, tail_rec_s seen, tail_rec_s expected);
    if (seen.req.hdr != expected.req.hdr) begin
      fail($sformatf("%s header %h, expected %h", name, seen.req.hdr, expected.req.hdr));
    end
    if (seen.req.slot != expected.req.slot) begin
      fail($sformatf("%s slot %0d, expected %0d", name, seen.req.slot, expected.req.slot));
    end
    if (seen.req.synd != expected.req.synd) begin
      fail($sformatf("%s syndromes %h, expected %h", name, seen.req.synd, expected.req.synd));
    end
    if (seen.tail != expected.tail) begin
      fail($sformatf("%s tail %h, expected %h", name, seen.tail, expected.tail));
    end
    if (seen.tail_rel != expected.tail_rel) begin
      fail($sformatf("%s tail reliabilities %h, expected %h", name, seen.tail_rel,
                     expected.tail_rel));
    end
    if (seen.count != expected.count || seen.rel_sum != expected.rel_sum) begin
      fail($sformatf("%s count %0d sum %0d, expected %0d and %0d", name, seen.count, seen.rel_sum,
                     expected.count, expected.rel_sum));
    end
    if (seen.lanes.source != expected.lanes.source) begin
      fail($sformatf("%s source lanes %h, expected %h", name, seen.lanes.source,
                     expected.lanes.source));
    end
    if (seen.lanes.arrived != expected.lanes.arrived) begin
      fail($sformatf("%s arrived lanes %h, expected %h", name, seen.lanes.arrived,
                     expected.lanes.arrived));
    end
    if (seen.lanes.value != expected.lanes.value) begin
      fail($sformatf("%s new symbols %h, expected %h", name, seen.lanes.value,
                     expected.lanes.value));
    end
  endfunction

  // A record that is not a RESUME names its own lanes and no new symbol
  function automatic resume_lanes_t unchanged_lanes();
    resume_lanes_t lanes;
    for (int lane = 0; lane < int'(CHK_MAX); lane++) begin
      lanes.source[lane] = CHK_IDX_W'(lane);
    end
    lanes.arrived = '0;
    lanes.value = '0;
    return lanes;
  endfunction

  // Check every output handshake and the stability of a waiting output
  initial
    forever begin
      tail_rec_s held_tail;
      out_beat_t held_out;
      out_beat_t expected_out;
      resume_hard_t held_hard;
      resume_hard_t expected_hard;
      bit tail_waiting;
      bit out_waiting;
      bit hard_waiting;
      int hard_sent;
      tail_waiting = 1'b0;
      out_waiting = 1'b0;
      hard_waiting = 1'b0;
      hard_sent = 0;
      forever begin
        @(posedge clk);
        cycle++;
        if (!rst_n) begin
          tail_waiting = 1'b0;
          out_waiting = 1'b0;
          hard_waiting = 1'b0;
          tail_valid_q = 1'b0;
          hard_sent = 0;
          if (req_ready || sort_ready || rd_valid || hard_valid) begin
            fail("ready or valid during reset");
          end
          continue;
        end
        if (tail_waiting && (!tail_valid || seen_tail() != held_tail)) begin
          fail("tail record changed while it waited");
        end
        if (out_waiting && (!out_valid || out_beat != held_out)) begin
          fail("outcome beat changed while it waited");
        end
        if (hard_waiting && (!hard_valid || hard != held_hard)) begin
          fail("hard request changed while it waited");
        end

        // A hard request leaves no later than its pass
        if (hard_valid && !hard_waiting) begin
          hard_sent++;
          if (measuring) begin
            if (hard_latency_max == 0 || cycle - request_cycle < hard_latency_min) begin
              hard_latency_min = cycle - request_cycle;
            end
            if (cycle - request_cycle > hard_latency_max) begin
              hard_latency_max = cycle - request_cycle;
            end
          end
        end
        if (hard_valid && hard_ready) begin
          last_progress = cycle;
          if (hard_expect.size() == 0 && int'(hard.hdr.tag) == cut_tag) begin
            // A RESUME cut by a reset may send its hard request before the reset
            hard_before_reset++;
          end else if (hard_expect.size() == 0) begin
            fail("hard request with none expected");
          end else begin
            expected_hard = hard_expect.pop_front();
            if (hard != expected_hard) begin
              fail($sformatf("hard request %h, expected %h", hard, expected_hard));
            end
            hard_checked++;
          end
        end
`ifndef BTH_GATE_LEVEL
        // The waiting resume request is internal, so a netlist build does not count these cycles
        if (sort_valid && !sort_ready && u_dut.resume_wait) begin
          both_waiting++;
        end
`endif

        // Time the pass from the request
        if (tail_valid && !tail_valid_q && tail_req.hdr.op == OP_RESUME) begin
          if (measuring) begin
            latency_min = (latency_count == 0 || cycle - request_cycle < latency_min) ?
                cycle - request_cycle : latency_min;
            latency_max = (cycle - request_cycle > latency_max) ? cycle - request_cycle :
                latency_max;
            latency_sum += cycle - request_cycle;
            latency_count++;
          end
          if (cycle - request_cycle > all_latency_max) begin
            all_latency_max = cycle - request_cycle;
          end
          if (tail_req.hdr.profile.policy != POLICY_SOFT_ALWAYS) begin
            if (hard_sent != 1) begin
              fail($sformatf("pass of tag %0d leaves after %0d hard requests", tail_req.hdr.tag,
                             hard_sent));
            end
          end else if (hard_sent != 0) begin
            fail("hard request for a policy 2 RESUME");
          end
          hard_sent = 0;
        end
        tail_valid_q = tail_valid;

        if (tail_valid && tail_ready) begin
          last_progress = cycle;
          outputs_seen++;
          if (tail_req.hdr.op == OP_RESUME) begin
            if (resume_expect.size() == 0) begin
              fail("resume request with none expected");
            end else begin
              compare_tail("resume request", seen_tail(), resume_expect.pop_front());
              requests_checked++;
            end
          end else if (sort_expect.size() == 0) begin
            fail("sort record with none expected");
          end else begin
            compare_tail("sort record", seen_tail(), sort_expect.pop_front());
            sorts_checked++;
          end
        end
        if (out_valid && out_ready) begin
          last_progress = cycle;
          outputs_seen++;
          if (out_expect.size() == 0) begin
            fail("outcome beat with none expected");
          end else begin
            expected_out = out_expect.pop_front();
            if (out_beat != expected_out) begin
              fail($sformatf("outcome beat %h, expected %h", out_beat, expected_out));
            end
            outcome_of_count(outcome_t'(out_beat.payload));
            outcomes_checked++;
          end
        end
        tail_waiting = tail_valid && !tail_ready;
        held_tail = seen_tail();
        out_waiting = out_valid && !out_ready;
        held_out = out_beat;
        hard_waiting = hard_valid && !hard_ready;
        held_hard = hard;
        if (cycle - last_progress > STALL_LIMIT) begin
          $fatal(1, "FAIL: no progress for %0d cycles", STALL_LIMIT);
        end
      end
    end

  function automatic void outcome_of_count(outcome_t outcome);
    if (outcome.result == RES_ABORTED) begin
      aborted_seen++;
    end else if (outcome.result == RES_DATA_READ_ERR) begin
      read_errors_seen++;
    end
  endfunction

  // Random readiness of the outputs and the word store
  initial
    forever begin
      @(negedge clk);
      tail_ready = ($urandom % 100) < tail_ready_pct;
      out_ready  = ($urandom % 100) < out_ready_pct;
      hard_ready = ($urandom % 100) < hard_ready_pct;
      rd_ready   = rd_valid && (($urandom % 100) < rd_ready_pct);
    end

  // Answer every granted read two cycles later, as the word store does
  always @(posedge clk) begin
    if (!rst_n) begin
      rd_pipe_valid[0] <= 1'b0;
      rd_pipe_valid[1] <= 1'b0;
      rd_rsp_valid <= 1'b0;
    end else begin
      if (rd_valid && rd_ready) begin
        if (32'(rd.slot) < STREAM_SLOTS || 32'(rd.slot) >= WS_SLOTS) begin
          fail($sformatf("read of slot %0d", rd.slot));
        end
        rows_read <= rows_read + 1;
      end
      rd_pipe_valid[0] <= rd_valid && rd_ready;
      rd_pipe[0] <= rd;
      rd_pipe_valid[1] <= rd_pipe_valid[0];
      rd_pipe[1] <= rd_pipe[0];
      rd_rsp_valid <= rd_pipe_valid[1];
      if (rd_pipe_valid[1]) begin
        for (int lane = 0; lane < int'(ROW_SYMS); lane++) begin
          rd_rsp_data.sym[lane] <= slot_sym[int'(rd_pipe[1].slot) - int'(STREAM_SLOTS)]
              [int'(rd_pipe[1].row) * int'(ROW_SYMS) + lane];
          rd_rsp_data.rel[lane] <= slot_rel[int'(rd_pipe[1].slot) - int'(STREAM_SLOTS)]
              [int'(rd_pipe[1].row) * int'(ROW_SYMS) + lane];
        end
      end else begin
        rd_rsp_data <= ws_row_data_t'({$urandom, $urandom, $urandom});
      end
    end
  end

  // Drive the sort records in order with random gaps
  initial
    forever begin
      @(negedge clk);
      if (rst_n && sort_send.size() != 0 && ($urandom % 100) >= gap_pct) begin
        sort_drive = sort_send[0];
        sort_valid = 1'b1;
        do begin
          @(posedge clk);
        end while (!(sort_ready && rst_n));
        void'(sort_send.pop_front());
        @(negedge clk);
        sort_valid = 1'b0;
      end
    end

  // Vector reading
  `include "vector_file.svh"

  task automatic read_header(int fd, output job_hdr_t hdr);
    int tag, queue, op, n, ext, check, root, policy, thresh, accept, park, ctx;
    logic [31:0] punct, mask;
    if ($fscanf(
            fd,
            "%h %h %h %h %h %h %h %h %h %h %h %h %h %h",
            tag,
            queue,
            op,
            n,
            ext,
            check,
            root,
            punct,
            policy,
            thresh,
            accept,
            park,
            ctx,
            mask
        ) != 14) begin
      $fatal(1, "FAIL: short header in the vectors");
    end
    hdr = '0;
    hdr.tag = tag_t'(tag);
    hdr.queue_id = queue_t'(queue);
    hdr.op = op_e'(op);
    hdr.profile.n = len_t'(n);
    hdr.profile.ext = ext[0];
    hdr.profile.check = chk_t'(check);
    hdr.profile.first_root = sym_t'(root);
    hdr.profile.punct = punct;
    hdr.profile.policy = policy_e'(policy);
    hdr.profile.erase_thresh = rel_t'(thresh);
    hdr.profile.accept = gd_t'(accept);
    hdr.park = park[0];
    hdr.ctx = ctx_t'(ctx);
    hdr.mask = mask;
  endtask

  task automatic read_request(int fd, job_hdr_t hdr, output tail_rec_s rec);
    int slot, count, sum;
    logic [CHK_MAX*SYM_W-1:0] synd;
    logic [CHK_MAX*POS_W-1:0] positions;
    logic [CHK_MAX*REL_W-1:0] rels;
    if ($fscanf(fd, "%h %h %h %h %h %h", slot, synd, positions, rels, count, sum) != 6) begin
      $fatal(1, "FAIL: short request in the vectors");
    end
    rec.req.hdr = hdr;
    rec.req.slot = ws_slot_t'(slot);
    rec.req.synd = synd;
    rec.tail = positions;
    rec.tail_rel = rels;
    rec.count = chk_t'(count);
    rec.rel_sum = rel_sum_t'(sum);
    rec.lanes = unchanged_lanes();
  endtask

  task automatic read_lanes(int fd, ref tail_rec_s rec);
    logic [CHK_MAX*CHK_IDX_W-1:0] source;
    logic [CHK_MAX-1:0] arrived;
    logic [CHK_MAX*SYM_W-1:0] value;
    if ($fscanf(fd, "%h %h %h", source, arrived, value) != 3) begin
      $fatal(1, "FAIL: short resume lanes in the vectors");
    end
    rec.lanes.source = source;
    rec.lanes.arrived = arrived;
    rec.lanes.value = value;
  endtask

  task automatic read_resume(int fd, output resume_s job);
    int reset_flag, measure, beats, sym, rel, err, last, result;
    string keyword;
    if ($fscanf(
            fd, "%d %h %d %d", job.abort_mode, job.reset_after, reset_flag, measure
        ) != 4) begin
      $fatal(1, "FAIL: short resume line in the vectors");
    end
    job.reset = reset_flag != 0;
    job.measure = measure != 0;
    read_header(fd, job.hdr);
    if ($fscanf(fd, "%h", beats) != 1) begin
      $fatal(1, "FAIL: resume without a beat count");
    end
    job.beats = beats;
    for (int b = 0; b < beats; b++) begin
      if ($fscanf(fd, "%s %h %h %h %h", keyword, sym, rel, err, last) != 5 || keyword != "beat")
      begin
        $fatal(1, "FAIL: bad beat line in the vectors");
      end
      job.data[b].sym = sym_t'(sym);
      job.data[b].rel = rel_t'(rel);
      job.data[b].err = err[0];
      job.last[b] = last[0];
    end
    void'($fscanf(fd, "%s", keyword));
    if (keyword == "expect_req") begin
      job.expect_kind = EXPECT_REQ;
      read_request(fd, job.hdr, job.expect_req);
      read_lanes(fd, job.expect_req);
    end else if (keyword == "expect_out") begin
      job.expect_kind = EXPECT_OUT;
      void'($fscanf(fd, "%h", result));
      job.expect_result = result_e'(result);
    end else if (keyword == "expect_none") begin
      job.expect_kind = EXPECT_NONE;
    end else begin
      $fatal(1, "FAIL: unknown expectation %s", keyword);
    end
  endtask

  // Resume driving

  task automatic wait_outputs();
    while (outputs_seen != outputs_due || sort_send.size() != 0) begin
      @(negedge clk);
    end
  endtask

  // Fill every position of a context slot with junk, so that a read outside the new
  // positions shows in the result
  task automatic scramble_slot(int ctx);
    for (int t = 0; t < int'(N_MAX); t++) begin
      slot_sym[ctx][t] = sym_t'($urandom);
      slot_rel[ctx][t] = rel_t'($urandom);
    end
  endtask

  // Write the new symbols to the context slot as bth_syn does, then offer the request
  task automatic run_resume(resume_s job);
    int b;
    bit err;
    int k;
    wait_outputs();
    if (job.expect_kind == EXPECT_REQ) begin
      resume_expect.push_back(job.expect_req);
      outputs_due++;
      if (job.hdr.profile.policy != POLICY_SOFT_ALWAYS) begin
        hard_expect.push_back('{
            hdr: job.hdr,
            slot: job.expect_req.req.slot,
            held: job.hdr.profile.punct,
            synd: job.expect_req.req.synd
        });
      end
    end else if (job.expect_kind == EXPECT_OUT) begin
      out_expect.push_back(out_outcome_beat(job.hdr.tag, outcome_of(job.expect_result, '0)));
      outputs_due++;
    end
    scramble_slot(int'(job.hdr.ctx));
    k = int'(job.hdr.profile.n) - int'(job.hdr.profile.check);
    b = 0;
    err = 1'b0;
    for (int i = 0; i < int'(CHK_MAX); i++) begin
      if (job.hdr.mask[i]) begin
        slot_sym[job.hdr.ctx][k+i] = job.data[b].sym;
        slot_rel[job.hdr.ctx][k+i] = job.data[b].rel;
        err = err || job.data[b].err;
        if (job.last[b] != (b == job.beats - 1)) begin
          $fatal(1, "FAIL: last flag out of place in the vectors");
        end
        b++;
      end
    end
    if (b != job.beats) begin
      $fatal(1, "FAIL: %0d beats for a mask of %0d positions", job.beats, b);
    end
    req_err = ~req_err;
    req_err[job.hdr.ctx] = err;
    if (job.abort_mode == ABORT_AT_HEADER) begin
      abort_tags[job.hdr.tag] = 1'b1;
    end
    while (($urandom % 100) < gap_pct) begin
      @(negedge clk);
    end
    req = '{hdr: job.hdr, slot: ws_slot_t'(STREAM_SLOTS + int'(job.hdr.ctx)), synd: '0};
    req_valid = 1'b1;
    request_cycle = cycle;

    // Raise the abort in the cycle the request is taken
    if (job.abort_mode == ABORT_AT_TAKE) begin
      while (!req_ready) begin
        @(negedge clk);
      end
      abort_tags[job.hdr.tag] = 1'b1;
      take_aborts++;
    end
    do begin
      @(posedge clk);
    end while (!(req_ready || (job.reset && cycle - request_cycle >= job.reset_after)));
    @(negedge clk);
    req_valid = 1'b0;
    if (job.abort_mode == ABORT_AFTER_DATA) begin
      abort_tags[job.hdr.tag] = 1'b1;
    end
    if (job.abort_mode == ABORT_AFTER_REQUEST) begin
      while (!(tail_valid && tail_req.hdr.op == OP_RESUME)) begin
        @(negedge clk);
      end
      abort_tags[job.hdr.tag] = 1'b1;
      late_aborts++;
    end

    // Raise the abort in the cycle the job commits to its pass, by its hard request or by the
    // pass itself. The pass must still leave, with its hard request, and no outcome beat.
    if (job.abort_mode == ABORT_AT_COMMIT) begin
`ifndef BTH_GATE_LEVEL
      while (!(u_dut.hard_load || u_dut.load_resume)) begin
        @(negedge clk);
      end
      if (u_dut.hard_load) begin
        hard_commit_aborts++;
      end else begin
        pass_commit_aborts++;
      end
`else
      // Raise the abort once the commit shows at the outputs, one cycle after it, because the
      // commit itself is internal
      while (!((hard_valid && hard.hdr.tag == job.hdr.tag) ||
               (tail_valid && tail_req.hdr.op == OP_RESUME &&
                tail_req.hdr.tag == job.hdr.tag))) begin
        @(negedge clk);
      end
      if (hard_valid && hard.hdr.tag == job.hdr.tag) begin
        hard_commit_aborts++;
      end else begin
        pass_commit_aborts++;
      end
`endif
      abort_tags[job.hdr.tag] = 1'b1;
    end

    // Cut the job with a reset and check that nothing of it leaves
    if (job.reset) begin
      cut_tag = int'(job.hdr.tag);
      repeat (job.reset_after + $urandom % 6) @(negedge clk);
      rst_n = 1'b0;
      repeat (RESET_CYCLES) @(negedge clk);
      rst_n = 1'b1;
      @(negedge clk);
      if (busy || tail_valid || out_valid) begin
        fail("busy or output valid after reset");
      end
      resets_done++;
      cut_tag = -1;
    end

    // Hold an abort until its job has answered, and let later sort records overlap otherwise
    if (job.abort_mode != ABORT_NONE) begin
      wait_outputs();
      abort_tags = '0;
    end
  endtask

  // Set the output readiness and the input gaps, in percent
  task automatic set_knobs(int tail_pct, int out_pct, int hard_pct, int rd_pct, int gaps);
    tail_ready_pct = tail_pct;
    out_ready_pct = out_pct;
    hard_ready_pct = hard_pct;
    rd_ready_pct = rd_pct;
    gap_pct = gaps;
  endtask

  // Run one vector file
  task automatic run_file(string name);
    int fd;
    string keyword;
    string path;
    resume_s job;
    tail_rec_s rec;
    job_hdr_t hdr;
    int items;
    if (!$value$plusargs("VEC_DIR=%s", path)) begin
      $fatal(1, "FAIL: +VEC_DIR not given");
    end
    fd = open_vector_file(path, name);
    items = 0;
    forever begin
      if ($fscanf(fd, "%s", keyword) != 1) begin
        $fatal(1, "FAIL: %s.vec ends without an end line", name);
      end
      if (keyword == "end") begin
        break;
      end else if (keyword == "sort") begin
        read_header(fd, hdr);
        read_request(fd, hdr, rec);

        // A context is taken only once the job that held it before has left
        if (hdr.op == OP_DECODE && hdr.park) begin
          wait_outputs();
        end
        sort_expect.push_back(rec);
        sort_send.push_back(rec);
        outputs_due++;
      end else if (keyword == "resume") begin
        read_resume(fd, job);
        run_resume(job);
      end else begin
        $fatal(1, "FAIL: unknown item %s", keyword);
      end
      items++;
      if (items % 50 == 0) begin
        $display("tb_ctxres: %s item %0d, %0d requests and %0d sort records checked", name, items,
                 requests_checked, sorts_checked);
      end
    end
    $fclose(fd);
    wait_outputs();

    // Allow the last record capture to finish
    repeat (BUSY_AFTER_MAX) begin
      if (busy) begin
        @(negedge clk);
      end
    end
    if (busy) begin
      fail($sformatf("busy after %s", name));
    end
    $display("tb_ctxres: %s done, %0d items", name, items);
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    outputs_due = 0;
    outputs_seen = 0;
    last_progress = 0;
    latency_min = 0;
    latency_max = 0;
    latency_sum = 0;
    latency_count = 0;
    all_latency_max = 0;
    sorts_checked = 0;
    requests_checked = 0;
    outcomes_checked = 0;
    aborted_seen = 0;
    read_errors_seen = 0;
    late_aborts = 0;
    take_aborts = 0;
    hard_commit_aborts = 0;
    pass_commit_aborts = 0;
    resets_done = 0;
    both_waiting = 0;
    measuring = 1'b0;
    request_cycle = 0;
    hard_checked = 0;
    hard_before_reset = 0;
    hard_latency_min = 0;
    hard_latency_max = 0;
    cut_tag = -1;
    rows_read = 0;
    req_valid = 1'b0;
    req = '0;
    req_err = '0;
    hard_ready_pct = 100;
    rd_ready_pct = 100;
    for (int ctx = 0; ctx < int'(NUM_CTX); ctx++) begin
      scramble_slot(ctx);
    end
    tail_valid_q = 1'b0;
    rst_n = 1'b0;
    sort_valid = 1'b0;
    sort_drive = '{default: '0};
    abort_tags = '0;
    tail_ready_pct = 100;
    out_ready_pct = 100;
    gap_pct = 0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    $display("tb_ctxres: directed resumes at full rate");
    run_file("directed");
    $display("tb_ctxres: flows with backpressure and gaps");
    set_knobs(40, 50, 60, 50, 30);
    run_file("main");
    $display("tb_ctxres: flows with a stalled output");
    set_knobs(5, 10, 5, 20, 10);
    run_file("main");
    $display("tb_ctxres: resets in the middle of a resume");
    set_knobs(70, 70, 70, 70, 20);
    run_file("reset");
    $display("tb_ctxres: latency with d-1 = 32 and 8 new symbols");
    set_knobs(100, 100, 100, 100, 0);
    measuring = 1'b1;
    run_file("measure");
    measuring = 1'b0;
    $display("tb_ctxres: aborts in the cycle of the take and of the commit");
    set_knobs(60, 60, 60, 70, 20);
    run_file("abort");

    $display("tb_ctxres: %0d resume requests, %0d hard requests, %0d sort records, %0d outcomes checked, %0d rows read",
             requests_checked, hard_checked, sorts_checked, outcomes_checked, rows_read);
    $display("tb_ctxres: %0d aborted, %0d read errors, %0d late aborts, %0d resets", aborted_seen,
             read_errors_seen, late_aborts, resets_done);
    $display("tb_ctxres: %0d aborts at the take, %0d at a hard request, %0d at a pass",
             take_aborts, hard_commit_aborts, pass_commit_aborts);
    $display("tb_ctxres: %0d hard requests sent before a reset cut their RESUME",
             hard_before_reset);
`ifndef BTH_GATE_LEVEL
    $display("tb_ctxres: %0d cycles with a sort record and a resume request both waiting",
             both_waiting);
`else
    $display("tb_ctxres: cycles with a sort record and a resume request both waiting not counted");
`endif
    if (latency_count != 0) begin
      $display("tb_ctxres: request to pass valid, d-1 = 32, 8 symbols: min %0d max %0d mean %0.1f cycles over %0d",
               latency_min, latency_max, real'(latency_sum) / latency_count, latency_count);
    end
    $display("tb_ctxres: request to hard request valid, d-1 = 32, 8 symbols: min %0d max %0d cycles",
             hard_latency_min, hard_latency_max);
    $display("tb_ctxres: longest request to pass valid with backpressure: %0d cycles",
             all_latency_max);
`ifndef BTH_GATE_LEVEL
    if (both_waiting == 0) begin
      fail("no cycle with a sort record and a resume request both waiting");
    end
`endif
    if (requests_checked == 0 || sorts_checked == 0 || aborted_seen == 0 ||
        read_errors_seen == 0 || late_aborts == 0 || resets_done == 0 ||
        take_aborts == 0 || hard_commit_aborts == 0 || pass_commit_aborts == 0 ||
        latency_count == 0 || hard_checked == 0 || hard_expect.size() != 0) begin
      fail("a test category did not run");
    end
    if (latency_max >= 100) begin
      fail($sformatf("resume latency %0d cycles", latency_max));
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS: tb_ctxres");
    $finish;
  end

endmodule
/* verilator lint_on UNUSEDSIGNAL */
