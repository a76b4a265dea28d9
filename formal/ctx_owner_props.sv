// Context ownership proof harness

module ctx_owner_props
  import bth_pkg::*;
#(
    parameter int unsigned NUM_CONTEXTS = 4
) (
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_claim_valid,
    input ctx_claim_t        i_claim,
    input logic              i_tag_free_valid,
    input tag_t              i_tag_free,
    input logic              i_tag_free_park,
    input logic              i_stat_sent_valid,
    input tag_t              i_stat_sent_tag,
    input logic              i_release_valid,
    input ctx_t              i_release_ctx,
    input logic       [31:0] i_timeout
);

  logic claim_ready;
  logic rsp_valid;
  ctx_claim_rsp_t rsp;
  ctx_state_e [NUM_CONTEXTS-1:0] state;
  queue_t [NUM_CONTEXTS-1:0] owner;
  logic evt_expired;

  bth_ctx_table #(
      .NUM_CONTEXTS(NUM_CONTEXTS)
  ) u_table (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_claim_valid    (i_claim_valid),
      .o_claim_ready    (claim_ready),
      .i_claim          (i_claim),
      .o_claim_rsp_valid(rsp_valid),
      .o_claim_rsp      (rsp),
      .i_tag_free_valid (i_tag_free_valid),
      .i_tag_free       (i_tag_free),
      .i_tag_free_park  (i_tag_free_park),
      .i_stat_sent_valid(i_stat_sent_valid),
      .i_stat_sent_tag  (i_stat_sent_tag),
      .i_release_valid  (i_release_valid),
      .i_release_ctx    (i_release_ctx),
      .i_timeout        (i_timeout),
      .o_ctx_state      (state),
      .o_ctx_owner      (owner),
      .o_evt_expired    (evt_expired)
  );

  // Start in reset
  logic started_r = 1'b0;
  logic rst_n_q;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_q   <= i_rst_n;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Track live job tags, from claim to tag free
  logic claim_fire;
  logic [NUM_TAGS-1:0] tag_live_r;

  assign claim_fire = i_claim_valid && claim_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tag_live_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if (i_tag_free_valid && (i_tag_free == tag_t'(t))) begin
          tag_live_r[t] <= 1'b0;
        end
        if (claim_fire && (i_claim.tag == tag_t'(t))) begin
          tag_live_r[t] <= 1'b1;
        end
      end
    end
  end

  // Track the live tags whose status write has started
  logic [NUM_TAGS-1:0] sent_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sent_r <= '0;
    end else begin
      for (int t = 0; t < NUM_TAGS; t++) begin
        if ((i_tag_free_valid && (i_tag_free == tag_t'(t))) ||
            (claim_fire && (i_claim.tag == tag_t'(t)))) begin
          sent_r[t] <= 1'b0;
        end else if (i_stat_sent_valid && (i_stat_sent_tag == tag_t'(t)) && tag_live_r[t]) begin
          sent_r[t] <= 1'b1;
        end
      end
    end
  end

  // A job claims once per tag and frees only a live tag
  always_comb begin
    if (started_r && i_rst_n) begin
      if (i_claim_valid) begin
        assume (!tag_live_r[i_claim.tag]);
      end
      if (i_tag_free_valid) begin
        assume (tag_live_r[i_tag_free]);
      end
    end
  end

  // Remember the inputs and states of the last cycle
  ctx_state_e [NUM_CONTEXTS-1:0] state_q;
  queue_t [NUM_CONTEXTS-1:0] owner_q;
  logic claim_q;
  ctx_claim_t claim_data_q;
  logic tag_free_q;
  tag_t tag_free_data_q;
  logic release_q;
  ctx_t release_ctx_q;
  logic park_q;
  logic timeout_set_q;

  always_ff @(posedge i_clk) begin
    state_q <= state;
    owner_q <= owner;
    claim_q <= claim_fire;
    claim_data_q <= i_claim;
    tag_free_q <= i_tag_free_valid;
    tag_free_data_q <= i_tag_free;
    release_q <= i_release_valid;
    release_ctx_q <= i_release_ctx;
    park_q <= i_tag_free_park;
    timeout_set_q <= (i_timeout != '0);
  end

  // Follow the granted owner tag of every context
  logic grant;
  tag_t [NUM_CONTEXTS-1:0] owner_tag;
  tag_t [NUM_CONTEXTS-1:0] owner_tag_r;

  assign grant = rsp_valid && rsp.ok;

  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      owner_tag[c] = owner_tag_r[c];
      if (grant && (claim_data_q.ctx == ctx_t'(c))) begin
        owner_tag[c] = claim_data_q.tag;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    owner_tag_r <= owner_tag;
  end

  // Copy of the hold kept by bth_cmdq, fed from the same events
  logic [NUM_CONTEXTS-1:0] copy_held;
  logic [NUM_CONTEXTS-1:0] copy_hold_ends;
  logic [NUM_CONTEXTS-1:0] copy_hold_ends_q;

  bth_cmdq_hold #(
      .CONTEXT_COUNT(NUM_CONTEXTS)
  ) u_hold (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_grant_valid    (grant),
      .i_grant_ctx      (claim_data_q.ctx),
      .i_grant_tag      (claim_data_q.tag),
      .i_stat_sent_valid(i_stat_sent_valid),
      .i_stat_sent_tag  (i_stat_sent_tag),
      .i_tag_free_valid (i_tag_free_valid),
      .i_tag_free       (i_tag_free),
      .o_held           (copy_held),
      .o_hold_ends      (copy_hold_ends)
  );

  always_ff @(posedge i_clk) begin
    copy_hold_ends_q <= copy_hold_ends;
  end

  logic check_state;
  logic check_step;
  logic held_q;

  always_ff @(posedge i_clk) begin
    held_q <= i_rst_n && i_claim_valid && !claim_ready;
  end

  assign check_state = started_r && i_rst_n;
  assign check_step  = check_state && rst_n_q;

  // One response per claim, one cycle later
  always_comb begin
    if (check_step) begin
      assert (rsp_valid == claim_q);
    end
  end

  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_ctx
    logic grant_here;
    logic grant_free;
    logic grant_resume;

    assign grant_here   = grant && (claim_data_q.ctx == ctx_t'(c));
    assign grant_free   = grant_here && (claim_data_q.kind == CLAIM_FREE);
    assign grant_resume = grant_here && (claim_data_q.kind == CLAIM_RESUME);

    // Hold a claim exactly while its busy context's owner has started its status write
    always_comb begin
      if (check_state && i_claim_valid && (i_claim.ctx == ctx_t'(c))) begin
        assert (claim_ready == !((state[c] == CTX_BUSY) && sent_r[owner_tag[c]]));
      end
    end

    // Give the copy in bth_cmdq the table's hold in every cycle, and end it when it says
    always_comb begin
      if (check_state && (i_claim.ctx == ctx_t'(c))) begin
        assert (claim_ready == !copy_held[c]);
      end
    end

    always_comb begin
      if (check_step && copy_hold_ends_q[c]) begin
        assert (!copy_held[c]);
      end
    end

    // Reach a held resume that goes ahead on the parked context
    always_comb begin
      if (check_step) begin
        cover (held_q && claim_fire && (i_claim.ctx == ctx_t'(c)) &&
               (i_claim.kind == CLAIM_RESUME) && (state[c] == CTX_PARKED) &&
               (owner[c] == i_claim.queue_id));
      end
    end

    // Exactly one state
    always_comb begin
      if (check_state) begin
        assert ((state[c] == CTX_FREE) || (state[c] == CTX_BUSY) || (state[c] == CTX_PARKED));
      end
    end

    // No owner while free
    always_comb begin
      if (check_state) begin
        assert ((state[c] != CTX_FREE) || (owner[c] == '0));
      end
    end

    // Grant a free claim only from free
    always_comb begin
      if (check_step) begin
        assert (!grant_free || (state_q[c] == CTX_FREE));
      end
    end

    // Grant a resume only to the parking queue
    always_comb begin
      if (check_step) begin
        assert (!grant_resume ||
                ((state_q[c] == CTX_PARKED) && (owner_q[c] == claim_data_q.queue_id)));
      end
    end

    // Leave every grant busy with the claimant queue
    always_comb begin
      if (check_step) begin
        assert (!grant_here || ((state[c] == CTX_BUSY) && (owner[c] == claim_data_q.queue_id)));
      end
    end

    // Never go from free to parked
    always_comb begin
      if (check_step) begin
        assert (!((state_q[c] == CTX_FREE) && (state[c] == CTX_PARKED)));
      end
    end

    // Go from parked to busy only by an accepted resume
    always_comb begin
      if (check_step) begin
        assert (!((state_q[c] == CTX_PARKED) && (state[c] == CTX_BUSY)) || grant_resume);
      end
    end

    // Go from free to busy only by an accepted free claim
    always_comb begin
      if (check_step) begin
        assert (!((state_q[c] == CTX_FREE) && (state[c] == CTX_BUSY)) || grant_free);
      end
    end

    // Keep the owner queue while owned
    always_comb begin
      if (check_step) begin
        assert (!((state_q[c] != CTX_FREE) && (state[c] != CTX_FREE)) || (owner[c] == owner_q[c]));
      end
    end

    // Leave busy for free only by the owner tag
    always_comb begin
      if (check_step) begin
        assert (!((state_q[c] == CTX_BUSY) && (state[c] == CTX_FREE)) ||
                (tag_free_q && !park_q && (tag_free_data_q == owner_tag_r[c])));
      end
    end

    // Park only by the owner tag
    always_comb begin
      if (check_step) begin
        assert (!((state_q[c] == CTX_BUSY) && (state[c] == CTX_PARKED)) ||
                (tag_free_q && park_q && (tag_free_data_q == owner_tag_r[c])));
      end
    end

    // Free a parked context only by release or timeout
    always_comb begin
      if (check_step) begin
        assert (!((state_q[c] == CTX_PARKED) && (state[c] == CTX_FREE)) ||
                (release_q && (release_ctx_q == ctx_t'(c))) || timeout_set_q);
      end
    end

    // Reach parking, resume, expiry and the resume lost to an expiry
    always_comb begin
      if (check_step) begin
        cover ((state_q[c] == CTX_BUSY) && (state[c] == CTX_PARKED));
        cover (grant_resume);
        cover ((state_q[c] == CTX_PARKED) && (state[c] == CTX_FREE) && evt_expired);
        cover (rsp_valid && (claim_data_q.ctx == ctx_t'(c)) && (rsp.result == RES_CTX_EXPIRED) &&
               (state_q[c] == CTX_PARKED));
      end
    end

    // Give every busy context its own owner tag
    for (genvar other = c + 1; other < NUM_CONTEXTS; other++) begin : g_pair
      always_comb begin
        if (check_state) begin
          assert (!((state[c] == CTX_BUSY) && (state[other] == CTX_BUSY)) ||
                  (owner_tag[c] != owner_tag[other]));
        end
      end
    end
  end

endmodule
