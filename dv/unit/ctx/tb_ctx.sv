// Word store and context unit testbench

// Helpers take int arguments and use only their low bits
/* verilator lint_off UNUSEDSIGNAL */
module tb_ctx #(
    parameter int unsigned READERS          = 8,
    parameter int unsigned PRIORITY_READERS = (READERS > 2) ? 2 : 0,
    parameter int unsigned FREES            = 3
);
  import bth_pkg::*;

  localparam int unsigned RESET_CYCLES = RESET_CYCLES_MIN;
  localparam int unsigned ROW_SYMS = WS_ROW_SYMS;
  localparam int unsigned READ_WAIT_MAX = READERS - PRIORITY_READERS + 4;
  localparam int unsigned RSP_LATENCY = 2;

  // Context model state, one per device under test
  typedef struct {
    ctx_state_e     state[NUM_CTX];
    int             queue[NUM_CTX];
    int             tag[NUM_CTX];
    profile_t       profile[NUM_CTX];
    chk_mask_t      held[NUM_CTX];
    longint         age[NUM_CTX];
    bit             gone[NUM_CTX];
    bit             writing[NUM_CTX];
    bit             rsp_valid;
    ctx_claim_rsp_t rsp;
    bit             evt;
  } ctx_model_s;

  // Context inputs of one cycle
  typedef struct {
    bit          claim_valid;
    ctx_claim_t  claim;
    bit          tag_free_valid;
    tag_t        tag_free;
    bit          release_valid;
    ctx_t        release_ctx;
    bit          tag_free_park;
    bit          sent_valid;
    tag_t        sent_tag;
    logic [31:0] timeout;
  } ctx_stim_s;

  // Expected read response
  typedef struct {
    int           due;
    ws_row_data_t row;
    logic [7:0]   known;
  } rd_expect_s;

  // Word written and waiting for its reader
  typedef struct {
    int slot;
    int n;
  } word_s;

  logic clk;
  logic rst_n;
  int cycle;
  int errors;

  // Word store ports
  logic alloc_valid;
  logic alloc_ready;
  ws_slot_t alloc_slot;
  logic [FREES-1:0] free_valid;
  ws_slot_t [FREES-1:0] free_slot;
  logic wr_valid;
  logic wr_ready;
  ws_wr_t wr;
  logic [READERS-1:0] rd_valid;
  logic [READERS-1:0] rd_ready;
  ws_rd_req_t [READERS-1:0] rd;
  logic rd_valid_drv[READERS];
  ws_rd_req_t rd_drv[READERS];
  logic [READERS-1:0] rsp_valid;
  ws_row_data_t rsp_data;

  // Context ports, shared by both devices
  ctx_stim_s stim;
  logic claim_ready;
  logic claim_rsp_valid;
  ctx_claim_rsp_t claim_rsp;
  ctx_state_e [NUM_CTX-1:0] ctx_state;
  queue_t [NUM_CTX-1:0] ctx_owner;
  logic evt_expired;
  logic table_claim_ready;
  logic table_rsp_valid;
  ctx_claim_rsp_t table_rsp;
  ctx_state_e [NUM_CTX-1:0] table_state;
  queue_t [NUM_CTX-1:0] table_owner;
  logic table_evt_expired;

  // Word store model
  logic [7:0] mem_sym[WS_SLOTS][N_MAX];
  logic [3:0] mem_rel[WS_SLOTS][N_MAX];
  bit mem_known[WS_SLOTS][N_MAX];
  bit slot_busy[STREAM_SLOTS];
  rd_expect_s rd_expect[READERS][$];
  int read_wait[READERS];

  // Traffic bookkeeping
  word_s readable[$];
  int to_free[$];
  bit ctx_slot_used[NUM_CTX];
  int writer_slot;
  bit writer_active;
  bit writer_gaps;
  bit store_run;
  int words_written;
  int partial_words;
  int partial_symbols;
  int rows_checked;
  int full_rate_cycles;

  // Row collection of the store as the bench sees it, for the priority check
  bit row_write_seen;
  bit row_open_seen;
  int row_slot_seen;
  int priority_ahead;
  int priority_both;

  // Context bookkeeping
  ctx_model_s model_dut;
  ctx_model_s model_table;
  bit tag_live[NUM_TAGS];
  int rsp_count[result_e];
  int expiries;
  int releases;
  int parks;
  int ctx_frees;
  int held_cycles;
  int held_claims;

  bth_ctx #(
      .NUM_READERS         (READERS),
      .NUM_PRIORITY_READERS(PRIORITY_READERS),
      .NUM_FREES           (FREES)
  ) u_dut (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_alloc_valid    (alloc_valid),
      .o_alloc_ready    (alloc_ready),
      .o_alloc_slot     (alloc_slot),
      .i_free_valid     (free_valid),
      .i_free_slot      (free_slot),
      .i_wr_valid       (wr_valid),
      .o_wr_ready       (wr_ready),
      .i_wr             (wr),
      .i_rd_valid       (rd_valid),
      .o_rd_ready       (rd_ready),
      .i_rd             (rd),
      .o_rd_rsp_valid   (rsp_valid),
      .o_rd_rsp_data    (rsp_data),
      .i_claim_valid    (stim.claim_valid),
      .o_claim_ready    (claim_ready),
      .i_claim          (stim.claim),
      .o_claim_rsp_valid(claim_rsp_valid),
      .o_claim_rsp      (claim_rsp),
      .i_tag_free_valid (stim.tag_free_valid),
      .i_tag_free       (stim.tag_free),
      .i_tag_free_park  (stim.tag_free_park),
      .i_stat_sent_valid(stim.sent_valid),
      .i_stat_sent_tag  (stim.sent_tag),
      .i_release_valid  (stim.release_valid),
      .i_release_ctx    (stim.release_ctx),
      .i_timeout        (stim.timeout),
      .o_ctx_state      (ctx_state),
      .o_ctx_owner      (ctx_owner),
      .o_evt_expired    (evt_expired)
  );

  // Drive the table alone as well, to check it without the word store
  bth_ctx_table u_table (
      .i_clk            (clk),
      .i_rst_n          (rst_n),
      .i_claim_valid    (stim.claim_valid),
      .o_claim_ready    (table_claim_ready),
      .i_claim          (stim.claim),
      .o_claim_rsp_valid(table_rsp_valid),
      .o_claim_rsp      (table_rsp),
      .i_tag_free_valid (stim.tag_free_valid),
      .i_tag_free       (stim.tag_free),
      .i_tag_free_park  (stim.tag_free_park),
      .i_stat_sent_valid(stim.sent_valid),
      .i_stat_sent_tag  (stim.sent_tag),
      .i_release_valid  (stim.release_valid),
      .i_release_ctx    (stim.release_ctx),
      .i_timeout        (stim.timeout),
      .o_ctx_state      (table_state),
      .o_ctx_owner      (table_owner),
      .o_evt_expired    (table_evt_expired)
  );

  always_comb begin
    for (int r = 0; r < READERS; r++) begin
      rd_valid[r] = rd_valid_drv[r];
      rd[r] = rd_drv[r];
    end
  end

  `include "error_check.svh"

  // Context model

  function automatic void model_reset(inout ctx_model_s m);
    for (int c = 0; c < NUM_CTX; c++) begin
      m.state[c] = CTX_FREE;
      m.gone[c] = 1'b0;
      m.age[c] = 0;
      m.writing[c] = 1'b0;
    end
    m.rsp_valid = 1'b0;
    m.evt = 1'b0;
  endfunction

  // Hold a claim on a busy context once its owner's status write has started
  function automatic bit model_ready(input ctx_model_s m, input ctx_stim_s s);
    int c;
    c = int'(s.claim.ctx);
    return !(m.state[c] == CTX_BUSY && m.writing[c]);
  endfunction

  // Advance the model by one cycle of inputs
  function automatic void model_step(inout ctx_model_s m, input ctx_stim_s s);
    ctx_model_s next;
    bit leaving[NUM_CTX];
    bit fire;
    int c;
    next = m;
    fire = s.claim_valid && model_ready(m, s);
    next.rsp_valid = fire;
    next.evt = 1'b0;

    // Find parked contexts that time out or are released now
    for (int i = 0; i < NUM_CTX; i++) begin
      leaving[i] = 1'b0;
      if (m.state[i] == CTX_PARKED) begin
        if (s.timeout != 0 && m.age[i] + 1 >= longint'(s.timeout)) begin
          leaving[i] = 1'b1;
          next.evt   = 1'b1;
        end
        if (s.release_valid && s.release_ctx == ctx_t'(i)) begin
          leaving[i] = 1'b1;
        end
      end
    end

    // Decide the claim on the state it sees
    if (fire) begin
      c = int'(s.claim.ctx);
      next.rsp = '0;
      next.rsp.result = RES_CTX_NOT_FREE;
      if (s.claim.kind == CLAIM_FREE) begin
        if (m.state[c] == CTX_FREE) begin
          next.rsp.ok = 1'b1;
          next.rsp.result = RES_OK;
          next.rsp.profile = s.claim.profile;
          next.rsp.held = s.claim.profile.punct;
          next.state[c] = CTX_BUSY;
          next.queue[c] = int'(s.claim.queue_id);
          next.tag[c] = int'(s.claim.tag);
          next.profile[c] = s.claim.profile;
          next.held[c] = s.claim.profile.punct;
          next.gone[c] = 1'b0;
        end
      end else begin
        if (m.state[c] == CTX_PARKED && m.queue[c] == int'(s.claim.queue_id)) begin
          if (leaving[c]) begin
            next.rsp.result = RES_CTX_EXPIRED;
          end else if ((s.claim.mask & ~m.held[c]) != 0) begin
            next.rsp.result = RES_MALFORMED;
          end else begin
            next.rsp.ok = 1'b1;
            next.rsp.result = RES_OK;
            next.rsp.profile = m.profile[c];
            next.rsp.held = m.held[c];
            next.state[c] = CTX_BUSY;
            next.tag[c] = int'(s.claim.tag);
            next.held[c] = m.held[c] & ~s.claim.mask;
          end
        end else if (m.state[c] == CTX_FREE && m.gone[c] &&
                     m.queue[c] == int'(s.claim.queue_id)) begin
          next.rsp.result = RES_CTX_EXPIRED;
        end
      end
    end

    // Free or park busy contexts by their owner tag
    for (int i = 0; i < NUM_CTX; i++) begin
      if (m.state[i] == CTX_BUSY) begin
        if (s.tag_free_valid && m.tag[i] == int'(s.tag_free)) begin
          if (s.tag_free_park) begin
            next.state[i] = CTX_PARKED;
            next.age[i]   = 0;
          end else begin
            next.state[i] = CTX_FREE;
          end
        end
      end
      if (leaving[i]) begin
        next.state[i] = CTX_FREE;
        next.gone[i]  = 1'b1;
      end else if (m.state[i] == CTX_PARKED && next.state[i] == CTX_PARKED) begin
        next.age[i] = m.age[i] + 1;
      end
      next.writing[i] = m.state[i] == CTX_BUSY && next.state[i] == CTX_BUSY &&
          (m.writing[i] || (s.sent_valid && m.tag[i] == int'(s.sent_tag)));
    end
    m = next;
  endfunction

  // Compare one device with its model
  function automatic void model_check(string name, input ctx_model_s m, logic rsp_valid_seen,
                                      ctx_claim_rsp_t rsp_seen, ctx_state_e [NUM_CTX-1:0] state,
                                      queue_t [NUM_CTX-1:0] owner, logic evt);
    for (int c = 0; c < NUM_CTX; c++) begin
      if (state[c] != m.state[c]) begin
        fail($sformatf("%s context %0d state %0d, expected %0d", name, c, state[c], m.state[c]));
      end
      if (owner[c] != ((m.state[c] == CTX_FREE) ? queue_t'(0) : queue_t'(m.queue[c]))) begin
        fail($sformatf("%s context %0d owner %0d", name, c, owner[c]));
      end
    end
    if (rsp_valid_seen != m.rsp_valid) begin
      fail($sformatf("%s claim response valid %0b, expected %0b", name, rsp_valid_seen, m.rsp_valid
           ));
    end else if (m.rsp_valid && rsp_seen != m.rsp) begin
      fail($sformatf(
           "%s claim response ok %0b result %02x, expected ok %0b result %02x",
           name,
           rsp_seen.ok,
           rsp_seen.result,
           m.rsp.ok,
           m.rsp.result
           ));
    end
    if (evt != m.evt) begin
      fail($sformatf("%s expiry event %0b, expected %0b", name, evt, m.evt));
    end
  endfunction

  // Check both devices every cycle, then step their models
  initial
    forever begin
      @(posedge clk);
      if (!rst_n) begin
        model_reset(model_dut);
        model_reset(model_table);
        if (claim_ready || table_claim_ready) begin
          fail("claim accepted during reset");
        end
      end else begin
        model_check("bth_ctx", model_dut, claim_rsp_valid, claim_rsp, ctx_state, ctx_owner,
                    evt_expired);
        model_check("bth_ctx_table", model_table, table_rsp_valid, table_rsp, table_state,
                    table_owner, table_evt_expired);
        if (table_rsp_valid) begin
          rsp_count[table_rsp.result]++;
        end
        if (table_evt_expired) begin
          expiries++;
        end
        if (claim_ready != model_ready(
                model_dut, stim
            ) || table_claim_ready != model_ready(
                model_table, stim
            )) begin
          fail($sformatf(
               "claim ready %0b and %0b, expected %0b",
               claim_ready,
               table_claim_ready,
               model_ready(
                   model_table, stim
               )
               ));
        end
        if (stim.claim_valid && !model_ready(model_table, stim)) begin
          held_cycles++;
        end
        for (int c = 0; c < NUM_CTX; c++) begin
          if (stim.release_valid && stim.release_ctx == ctx_t'(c) &&
            model_table.state[c] == CTX_PARKED) begin
            releases++;
          end
          if (stim.tag_free_valid && stim.tag_free_park && model_table.state[c] == CTX_BUSY &&
              model_table.tag[c] == int'(stim.tag_free)) begin
            parks++;
          end
        end
        model_step(model_dut, stim);
        model_step(model_table, stim);
      end
    end

  // Context stimulus

  function automatic profile_t random_profile();
    profile_t profile;
    int check;
    check = 2 + int'($urandom % 31);
    profile = '0;
    profile.n = len_t'(check + 16 + int'($urandom % 200));
    profile.check = chk_t'(check);
    profile.first_root = sym_t'($urandom);
    profile.punct = chk_mask_t'($urandom) & chk_mask_t'((64'(1) << check) - 1);
    profile.policy = POLICY_SOFT_ON_FAIL;
    profile.erase_thresh = rel_t'($urandom);
    profile.accept = gd_t'($urandom);
    return profile;
  endfunction

  function automatic int fresh_tag();
    int start;
    start = int'($urandom % NUM_TAGS);
    for (int i = 0; i < NUM_TAGS; i++) begin
      if (!tag_live[(start+i)%NUM_TAGS]) begin
        return (start + i) % NUM_TAGS;
      end
    end
    return -1;
  endfunction

  function automatic int pick_ctx(ctx_state_e state);
    int start;
    start = int'($urandom % NUM_CTX);
    for (int i = 0; i < NUM_CTX; i++) begin
      if (model_table.state[(start+i)%NUM_CTX] == state) begin
        return (start + i) % NUM_CTX;
      end
    end
    return int'($urandom % NUM_CTX);
  endfunction

  function automatic void clear_stim();
    stim.claim_valid = 1'b0;
    stim.claim = '0;
    stim.tag_free_valid = 1'b0;
    stim.tag_free = '0;
    stim.release_valid = 1'b0;
    stim.release_ctx = '0;
    stim.tag_free_park = 1'b0;
    stim.sent_valid = 1'b0;
    stim.sent_tag = '0;
  endfunction

  // Build a claim, keeping tags unique among live jobs
  function automatic bit make_claim(claim_kind_e kind, int ctx, int queue, chk_mask_t mask);
    int tag;
    tag = fresh_tag();
    if (tag < 0) begin
      return 1'b0;
    end
    stim.claim_valid = 1'b1;
    stim.claim.kind = kind;
    stim.claim.ctx = ctx_t'(ctx);
    stim.claim.queue_id = queue_t'(queue);
    stim.claim.tag = tag_t'(tag);
    stim.claim.profile = random_profile();
    stim.claim.mask = (kind == CLAIM_RESUME) ? mask : '0;
    tag_live[tag] = 1'b1;
    return 1'b1;
  endfunction

  // Drive one cycle of context inputs and clear them after the edge, keeping a held claim
  task automatic ctx_cycle();
    bit held;
    ctx_claim_t claim;
    #1;
    held  = stim.claim_valid && !table_claim_ready;
    claim = stim.claim;
    @(negedge clk);
    clear_stim();
    if (held) begin
      stim.claim_valid = 1'b1;
      stim.claim = claim;
    end
  endtask

  // Start the status write of a job
  task automatic send_status(int tag);
    stim.sent_valid = 1'b1;
    stim.sent_tag   = tag_t'(tag);
    ctx_cycle();
  endtask

  // Offer a claim that must be held, and check it waits for the given number of cycles
  task automatic hold_claim(claim_kind_e kind, int ctx, int queue, chk_mask_t mask, int cycles,
                            output int tag);
    if (!make_claim(kind, ctx, queue, mask)) begin
      $fatal(1, "FAIL: no free tag for a directed claim");
    end
    tag = int'(stim.claim.tag);
    held_claims++;
    for (int i = 0; i < cycles; i++) begin
      ctx_cycle();
      if (!stim.claim_valid || table_rsp_valid || claim_rsp_valid) begin
        fail($sformatf("claim of context %0d not held in cycle %0d of %0d", ctx, i + 1, cycles));
      end
    end
  endtask

  // Let a held claim go ahead and check its response
  task automatic settle_claim(int ctx, logic ok, result_e result);
    if (!stim.claim_valid) begin
      fail($sformatf("claim of context %0d already gone", ctx));
    end
    ctx_cycle();
    if (stim.claim_valid || table_rsp_valid !== 1'b1 || table_rsp.ok !== ok ||
        table_rsp.result !== result) begin
      fail($sformatf(
           "held claim of context %0d: pending %0b, ok %0b result %02x, expected ok %0b result %02x",
           ctx,
           stim.claim_valid,
           table_rsp.ok,
           table_rsp.result,
           ok,
           result
           ));
    end
  endtask

  // Free the tag of a finished job
  task automatic free_tag(int tag);
    stim.tag_free_valid = 1'b1;
    stim.tag_free = tag_t'(tag);
    tag_live[tag] = 1'b0;
    ctx_cycle();
  endtask

  // Claim and check the response of the table
  task automatic claim_and_check(claim_kind_e kind, int ctx, int queue, chk_mask_t mask, logic ok,
                                 result_e result, output int tag);
    if (!make_claim(kind, ctx, queue, mask)) begin
      $fatal(1, "FAIL: no free tag for a directed claim");
    end
    tag = int'(stim.claim.tag);
    ctx_cycle();
    if (table_rsp_valid !== 1'b1 || table_rsp.ok !== ok || table_rsp.result !== result) begin
      fail($sformatf(
           "claim %s of context %0d: ok %0b result %02x, expected ok %0b result %02x",
           kind.name(),
           ctx,
           table_rsp.ok,
           table_rsp.result,
           ok,
           result
           ));
    end
  endtask

  // Park the context that the tag owns as its job ends
  task automatic park(int ctx, int tag);
    if (model_table.state[ctx] != CTX_BUSY || model_table.tag[ctx] != tag) begin
      $fatal(1, "FAIL: directed park of context %0d by a tag that does not own it", ctx);
    end
    stim.tag_free_valid = 1'b1;
    stim.tag_free = tag_t'(tag);
    stim.tag_free_park = 1'b1;
    tag_live[tag] = 1'b0;
    ctx_cycle();
  endtask

  task automatic release_ctx(int ctx);
    stim.release_valid = 1'b1;
    stim.release_ctx   = ctx_t'(ctx);
    ctx_cycle();
  endtask

  task automatic expect_state(int ctx, ctx_state_e state);
    if (table_state[ctx] != state) begin
      fail($sformatf("context %0d in state %0d, expected %0d", ctx, table_state[ctx], state));
    end
  endtask

  // Claims of every kind, expiry, release and the expiry-cycle resume
  task automatic ctx_directed();
    int tag;
    int job;
    chk_mask_t held;
    $display("tb_ctx: directed context claims");
    stim.timeout = 0;

    // Claim free, claim again, resume a busy context
    claim_and_check(CLAIM_FREE, 3, 1, '0, 1'b1, RES_OK, job);
    expect_state(3, CTX_BUSY);
    claim_and_check(CLAIM_FREE, 3, 2, '0, 1'b0, RES_CTX_NOT_FREE, tag);
    free_tag(tag);
    claim_and_check(CLAIM_RESUME, 3, 1, 32'h1, 1'b0, RES_CTX_NOT_FREE, tag);
    free_tag(tag);

    // Release of a busy context is ignored
    release_ctx(3);
    expect_state(3, CTX_BUSY);

    // Park by the owner's tag free, then resumes that must fail
    held = model_table.held[3];
    park(3, job);
    expect_state(3, CTX_PARKED);
    claim_and_check(CLAIM_RESUME, 3, 2, held, 1'b0, RES_CTX_NOT_FREE, tag);
    free_tag(tag);
    claim_and_check(CLAIM_RESUME, 3, 1, held | 32'h8000_0000, 1'b0, RES_MALFORMED, tag);
    free_tag(tag);
    claim_and_check(CLAIM_FREE, 3, 1, '0, 1'b0, RES_CTX_NOT_FREE, tag);
    free_tag(tag);
    expect_state(3, CTX_PARKED);

    // Resume with the held symbols, then resume again with the same mask
    claim_and_check(CLAIM_RESUME, 3, 1, held, 1'b1, RES_OK, job);
    expect_state(3, CTX_BUSY);
    if (table_rsp.held != held) begin
      fail("resume response does not carry the held-back mask");
    end
    park(3, job);
    if (held != '0) begin
      claim_and_check(CLAIM_RESUME, 3, 1, held, 1'b0, RES_MALFORMED, tag);
      free_tag(tag);
    end
    release_ctx(3);
    expect_state(3, CTX_FREE);
    claim_and_check(CLAIM_RESUME, 3, 1, '0, 1'b0, RES_CTX_EXPIRED, tag);
    free_tag(tag);

    // A plain tag free of the owner frees a busy context
    claim_and_check(CLAIM_FREE, 4, 2, '0, 1'b1, RES_OK, job);
    free_tag(job);
    expect_state(4, CTX_FREE);
    claim_and_check(CLAIM_RESUME, 4, 2, '0, 1'b0, RES_CTX_NOT_FREE, tag);
    free_tag(tag);

    // Resume claim in the cycle of the park sees a busy context
    claim_and_check(CLAIM_FREE, 4, 2, '0, 1'b1, RES_OK, job);
    held = model_table.held[4];
    stim.tag_free_valid = 1'b1;
    stim.tag_free = tag_t'(job);
    stim.tag_free_park = 1'b1;
    tag_live[job] = 1'b0;
    claim_and_check(CLAIM_RESUME, 4, 2, held, 1'b0, RES_CTX_NOT_FREE, tag);
    expect_state(4, CTX_PARKED);
    free_tag(tag);
    claim_and_check(CLAIM_RESUME, 4, 2, held, 1'b1, RES_OK, job);
    expect_state(4, CTX_BUSY);

    // Release and free claim in the cycle of the park are refused, the park holds
    stim.release_valid = 1'b1;
    stim.release_ctx = ctx_t'(4);
    stim.tag_free_valid = 1'b1;
    stim.tag_free = tag_t'(job);
    stim.tag_free_park = 1'b1;
    tag_live[job] = 1'b0;
    claim_and_check(CLAIM_FREE, 4, 1, '0, 1'b0, RES_CTX_NOT_FREE, tag);
    expect_state(4, CTX_PARKED);
    free_tag(tag);
    release_ctx(4);
    expect_state(4, CTX_FREE);

    // Expire after exactly the timeout, then resume late
    for (int timeout = 1; timeout <= 6; timeout++) begin
      claim_and_check(CLAIM_FREE, 5, 2, '0, 1'b1, RES_OK, job);
      stim.timeout = timeout;
      park(5, job);
      for (int i = 1; i <= timeout; i++) begin
        expect_state(5, CTX_PARKED);
        ctx_cycle();
      end
      expect_state(5, CTX_FREE);
      claim_and_check(CLAIM_RESUME, 5, 2, '0, 1'b0, RES_CTX_EXPIRED, tag);
      free_tag(tag);
    end

    // Resume in the cycle before and in the cycle of the expiry
    for (int early = 0; early < 2; early++) begin
      stim.timeout = 0;
      claim_and_check(CLAIM_FREE, 6, 3, '0, 1'b1, RES_OK, job);
      held = model_table.held[6];
      stim.timeout = 10;
      park(6, job);
      for (int i = 1; i < 10 - early; i++) begin
        ctx_cycle();
      end
      claim_and_check(CLAIM_RESUME, 6, 3, held, early != 0, early != 0 ? RES_OK : RES_CTX_EXPIRED,
                      tag);
      expect_state(6, early != 0 ? CTX_BUSY : CTX_FREE);
      free_tag(tag);
    end

    // Release in the cycle of a resume
    stim.timeout = 0;
    claim_and_check(CLAIM_FREE, 7, 0, '0, 1'b1, RES_OK, job);
    park(7, job);
    ctx_cycle();
    stim.release_valid = 1'b1;
    stim.release_ctx   = ctx_t'(7);
    claim_and_check(CLAIM_RESUME, 7, 0, '0, 1'b0, RES_CTX_EXPIRED, tag);
    free_tag(tag);

    // A new claim clears the expired mark
    claim_and_check(CLAIM_FREE, 7, 0, '0, 1'b1, RES_OK, job);
    free_tag(job);
    claim_and_check(CLAIM_RESUME, 7, 0, '0, 1'b0, RES_CTX_NOT_FREE, tag);
    free_tag(tag);

    // Release in the cycle of the expiry
    claim_and_check(CLAIM_FREE, 8, 1, '0, 1'b1, RES_OK, job);
    stim.timeout = 4;
    park(8, job);
    repeat (3) ctx_cycle();
    expect_state(8, CTX_PARKED);
    release_ctx(8);
    expect_state(8, CTX_FREE);
    stim.timeout = 0;
    claim_and_check(CLAIM_RESUME, 8, 1, '0, 1'b0, RES_CTX_EXPIRED, tag);
    free_tag(tag);
  endtask

  // Claims that meet a context whose owner's status write is in flight
  task automatic ctx_held();
    int tag;
    int job;
    chk_mask_t held;
    $display("tb_ctx: claims held behind a status write in flight");
    stim.timeout = 0;

    // A claim before the write starts is refused at once
    claim_and_check(CLAIM_FREE, 11, 2, '0, 1'b1, RES_OK, job);
    held = model_table.held[11];
    claim_and_check(CLAIM_RESUME, 11, 2, held, 1'b0, RES_CTX_NOT_FREE, tag);
    free_tag(tag);

    // RESUME while the FAILED_PARKED write waits 200 cycles for its response
    send_status(job);
    hold_claim(CLAIM_RESUME, 11, 2, held, 200, tag);
    expect_state(11, CTX_BUSY);
    park(11, job);
    expect_state(11, CTX_PARKED);
    settle_claim(11, 1'b1, RES_OK);
    expect_state(11, CTX_BUSY);
    if (table_rsp.held != held) begin
      fail("held resume response does not carry the held-back mask");
    end
    job = tag;

    // A release during the hold finds the context busy
    send_status(job);
    hold_claim(CLAIM_RESUME, 11, 2, '0, 5, tag);
    release_ctx(11);
    expect_state(11, CTX_BUSY);
    park(11, job);
    settle_claim(11, 1'b1, RES_OK);
    job = tag;

    // A failed write frees the context, and the held resume finds it free
    send_status(job);
    hold_claim(CLAIM_RESUME, 11, 2, '0, 30, tag);
    free_tag(job);
    expect_state(11, CTX_FREE);
    settle_claim(11, 1'b0, RES_CTX_NOT_FREE);
    free_tag(tag);

    // DECODE with PARK behind a success record takes the context
    claim_and_check(CLAIM_FREE, 12, 1, '0, 1'b1, RES_OK, job);
    send_status(job);
    hold_claim(CLAIM_FREE, 12, 3, '0, 40, tag);
    free_tag(job);
    settle_claim(12, 1'b1, RES_OK);
    if (table_owner[12] != queue_t'(3)) begin
      fail("held claim did not take the context for its queue");
    end
    job = tag;

    // Expiry in the first parked cycle wins over the held resume
    send_status(job);
    hold_claim(CLAIM_RESUME, 12, 3, '0, 10, tag);
    stim.timeout = 1;
    park(12, job);
    settle_claim(12, 1'b0, RES_CTX_EXPIRED);
    expect_state(12, CTX_FREE);
    stim.timeout = 0;
    free_tag(tag);

    // Only a claim on the context being written waits
    claim_and_check(CLAIM_FREE, 13, 0, '0, 1'b1, RES_OK, job);
    send_status(job);
    claim_and_check(CLAIM_FREE, 14, 0, '0, 1'b1, RES_OK, tag);
    free_tag(tag);
    free_tag(job);
    expect_state(13, CTX_FREE);
    expect_state(14, CTX_FREE);
  endtask

  // Random claims, frees, parks and releases
  task automatic ctx_random(int cycles);
    int tag;
    int ctx;
    int live[$];
    int owners[$];
    int timeouts[7] = '{0, 1, 2, 5, 17, 64, 300};
    $display("tb_ctx: random context traffic for %0d cycles", cycles);
    for (int i = 0; i < cycles; i++) begin
      if (i % 400 == 0) begin
        stim.timeout = timeouts[$urandom%7];
      end
      if (!stim.claim_valid && $urandom % 4 == 0) begin
        if ($urandom % 2 == 0) begin
          ctx = ($urandom % 10 < 7) ? pick_ctx(CTX_FREE) : int'($urandom % NUM_CTX);
          void'(make_claim(CLAIM_FREE, ctx, int'($urandom % NUM_QUEUES), '0));
        end else begin
          ctx = ($urandom % 10 < 7) ? pick_ctx(CTX_PARKED) : int'($urandom % NUM_CTX);
          case ($urandom % 6)
            0:
            void'(make_claim(
                CLAIM_RESUME, ctx, int'($urandom % NUM_QUEUES), chk_mask_t'($urandom)
            ));
            1:
            void'(make_claim(
                CLAIM_RESUME,
                ctx,
                model_table.queue[ctx],
                model_table.held[ctx] | chk_mask_t'(1 << ($urandom % 32))
            ));
            default:
            void'(make_claim(
                CLAIM_RESUME,
                ctx,
                model_table.queue[ctx],
                model_table.held[ctx] & chk_mask_t'($urandom)
            ));
          endcase
        end
      end
      live.delete();
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (tag_live[t] && !(stim.claim_valid && stim.claim.tag == tag_t'(t))) begin
          live.push_back(t);
        end
      end
      // Free a live tag, parking half of the contexts that it owns
      if ($urandom % 4 == 0 && live.size() != 0) begin
        tag = live[$urandom%live.size()];
        stim.tag_free_valid = 1'b1;
        stim.tag_free = tag_t'(tag);
        tag_live[tag] = 1'b0;
        for (int c = 0; c < NUM_CTX; c++) begin
          if (model_table.state[c] == CTX_BUSY && model_table.tag[c] == tag) begin
            stim.tag_free_park = ($urandom % 2 == 0);
          end
        end
      end
      if ($urandom % 12 == 0) begin
        stim.release_valid = 1'b1;
        stim.release_ctx = ctx_t'(($urandom % 2 == 0) ? pick_ctx(CTX_PARKED) : $urandom % NUM_CTX);
      end
      // Start the status write of a job, mostly one that owns a context
      owners.delete();
      for (int c = 0; c < NUM_CTX; c++) begin
        if (model_table.state[c] == CTX_BUSY && !model_table.writing[c]) begin
          owners.push_back(model_table.tag[c]);
        end
      end
      if ($urandom % 5 == 0 && (owners.size() != 0 || live.size() != 0)) begin
        stim.sent_valid = 1'b1;
        stim.sent_tag = tag_t'((owners.size() != 0 && $urandom % 4 != 0) ?
                               owners[$urandom%owners.size()] : $urandom % NUM_TAGS);
      end
      ctx_cycle();
    end

    // Let a held claim go ahead by ending its context's job
    while (stim.claim_valid) begin
      ctx = int'(stim.claim.ctx);
      if (model_table.state[ctx] == CTX_BUSY && tag_live[model_table.tag[ctx]]) begin
        free_tag(model_table.tag[ctx]);
      end else begin
        ctx_cycle();
      end
    end
  endtask

  // Word store model and checker

  function automatic void store_forget();
    for (int s = 0; s < WS_SLOTS; s++) begin
      for (int p = 0; p < N_MAX; p++) begin
        mem_known[s][p] = 1'b0;
      end
    end
    for (int s = 0; s < STREAM_SLOTS; s++) begin
      slot_busy[s] = 1'b0;
    end
    for (int r = 0; r < READERS; r++) begin
      rd_expect[r].delete();
      read_wait[r] = 0;
    end
  endfunction

  function automatic int lowest_free_slot();
    for (int s = 0; s < STREAM_SLOTS; s++) begin
      if (!slot_busy[s]) begin
        return s;
      end
    end
    return -1;
  endfunction

  // Check allocation, reads and writes at every edge
  initial
    forever begin
      rd_expect_s expect_row;
      int slot;
      int base;
      @(posedge clk);
      cycle++;
      if (!rst_n) begin
        if (alloc_ready || wr_ready || rd_ready != '0) begin
          fail("word store accepted a transfer during reset");
        end
        store_forget();
        row_write_seen = 1'b0;
        row_open_seen  = 1'b0;
        row_slot_seen  = -1;
      end else begin
        if (alloc_ready != (lowest_free_slot() >= 0)) begin
          fail("alloc ready does not match the free slots");
        end
        if (alloc_valid && alloc_ready) begin
          if (int'(alloc_slot) != lowest_free_slot()) begin
            fail($sformatf("allocated slot %0d, expected %0d", alloc_slot, lowest_free_slot()));
          end else begin
            slot_busy[int'(alloc_slot)] = 1'b1;
          end
        end
        for (int f = 0; f < FREES; f++) begin
          if (free_valid[f] && int'(free_slot[f]) < STREAM_SLOTS) begin
            slot_busy[int'(free_slot[f])] = 1'b0;
          end
        end
        if (!wr_ready) begin
          fail("write not ready");
        end

        // A priority reader waits only for a row write, for a row of its slot still being
        // collected, or for a priority reader of lower index. A shared reader counts only the
        // cycles that another shared reader takes.
        begin
          bit priority_granted;
          bit shared_waiting;
          int priority_valid;
          priority_granted = 1'b0;
          shared_waiting   = 1'b0;
          priority_valid   = 0;
          for (int r = 0; r < READERS; r++) begin
            if (r < int'(PRIORITY_READERS)) begin
              if (rd_valid[r]) begin
                priority_valid++;
              end
              if (rd_valid[r] && !rd_ready[r] && !row_write_seen &&
                  !(row_open_seen && int'(rd[r].slot) == row_slot_seen) && !priority_granted) begin
                fail($sformatf("priority reader %0d kept waiting", r));
              end
              priority_granted = priority_granted || (rd_valid[r] && rd_ready[r]);
            end else begin
              shared_waiting = shared_waiting || rd_valid[r];
            end
          end
          if (priority_granted && shared_waiting) begin
            priority_ahead++;
          end
          if (priority_valid > 1) begin
            priority_both++;
          end

          // Take the row as it stands before this cycle's write
          for (int r = 0; r < READERS; r++) begin
            if (rd_valid[r] && rd_ready[r]) begin
              slot = int'(rd[r].slot);
              base = int'(rd[r].row) * ROW_SYMS;
              expect_row.due = cycle + RSP_LATENCY;
              for (int lane = 0; lane < ROW_SYMS; lane++) begin
                expect_row.row.sym[lane] = mem_sym[slot][base+lane];
                expect_row.row.rel[lane] = mem_rel[slot][base+lane];
                expect_row.known[lane]   = mem_known[slot][base+lane];
              end
              rd_expect[r].push_back(expect_row);
              read_wait[r] = 0;
            end else if (!rd_valid[r] || (writer_active && int'(rd[r].slot) == writer_slot)) begin
              read_wait[r] = 0;
            end else if (!priority_granted && !row_write_seen) begin
              read_wait[r]++;
              if (read_wait[r] > READ_WAIT_MAX) begin
                fail($sformatf("reader %0d waited %0d cycles", r, read_wait[r]));
              end
            end
          end
        end

        // Follow the row buffer of the store
        row_write_seen = wr_valid && wr_ready && wr.row_last;
        if (wr_valid && wr_ready) begin
          row_open_seen = !wr.row_last;
          row_slot_seen = int'(wr.slot);
        end

        // Apply the write, zeroing the rest of a short last row of a full word
        if (wr_valid && wr_ready) begin
          slot = int'(wr.slot);
          mem_sym[slot][wr.pos] = wr.sym;
          mem_rel[slot][wr.pos] = wr.rel;
          mem_known[slot][wr.pos] = 1'b1;
          if (wr.partial) begin
            partial_symbols++;
          end
          if (wr.last && !wr.partial) begin
            for (int p = int'(wr.pos) + 1; p % ROW_SYMS != 0; p++) begin
              mem_sym[slot][p]   = '0;
              mem_rel[slot][p]   = '0;
              mem_known[slot][p] = 1'b1;
            end
          end
        end

        // Compare responses with the rows taken at acceptance
        for (int r = 0; r < READERS; r++) begin
          if (rsp_valid[r]) begin
            if (rd_expect[r].size() == 0) begin
              fail($sformatf("reader %0d response with no read", r));
            end else begin
              expect_row = rd_expect[r].pop_front();
              if (expect_row.due != cycle) begin
                fail($sformatf(
                     "reader %0d response after %0d cycles", r, cycle - expect_row.due + RSP_LATENCY
                     ));
              end
              for (int lane = 0; lane < ROW_SYMS; lane++) begin
                if (expect_row.known[lane] && (rsp_data.sym[lane] != expect_row.row.sym[lane] ||
                                             rsp_data.rel[lane] != expect_row.row.rel[lane])) begin
                  fail($sformatf(
                       "reader %0d lane %0d read %02x/%0x, expected %02x/%0x",
                       r,
                       lane,
                       rsp_data.sym[lane],
                       rsp_data.rel[lane],
                       expect_row.row.sym[lane],
                       expect_row.row.rel[lane]
                       ));
                end
              end
              rows_checked++;
            end
          end
        end
        if (writer_active && !writer_gaps) begin
          full_rate_cycles++;
        end
      end
    end

  // Word store traffic

  // Offer one symbol write, after a random gap when asked
  task automatic offer_write(int slot, int pos, bit last, bit row_last, bit partial, bit gaps);
    if (gaps && $urandom % 5 == 0) begin
      wr_valid = 1'b0;
      repeat (1 + $urandom % 12) @(negedge clk);
    end
    wr_valid = 1'b1;
    wr.slot = ws_slot_t'(slot);
    wr.pos = pos_t'(pos);
    wr.last = last;
    wr.row_last = row_last;
    wr.partial = partial;
    wr.sym = sym_t'($urandom);
    wr.rel = rel_t'($urandom);
    @(posedge clk);
  endtask

  // Write the new symbols of a RESUME over some check positions of a context word, leaving
  // every other lane of their rows as it was
  task automatic write_partial(int slot, int n, bit gaps);
    int check;
    int positions[$];
    check = 2 + int'($urandom % 31);
    if (check > n - 1) begin
      check = n - 1;
    end
    for (int i = 0; i < check; i++) begin
      if ($urandom % 3 == 0) begin
        positions.push_back(n - check + i);
      end
    end
    if (positions.size() == 0) begin
      positions.push_back(n - 1 - int'($urandom % check));
    end
    foreach (positions[j]) begin
      offer_write(slot, positions[j], j == positions.size() - 1,
                  (j == positions.size() - 1) ||
                      (positions[j+1] / ROW_SYMS != positions[j] / ROW_SYMS),
                  1'b1, gaps);
      if (j == positions.size() - 1) begin
        readable.push_back('{slot: slot, n: n});
        writer_active = 1'b0;
      end
      @(negedge clk);
      wr_valid = 1'b0;
    end
    partial_words++;
  endtask

  // Write one word to a stream slot or a context slot, and sometimes a RESUME over it
  task automatic write_word(int n, bit to_context, bit gaps);
    bit resume;
    int slot;
    int ctx;
    if (to_context) begin
      ctx = int'($urandom % NUM_CTX);
      while (ctx_slot_used[ctx]) begin
        @(negedge clk);
        ctx = int'($urandom % NUM_CTX);
      end
      ctx_slot_used[ctx] = 1'b1;
      slot = STREAM_SLOTS + ctx;
    end else begin
      alloc_valid = 1'b1;
      do begin
        @(posedge clk);
      end while (!alloc_ready);
      slot = int'(alloc_slot);
      @(negedge clk);
      alloc_valid = 1'b0;
    end
    writer_slot   = slot;
    writer_active = 1'b1;
    writer_gaps   = gaps;
    resume = to_context && ($urandom % 2 == 0);
    for (int pos = 0; pos < n; pos++) begin
      offer_write(slot, pos, pos == n - 1, (pos == n - 1) || (pos % ROW_SYMS == ROW_SYMS - 1), 1'b0,
                  gaps);
      if (pos == n - 1 && !resume) begin
        readable.push_back('{slot: slot, n: n});
        writer_active = 1'b0;
      end
      @(negedge clk);
      wr_valid = 1'b0;
    end
    if (resume) begin
      write_partial(slot, n, gaps);
    end
    words_written++;
  endtask

  // Read every row of a word, back to back
  task automatic read_rows(int r, int slot, int rows);
    for (int row = 0; row < rows; row++) begin
      rd_valid_drv[r] = 1'b1;
      rd_drv[r].slot  = ws_slot_t'(slot);
      rd_drv[r].row   = ws_row_t'(row);
      do begin
        @(posedge clk);
      end while (!rd_ready[r]);
      @(negedge clk);
      rd_valid_drv[r] = 1'b0;
    end
  endtask

  // Take written words, read them, and hand stream slots back
  task automatic reader(int r);
    word_s word;
    while (store_run || readable.size() != 0) begin
      if (readable.size() == 0) begin
        @(negedge clk);

        // Peek at a context slot that is still being written
        if (writer_active && writer_slot >= STREAM_SLOTS && $urandom % 4 == 0) begin
          read_rows(r, writer_slot, 1 + int'($urandom % 4));
        end
      end else begin
        word = readable.pop_front();
        read_rows(r, word.slot, (word.n + ROW_SYMS - 1) / ROW_SYMS);
        while (rd_expect[r].size() != 0) begin
          @(negedge clk);
        end
        // Free half of the context slots as well, which the store must ignore
        if (word.slot < STREAM_SLOTS || $urandom % 2 == 0) begin
          to_free.push_back(word.slot);
        end else begin
          ctx_slot_used[word.slot-STREAM_SLOTS] = 1'b0;
        end
      end
    end
  endtask

  // Return freed slots on a random choice of ports, up to one per port and cycle
  initial
    forever begin
      @(negedge clk);
      for (int f = 0; f < FREES; f++) begin
        if (to_free.size() != 0 && (f == 0 || $urandom % 2 == 0)) begin
          free_valid[f] = 1'b1;
          free_slot[f]  = ws_slot_t'(to_free.pop_front());
          if (int'(free_slot[f]) >= STREAM_SLOTS) begin
            ctx_slot_used[int'(free_slot[f])-STREAM_SLOTS] = 1'b0;
            ctx_frees++;
          end
        end else begin
          free_valid[f] = 1'b0;
        end
      end
    end

  // Run a writer and every reader until the writer is done
  task automatic store_traffic(int words, bit gaps, bit short_words);
    int n;
    store_run = 1'b1;
    fork
      begin
        for (int w = 0; w < words; w++) begin
          n = short_words ? 16 + int'($urandom % 24) : 16 + int'($urandom % 241);
          if ($urandom % 8 == 0) begin
            n = N_MAX;
          end
          write_word(n, $urandom % 4 == 0, gaps);
        end
        store_run = 1'b0;
      end
    join_none
    for (int r = 0; r < READERS; r++) begin
      fork
        automatic int reader_index = r;
        reader(reader_index);
      join_none
    end
    wait fork;
    while (to_free.size() != 0 || free_valid != '0) begin
      @(negedge clk);
    end
  endtask

  // Write words of known lengths and read each right after its last symbol
  task automatic store_directed();
    int lengths[8] = '{256, 255, 16, 17, 100, 24, 63, 129};
    word_s word;
    int slot;
    $display("tb_ctx: directed word store writes and reads");
    for (int i = 0; i < 8; i++) begin
      write_word(lengths[i], i % 3 == 1, 1'b0);
      word = readable.pop_front();
      read_rows(0, word.slot, (word.n + ROW_SYMS - 1) / ROW_SYMS);
      while (rd_expect[0].size() != 0) begin
        @(negedge clk);
      end
      if (word.slot < STREAM_SLOTS) begin
        to_free.push_back(word.slot);
      end else begin
        ctx_slot_used[word.slot-STREAM_SLOTS] = 1'b0;
      end
    end
    while (to_free.size() != 0 || free_valid != '0) begin
      @(negedge clk);
    end

    // Free a context slot beside a stream slot, then read the context word again
    write_word(40, 1'b1, 1'b0);
    word = readable.pop_front();
    alloc_valid = 1'b1;
    @(posedge clk);
    slot = int'(alloc_slot);
    if (!alloc_ready || slot != 0) begin
      fail($sformatf("allocation beside a context word got slot %0d", slot));
    end
    @(negedge clk);
    alloc_valid = 1'b0;
    to_free.push_back(word.slot);
    to_free.push_back(slot);
    while (to_free.size() != 0 || free_valid != '0) begin
      @(negedge clk);
    end
    read_rows(0, word.slot, (word.n + ROW_SYMS - 1) / ROW_SYMS);
    while (rd_expect[0].size() != 0) begin
      @(negedge clk);
    end
    to_free.push_back(word.slot);
    while (to_free.size() != 0 || free_valid != '0) begin
      @(negedge clk);
    end

    // Allocate every stream slot, then free one in the middle
    for (int s = 0; s < STREAM_SLOTS; s++) begin
      alloc_valid = 1'b1;
      @(posedge clk);
      if (!alloc_ready || int'(alloc_slot) != s) begin
        fail($sformatf("allocation %0d got slot %0d", s, alloc_slot));
      end
      @(negedge clk);
    end
    @(posedge clk);
    if (alloc_ready) begin
      fail("alloc ready with every slot taken");
    end
    @(negedge clk);
    alloc_valid = 1'b0;
    to_free.push_back(5);
    repeat (2) @(negedge clk);
    alloc_valid = 1'b1;
    @(posedge clk);
    if (!alloc_ready || alloc_slot != 5) begin
      fail("freed slot 5 not granted again");
    end
    @(negedge clk);
    alloc_valid = 1'b0;
    for (int s = 0; s < STREAM_SLOTS; s++) begin
      to_free.push_back(s);
    end
    while (to_free.size() != 0 || free_valid != '0) begin
      @(negedge clk);
    end
  endtask

  // Reset with contexts in every state and slots in use
  task automatic reset_under_traffic();
    int tag;
    int job;
    $display("tb_ctx: reset with contexts free, busy and parked");
    stim.timeout = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (tag_live[t]) begin
        free_tag(t);
      end
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      release_ctx(c);
    end
    claim_and_check(CLAIM_FREE, 10, 3, '0, 1'b1, RES_OK, job);
    park(10, job);
    stim.timeout = 1;
    ctx_cycle();
    stim.timeout = 0;
    claim_and_check(CLAIM_FREE, 1, 0, '0, 1'b1, RES_OK, tag);
    claim_and_check(CLAIM_FREE, 2, 1, '0, 1'b1, RES_OK, job);
    park(2, job);
    claim_and_check(CLAIM_FREE, 9, 3, '0, 1'b1, RES_OK, job);
    park(9, job);
    expect_state(1, CTX_BUSY);
    expect_state(2, CTX_PARKED);
    expect_state(9, CTX_PARKED);
    expect_state(10, CTX_FREE);

    // Leave three slots allocated and a row half written
    alloc_valid = 1'b1;
    repeat (3) @(negedge clk);
    alloc_valid = 1'b0;
    wr_valid = 1'b1;
    wr.slot = '0;
    wr.pos = '0;
    wr.last = 1'b0;
    wr.row_last = 1'b0;
    wr.partial = 1'b0;
    @(negedge clk);

    rst_n = 1'b0;
    wr_valid = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_live[t] = 1'b0;
    end
    rst_n = 1'b1;

    // Claim and allocate in the first cycle after reset
    alloc_valid = 1'b1;
    claim_and_check(CLAIM_RESUME, 2, 1, '0, 1'b0, RES_CTX_NOT_FREE, tag);
    alloc_valid = 1'b0;
    for (int c = 0; c < NUM_CTX; c++) begin
      expect_state(c, CTX_FREE);
    end
    free_tag(tag);
    claim_and_check(CLAIM_RESUME, 10, 3, '0, 1'b0, RES_CTX_NOT_FREE, tag);
    free_tag(tag);
    claim_and_check(CLAIM_FREE, 1, 0, '0, 1'b1, RES_OK, tag);
    free_tag(tag);
    to_free.push_back(0);
    while (to_free.size() != 0 || free_valid != '0) begin
      @(negedge clk);
    end
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    words_written = 0;
    partial_words = 0;
    partial_symbols = 0;
    rows_checked = 0;
    full_rate_cycles = 0;
    priority_ahead = 0;
    priority_both = 0;
    row_write_seen = 1'b0;
    row_open_seen = 1'b0;
    row_slot_seen = -1;
    expiries = 0;
    releases = 0;
    parks = 0;
    ctx_frees = 0;
    held_claims = 0;
    held_cycles = 0;
    store_run = 1'b0;
    writer_gaps = 1'b0;
    rst_n = 1'b0;
    alloc_valid = 1'b0;
    free_valid = '0;
    wr_valid = 1'b0;
    wr = '0;
    for (int r = 0; r < READERS; r++) begin
      rd_valid_drv[r] = 1'b0;
      rd_drv[r] = '0;
    end
    clear_stim();
    stim.timeout = 0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      tag_live[t] = 1'b0;
    end
    for (int c = 0; c < NUM_CTX; c++) begin
      ctx_slot_used[c] = 1'b0;
    end
    writer_active = 1'b0;
    writer_slot   = -1;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
    $display("tb_ctx: %0d readers, the first %0d served first", READERS, PRIORITY_READERS);

    store_directed();
    $display("tb_ctx: word store at full rate");
    store_traffic(60, 1'b0, 1'b0);
    $display("tb_ctx: word store with gaps and short words");
    store_traffic(120, 1'b1, 1'b1);
    $display("tb_ctx: %0d words written, %0d rows checked", words_written, rows_checked);

    ctx_directed();
    ctx_held();
    fork
      ctx_random(30000);
      store_traffic(40, 1'b1, 1'b0);
    join
    reset_under_traffic();
    ctx_random(10000);
    repeat (4) @(negedge clk);

    $display("tb_ctx: %0d words, %0d rows, %0d full-rate cycles", words_written, rows_checked,
             full_rate_cycles);
    $display(
        "tb_ctx: %0d cycles with a priority read granted while a shared reader waits, %0d with two priority readers",
        priority_ahead, priority_both);
    $display("tb_ctx: %0d partial writes of %0d symbols over context words", partial_words,
             partial_symbols);
    $display("tb_ctx: responses OK %0d, NOT_FREE %0d, EXPIRED %0d, MALFORMED %0d",
             rsp_count[RES_OK], rsp_count[RES_CTX_NOT_FREE], rsp_count[RES_CTX_EXPIRED],
             rsp_count[RES_MALFORMED]);
    $display("tb_ctx: %0d parks, %0d expiries, %0d releases, %0d context slot frees", parks,
             expiries, releases, ctx_frees);
    $display("tb_ctx: %0d directed held claims, %0d cycles with a claim held", held_claims,
             held_cycles);
    if (rows_checked == 0 || full_rate_cycles == 0 || rsp_count[RES_OK] == 0 ||
        rsp_count[RES_CTX_NOT_FREE] == 0 || rsp_count[RES_CTX_EXPIRED] == 0 ||
        rsp_count[RES_MALFORMED] == 0 || parks == 0 || expiries == 0 || releases == 0 || ctx_frees == 0 ||
        partial_words == 0 || held_claims == 0 || held_cycles <= 300 ||
        (PRIORITY_READERS > 0 && priority_ahead == 0) || (PRIORITY_READERS > 1 && priority_both == 0)) begin
      fail("a test category did not run");
    end
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS: tb_ctx");
    $finish;
  end

`ifndef BTH_GATE_LEVEL
  // Context events of one context in one cycle. These covers look into the RTL of u_dut, so a
  // build on a netlist leaves them out.
  logic [NUM_CTX-1:0] resume_hit;

  assign resume_hit = u_dut.u_table.claim_hit & {NUM_CTX{u_dut.u_table.claim_resume}};

  cov_resume_expiry_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) |(resume_hit & u_dut.u_table.expire));

  cov_resume_release_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n) |(resume_hit & u_dut.u_table.release_hit));

  cov_release_expiry_same_cycle :
  cover property (@(posedge clk) disable iff (!rst_n)
      |(u_dut.u_table.release_hit & u_dut.u_table.expire));
`endif

endmodule
/* verilator lint_on UNUSEDSIGNAL */
