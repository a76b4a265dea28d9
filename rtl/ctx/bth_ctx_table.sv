// Context state table

module bth_ctx_table
  import bth_pkg::*;
#(
    parameter int unsigned NUM_CONTEXTS = NUM_CTX
) (
    input  logic                              i_clk,
    input  logic                              i_rst_n,
    input  logic                              i_claim_valid,
    output logic                              o_claim_ready,
    input  ctx_claim_t                        i_claim,
    output logic                              o_claim_rsp_valid,
    output ctx_claim_rsp_t                    o_claim_rsp,
    input  logic                              i_tag_free_valid,
    input  tag_t                              i_tag_free,
    input  logic                              i_tag_free_park,
    input  logic                              i_stat_sent_valid,
    input  tag_t                              i_stat_sent_tag,
    input  logic                              i_release_valid,
    input  ctx_t                              i_release_ctx,
    input  logic           [            31:0] i_timeout,
    output ctx_state_e     [NUM_CONTEXTS-1:0] o_ctx_state,
    output queue_t         [NUM_CONTEXTS-1:0] o_ctx_owner,
    output logic                              o_evt_expired
);

  localparam int unsigned TIMER_W = 32;

  typedef logic [TIMER_W-1:0] timer_t;

  // Per-context state
  ctx_state_e [NUM_CONTEXTS-1:0] state_r;
  ctx_state_e [NUM_CONTEXTS-1:0] state_nxt;
  queue_t [NUM_CONTEXTS-1:0] queue_r;
  tag_t [NUM_CONTEXTS-1:0] tag_r;
  profile_t [NUM_CONTEXTS-1:0] profile_r;
  chk_mask_t [NUM_CONTEXTS-1:0] held_r;
  timer_t [NUM_CONTEXTS-1:0] timer_r;
  logic [NUM_CONTEXTS-1:0] expired_r;
  logic [NUM_CONTEXTS-1:0] writing_r;

  // Per-context events of this cycle
  logic [NUM_CONTEXTS-1:0] claim_hit;
  logic [NUM_CONTEXTS-1:0] take_free;
  logic [NUM_CONTEXTS-1:0] take_resume;
  logic [NUM_CONTEXTS-1:0] owner_match;
  logic [NUM_CONTEXTS-1:0] mask_held;
  logic [NUM_CONTEXTS-1:0] expire;
  logic [NUM_CONTEXTS-1:0] release_hit;
  logic [NUM_CONTEXTS-1:0] drop;
  logic [NUM_CONTEXTS-1:0] tag_hit;
  logic [NUM_CONTEXTS-1:0] free_hit;
  logic [NUM_CONTEXTS-1:0] park_hit;
  logic [NUM_CONTEXTS-1:0] sent_hit;

  // Claim response
  logic claim_fire;
  logic claim_resume;
  logic claim_held;
  logic rsp_valid_r;
  ctx_claim_rsp_t rsp_r;
  ctx_claim_rsp_t rsp_nxt;
  logic expired_evt_r;

  // Hold a claim on a busy context whose owner's status record may already be in memory, until
  // the park or free settles
  always_comb begin
    claim_held = 1'b0;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if ((i_claim.ctx == ctx_t'(c)) && (state_r[c] == CTX_BUSY) && writing_r[c]) begin
        claim_held = 1'b1;
      end
    end
  end

  assign o_claim_ready = i_rst_n && !claim_held;
  assign claim_fire = i_claim_valid && o_claim_ready;
  assign claim_resume = (i_claim.kind == CLAIM_RESUME);

  // Decode the events of every context
  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      claim_hit[c] = claim_fire && (i_claim.ctx == ctx_t'(c));
      owner_match[c] = (queue_r[c] == i_claim.queue_id);
      mask_held[c] = ((i_claim.mask & ~held_r[c]) == '0);
      expire[c] = (state_r[c] == CTX_PARKED) && (i_timeout != '0) && (timer_r[c] >= i_timeout);
      release_hit[c] = i_release_valid && (i_release_ctx == ctx_t'(c)) &&
          (state_r[c] == CTX_PARKED);
      drop[c] = expire[c] || release_hit[c];
      tag_hit[c] = i_tag_free_valid && (state_r[c] == CTX_BUSY) && (tag_r[c] == i_tag_free);
      free_hit[c] = tag_hit[c] && !i_tag_free_park;
      park_hit[c] = tag_hit[c] && i_tag_free_park;
      sent_hit[c] = i_stat_sent_valid && (state_r[c] == CTX_BUSY) && (tag_r[c] == i_stat_sent_tag);
      take_free[c] = claim_hit[c] && !claim_resume && (state_r[c] == CTX_FREE);
      take_resume[c] = claim_hit[c] && claim_resume && (state_r[c] == CTX_PARKED) &&
          owner_match[c] && mask_held[c] && !drop[c];
    end
  end

  // Move every context through free, busy and parked
  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      state_nxt[c] = state_r[c];
      case (state_r[c])
        CTX_FREE: begin
          if (take_free[c]) begin
            state_nxt[c] = CTX_BUSY;
          end
        end
        CTX_BUSY: begin
          // Free or park by the owner tag
          if (free_hit[c]) begin
            state_nxt[c] = CTX_FREE;
          end else if (park_hit[c]) begin
            state_nxt[c] = CTX_PARKED;
          end
        end
        CTX_PARKED: begin
          if (drop[c]) begin
            state_nxt[c] = CTX_FREE;
          end else if (take_resume[c]) begin
            state_nxt[c] = CTX_BUSY;
          end
        end
        default: state_nxt[c] = CTX_FREE;
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r   <= {NUM_CONTEXTS{CTX_FREE}};
      expired_r <= '0;
      timer_r   <= '0;
      writing_r <= '0;
    end else begin
      state_r <= state_nxt;
      for (int c = 0; c < NUM_CONTEXTS; c++) begin
        // Mark the owner's status write from its start until the context leaves busy
        writing_r[c] <= (state_r[c] == CTX_BUSY) && (state_nxt[c] == CTX_BUSY) &&
            (writing_r[c] || sent_hit[c]);
        // Remember a timeout or release until the next claim, so that a late resume reads as
        // expired rather than as not free
        if (drop[c]) begin
          expired_r[c] <= 1'b1;
        end else if (take_free[c]) begin
          expired_r[c] <= 1'b0;
        end
        // Start the timer at one so that a context is freed after exactly i_timeout parked cycles
        if (park_hit[c]) begin
          timer_r[c] <= timer_t'(1);
        end else if ((state_r[c] == CTX_PARKED) && (timer_r[c] != '1)) begin
          timer_r[c] <= timer_r[c] + timer_t'(1);
        end
      end
    end
  end

  // Record the owner and the job's profile copy
  always_ff @(posedge i_clk) begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (take_free[c]) begin
        queue_r[c] <= i_claim.queue_id;
        tag_r[c] <= i_claim.tag;
        profile_r[c] <= i_claim.profile;
        held_r[c] <= i_claim.profile.punct;
      end else if (take_resume[c]) begin
        tag_r[c]  <= i_claim.tag;
        held_r[c] <= held_r[c] & ~i_claim.mask;
      end
    end
  end

  // Answer the claim from the state it saw, with the copy only when granted
  always_comb begin
    rsp_nxt = '0;
    rsp_nxt.result = RES_CTX_NOT_FREE;
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      if (i_claim.ctx == ctx_t'(c)) begin
        if (take_free[c]) begin
          rsp_nxt.ok = 1'b1;
          rsp_nxt.result = RES_OK;
          rsp_nxt.profile = i_claim.profile;
          rsp_nxt.held = i_claim.profile.punct;
        end else if (take_resume[c]) begin
          rsp_nxt.ok = 1'b1;
          rsp_nxt.result = RES_OK;
          rsp_nxt.profile = profile_r[c];
          rsp_nxt.held = held_r[c];
        end else if (claim_resume && owner_match[c]) begin
          if ((state_r[c] == CTX_PARKED) && !drop[c]) begin
            rsp_nxt.result = RES_MALFORMED;
          end else if (drop[c] || ((state_r[c] == CTX_FREE) && expired_r[c])) begin
            rsp_nxt.result = RES_CTX_EXPIRED;
          end
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rsp_valid_r   <= 1'b0;
      expired_evt_r <= 1'b0;
    end else begin
      rsp_valid_r   <= claim_fire;
      expired_evt_r <= |expire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (claim_fire) begin
      rsp_r <= rsp_nxt;
    end
  end

  assign o_claim_rsp_valid = rsp_valid_r;
  assign o_claim_rsp = rsp_r;
  assign o_evt_expired = expired_evt_r;

  // Report no owner for a free context
  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      o_ctx_state[c] = state_r[c];
      o_ctx_owner[c] = (state_r[c] == CTX_FREE) ? queue_t'(0) : queue_r[c];
    end
  end

`ifndef SYNTHESIS
  logic [NUM_CONTEXTS-1:0] resume_fire;

  always_comb begin
    for (int c = 0; c < NUM_CONTEXTS; c++) begin
      resume_fire[c] = claim_hit[c] && claim_resume;
    end
  end

  property p_rsp_follows_claim;
    @(posedge i_clk) disable iff (!i_rst_n) o_claim_rsp_valid == $past(
        claim_fire
    );
  endproperty
  a_rsp_follows_claim :
  assert property (p_rsp_follows_claim);

  property p_claim_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_claim_valid && !o_claim_ready) |=> (i_claim_valid && $stable(
        i_claim
    ));
  endproperty
  a_claim_stable :
  assert property (p_claim_stable);

  // A parking tag free names the job that owns a busy context
  property p_park_by_owner;
    @(posedge i_clk) disable iff (!i_rst_n) (i_tag_free_valid && i_tag_free_park) |-> (|park_hit);
  endproperty
  a_park_by_owner :
  assert property (p_park_by_owner);

  property p_no_ready_in_reset;
    @(posedge i_clk) !i_rst_n |-> !o_claim_ready;
  endproperty
  a_no_ready_in_reset :
  assert property (p_no_ready_in_reset);

  // A claim carries the tag of a job that owns no busy context
  for (genvar c = 0; c < NUM_CONTEXTS; c++) begin : g_ctx_sva
    property p_claim_tag_fresh;
      @(posedge i_clk) disable iff (!i_rst_n)
      (claim_fire && (state_r[c] == CTX_BUSY)) |-> ((tag_r[c] != i_claim.tag) || tag_hit[c]);
    endproperty
    a_claim_tag_fresh :
    assert property (p_claim_tag_fresh);

    property p_writing_while_busy;
      @(posedge i_clk) disable iff (!i_rst_n) writing_r[c] |-> (state_r[c] == CTX_BUSY);
    endproperty
    a_writing_while_busy :
    assert property (p_writing_while_busy);

    // A held claim goes ahead in the cycle after the owner's tag free
    property p_held_until_settled;
      @(posedge i_clk) disable iff (!i_rst_n)
      (i_claim_valid && (i_claim.ctx == ctx_t'(c)) && !o_claim_ready && tag_hit[c]) |=>
          (o_claim_ready || (i_claim.ctx != ctx_t'(c)));
    endproperty
    a_held_until_settled :
    assert property (p_held_until_settled);

    property p_hold_only_while_writing;
      @(posedge i_clk) disable iff (!i_rst_n)
      ((i_claim.ctx == ctx_t'(c)) && !o_claim_ready) |-> ((state_r[c] == CTX_BUSY) && writing_r[c]);
    endproperty
    a_hold_only_while_writing :
    assert property (p_hold_only_while_writing);

    property p_one_state;
      @(posedge i_clk) disable iff (!i_rst_n)
      (state_r[c] == CTX_FREE) || (state_r[c] == CTX_BUSY) || (state_r[c] == CTX_PARKED);
    endproperty
    a_one_state :
    assert property (p_one_state);

    property p_free_never_parks;
      @(posedge i_clk) disable iff (!i_rst_n)
      (state_r[c] == CTX_FREE) |=> (state_r[c] != CTX_PARKED);
    endproperty
    a_free_never_parks :
    assert property (p_free_never_parks);

    property p_unpark_by_resume;
      @(posedge i_clk) disable iff (!i_rst_n) (($past(
          state_r[c]
      ) == CTX_PARKED) && (state_r[c] == CTX_BUSY)) |-> ($past(
          resume_fire[c]
      ) && o_claim_rsp_valid && o_claim_rsp.ok);
    endproperty
    a_unpark_by_resume :
    assert property (p_unpark_by_resume);

    property p_grant_free_only;
      @(posedge i_clk) disable iff (!i_rst_n)
      (claim_hit[c] && !claim_resume && (state_r[c] != CTX_FREE)) |=> !o_claim_rsp.ok;
    endproperty
    a_grant_free_only :
    assert property (p_grant_free_only);

    property p_grant_parked_own_queue;
      @(posedge i_clk) disable iff (!i_rst_n)
      (resume_fire[c] && ((state_r[c] != CTX_PARKED) || !owner_match[c])) |=> !o_claim_rsp.ok;
    endproperty
    a_grant_parked_own_queue :
    assert property (p_grant_parked_own_queue);

    property p_owner_held;
      @(posedge i_clk) disable iff (!i_rst_n) (($past(
          state_r[c]
      ) != CTX_FREE) && (state_r[c] != CTX_FREE)) |-> $stable(
          queue_r[c]
      );
    endproperty
    a_owner_held :
    assert property (p_owner_held);

    property p_busy_tag_held;
      @(posedge i_clk) disable iff (!i_rst_n) (($past(
          state_r[c]
      ) == CTX_BUSY) && (state_r[c] == CTX_BUSY)) |-> $stable(
          tag_r[c]
      );
    endproperty
    a_busy_tag_held :
    assert property (p_busy_tag_held);

    property p_busy_frees_by_owner;
      @(posedge i_clk) disable iff (!i_rst_n) (($past(
          state_r[c]
      ) == CTX_BUSY) && (state_r[c] == CTX_FREE)) |-> $past(
          i_tag_free_valid && !i_tag_free_park && (i_tag_free == tag_r[c])
      );
    endproperty
    a_busy_frees_by_owner :
    assert property (p_busy_frees_by_owner);

    property p_parks_by_owner;
      @(posedge i_clk) disable iff (!i_rst_n) (($past(
          state_r[c]
      ) == CTX_BUSY) && (state_r[c] == CTX_PARKED)) |-> $past(
          i_tag_free_valid && i_tag_free_park && (i_tag_free == tag_r[c])
      );
    endproperty
    a_parks_by_owner :
    assert property (p_parks_by_owner);

    property p_unparks_by_drop;
      @(posedge i_clk) disable iff (!i_rst_n) (($past(
          state_r[c]
      ) == CTX_PARKED) && (state_r[c] == CTX_FREE)) |-> $past(
          (i_release_valid && (i_release_ctx == ctx_t'(c))) || (i_timeout != '0)
      );
    endproperty
    a_unparks_by_drop :
    assert property (p_unparks_by_drop);

    property p_free_no_owner;
      @(posedge i_clk) disable iff (!i_rst_n) (state_r[c] == CTX_FREE) |-> (o_ctx_owner[c] == '0);
    endproperty
    a_free_no_owner :
    assert property (p_free_no_owner);

    for (genvar other = c + 1; other < NUM_CONTEXTS; other++) begin : g_pair
      property p_busy_tag_unique;
        @(posedge i_clk) disable iff (!i_rst_n)
        ((state_r[c] == CTX_BUSY) && (state_r[other] == CTX_BUSY)) |-> (tag_r[c] != tag_r[other]);
      endproperty
      a_busy_tag_unique :
      assert property (p_busy_tag_unique);
    end
  end
`endif

endmodule
