// Job pick, descriptor check, context claim and issue

module bth_cmdq_check
  import bth_pkg::*;
  import bth_cmdq_pkg::*;
#(
    parameter  int unsigned QUEUE_COUNT = NUM_QUEUES,
    parameter  int unsigned TAG_COUNT   = NUM_TAGS,
    parameter  int unsigned TAG_LIMIT   = TAGS_PER_QUEUE_MAX,
    localparam int unsigned TAG_COUNT_W = $clog2(TAG_LIMIT + 1)
) (
    input  logic                                               i_clk,
    input  logic                                               i_rst_n,
    input  logic           [ QUEUE_COUNT-1:0]                  i_head_valid,
    input  pf_desc_t       [ QUEUE_COUNT-1:0]                  i_head,
    output logic           [ QUEUE_COUNT-1:0]                  o_pop,
    input  logic           [   TAG_COUNT-1:0]                  i_tag_free,
    input  logic           [ QUEUE_COUNT-1:0][TAG_COUNT_W-1:0] i_queue_tags,
    input  logic           [ QUEUE_COUNT-1:0]                  i_stop,
    input  profile_t       [NUM_PROFILES-1:0]                  i_profile,
    input  logic           [NUM_PROFILES-1:0]                  i_profile_valid,
    output logic                                               o_alloc_valid,
    output tag_t                                               o_alloc_tag,
    output queue_t                                             o_alloc_queue,
    output logic           [            15:0]                  o_alloc_user_tag,
    output ctx_t                                               o_alloc_ctx,
    output logic                                               o_done_valid,
    output tag_t                                               o_done_tag,
    output outcome_t                                           o_done_outcome,
    output logic                                               o_job_valid,
    input  logic                                               i_job_ready,
    output job_t                                               o_job,
    output logic                                               o_ctx_claim_valid,
    input  logic                                               i_ctx_claim_ready,
    output ctx_claim_t                                         o_ctx_claim,
    input  logic                                               i_ctx_claim_rsp_valid,
    input  ctx_claim_rsp_t                                     i_ctx_claim_rsp,
    input  logic                                               i_stat_sent_valid,
    input  tag_t                                               i_stat_sent_tag,
    input  logic                                               i_tag_freed_valid,
    input  tag_t                                               i_tag_freed,
    output logic                                               o_idle
);

  typedef enum logic [2:0] {
    STAGE_IDLE,
    STAGE_CHECK,
    STAGE_CLAIM,
    STAGE_WAIT,
    STAGE_ISSUE
  } stage_e;

  stage_e state_r;
  stage_e state_nxt;
  queue_t queue_r;
  tag_t tag_r;
  // USER_TAG is taken from the head at the pick and is not used here
  /* verilator lint_off UNUSEDSIGNAL */
  pf_desc_t desc_r;
  /* verilator lint_on UNUSEDSIGNAL */
  job_t job_r;
  job_t job_nxt;

  logic [QUEUE_COUNT-1:0] eligible;
  logic [QUEUE_COUNT-1:0] retry_ready;
  logic [QUEUE_COUNT-1:0] candidate;
  logic tag_available;
  tag_t free_tag;
  queue_t pick_queue;
  logic pick;
  logic pick_retry;
  logic pick_fresh;
  pf_desc_t pick_desc;

  // Claims set aside while their context is held, at most one per queue
  logic [QUEUE_COUNT-1:0] retry_valid_r;
  logic [QUEUE_COUNT-1:0] retry_valid_nxt;
  job_t [QUEUE_COUNT-1:0] retry_job_r;
  logic set_aside;
  logic claim_offered_r;
  logic [NUM_CTX-1:0] ctx_held;
  logic [NUM_CTX-1:0] ctx_hold_ends;
  logic claim_grant;

  profile_t profile;
  logic profile_ok;
  logic is_encode;
  logic is_release;
  logic is_decode;
  logic is_resume;
  logic uses_ctx;
  logic reserved_set;
  chk_mask_t below_check;
  logic mask_beyond;
  malformed_e fault;
  logic needs_claim;

  // Pick the highest-priority queue with a descriptor and a tag
  always_comb begin
    tag_available = 1'b0;
    free_tag = '0;
    for (int t = TAG_COUNT - 1; t >= 0; t--) begin
      if (i_tag_free[t]) begin
        tag_available = 1'b1;
        free_tag = tag_t'(t);
      end
    end

    for (int q = 0; q < QUEUE_COUNT; q++) begin
      eligible[q] = i_head_valid[q] && (i_queue_tags[q] < TAG_COUNT_W'(TAG_LIMIT));
    end

    // Let a queue's set-aside claim go first, as the oldest of its queue, once its hold ends
    for (int q = 0; q < QUEUE_COUNT; q++) begin
      retry_ready[q] = retry_valid_r[q]
          && (!ctx_held[retry_job_r[q].ctx] || ctx_hold_ends[retry_job_r[q].ctx]);
      candidate[q] = retry_ready[q] || (!retry_valid_r[q] && eligible[q] && tag_available);
    end

    pick_queue = '0;
    for (int q = QUEUE_COUNT - 1; q >= 0; q--) begin
      if (candidate[q]) begin
        pick_queue = queue_t'(q);
      end
    end
  end

  logic pick_uses_ctx;

  assign pick = (state_r == STAGE_IDLE) && (candidate != '0);
  assign pick_retry = pick && retry_valid_r[pick_queue];
  assign pick_fresh = pick && !retry_valid_r[pick_queue];
  assign pick_desc = i_head[pick_queue];

  always_comb begin
    o_pop = '0;
    o_pop[pick_queue] = pick_fresh;
  end

  // Record the tag owner at the pick
  assign o_alloc_valid = pick_fresh;
  assign o_alloc_tag = free_tag;
  assign o_alloc_queue = pick_queue;
  assign o_alloc_user_tag = pick_desc.read_err ? '0 : pick_desc.word0.user_tag;
  assign pick_uses_ctx = (pick_desc.word0.op == OP_RESUME)
      || ((pick_desc.word0.op == OP_DECODE) && pick_desc.word0.park);
  assign o_alloc_ctx = (pick_desc.read_err || !pick_uses_ctx) ? '0 : pick_desc.word0.ctx;

  // Check the staged descriptor, the first failing check wins
  assign profile = i_profile[desc_r.word0.profile];
  assign profile_ok = i_profile_valid[desc_r.word0.profile];
  assign is_encode = (desc_r.word0.op == OP_ENCODE);
  assign is_release = (desc_r.word0.op == OP_RELEASE);
  assign is_decode = (desc_r.word0.op == OP_DECODE);
  assign is_resume = (desc_r.word0.op == OP_RESUME);
  assign uses_ctx = (is_decode && desc_r.word0.park) || is_resume;
  assign needs_claim = uses_ctx;

  always_comb begin
    for (int i = 0; i < CHK_MAX; i++) begin
      below_check[i] = (chk_t'(i) < profile.check);
    end
  end

  assign reserved_set = (desc_r.word0.reserved != '0)
      || (desc_r.word0.park && !is_decode)
      || (!uses_ctx && (desc_r.word0.ctx != '0))
      || ((is_encode || is_decode) && (desc_r.word0.mask != '0))
      || ((is_encode || is_release) && ((desc_r.rel != '0) || desc_r.rel_high));

  // Reject a RESUME's mask bits at or above CHK_MAX here, because the job keeps only CHK_MAX
  // of them. They exist only in the reduced build, so at full size this never fires.
  assign mask_beyond = (desc_r.word0.mask >> CHK_MAX) != '0;

  always_comb begin
    if (!(is_encode || is_release || is_decode || is_resume)) begin
      fault = MAL_OPCODE;
    end else if (reserved_set) begin
      fault = MAL_RESERVED;
    end else if (!profile_ok) begin
      fault = MAL_PROFILE;
    end else if (desc_r.src_high || desc_r.rel_high || desc_r.dst_high) begin
      fault = MAL_ADDRESS;
    end else if ((is_release || is_resume) && (desc_r.word0.mask == '0)) begin
      fault = MAL_MASK_EMPTY;
    end else if (is_release
        && (((desc_r.word0.mask & ~desc_mask_t'(profile.punct)) != '0)
        || ((desc_r.word0.mask & ~desc_mask_t'(below_check)) != '0))) begin
      fault = MAL_MASK_NOT_HELD;
    end else begin
      fault = (is_resume && mask_beyond) ? MAL_RESUME_MASK : MAL_NONE;
    end
  end

  // Step the stage and complete what is never issued
  always_comb begin
    state_nxt = state_r;
    job_nxt = job_r;
    o_done_valid = 1'b0;
    o_done_outcome = outcome_of(RES_ABORTED, MAL_NONE);

    case (state_r)
      STAGE_IDLE: begin
        if (pick_retry) begin
          job_nxt   = retry_job_r[pick_queue];
          state_nxt = STAGE_CLAIM;
        end else if (pick) begin
          state_nxt = STAGE_CHECK;
        end
      end

      STAGE_CHECK: begin
        if (desc_r.read_err) begin
          o_done_valid = 1'b1;
          o_done_outcome = outcome_of(RES_DESC_READ_ERR, MAL_NONE);
          state_nxt = STAGE_IDLE;
        end else if (fault != MAL_NONE) begin
          o_done_valid = 1'b1;
          o_done_outcome = outcome_of(RES_MALFORMED, fault);
          state_nxt = STAGE_IDLE;
        end else if (i_stop[queue_r]) begin
          o_done_valid = 1'b1;
          state_nxt = STAGE_IDLE;
        end else begin
          job_nxt.tag = tag_r;
          job_nxt.queue_id = queue_r;
          job_nxt.op = op_e'(desc_r.word0.op);
          job_nxt.profile = profile;
          job_nxt.park = desc_r.word0.park;
          job_nxt.ctx = desc_r.word0.ctx;
          job_nxt.mask = chk_mask_t'(desc_r.word0.mask);
          job_nxt.src = desc_r.src;
          job_nxt.rel = desc_r.rel;
          job_nxt.dst = desc_r.dst;
          state_nxt = needs_claim ? STAGE_CLAIM : STAGE_ISSUE;
        end
      end

      STAGE_CLAIM: begin
        if (i_ctx_claim_ready) begin
          state_nxt = STAGE_WAIT;
        end
        // Set a claim on a held context aside, so that the other queues go on meanwhile
        if (set_aside) begin
          state_nxt = STAGE_IDLE;
        end
      end

      STAGE_WAIT: begin
        if (i_ctx_claim_rsp_valid) begin
          if (!i_ctx_claim_rsp.ok) begin
            o_done_valid = 1'b1;
            o_done_outcome.result = i_ctx_claim_rsp.result;
            if ((job_r.op == OP_RESUME) && (i_ctx_claim_rsp.result == RES_MALFORMED)) begin
              o_done_outcome.detail = MAL_RESUME_MASK;
            end
            state_nxt = STAGE_IDLE;
          end else if (i_stop[queue_r]) begin
            // A claimed context is released by the tag free after the status write
            o_done_valid = 1'b1;
            state_nxt = STAGE_IDLE;
          end else begin
            // Run a RESUME with the context's profile, holding back what this job leaves out
            if (job_r.op == OP_RESUME) begin
              job_nxt.profile = i_ctx_claim_rsp.profile;
              job_nxt.profile.punct = i_ctx_claim_rsp.held & ~job_r.mask;
            end
            state_nxt = STAGE_ISSUE;
          end
        end
      end

      STAGE_ISSUE: begin
        if (i_job_ready) begin
          state_nxt = STAGE_IDLE;
        end
      end

      default: begin
        state_nxt = STAGE_IDLE;
      end
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= STAGE_IDLE;
      queue_r <= '0;
      tag_r <= '0;
      claim_offered_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      if (pick) begin
        queue_r <= pick_queue;
        tag_r   <= pick_retry ? retry_job_r[pick_queue].tag : free_tag;
      end
      claim_offered_r <= o_ctx_claim_valid && !i_ctx_claim_ready;
    end
  end

  // Keep the set-aside claims until their retry
  always_comb begin
    retry_valid_nxt = retry_valid_r;
    if (pick_retry) begin
      retry_valid_nxt[pick_queue] = 1'b0;
    end
    if (set_aside) begin
      retry_valid_nxt[queue_r] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retry_valid_r <= '0;
    end else begin
      retry_valid_r <= retry_valid_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (set_aside) begin
      retry_job_r[queue_r] <= job_r;
    end
  end

  // Stage payload
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_r <= '0;
    end else begin
      job_r <= job_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (pick_fresh) begin
      desc_r <= pick_desc;
    end
  end

  assign o_done_tag = tag_r;
  assign o_job_valid = (state_r == STAGE_ISSUE);
  assign o_job = job_r;

  // Claim a context for DECODE with PARK and for RESUME. Once offered, a claim stays offered
  // until taken, whatever the copy of the hold says.
  assign set_aside = (state_r == STAGE_CLAIM) && !claim_offered_r && ctx_held[job_r.ctx];
  assign o_ctx_claim_valid = (state_r == STAGE_CLAIM) && !set_aside;
  assign o_ctx_claim.kind = (job_r.op == OP_RESUME) ? CLAIM_RESUME : CLAIM_FREE;
  assign o_ctx_claim.ctx = job_r.ctx;
  assign o_ctx_claim.queue_id = job_r.queue_id;
  assign o_ctx_claim.tag = job_r.tag;
  assign o_ctx_claim.profile = job_r.profile;
  assign o_ctx_claim.mask = job_r.mask;

  // Follow the contexts this unit has claimed until their owners' tag frees
  assign claim_grant = (state_r == STAGE_WAIT) && i_ctx_claim_rsp_valid && i_ctx_claim_rsp.ok;

  bth_cmdq_hold u_hold (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grant_valid    (claim_grant),
      .i_grant_ctx      (job_r.ctx),
      .i_grant_tag      (job_r.tag),
      .i_stat_sent_valid(i_stat_sent_valid),
      .i_stat_sent_tag  (i_stat_sent_tag),
      .i_tag_free_valid (i_tag_freed_valid),
      .i_tag_free       (i_tag_freed),
      .o_held           (ctx_held),
      .o_hold_ends      (ctx_hold_ends)
  );

  assign o_idle = (state_r == STAGE_IDLE) && (retry_valid_r == '0);

`ifndef SYNTHESIS
  property p_job_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_job_valid && !i_job_ready |=> o_job_valid;
  endproperty
  a_job_held :
  assert property (p_job_held);

  property p_job_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_job_valid && !i_job_ready) |=> $stable(
        o_job
    );
  endproperty
  a_job_stable :
  assert property (p_job_stable);

  property p_claim_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_ctx_claim_valid && !i_ctx_claim_ready |=> o_ctx_claim_valid;
  endproperty
  a_claim_held :
  assert property (p_claim_held);

  property p_claim_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_ctx_claim_valid && !i_ctx_claim_ready) |=> $stable(
        o_ctx_claim
    );
  endproperty
  a_claim_stable :
  assert property (p_claim_stable);

  property p_claim_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_ctx_claim_rsp_valid |-> (state_r == STAGE_WAIT);
  endproperty
  a_claim_response_expected :
  assert property (p_claim_response_expected);

  property p_pick_within_limit;
    @(posedge i_clk) disable iff (!i_rst_n)
    pick_fresh |-> (i_queue_tags[pick_queue] < TAG_COUNT_W'(TAG_LIMIT)) && i_tag_free[free_tag];
  endproperty
  a_pick_within_limit :
  assert property (p_pick_within_limit);

  property p_pick_priority;
    @(posedge i_clk) disable iff (!i_rst_n)
    pick |-> ((candidate & ((QUEUE_COUNT'(1) << pick_queue) - 1'b1)) == '0);
  endproperty
  a_pick_priority :
  assert property (p_pick_priority);

  // A queue has at most one claim set aside, and none while the stage holds its job
  property p_one_claim_aside;
    @(posedge i_clk) disable iff (!i_rst_n) set_aside |-> !retry_valid_r[queue_r];
  endproperty
  a_one_claim_aside :
  assert property (p_one_claim_aside);

  property p_aside_not_staged;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r != STAGE_IDLE) |-> !retry_valid_r[queue_r];
  endproperty
  a_aside_not_staged :
  assert property (p_aside_not_staged);

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_aside_sva
    property p_aside_queue;
      @(posedge i_clk) disable iff (!i_rst_n)
      retry_valid_r[q] |-> (retry_job_r[q].queue_id == queue_t'(q));
    endproperty
    a_aside_queue :
    assert property (p_aside_queue);
  end

  property p_issue_not_stopped_at_check;
    @(posedge i_clk) disable iff (!i_rst_n)
    (state_r == STAGE_CHECK && state_nxt == STAGE_ISSUE) |-> !i_stop[queue_r] && (fault == MAL_NONE);
  endproperty
  a_issue_not_stopped_at_check :
  assert property (p_issue_not_stopped_at_check);
`endif

endmodule
