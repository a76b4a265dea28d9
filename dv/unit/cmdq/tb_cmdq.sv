// bth_cmdq unit testbench

module tb_cmdq;
  import bth_pkg::*;
  import tb_cmdq_ref_pkg::*;

  localparam int unsigned QUEUE_COUNT = NUM_QUEUES;
  localparam int unsigned RING_INDEX_W = RING_IDX_W;
  localparam int unsigned TAG_COUNT = NUM_TAGS;
  localparam int unsigned TAG_LIMIT = TAGS_PER_QUEUE_MAX;
  localparam int unsigned WRITES_PER_QUEUE = bth_cmdq_pkg::STATUS_WRITES_PER_QUEUE;
  localparam int unsigned TEST_CYCLES_MAX = 400000;
  localparam int unsigned ERRORS_MAX = 20;
  localparam logic [31:0] DESC_REGION = 32'h1000_0000;
  localparam logic [31:0] STATUS_REGION = 32'h2000_0000;

  // Clock and reset
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Inputs of the unit
  queue_cfg_t [QUEUE_COUNT-1:0] queue_cfg;
  logic [QUEUE_COUNT-1:0] queue_abort;
  logic [QUEUE_COUNT-1:0] cons_load;
  ring_idx_t cons_load_value;
  profile_t [NUM_PROFILES-1:0] profile;
  logic [NUM_PROFILES-1:0] profile_valid;
  logic desc_rd_ready;
  logic desc_rsp_valid;
  desc_rd_rsp_t desc_rsp;
  logic job_ready;
  logic cpl_valid;
  completion_t cpl;
  logic stat_wr_ready;
  logic stat_rsp_valid;
  logic stat_rsp_err;
  logic ctx_claim_ready;
  logic ctx_claim_rsp_valid;
  ctx_claim_rsp_t ctx_claim_rsp;

  `include "cmdq_order_dut.svh"

  // Random numbers

  logic [63:0] rng_state;

  function automatic int unsigned urand();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int unsigned urange(int unsigned low, int unsigned high);
    return low + (urand() % (high - low + 1));
  endfunction

  function automatic bit chance(int unsigned percent);
    return (urand() % 100) < percent;
  endfunction

  // Bookkeeping


  fetch_rec fetched[QUEUE_COUNT][$];
  fetch_rec tag_owner[TAG_COUNT];
  bit tag_held[TAG_COUNT];
  bit tag_cpl_sent[TAG_COUNT];
  int unsigned tag_due[TAG_COUNT];

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;
  string test_name;

  // Test knobs
  int unsigned desc_rd_ready_pct;
  int unsigned desc_rsp_pct;
  int unsigned desc_latency_max;
  int unsigned desc_err_pct;
  int unsigned job_ready_pct;
  int unsigned cpl_delay_max;
  int unsigned stat_wr_ready_pct;
  int unsigned stat_rsp_pct;
  int unsigned stat_err_pct;
  int unsigned claim_ready_pct;
  int unsigned claim_ok_pct;
  int unsigned stat_latency_min;
  int unsigned stat_latency_max;
  int unsigned parked_pct;
  bit hold_queue[QUEUE_COUNT];

  // Software view of each queue
  logic [63:0] desc_mem[logic [31:0]];
  bit desc_err_once[logic [31:0]];
  bit stat_err_once[logic [31:0]];
  ring_idx_t prod[QUEUE_COUNT];
  bit queue_err[QUEUE_COUNT];
  int unsigned err_cycle[QUEUE_COUNT];
  int unsigned late_count[QUEUE_COUNT];
  int unsigned stat_offered;
  bit stat_held;
  bit stat_sent_last;
  tag_t stat_sent_tag_last;
  tag_t stat_offer_tag;
  int unsigned sent_tags_checked;
  bit abort_seen[QUEUE_COUNT];
  bit abort_pending[QUEUE_COUNT];
  bit abort_done_seen[QUEUE_COUNT];
  bit stopped[QUEUE_COUNT];
  int unsigned abort_cycle[QUEUE_COUNT];
  int unsigned stop_cycle[QUEUE_COUNT];
  logic [31:0] stop_allowed_src[QUEUE_COUNT];
  int unsigned fetches_since_stop[QUEUE_COUNT];
  int unsigned expected_done[QUEUE_COUNT];
  int unsigned seen_done[QUEUE_COUNT];
  int unsigned responses;
  int unsigned drained;
  int unsigned late_drained;
  int unsigned tag_frees;
  int unsigned park_frees;
  int unsigned parked_err_frees;
  int unsigned parked_drain_frees;
  int unsigned resumes_checked;
  int unsigned issue_log[$];
  int unsigned aborted_unissued;
  int unsigned result_count[256];
  int unsigned detail_count[8];
  bit stop_traffic;
  logic [31:0] src_sequence;
  profile_t ctx_profile[NUM_CTX];

  typedef struct {
    queue_t queue_id;
    addr_t  addr;
  } status_err_t;
  status_err_t expected_status_err[$];

  // Scripted claim answers, used ahead of random ones
  typedef struct {
    logic    ok;
    result_e result;
  } claim_answer_t;
  claim_answer_t claim_script[$];

  task automatic fail(string message);
    errors++;
    $display("[%0d] ERROR %s: %s", cycle, test_name, message);
    if (errors >= ERRORS_MAX) begin
      $fatal(1, "FAIL: too many errors");
    end
  endtask

  task automatic expect_true(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endtask

  function automatic int unsigned ring_size(int unsigned q);
    return 1 << queue_cfg[q].size_log2;
  endfunction

  function automatic int unsigned posted(int unsigned q);
    return (int'(prod[q]) - int'(queue_stat[q].cons)) & (ring_size(q) - 1);
  endfunction

  function automatic int unsigned issued_on(int unsigned q);
    int unsigned count;
    count = 0;
    for (int t = 0; t < TAG_COUNT; t++) begin
      if (tag_owner[t] != null && tag_owner[t].queue_id == q) begin
        count++;
      end
    end
    return count;
  endfunction

  // Descriptor memory

  typedef struct {
    fetch_rec rec;
    int unsigned ready_at;
    int unsigned err_beat;
  } read_t;
  read_t reads[$];
  int unsigned beat;

  task automatic accept_read();
    fetch_rec rec;
    read_t read;
    int unsigned q;
    q = int'(desc_rd.queue_id);
    rec = new();
    rec.queue_id = q;
    rec.index = (desc_rd.addr - queue_cfg[q].desc_base) >> 5;
    for (int w = 0; w < 4; w++) begin
      logic [31:0] addr;
      addr = desc_rd.addr + 32'(8 * w);
      rec.word[w] = desc_mem.exists(addr) ? desc_mem[addr] : 64'd0;
    end
    rec.read_err = desc_err_once.exists(desc_rd.addr) || chance(desc_err_pct);
    if (desc_err_once.exists(desc_rd.addr)) begin
      desc_err_once.delete(desc_rd.addr);
    end
    rec.profile_copy = profile[rec.word[0][6:4]];
    rec.fault = ref_fault(
        rec.word[0],
        rec.word[1],
        rec.word[2],
        rec.word[3],
        rec.profile_copy,
        profile_valid[rec.word[0][6:4]]
    );
    fetched[q].push_back(rec);
    fetches_since_stop[q]++;
    read.rec = rec;
    read.ready_at = cycle + urange(1, desc_latency_max);
    read.err_beat = urange(0, 3);
    reads.push_back(read);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        reads.delete();
        beat = 0;
        desc_rd_ready <= 1'b0;
        desc_rsp_valid <= 1'b0;
        desc_rsp <= '0;
      end else begin
        if (desc_rd_valid && desc_rd_ready) begin
          accept_read();
        end
        expect_true(desc_rsp_ready, "descriptor response not ready");
        desc_rd_ready <= chance(desc_rd_ready_pct);

        // Return four beats per read, in request order
        if (reads.size() != 0 && reads[0].ready_at <= cycle && chance(desc_rsp_pct)) begin
          desc_rsp_valid <= 1'b1;
          desc_rsp.queue_id <= queue_t'(reads[0].rec.queue_id);
          desc_rsp.data <= reads[0].rec.word[beat];
          desc_rsp.err <= reads[0].rec.read_err && (beat == reads[0].err_beat);
          desc_rsp.last <= (beat == 3);
          if (beat == 3) begin
            beat = 0;
            void'(reads.pop_front());
          end else begin
            beat++;
          end
        end else begin
          desc_rsp_valid <= 1'b0;
        end
      end
    end
  end

  // Datapath side

  task automatic accept_job();
    int unsigned q;
    int found;
    fetch_rec rec;
    profile_t expected_profile;

    q = int'(job.queue_id);
    found = -1;
    for (int i = 0; i < fetched[q].size(); i++) begin
      if (found < 0 && !fetched[q][i].issued && !fetched[q][i].read_err
          && fetched[q][i].fault == REF_MAL_NONE && fetched[q][i].word[1][31:0] == job.src) begin
        found = i;
      end
    end
    if (found < 0) begin
      fail($sformatf("job on queue %0d for no fetched descriptor (src %08x)", q, job.src));
      return;
    end
    rec = fetched[q][found];

    // Every earlier descriptor that could have run must have been stopped
    for (int i = 0; i < found; i++) begin
      fetch_rec earlier;
      earlier = fetched[q][i];
      if (!earlier.issued && !earlier.read_err && earlier.fault == REF_MAL_NONE
          && !earlier.claim_failed && !earlier.skipped) begin
        expect_true(abort_seen[q], $sformatf(
                    "queue %0d issued index %0d ahead of index %0d", q, rec.index, earlier.index));
        earlier.skipped = 1'b1;
      end
    end

    // Only a job already offered when the queue stopped may still go out
    if (stopped[q] && cycle > stop_cycle[q] + 1) begin
      expect_true(job.src == stop_allowed_src[q], $sformatf(
                  "queue %0d issued index %0d after an abort or status error", q, rec.index));
    end

    if (rec.word[0][3:0] == REF_RESUME) begin
      expected_profile = ref_resume_profile(rec.claim_profile, rec.claim_held, rec.word[0][63:32]);
      resumes_checked++;
    end else begin
      expected_profile = rec.profile_copy;
    end
    expect_true(32'(job.tag) < TAG_COUNT && tag_owner[job.tag] == null, $sformatf(
                "job tag %0d already in use", job.tag));
    expect_true(job.op == op_e'(rec.word[0][3:0]), "job op");
    expect_true(job.park == rec.word[0][7], "job park");
    expect_true(job.ctx == rec.word[0][11:8], "job ctx");
    expect_true(job.mask == rec.word[0][63:32], "job mask");
    expect_true(
        job.src == rec.word[1][31:0] && job.rel == rec.word[2][31:0]
                && job.dst == rec.word[3][31:0],
        "job addresses");
    expect_true(job.profile == expected_profile, $sformatf(
                "job profile copy, queue %0d index %0d", q, rec.index));
    if (ref_needs_claim(rec.word[0][3:0], rec.word[0][7])) begin
      expect_true(rec.claim_ok && rec.tag == job.tag, "job issued without its claim");
    end
    expect_true(issued_on(q) < TAGS_PER_QUEUE_MAX, $sformatf("queue %0d over the tag limit", q));

    rec.issued = 1'b1;
    rec.tag = job.tag;
    tag_owner[job.tag] = rec;
    tag_held[job.tag] = hold_queue[q];
    tag_cpl_sent[job.tag] = 1'b0;
    tag_due[job.tag] = cycle + urange(1, cpl_delay_max);
    issue_log.push_back(q);
  endtask

  // Remember the job on offer when a queue stops. This runs ahead of the issue check in the same
  // block, because a job first seen in the cycle it is taken must already be remembered.
  task automatic remember_offer();
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      if (stopped[q] && cycle <= stop_cycle[q] + 3 && job_valid && job.queue_id == queue_t'(q)) begin
        stop_allowed_src[q] = job.src;
      end
    end
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        job_ready <= 1'b0;
      end else begin
        remember_offer();
        if (job_valid && job_ready) begin
          accept_job();
        end
        job_ready <= chance(job_ready_pct);
      end
    end
  end

  function automatic outcome_t random_outcome();
    outcome_t outcome;
    logic [7:0] results[7];
    if (chance(parked_pct)) begin
      outcome = outcome_of(result_e'(REF_FAILED_PARKED), 8'd0);
      outcome.soft_path = 1'b1;
      outcome.parked = 1'b1;
      return outcome;
    end
    results = '{
        REF_OK,
        REF_CORRECTED,
        REF_CORRECTED_SOFT,
        REF_FAILED,
        REF_FAILED_PARKED,
        REF_DATA_READ_ERR,
        REF_DATA_WRITE_ERR
    };
    outcome.result = result_e'(results[urange(0, 6)]);
    outcome.detail = 8'(urand());
    outcome.errors = 8'(urand());
    outcome.erasures = 8'(urand());
    outcome.soft_path = 1'(urand());
    outcome.parked = 1'(urand());
    outcome.gd = gd_t'(urand());
    return outcome;
  endfunction

  // Complete issued jobs out of order, and an aborted tag as aborted
  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        cpl_valid <= 1'b0;
        cpl <= '0;
      end else begin
        if (cpl_valid && cpl_ready) begin
          tag_owner[cpl.tag].completed = 1'b1;
          tag_owner[cpl.tag].outcome   = cpl.outcome;
        end
        if (!cpl_valid || cpl_ready) begin
          tag_t candidates[$];
          candidates.delete();
          for (int t = 0; t < TAG_COUNT; t++) begin
            if (tag_owner[t] != null && !tag_cpl_sent[t] && !(cpl_valid && 32'(cpl.tag) == t)
                && (abort_tags[t] || (!tag_held[t] && tag_due[t] <= cycle))) begin
              candidates.push_back(tag_t'(t));
            end
          end
          if (candidates.size() != 0 && chance(60)) begin
            tag_t t;
            t = candidates[urange(0, candidates.size()-1)];
            tag_cpl_sent[t] = 1'b1;
            cpl_valid <= 1'b1;
            cpl.tag <= t;
            cpl.outcome <= abort_tags[t] ? outcome_of(RES_ABORTED, 8'd0) : random_outcome();
          end else begin
            cpl_valid <= 1'b0;
          end
        end
      end
    end
  end

  // Abort flags on every issued tag of an aborted queue and on no other
  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin
        for (int t = 0; t < TAG_COUNT; t++) begin
          if (tag_owner[t] != null) begin
            int unsigned q;
            q = tag_owner[t].queue_id;
            if (abort_tags[t]) begin
              expect_true(abort_seen[q], $sformatf("abort flag on tag %0d", t));
            end else if (abort_seen[q] && cycle > abort_cycle[q] + 2
                && !(tag_free_valid && 32'(tag_free) == t)) begin
              fail($sformatf("no abort flag on tag %0d of aborted queue %0d", t, q));
            end
          end
        end
      end
    end
  end

  // Status writes

  typedef struct {
    fetch_rec rec;
    addr_t addr;
    bit err;
    int unsigned ready_at;
  } status_t;
  status_t status_writes[$];
  logic [127:0] status_mem[logic [31:0]];

  function automatic logic [127:0] expected_record(fetch_rec rec);
    logic [15:0] user_tag;
    logic [ 3:0] ctx;
    logic [ 7:0] detail;
    user_tag = rec.word[0][31:16];
    ctx = ref_needs_claim(rec.word[0][3:0], rec.word[0][7]) ? rec.word[0][11:8] : 4'd0;
    if (rec.read_err) begin
      return ref_record(REF_DESC_READ_ERR, 8'd0, 16'd0, 8'd0, 8'd0, 4'd0, 1'b0, 1'b0, 16'd0,
                        16'(rec.index));
    end
    if (rec.fault != REF_MAL_NONE) begin
      return ref_record(REF_MALFORMED, rec.fault, user_tag, 8'd0, 8'd0, ctx, 1'b0, 1'b0, 16'd0,
                        16'(rec.index));
    end
    if (rec.issued) begin
      return ref_record(
          rec.outcome.result,
          rec.outcome.detail,
          user_tag,
          rec.outcome.errors,
          rec.outcome.erasures,
          ctx,
          rec.outcome.soft_path,
          rec.outcome.parked,
          16'(rec.outcome.gd),
          16'(rec.index)
      );
    end
    if (rec.claim_failed) begin
      detail = (rec.word[0][3:0] == REF_RESUME && rec.claim_result == REF_MALFORMED)
          ? REF_MAL_RESUME_MASK : REF_MAL_NONE;
      return ref_record(
          rec.claim_result, detail, user_tag, 8'd0, 8'd0, ctx, 1'b0, 1'b0, 16'd0, 16'(rec.index)
      );
    end
    return ref_record(
        REF_ABORTED, 8'd0, user_tag, 8'd0, 8'd0, ctx, 1'b0, 1'b0, 16'd0, 16'(rec.index)
    );
  endfunction

  task automatic accept_status();
    int unsigned q;
    fetch_rec rec;
    status_t write;
    logic [127:0] expected;

    q = int'(stat_wr.queue_id);
    // A record offered in the cycle the error response arrived may still be taken
    expect_true(!queue_err[q] || stat_offered <= err_cycle[q] + 2, $sformatf(
                "status write on queue %0d in error", q));
    if (fetched[q].size() == 0) begin
      fail($sformatf("status write on queue %0d with nothing fetched", q));
      return;
    end
    rec = fetched[q].pop_front();
    expect_true(stat_wr.addr == queue_cfg[q].status_base + 32'(16 * rec.index), $sformatf(
                "status address %08x for queue %0d index %0d", stat_wr.addr, q, rec.index));
    if (rec.claimed || rec.issued) begin
      expect_true(stat_offer_tag == rec.tag, $sformatf(
                  "status write started for tag %0d, record of tag %0d", stat_offer_tag, rec.tag));
      sent_tags_checked++;
    end
    if (rec.issued) begin
      expect_true(rec.completed, $sformatf(
                  "status before completion, queue %0d index %0d", q, rec.index));
    end
    if (!rec.issued && !rec.read_err && rec.fault == REF_MAL_NONE && !rec.claim_failed) begin
      expect_true(abort_seen[q], $sformatf("queue %0d index %0d never issued", q, rec.index));
      aborted_unissued++;
    end
    expected = expected_record(rec);
    expect_true(stat_wr.record == expected, $sformatf(
                "record queue %0d index %0d: got %032x expected %032x",
                q,
                rec.index,
                stat_wr.record,
                expected
                ));
    status_mem[stat_wr.addr] = stat_wr.record;
    result_count[stat_wr.record[7:0]]++;
    if (stat_wr.record[7:0] == REF_MALFORMED) begin
      detail_count[stat_wr.record[10:8]]++;
    end

    write.rec  = rec;
    write.addr = stat_wr.addr;
    write.err  = stat_err_once.exists(stat_wr.addr) || chance(stat_err_pct);
    if (stat_err_once.exists(stat_wr.addr)) begin
      stat_err_once.delete(stat_wr.addr);
    end
    write.ready_at = cycle + urange(stat_latency_min, stat_latency_max);
    status_writes.push_back(write);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        status_writes.delete();
        stat_held = 1'b0;
        stat_sent_last = 1'b0;
        stat_wr_ready  <= 1'b0;
        stat_rsp_valid <= 1'b0;
        stat_rsp_err   <= 1'b0;
      end else begin
        // Every new record follows the cycle that names its tag
        if (stat_wr_valid && !stat_held) begin
          stat_offered = cycle;
          expect_true(stat_sent_last, "status record offered without its tag named");
          stat_offer_tag = stat_sent_tag_last;
        end
        expect_true(!(stat_sent_valid && stat_wr_valid), "status write named while one is held");
        stat_sent_last = stat_sent_valid;
        stat_sent_tag_last = stat_sent_tag;
        stat_held = stat_wr_valid && !stat_wr_ready;
        if (stat_wr_valid && stat_wr_ready) begin
          accept_status();
        end
        stat_wr_ready <= chance(stat_wr_ready_pct);

        // Answer in order
        if (status_writes.size() != 0 && status_writes[0].ready_at <= cycle && chance(
                stat_rsp_pct
            )) begin
          status_t write;
          write = status_writes.pop_front();
          write.rec.answered = 1'b1;
          write.rec.answered_late = queue_err[write.rec.queue_id];
          write.rec.answered_ok = !queue_err[write.rec.queue_id] && !write.err;
          stat_rsp_valid <= 1'b1;
          stat_rsp_err   <= write.err;
          responses++;
          if (queue_err[write.rec.queue_id]) begin
            // Sent before the failed record was answered, so it drains
            late_count[write.rec.queue_id]++;
          end else if (write.err) begin
            queue_err[write.rec.queue_id] = 1'b1;
            err_cycle[write.rec.queue_id] = cycle;
            if (!stopped[write.rec.queue_id]) begin
              stopped[write.rec.queue_id] = 1'b1;
              stop_cycle[write.rec.queue_id] = cycle;
              stop_allowed_src[write.rec.queue_id] = '1;
            end
            expected_status_err.push_back('{queue_t'(write.rec.queue_id), write.addr});
          end else begin
            expected_done[write.rec.queue_id]++;
          end
        end else begin
          stat_rsp_valid <= 1'b0;
          stat_rsp_err   <= 1'b0;
        end
      end
    end
  end

  // Context claims

  typedef struct {
    fetch_rec rec;
    logic ok;
    result_e result;
    profile_t profile;
    logic [31:0] held;
    ctx_t ctx;
    tag_t tag;
    int unsigned ready_at;
  } claim_t;
  claim_t claims[$];

  // Hold model of the context table. A granted context is held from the start of its owner's
  // status write until its owner's tag free.
  bit ctx_busy[NUM_CTX];
  bit ctx_writing[NUM_CTX];
  tag_t ctx_owner_tag[NUM_CTX];
  int unsigned ctx_freed_at[NUM_CTX];
  bit claim_shown;
  bit grant_seen;
  ctx_t grant_ctx;
  tag_t grant_tag;
  int unsigned first_offers_held_before;
  int unsigned claim_offer_cycle[$];
  ctx_t claim_offer_ctx[$];

  task automatic step_hold_model();
    // Check a claim's first offer against the hold of this cycle
    if (ctx_claim_valid && !claim_shown) begin
      expect_true(!ctx_writing[ctx_claim.ctx], $sformatf(
                  "claim offered on held context %0d", ctx_claim.ctx));
      if (ctx_freed_at[ctx_claim.ctx] != 0 && ctx_freed_at[ctx_claim.ctx] + 1 == cycle) begin
        first_offers_held_before++;
      end
      claim_offer_cycle.push_back(cycle);
      claim_offer_ctx.push_back(ctx_claim.ctx);
    end
    claim_shown = ctx_claim_valid && !ctx_claim_ready;

    // Step every context as the table does
    for (int c = 0; c < NUM_CTX; c++) begin
      if (ctx_busy[c] && tag_free_valid && tag_free == ctx_owner_tag[c]) begin
        if (ctx_writing[c]) begin
          ctx_freed_at[c] = cycle;
        end
        ctx_busy[c] = 1'b0;
        ctx_writing[c] = 1'b0;
      end else if (ctx_busy[c] && stat_sent_valid && stat_sent_tag == ctx_owner_tag[c]) begin
        ctx_writing[c] = 1'b1;
      end
    end
    if (grant_seen) begin
      ctx_busy[grant_ctx] = 1'b1;
      ctx_writing[grant_ctx] = 1'b0;
      ctx_owner_tag[grant_ctx] = grant_tag;
    end
  endtask

  task automatic accept_claim();
    int unsigned q;
    int found;
    fetch_rec rec;
    claim_t answer;

    q = int'(ctx_claim.queue_id);
    found = -1;
    for (int i = 0; i < fetched[q].size(); i++) begin
      if (found < 0 && !fetched[q][i].claimed && !fetched[q][i].read_err
          && fetched[q][i].fault == REF_MAL_NONE && ref_needs_claim(
              fetched[q][i].word[0][3:0], fetched[q][i].word[0][7]
          )) begin
        found = i;
      end
    end
    if (found < 0) begin
      fail($sformatf("claim on queue %0d for no fetched descriptor", q));
      return;
    end
    rec = fetched[q][found];
    expect_true(ctx_claim.kind == ((rec.word[0][3:0] == REF_RESUME) ? CLAIM_RESUME : CLAIM_FREE),
                "claim kind");
    expect_true(ctx_claim.ctx == rec.word[0][11:8] && ctx_claim.mask == rec.word[0][63:32],
                $sformatf("claim fields, queue %0d index %0d", q, rec.index));
    expect_true(ctx_claim.profile == rec.profile_copy, "claim profile copy");
    expect_true(tag_owner[ctx_claim.tag] == null, "claim tag in use");
    rec.claimed = 1'b1;
    rec.tag = ctx_claim.tag;

    answer.rec = rec;
    if (claim_script.size() != 0) begin
      claim_answer_t scripted;
      scripted = claim_script.pop_front();
      answer.ok = scripted.ok;
      answer.result = scripted.result;
    end else if (chance(claim_ok_pct)) begin
      answer.ok = 1'b1;
      answer.result = result_e'(REF_OK);
    end else begin
      logic [7:0] failures[3];
      failures = '{REF_CTX_NOT_FREE, REF_CTX_EXPIRED, REF_MALFORMED};
      answer.ok = 1'b0;
      answer.result =
          result_e'((ctx_claim.kind == CLAIM_RESUME) ? failures[urange(0, 2)] : REF_CTX_NOT_FREE);
    end
    answer.profile  = ctx_profile[ctx_claim.ctx];
    answer.held     = 32'(urand());
    answer.ctx      = ctx_claim.ctx;
    answer.tag      = ctx_claim.tag;
    answer.ready_at = cycle + urange(1, 6);
    claims.push_back(answer);
  endtask

  initial begin
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        claims.delete();
        grant_seen = 1'b0;
        ctx_claim_ready <= 1'b0;
        ctx_claim_rsp_valid <= 1'b0;
        ctx_claim_rsp <= '0;
      end else begin
        step_hold_model();
        grant_seen = 1'b0;
        if (ctx_claim_valid && ctx_claim_ready) begin
          accept_claim();
        end
        ctx_claim_ready <= chance(claim_ready_pct);
        if (claims.size() != 0 && claims[0].ready_at <= cycle) begin
          claim_t answer;
          answer = claims.pop_front();
          answer.rec.claim_ok = answer.ok;
          answer.rec.claim_failed = !answer.ok;
          answer.rec.claim_result = answer.result;
          answer.rec.claim_profile = answer.profile;
          answer.rec.claim_held = answer.held;
          grant_seen = answer.ok;
          grant_ctx = answer.ctx;
          grant_tag = answer.tag;
          ctx_claim_rsp_valid <= 1'b1;
          ctx_claim_rsp.ok <= answer.ok;
          ctx_claim_rsp.result <= answer.result;
          ctx_claim_rsp.profile <= answer.profile;
          ctx_claim_rsp.held <= answer.held;
        end else begin
          ctx_claim_rsp_valid <= 1'b0;
        end
      end
    end
  end

  // Events and tag frees

  initial begin
    forever begin
      @(posedge clk);
      if (rst_n) begin
        for (int q = 0; q < QUEUE_COUNT; q++) begin
          if (evt_done[q]) begin
            seen_done[q]++;
          end
          if (evt_abort_done[q]) begin
            expect_true(abort_pending[q], $sformatf("abort done on queue %0d without an abort", q));
            abort_pending[q]   = 1'b0;
            abort_done_seen[q] = 1'b1;
          end
        end
        if (evt_status_err) begin
          if (expected_status_err.size() == 0) begin
            fail("status error event without an error response");
          end else begin
            status_err_t expected;
            expected = expected_status_err.pop_front();
            expect_true(
                evt_status_err_queue == expected.queue_id && evt_status_err_addr == expected.addr,
                $sformatf(
                "status error event queue %0d addr %08x", evt_status_err_queue, evt_status_err_addr
                ));
          end
        end
        expect_true(tag_free_valid || !tag_free_park, "park flag without a tag free");
        if (tag_free_valid) begin
          bit park;
          tag_frees++;
          park = 1'b0;
          if (tag_owner[tag_free] != null) begin
            fetch_rec rec;
            rec = tag_owner[tag_free];
            expect_true(rec.completed, $sformatf("tag %0d freed before its completion", tag_free));
            expect_true(queue_err[rec.queue_id] || rec.answered, $sformatf(
                        "tag %0d freed before its status response", tag_free));

            // Park only a parked outcome whose status write was answered OKAY before any failure
            park = rec.outcome.parked && rec.answered && rec.answered_ok;
            if (rec.outcome.parked && !park) begin
              if (rec.answered && !rec.answered_late) begin
                parked_err_frees++;
              end else begin
                parked_drain_frees++;
              end
            end
            tag_owner[tag_free] = null;
          end
          expect_true(tag_free_park == park, $sformatf(
                      "tag %0d freed with park %0d, expected %0d", tag_free, tag_free_park, park));
          if (park) begin
            park_frees++;
          end
        end
      end
    end
  end

  initial begin
    forever begin
      @(posedge clk);
      cycle <= cycle + 1;
    end
  end

  // Software

  // USER_TAG low bits are filled in by post with the queue and ring index
  function automatic logic [63:0] control_word(logic [3:0] op, logic [2:0] profile_index, bit park,
                                               logic [3:0] ctx, logic [31:0] mask);
    logic [63:0] word;
    word = 64'd0;
    word[3:0] = op;
    word[6:4] = profile_index;
    word[7] = park;
    word[11:8] = ctx;
    word[31:30] = 2'(urand());
    word[63:32] = mask;
    return word;
  endfunction

  // Write a descriptor at PROD and advance PROD once the ring has room
  task automatic post(int unsigned q, logic [63:0] word0, logic [63:0] src, logic [63:0] rel,
                      logic [63:0] dst);
    logic [31:0] addr;
    while (posted(
        q
    ) >= ring_size(
        q
    ) - 1) begin
      @(posedge clk);
    end
    addr = queue_cfg[q].desc_base + 32'(32 * int'(prod[q]));
    word0[27:16] = 12'(prod[q]);
    word0[29:28] = 2'(q);
    desc_mem[addr] = word0;
    desc_mem[addr+8] = src;
    desc_mem[addr+16] = rel;
    desc_mem[addr+24] = dst;
    prod[q] = ring_idx_t'((int'(prod[q]) + 1) & (ring_size(q) - 1));
    @(posedge clk);
    queue_cfg[q].prod <= prod[q];
  endtask

  function automatic logic [63:0] next_src();
    src_sequence = src_sequence + 32'h40;
    return {32'd0, src_sequence};
  endfunction

  // Profiles: 0 to 5 plain, 6 with held-back symbols, 7 invalid
  task automatic set_profiles();
    for (int p = 0; p < NUM_PROFILES; p++) begin
      profile[p] <= '{
          n: len_t'(255),
          ext: 1'b0,
          check: chk_t'(2 + 2 * p),
          first_root: sym_t'(p),
          punct: '0,
          policy: POLICY_SOFT_ON_FAIL,
          erase_thresh: rel_t'(p),
          accept: gd_t'(100 * p)
      };
    end
    profile[6] <= '{
        n: len_t'(255),
        ext: 1'b0,
        check: chk_t'(16),
        first_root: sym_t'(1),
        punct: 32'h0000_f0f0,
        policy: POLICY_SOFT_ALWAYS,
        erase_thresh: rel_t'(3),
        accept: gd_t'(0)
    };
    profile_valid <= 8'h7f;
  endtask

  task automatic valid_descriptor(output logic [63:0] word[4]);
    int unsigned kind;
    logic [2:0] profile_index;
    logic [3:0] ctx;
    kind = urange(0, 9);
    profile_index = 3'(urange(0, 5));
    ctx = 4'(urand());
    word[1] = next_src();
    word[3] = {32'd0, 32'(urand())};
    if (kind < 4) begin
      word[0] = control_word(REF_ENCODE, profile_index, 1'b0, 4'd0, 32'd0);
      word[2] = 64'd0;
    end else if (kind < 6) begin
      word[0] = control_word(REF_DECODE, profile_index, 1'b0, 4'd0, 32'd0);
      word[2] = {32'd0, 32'(urand())};
    end else if (kind == 6) begin
      word[0] = control_word(REF_RELEASE, 6, 1'b0, 4'd0, 32'h0000_f0f0 & 32'(urand() | 1 << 4));
      word[2] = 64'd0;
    end else if (kind == 7 || kind == 8) begin
      word[0] = control_word(REF_DECODE, profile_index, 1'b1, ctx, 32'd0);
      word[2] = {32'd0, 32'(urand())};
    end else begin
      word[0] = control_word(REF_RESUME, profile_index, 1'b0, ctx, 32'(urand() | 1));
      word[2] = {32'd0, 32'(urand())};
    end
  endtask

  // Break one rule of a valid descriptor
  task automatic corrupt(inout logic [63:0] word[4]);
    case (urange(
        0, 9
    ))
      0: word[0][3:0] = 4'(urange(5, 15));
      1: word[0][15:12] = 4'(urange(1, 15));
      2: begin
        word[0][3:0]  = REF_ENCODE;
        word[0][11:8] = 4'(urange(1, 15));
      end
      3: begin
        word[0][3:0]   = REF_ENCODE;
        word[0][63:32] = 32'(urand() | 1);
      end
      4: word[0][6:4] = 3'd7;
      5: word[1][63:32] = 32'(urand() | 1);
      6: word[3][63:32] = 32'(urand() | 1);
      7: begin
        word[0][3:0] = REF_RELEASE;
        word[0][7] = 1'b0;
        word[0][11:8] = 4'd0;
        word[0][63:32] = 32'd0;
        word[2] = 64'd0;
      end
      8: begin
        word[0][3:0] = REF_RELEASE;
        word[0][6:4] = 3'd6;
        word[0][7] = 1'b0;
        word[0][11:8] = 4'd0;
        word[0][63:32] = 32'h0001_0000;
        word[2] = 64'd0;
      end
      default: word[0][3:0] = 4'd0;
    endcase
  endtask

  task automatic post_random(int unsigned q, int unsigned malformed_pct);
    logic [63:0] word[4];
    valid_descriptor(word);
    if (chance(malformed_pct)) begin
      corrupt(word);
    end
    post(q, word[0], word[1], word[2], word[3]);
  endtask

  task automatic post_encode(int unsigned q);
    post(q, control_word(REF_ENCODE, 1, 1'b0, 4'd0, 32'd0), next_src(), 64'd0, {32'd0, 32'(urand())
         });
  endtask

  task automatic enable_queue(int unsigned q, bit value);
    @(posedge clk);
    queue_cfg[q].enable <= value;
  endtask

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic wait_state(int unsigned q, qstate_e state, int unsigned limit);
    int unsigned start;
    start = cycle;
    while (queue_stat[q].state != state) begin
      if (cycle - start > limit) begin
        fail($sformatf("queue %0d did not reach state %s", q, state.name()));
        return;
      end
      @(posedge clk);
    end
  endtask

  // Start a queue from DISABLED with ENABLE going from 0 to 1
  task automatic restart_queue(int unsigned q);
    enable_queue(q, 1'b0);
    wait_state(q, QSTATE_DISABLED, 20000);
    enable_queue(q, 1'b1);
    wait_state(q, QSTATE_RUNNING, 10);
    queue_err[q] = 1'b0;
    late_count[q] = 0;
    abort_seen[q] = 1'b0;
    abort_done_seen[q] = 1'b0;
    stopped[q] = 1'b0;
  endtask

  // Let an errored queue drain, check what it dropped, and restart it at CONS
  task automatic recover_error(int unsigned q, bit reload_cons);
    int unsigned start;
    ring_idx_t   cons;
    start = cycle;
    while (!(queue_stat[q].state == QSTATE_ERROR && queue_stat[q].drained)) begin
      if (cycle - start > 50000) begin
        fail($sformatf("queue %0d did not drain after a status error", q));
        return;
      end
      @(posedge clk);
    end
    wait_cycles(2);
    expect_true(32'(queue_stat[q].drain_count) == fetched[q].size() + late_count[q], $sformatf(
                "queue %0d drained %0d, expected %0d",
                q,
                queue_stat[q].drain_count,
                fetched[q].size() + late_count[q]
                ));
    // Late records were answered, so their tags are counted with the responses
    drained += fetched[q].size();
    late_drained += late_count[q];
    fetched[q].delete();
    cons = queue_stat[q].cons;
    $display("[%0d] %s: queue %0d drained %0d (%0d sent) after a status error, restarting at %0d",
             cycle, test_name, q, queue_stat[q].drain_count, late_count[q], cons);
    enable_queue(q, 1'b0);
    wait_state(q, QSTATE_DISABLED, 100);
    if (reload_cons) begin
      @(posedge clk);
      cons_load[q] <= 1'b1;
      cons_load_value <= cons;
      @(posedge clk);
      cons_load[q] <= 1'b0;
    end
    restart_queue(q);
  endtask

  task automatic abort_queue(queue_t q);
    @(posedge clk);
    queue_abort[q] <= 1'b1;
    abort_seen[q]  = 1'b1;
    abort_cycle[q] = cycle;
    if (!stopped[q]) begin
      stopped[q] = 1'b1;
      stop_cycle[q] = cycle;
      stop_allowed_src[q] = '1;
    end
    abort_pending[q] = 1'b1;
    fetches_since_stop[q] = 0;
    @(posedge clk);
    queue_abort[q] <= 1'b0;
  endtask

  // Wait until every queue is idle and every model is empty
  task automatic wait_idle(int unsigned limit);
    int unsigned start;
    int unsigned quiet;
    start = cycle;
    quiet = 0;
    while (quiet < 20) begin
      bit idle;
      idle = !busy && reads.size() == 0 && status_writes.size() == 0 && claims.size() == 0
          && !cpl_valid;
      for (int q = 0; q < QUEUE_COUNT; q++) begin
        if (queue_cfg[q].enable && queue_stat[q].state == QSTATE_RUNNING && posted(q) != 0) begin
          idle = 0;
        end
      end
      quiet = idle ? quiet + 1 : 0;
      if (cycle - start > limit) begin
        fail("timeout waiting for the unit to go idle");
        return;
      end
      @(posedge clk);
    end
  endtask

  // Final checks of a test
  task automatic check_clean();
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      expect_true(fetched[q].size() == 0, $sformatf(
                  "queue %0d left %0d descriptors unfinished", q, fetched[q].size()));
      expect_true(seen_done[q] == expected_done[q], $sformatf(
                  "queue %0d DONE events %0d, expected %0d", q, seen_done[q], expected_done[q]));
      expect_true(!abort_pending[q], $sformatf("queue %0d abort never finished", q));
    end
    for (int t = 0; t < TAG_COUNT; t++) begin
      expect_true(tag_owner[t] == null, $sformatf("tag %0d never freed", t));
    end
    expect_true(expected_status_err.size() == 0, "status error event missing");
    expect_true(
        tag_frees == responses + drained, $sformatf(
        "%0d tag frees for %0d status responses and %0d drained", tag_frees, responses, drained));
    expect_true(abort_tags == '0, "abort flags left set");
  endtask

  // Reset the unit and every model
  task automatic reset_all(logic [63:0] seed);
    rst_n <= 1'b0;
    rng_state = seed ^ 64'h9e37_79b9_7f4a_7c15;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      queue_cfg[q] <= '{
          enable: 1'b0,
          size_log2: 4'd5,
          desc_base: DESC_REGION + 32'(q << 20),
          status_base: STATUS_REGION + 32'(q << 20),
          prod: '0
      };
      prod[q] = '0;
      fetched[q].delete();
      queue_err[q] = 1'b0;
      late_count[q] = 0;
      abort_seen[q] = 1'b0;
      abort_pending[q] = 1'b0;
      abort_done_seen[q] = 1'b0;
      stopped[q] = 1'b0;
      stop_cycle[q] = 0;
      stop_allowed_src[q] = '1;
      fetches_since_stop[q] = 0;
      expected_done[q] = 0;
      seen_done[q] = 0;
      hold_queue[q] = 1'b0;
    end
    for (int t = 0; t < TAG_COUNT; t++) begin
      tag_owner[t] = null;
      tag_held[t] = 1'b0;
      tag_cpl_sent[t] = 1'b0;
      tag_due[t] = 0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_profile[c] = '{
          n: len_t'(200 + c),
          ext: 1'b0,
          check: chk_t'(8 + c),
          first_root: sym_t'(c),
          punct: 32'(1 << c),
          policy: POLICY_SOFT_ON_FAIL,
          erase_thresh: rel_t'(c),
          accept: gd_t'(c)
      };
    end
    queue_abort <= '0;
    cons_load <= '0;
    cons_load_value <= '0;
    desc_mem.delete();
    desc_err_once.delete();
    stat_err_once.delete();
    status_mem.delete();
    expected_status_err.delete();
    claim_script.delete();
    issue_log.delete();
    responses = 0;
    drained = 0;
    late_drained = 0;
    result_count = '{default: 0};
    detail_count = '{default: 0};
    tag_frees = 0;
    park_frees = 0;
    parked_err_frees = 0;
    parked_drain_frees = 0;
    resumes_checked = 0;
    aborted_unissued = 0;
    desc_rd_ready_pct = 100;
    desc_rsp_pct = 100;
    desc_latency_max = 4;
    desc_err_pct = 0;
    job_ready_pct = 100;
    cpl_delay_max = 20;
    stat_wr_ready_pct = 100;
    stat_rsp_pct = 100;
    stat_err_pct = 0;
    claim_ready_pct = 100;
    claim_ok_pct = 100;
    stat_latency_min = 1;
    stat_latency_max = 12;
    parked_pct = 0;
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_busy[c] = 1'b0;
      ctx_writing[c] = 1'b0;
      ctx_freed_at[c] = 0;
    end
    claim_shown = 1'b0;
    claim_offer_cycle.delete();
    claim_offer_ctx.delete();
    set_profiles();
    wait_cycles(RESET_CYCLES_MIN + 2);
    rst_n <= 1'b1;
    @(posedge clk);
    check_reset_outputs();
  endtask

  task automatic check_reset_outputs();
    expect_true(
        !desc_rd_valid && !job_valid && !stat_wr_valid && !ctx_claim_valid && !tag_free_valid,
        "valid output high after reset");
    expect_true(evt_done == '0 && evt_abort_done == '0 && !evt_status_err,
                "event high after reset");
    expect_true(abort_tags == '0 && !busy, "abort flags or busy after reset");
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      expect_true(
          queue_stat[q].state == QSTATE_DISABLED && queue_stat[q].cons == '0
                  && queue_stat[q].drain_count == '0,
          "queue state after reset");
    end
  endtask

  task automatic begin_test(string name, logic [63:0] seed);
    test_name = name;
    $display("[%0d] %s: start", cycle, name);
    reset_all(seed);
  endtask

  task automatic end_test(int unsigned limit);
    wait_idle(limit);
    check_clean();
    $display(
        "[%0d] %s: records %0d issued, %0d malformed (%0d %0d %0d %0d %0d %0d %0d by reason), %0d read errors, %0d aborted, %0d claim failures",
        cycle, test_name,
        result_count[REF_OK] + result_count[REF_CORRECTED] + result_count[REF_CORRECTED_SOFT] + result_count[REF_FAILED] + result_count[REF_FAILED_PARKED] + result_count[REF_DATA_READ_ERR] + result_count[REF_DATA_WRITE_ERR],
        result_count[REF_MALFORMED], detail_count[1], detail_count[2], detail_count[3],
        detail_count[4], detail_count[5], detail_count[6], detail_count[7],
        result_count[REF_DESC_READ_ERR], result_count[REF_ABORTED],
        result_count[REF_CTX_NOT_FREE] + result_count[REF_CTX_EXPIRED]);
    $display(
        "[%0d] %s: %0d tag frees, %0d parked, %0d parked outcomes freed after a failed write, %0d drained, %0d RESUME profile copies",
        cycle, test_name, tag_frees, park_frees, parked_err_frees, parked_drain_frees,
        resumes_checked);
    $display("[%0d] %s: done, %0d checks, %0d errors so far", cycle, test_name, checks, errors);
  endtask

  // Tests

  typedef struct {
    logic [63:0] word[4];
    logic [7:0]  fault;
  } case_t;

  // Every kind of descriptor on one queue, completions in random order
  task automatic test_basic();
    begin_test("basic", 64'd1);
    enable_queue(0, 1'b1);
    for (int i = 0; i < 40; i++) begin
      post_random(0, 0);
    end
    end_test(20000);
  endtask

  // Each malformed kind, failed claims and a descriptor read error
  task automatic test_malformed();
    case_t cases[$];
    case_t one;
    logic [63:0] base[4];

    begin_test("malformed", 64'd2);
    profile_valid[5] <= 1'b0;
    profile[4].punct <= 32'h0000_00f0;
    profile[4].check <= chk_t'(6);
    wait_cycles(2);

    base[0] = control_word(REF_ENCODE, 1, 1'b0, 4'd0, 32'd0);
    base[1] = 64'h0000_0000_0001_0000;
    base[2] = 64'd0;
    base[3] = 64'h0000_0000_0002_0000;

    one.word = base;
    one.word[0][3:0] = 4'd0;
    one.fault = REF_MAL_OPCODE;
    cases.push_back(one);
    one.word = base;
    one.word[0][3:0] = 4'd9;
    cases.push_back(one);

    one.word = base;
    one.word[0][13] = 1'b1;
    one.fault = REF_MAL_RESERVED;
    cases.push_back(one);
    one.word = base;
    one.word[0][3:0] = REF_RELEASE;
    one.word[0][7] = 1'b1;
    one.word[0][63:32] = 32'h0000_0010;
    cases.push_back(one);
    one.word = base;
    one.word[0][11:8] = 4'd3;
    cases.push_back(one);
    one.word = base;
    one.word[0][3:0] = REF_DECODE;
    one.word[0][63:32] = 32'h8000_0000;
    cases.push_back(one);
    one.word = base;
    one.word[2] = 64'h0000_0000_0000_0040;
    cases.push_back(one);
    one.word = base;
    one.word[0][3:0] = REF_RELEASE;
    one.word[0][6:4] = 3'd4;
    one.word[0][63:32] = 32'h0000_0010;
    one.word[2] = 64'h0000_0001_0000_0000;
    cases.push_back(one);
    one.word = base;
    one.word[0][6:4] = 3'd5;
    one.word[0][13] = 1'b1;
    cases.push_back(one);

    one.word = base;
    one.word[0][6:4] = 3'd5;
    one.fault = REF_MAL_PROFILE;
    cases.push_back(one);
    one.word = base;
    one.word[0][6:4] = 3'd7;
    one.word[1][40] = 1'b1;
    cases.push_back(one);

    one.word = base;
    one.word[1][63] = 1'b1;
    one.fault = REF_MAL_ADDRESS;
    cases.push_back(one);
    one.word = base;
    one.word[0][3:0] = REF_DECODE;
    one.word[2] = 64'h0000_0100_0000_0000;
    cases.push_back(one);
    one.word = base;
    one.word[0][3:0] = REF_RESUME;
    one.word[0][11:8] = 4'd2;
    one.word[0][63:32] = 32'd0;
    one.word[2] = 64'h0000_0000_0000_1000;
    one.word[3][32] = 1'b1;
    cases.push_back(one);

    one.word = base;
    one.word[0][3:0] = REF_RELEASE;
    one.word[0][6:4] = 3'd4;
    one.fault = REF_MAL_MASK_EMPTY;
    cases.push_back(one);
    one.word = base;
    one.word[0][3:0] = REF_RESUME;
    one.word[0][11:8] = 4'd2;
    one.word[2] = 64'h0000_0000_0000_1000;
    cases.push_back(one);

    one.word = base;
    one.word[0][3:0] = REF_RELEASE;
    one.word[0][6:4] = 3'd4;
    one.word[0][63:32] = 32'h0000_0108;
    one.fault = REF_MAL_MASK_NOT_HELD;
    cases.push_back(one);
    one.word = base;
    one.word[0][3:0] = REF_RELEASE;
    one.word[0][6:4] = 3'd4;
    one.word[0][63:32] = 32'h0000_0040;
    cases.push_back(one);

    one.word = base;
    one.word[0][3:0] = REF_RELEASE;
    one.word[0][6:4] = 3'd4;
    one.word[0][63:32] = 32'h0000_0030;
    one.fault = REF_MAL_NONE;
    cases.push_back(one);

    // Check the reference against the intended reasons
    foreach (cases[i]) begin
      logic [7:0] fault;
      fault = ref_fault(
          cases[i].word[0],
          cases[i].word[1],
          cases[i].word[2],
          cases[i].word[3],
          profile[cases[i].word[0][6:4]],
          profile_valid[cases[i].word[0][6:4]]
      );
      expect_true(fault == cases[i].fault, $sformatf(
                  "reference gives reason %0d for case %0d, intended %0d", fault, i, cases[i].fault
                  ));
    end

    // Claims: not free, resume mask, expired, then two granted
    claim_script.push_back('{1'b0, result_e'(REF_CTX_NOT_FREE)});
    claim_script.push_back('{1'b0, result_e'(REF_MALFORMED)});
    claim_script.push_back('{1'b0, result_e'(REF_CTX_EXPIRED)});
    claim_script.push_back('{1'b1, result_e'(REF_OK)});
    claim_script.push_back('{1'b1, result_e'(REF_OK)});

    enable_queue(0, 1'b1);
    foreach (cases[i]) begin
      post(0, cases[i].word[0], cases[i].word[1], cases[i].word[2], cases[i].word[3]);
    end
    post(0, control_word(REF_DECODE, 2, 1'b1, 4'd5, 32'd0), next_src(), 64'h100, 64'h200);
    post(0, control_word(REF_RESUME, 2, 1'b0, 4'd6, 32'h3), next_src(), 64'h100, 64'h200);
    post(0, control_word(REF_RESUME, 2, 1'b0, 4'd7, 32'h3), next_src(), 64'h100, 64'h200);
    post(0, control_word(REF_RESUME, 2, 1'b0, 4'd8, 32'h3), next_src(), 64'h100, 64'h200);
    post(0, control_word(REF_DECODE, 2, 1'b1, 4'd9, 32'd0), next_src(), 64'h100, 64'h200);
    desc_err_once[queue_cfg[0].desc_base+32'(32*int'(prod[0]))] = 1'b1;
    post_encode(0);
    post_encode(0);
    end_test(20000);
    expect_true(claim_script.size() == 0, "scripted claims left over");
  endtask

  // Strict priority between queues and the profile copy at acceptance
  task automatic test_priority();
    int unsigned expected[$];
    begin_test("priority", 64'd3);
    job_ready_pct = 0;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      queue_cfg[q].size_log2 <= 4'd3;
    end
    wait_cycles(2);

    // Park queue 3 ahead of the others in the issue stage
    enable_queue(3, 1'b1);
    post(3, control_word(REF_ENCODE, 1, 1'b0, 4'd0, 32'd0), next_src(), 64'd0, 64'h30);
    post(3, control_word(REF_ENCODE, 2, 1'b0, 4'd0, 32'd0), next_src(), 64'd0, 64'h31);
    wait_cycles(40);
    expect_true(job_valid && job.queue_id == 2'd3, "queue 3 job not waiting at the issue port");

    // Rewrite the profile the waiting job copied
    profile[1].first_root <= 8'hee;
    profile[1].accept <= gd_t'(77);

    for (int q = 2; q >= 0; q--) begin
      enable_queue(q, 1'b1);
      post(q, control_word(REF_ENCODE, 2, 1'b0, 4'd0, 32'd0), next_src(), 64'd0, 64'h40);
      post(q, control_word(REF_ENCODE, 2, 1'b0, 4'd0, 32'd0), next_src(), 64'd0, 64'h41);
    end
    wait_cycles(60);
    job_ready_pct = 100;
    expected = '{3, 0, 0, 1, 1, 2, 2, 3};
    end_test(5000);
    expect_true(issue_log == expected, $sformatf("issue order %p, expected %p", issue_log, expected
                ));
  endtask

  // At most 13 tags per queue, the rest left for the others
  task automatic test_tag_limit();
    begin_test("tag_limit", 64'd4);
    hold_queue[0] = 1'b1;
    hold_queue[1] = 1'b1;
    enable_queue(0, 1'b1);
    enable_queue(1, 1'b1);
    for (int i = 0; i < 20; i++) begin
      post_encode(0);
    end
    wait_cycles(300);
    expect_true(issued_on(0) == TAGS_PER_QUEUE_MAX, $sformatf(
                "queue 0 holds %0d tags, expected %0d", issued_on(0), TAGS_PER_QUEUE_MAX));
    for (int i = 0; i < 5; i++) begin
      post_encode(1);
    end
    wait_cycles(300);
    expect_true(issued_on(1) == TAG_COUNT - TAGS_PER_QUEUE_MAX, $sformatf(
                "queue 1 holds %0d tags, expected %0d", issued_on(1), TAG_COUNT - TAGS_PER_QUEUE_MAX));
    hold_queue[0] = 1'b0;
    hold_queue[1] = 1'b0;
    for (int t = 0; t < TAG_COUNT; t++) begin
      tag_held[t] = 1'b0;
    end
    end_test(20000);
  endtask

  // Abort with jobs issued and prefetched while another queue runs
  task automatic test_abort();
    int unsigned released;
    int unsigned last_index;
    begin_test("abort", 64'd5);
    desc_latency_max = 12;
    hold_queue[1] = 1'b1;
    queue_cfg[1].size_log2 <= 4'd4;
    enable_queue(0, 1'b1);
    enable_queue(1, 1'b1);
    for (int i = 0; i < 15; i++) begin
      post_random(1, 0);
    end
    for (int i = 0; i < 10; i++) begin
      post_random(0, 10);
    end
    wait_cycles(400);

    // Let the two youngest jobs finish first, they keep their own results
    released = 0;
    for (int t = TAG_COUNT - 1; t >= 0; t--) begin
      if (released < 2 && tag_owner[t] != null && tag_owner[t].queue_id == 1) begin
        tag_held[t] = 1'b0;
        tag_due[t]  = cycle;
        released++;
      end
    end
    wait_cycles(30);
    expect_true(issued_on(1) >= 6, $sformatf("only %0d jobs of queue 1 in flight", issued_on(1)));
    $display("[%0d] %s: aborting queue 1 with %0d jobs issued and %0d descriptors fetched", cycle,
             test_name, issued_on(1), fetched[1].size());
    abort_queue(1);
    wait_state(1, QSTATE_DISABLED, 5000);
    expect_true(abort_done_seen[1], "no abort done event");
    expect_true(fetched[1].size() == 0, "aborted queue left descriptors without status");
    expect_true(fetches_since_stop[1] <= 1, "queue fetched after the abort");
    expect_true(aborted_unissued >= 1, "no fetched descriptor was waiting at the abort");
    last_index = (int'(queue_stat[1].cons) - 1) & 15;
    $display("[%0d] %s: queue 1 aborted, CONS %0d, %0d completed as aborted before issue", cycle,
             test_name, queue_stat[1].cons, aborted_unissued);
    expect_true(status_mem.exists(queue_cfg[1].status_base + 32'(16 * last_index)),
                "CONS is not just past the last status record");

    // Restart and run more work on the same ring
    hold_queue[1] = 1'b0;
    restart_queue(1);
    for (int i = 0; i < 6; i++) begin
      post_random(1, 20);
    end
    wait_idle(20000);

    // Abort while a granted claim is on its way back, the job must not go out
    claim_ready_pct = 0;
    claim_script.push_back('{1'b1, result_e'(REF_OK)});
    post(1, control_word(REF_RESUME, 2, 1'b0, 4'd3, 32'h5), next_src(), 64'h100, 64'h200);
    post_encode(1);
    while (!ctx_claim_valid) begin
      @(posedge clk);
    end
    abort_queue(1);
    claim_ready_pct = 100;
    wait_state(1, QSTATE_DISABLED, 5000);
    expect_true(abort_done_seen[1] && claim_script.size() == 0, "abort during a claim");
    end_test(20000);
  endtask

  // Status write error with the table full, drain, other queues, and restart
  task automatic test_status_error();
    begin_test("status_error", 64'd6);
    hold_queue[2] = 1'b1;
    enable_queue(2, 1'b1);
    enable_queue(3, 1'b1);
    for (int i = 0; i < 16; i++) begin
      post_encode(2);
    end
    wait_cycles(300);
    expect_true(issued_on(2) == TAGS_PER_QUEUE_MAX, "queue 2 does not hold 13 tags");
    for (int i = 0; i < 6; i++) begin
      post_encode(3);
    end
    stat_err_once[queue_cfg[2].status_base] = 1'b1;
    wait_cycles(200);
    hold_queue[2] = 1'b0;
    for (int t = 0; t < TAG_COUNT; t++) begin
      tag_held[t] = 1'b0;
    end
    wait_state(2, QSTATE_ERROR, 5000);
    for (int i = 0; i < 6; i++) begin
      post_encode(3);
    end
    recover_error(2, 1'b1);
    end_test(20000);
    expect_true(drained + late_drained == 14, $sformatf(
                "%0d descriptors drained, expected 14", drained + late_drained));
  endtask

  // ENABLE cleared while running lets fetched work finish
  task automatic test_enable_off();
    ring_idx_t cons;
    begin_test("enable_off", 64'd7);
    enable_queue(0, 1'b1);
    for (int i = 0; i < 12; i++) begin
      post_random(0, 5);
    end
    while (issue_log.size() < 4) begin
      @(posedge clk);
    end
    enable_queue(0, 1'b0);
    fetches_since_stop[0] = 0;
    wait_state(0, QSTATE_DISABLED, 5000);
    expect_true(fetches_since_stop[0] <= 1, "queue fetched with ENABLE low");
    expect_true(fetched[0].size() == 0, "descriptors left without status");
    cons = queue_stat[0].cons;
    expect_true(cons != '0 && cons != 12'd12, $sformatf("CONS %0d after stopping", cons));
    enable_queue(0, 1'b1);
    end_test(20000);
    expect_true(queue_stat[0].cons == 12'd12, "queue did not finish after re-enable");
  endtask

  // Parked outcomes: answered OKAY, a failed status write and the drain behind it, and RESUME
  // profile copies
  task automatic test_park();
    begin_test("park", 64'd10);
    parked_pct = 100;
    enable_queue(0, 1'b1);
    for (int i = 0; i < 6; i++) begin
      post(0, control_word(REF_DECODE, 3'(i % 6), 1'b1, 4'(i), 32'd0), next_src(), 64'h100,
           64'h200);
    end
    for (int i = 0; i < 4; i++) begin
      post(0, control_word(REF_RESUME, 2, 1'b0, 4'(8 + i), 32'h0000_00ff << (4 * i)), next_src(),
           64'h100, 64'h200);
    end
    wait_idle(20000);
    expect_true(park_frees == 10, $sformatf("%0d of 10 parked jobs parked", park_frees));
    expect_true(resumes_checked == 4, $sformatf("%0d of 4 RESUME jobs checked", resumes_checked));

    // Fail the first status write of a full queue, the rest drain
    hold_queue[1] = 1'b1;
    enable_queue(1, 1'b1);
    for (int i = 0; i < 8; i++) begin
      post(1, control_word(REF_DECODE, 1, 1'b1, 4'(i), 32'd0), next_src(), 64'h100, 64'h200);
    end
    wait_cycles(300);
    expect_true(issued_on(1) == 8, $sformatf("%0d of 8 jobs issued on queue 1", issued_on(1)));
    stat_err_once[queue_cfg[1].status_base] = 1'b1;
    hold_queue[1] = 1'b0;
    for (int t = 0; t < TAG_COUNT; t++) begin
      tag_held[t] = 1'b0;
    end
    wait_state(1, QSTATE_ERROR, 5000);
    recover_error(1, 1'b1);
    end_test(20000);
    // The restart runs the 8 descriptors of queue 1 again from CONS, and they park then
    expect_true(park_frees == 18 && parked_err_frees == 1 && parked_drain_frees == 7, $sformatf(
                "parked %0d, failed write %0d, drained %0d, expected 18, 1 and 7", park_frees,
                parked_err_frees, parked_drain_frees));
  endtask

  // A claim on a context whose owner's status write is unanswered waits aside while the other
  // queues check, claim and issue, and is offered in the first cycle after the owner's tag free
  task automatic test_held_claim();
    fetch_rec owner;
    fetch_rec resume;
    fetch_rec behind;
    fetch_rec other_claim;
    int unsigned start;
    int unsigned offered_at;
    int unsigned queue0_issued;
    begin_test("held_claim", 64'd12);
    parked_pct = 100;
    stat_latency_min = 400;
    stat_latency_max = 400;
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      enable_queue(q, 1'b1);
    end

    // Start the status write of the job that holds context 4
    post(3, control_word(REF_DECODE, 2, 1'b1, 4'd4, 32'd0), next_src(), 64'h100, 64'h200);
    start = cycle;
    while (status_writes.size() == 0 && cycle < start + 2000) begin
      @(posedge clk);
    end
    expect_true(status_writes.size() == 1, "status write of the context owner never started");
    owner = status_writes[0].rec;
    $display("[%0d] %s: status write of the owner of context 4 started, tag %0d", cycle, test_name,
             owner.tag);

    // RESUME of context 4 and an ENCODE behind it on queue 3
    post(3, control_word(REF_RESUME, 2, 1'b0, 4'd4, 32'h3), next_src(), 64'h100, 64'h200);
    post_encode(3);
    wait_cycles(40);
    expect_true(fetched[3].size() == 2, "queue 3 descriptors not fetched");
    resume = fetched[3][0];
    behind = fetched[3][1];
    expect_true(!resume.claimed, "RESUME claimed while its context is held");

    // DECODE jobs on queue 0 and a claim of another context on queue 2
    for (int i = 0; i < 8; i++) begin
      post(0, control_word(REF_DECODE, 2, 1'b0, 4'd0, 32'd0), next_src(), 64'h100, 64'h200);
    end
    post(2, control_word(REF_DECODE, 2, 1'b1, 4'd9, 32'd0), next_src(), 64'h100, 64'h200);
    wait_cycles(30);
    other_claim = fetched[2].size() != 0 ? fetched[2][0] : null;
    wait_cycles(170);
    queue0_issued = 0;
    foreach (issue_log[i]) begin
      if (issue_log[i] == 0) begin
        queue0_issued++;
      end
    end
    $display("[%0d] %s: %0d queue 0 jobs issued behind the held claim", cycle, test_name,
             queue0_issued);
    expect_true(!owner.answered, "owner's status write answered too early for the test");
    expect_true(queue0_issued == 8, $sformatf("%0d of 8 queue 0 jobs issued", queue0_issued));
    expect_true(other_claim != null && other_claim.claimed && other_claim.issued,
                "queue 2 claim of context 9 did not go ahead");
    expect_true(!resume.claimed && !behind.issued, "queue 3 went ahead of its held claim");

    // The RESUME goes in the cycle after the owner's tag free, then the ENCODE behind it
    start = cycle;
    while (!resume.claimed && cycle < start + 2000) begin
      @(posedge clk);
    end
    offered_at = 0;
    foreach (claim_offer_ctx[i]) begin
      if (claim_offer_ctx[i] == 4'd4) begin
        offered_at = claim_offer_cycle[i];
      end
    end
    $display("[%0d] %s: owner's tag freed in cycle %0d, RESUME offered in cycle %0d", cycle,
             test_name, ctx_freed_at[4], offered_at);
    expect_true(ctx_freed_at[4] != 0 && offered_at == ctx_freed_at[4] + 1,
                "RESUME not offered in the cycle after its owner's tag free");
    end_test(20000);
    expect_true(resume.claimed && resume.issued && behind.issued, "queue 3 did not finish");
  endtask

  // Random traffic on every queue, with aborts and status errors
  task automatic traffic(int unsigned q, int unsigned total, bit allow_abort);
    int unsigned count;
    int unsigned abort_at;
    bit aborted;
    count = 0;
    aborted = 0;
    abort_at = allow_abort && chance(40) ? urange(5, total) : total + 1;
    enable_queue(q, 1'b1);
    while (!stop_traffic) begin
      if (queue_err[q] && queue_stat[q].state == QSTATE_ERROR) begin
        recover_error(q, chance(50));
      end else if (abort_done_seen[q] && queue_stat[q].state == QSTATE_DISABLED) begin
        expect_true(fetched[q].size() == 0, $sformatf("queue %0d aborted with work left", q));
        restart_queue(q);
      end else if (!aborted && count >= abort_at && !queue_err[q]
          && queue_stat[q].state == QSTATE_RUNNING) begin
        aborted = 1;
        abort_queue(queue_t'(q));
      end else if (count < total && chance(
              20
          ) && !abort_pending[q] && queue_stat[q].state == QSTATE_RUNNING && posted(
              q
          ) < ring_size(
              q
          ) - 1) begin
        post_random(q, 15);
        count++;
      end else if (count >= total && posted(
              q
          ) == 0 && !abort_pending[q] && !queue_err[q] &&
              queue_stat[q].state == QSTATE_RUNNING) begin
        break;
      end else begin
        @(posedge clk);
      end
    end
  endtask

  task automatic randomize_knobs();
    desc_rd_ready_pct = urange(30, 100);
    desc_rsp_pct = urange(40, 100);
    desc_latency_max = urange(1, 40);
    desc_err_pct = urange(0, 4);
    job_ready_pct = urange(20, 100);
    cpl_delay_max = urange(2, 300);
    stat_wr_ready_pct = urange(30, 100);
    stat_rsp_pct = urange(40, 100);
    stat_err_pct = urange(0, 2);
    claim_ready_pct = urange(30, 100);
    claim_ok_pct = urange(50, 90);
  endtask

  task automatic test_random(int unsigned seed);
    begin_test($sformatf("random seed %0d", seed), 64'(seed));
    randomize_knobs();
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      queue_cfg[q].size_log2 <= 4'(urange(2, 6));
    end
    wait_cycles(2);
    stop_traffic = 0;
    fork
      traffic(0, urange(100, 250), 1'b1);
      traffic(1, urange(100, 250), 1'b1);
      traffic(2, urange(100, 250), 1'b1);
      traffic(3, urange(100, 250), 1'b1);
    join
    end_test(100000);
    $display("[%0d] %s: %0d status responses, %0d drained, %0d aborted before issue", cycle,
             test_name, responses, drained, aborted_unissued);
  endtask

  // Reset under traffic, then a clean run
  task automatic test_reset();
    begin_test("reset", 64'd8);
    randomize_knobs();
    stat_err_pct = 0;
    stop_traffic = 0;
    fork
      traffic(0, 200, 1'b0);
      traffic(1, 200, 1'b0);
      traffic(2, 200, 1'b0);
      traffic(3, 200, 1'b0);
      begin
        wait_cycles(1500);
        stop_traffic = 1;
      end
    join
    expect_true(busy, "unit idle when reset was applied");
    $display("[%0d] %s: reset under traffic", cycle, test_name);
    begin_test("reset", 64'd9);
    check_reset_outputs();
    enable_queue(1, 1'b1);
    for (int i = 0; i < 20; i++) begin
      post_random(1, 10);
    end
    end_test(20000);
  endtask

  initial begin
    int unsigned seeds[$];
    int unsigned seed;
    cycle = 0;
    errors = 0;
    checks = 0;
    sent_tags_checked = 0;
    first_offers_held_before = 0;
    src_sequence = 32'h4000_0000;
    stop_traffic = 0;
    rng_state = 64'd1;
    if ($test$plusargs("TRACE")) begin
      $dumpfile("tb_cmdq.fst");
      $dumpvars(0, tb_cmdq);
    end
    if ($value$plusargs("SEED=%d", seed)) begin
      seeds = '{seed};
    end else begin
      seeds = '{11, 23, 37, 59, 71, 97};
    end

    test_basic();
    test_malformed();
    test_priority();
    test_tag_limit();
    test_abort();
    test_status_error();
    test_enable_off();
    test_park();
    test_held_claim();
    test_reset();
    foreach (seeds[i]) begin
      test_random(seeds[i]);
    end

    $display("tb_cmdq: %0d status writes matched to the tag named at their start",
             sent_tags_checked);
    $display("tb_cmdq: %0d claims offered in the first cycle after their context's hold",
             first_offers_held_before);
    expect_true(sent_tags_checked != 0, "no status write start was matched to its tag");
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d errors in %0d checks", errors, checks);
    end
    $display("PASS: %0d checks", checks);
    $finish;
  end

  // Watchdog
  initial begin
    wait (cycle > TEST_CYCLES_MAX * 8);
    $fatal(1, "FAIL: simulation ran past %0d cycles", TEST_CYCLES_MAX * 8);
  end

endmodule
