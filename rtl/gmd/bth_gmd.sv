// Soft engine, modified Berlekamp-Massey on 32 lanes

module bth_gmd
  import bth_pkg::*;
  import bth_gmd_pkg::*;
(
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_rec_valid,
    output logic                        o_rec_ready,
    input  tail_rec_t                   i_rec,
    output logic                        o_hdr_valid,
    input  logic                        i_hdr_ready,
    output gmd_hdr_t                    o_hdr,
    output logic                        o_tail_valid,
    input  logic                        i_tail_ready,
    output gmd_tail_cp_t                o_tail,
    output logic                        o_body_valid,
    input  logic                        i_body_ready,
    output gmd_body_cp_t                o_body,
    output logic                        o_end_valid,
    input  logic                        i_end_ready,
    output gmd_end_t                    o_end,
    output gmd_start_t                  o_start_row,
    input  logic         [NUM_TAGS-1:0] i_abort_tags,
    output logic                        o_busy
);

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_TAIL,
    ST_BODY,
    ST_END
  } state_e;

  state_e state_r;
  tail_rec_t rec_r;
  attempt_t limit_r;
  logic hdr_valid_r;
  logic aborted_r;
  logic abort_r;

  logic accept;
  attempt_t limit;
  cp_count_t cp_count;
  logic resume;
  logic keep;
  logic body_needed;
  logic tail_done;
  logic body_done;
  logic body_stopped;

  assign o_rec_ready = i_rst_n && (state_r == ST_IDLE);
  assign accept = i_rec_valid && o_rec_ready;

  // Largest attempt, the room left by the held-back lanes rounded down to even
  always_comb begin
    limit = attempt_t'(i_rec.hdr.profile.check - i_rec.held);
    limit[0] = 1'b0;
  end

  // Saved script length and checkpoint count of each context's last pass
  step_count_t saved_steps_r[NUM_CTX];
  cp_count_t saved_cps_r[NUM_CTX];
  step_count_t base_steps_r;
  cp_count_t base_cps_r;
  logic accept_resume;
  logic accept_rows;

  assign accept_resume = i_rec.hdr.op == OP_RESUME;
  assign accept_rows   = cp_count_t'(limit >> 1) + cp_count_t'(1) != saved_cps_r[i_rec.hdr.ctx];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      base_steps_r <= '0;
      base_cps_r   <= '0;
    end else if (accept) begin
      base_steps_r <= accept_resume ? saved_steps_r[i_rec.hdr.ctx] : '0;
      base_cps_r   <= accept_resume ? saved_cps_r[i_rec.hdr.ctx] : '0;
    end
  end

  // Register the pass's abort level, which fans out to every row load
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      abort_r <= 1'b0;
    end else begin
      abort_r <= (state_r != ST_IDLE) && i_abort_tags[rec_r.hdr.tag];
    end
  end

  // Sequence the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      hdr_valid_r <= 1'b0;
      aborted_r <= 1'b0;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (accept) begin
            state_r <= ST_TAIL;
            hdr_valid_r <= 1'b1;
            aborted_r <= 1'b0;
          end
        end
        ST_TAIL: begin
          if (tail_done) begin
            state_r   <= (abort_r || !body_needed) ? ST_END : ST_BODY;
            aborted_r <= abort_r;
          end
        end
        ST_BODY: begin
          if (body_done) begin
            state_r   <= ST_END;
            aborted_r <= body_stopped;
          end
        end
        ST_END: begin
          if (o_end_valid && i_end_ready) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
      if (o_hdr_valid && i_hdr_ready) begin
        hdr_valid_r <= 1'b0;
      end
    end
  end

  // Hold the record for the whole pass
  always_ff @(posedge i_clk) begin
    if (accept) begin
      rec_r <= i_rec;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
    end else if (accept) begin
      limit_r <= limit;
    end
  end

  // Tail row
  logic tail_busy;
  logic step_valid;
  step_idx_t step_index;
  step_t step;
  step_count_t steps;
  logic cp_valid;
  checkpoint_t cp;

  bth_gmd_tail u_tail (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_start     (accept),
      .i_check     (i_rec.hdr.profile.check),
      .i_limit     (limit),
      .i_sigma     (i_rec.sigma),
      .i_tau       (rec_r.tau),
      .o_busy      (tail_busy),
      .o_done      (tail_done),
      .o_step_valid(step_valid),
      .o_step_index(step_index),
      .o_step      (step),
      .o_steps     (steps),
      .o_cp_valid  (cp_valid),
      .o_cp        (cp),
      .o_out_valid (o_tail_valid),
      .i_out_ready (i_tail_ready),
      .o_out       (o_tail)
  );

  // Script and checkpoints
  step_idx_t body_index;
  step_t [1:0] body_steps;
  cp_idx_t body_cp_index;
  checkpoint_t body_cp;
  step_count_t body_next_cp_steps;

  bth_gmd_script u_script (
      .i_clk            (i_clk),
      .i_step_valid     (step_valid),
      .i_step_index     (step_index),
      .i_step           (step),
      .i_cp_valid       (cp_valid),
      .i_cp             (cp),
      .i_body_index     (body_index),
      .o_body_steps     (body_steps),
      .i_body_cp_index  (body_cp_index),
      .o_body_cp        (body_cp),
      .o_body_next_steps(body_next_cp_steps)
  );

  // Keep the context's counts once the tail row has run to its end
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int c = 0; c < int'(NUM_CTX); c++) begin
        saved_steps_r[c] <= '0;
        saved_cps_r[c]   <= '0;
      end
    end else if (tail_done && !abort_r && keep) begin
      saved_steps_r[rec_r.hdr.ctx] <= steps;
      saved_cps_r[rec_r.hdr.ctx]   <= cp_count;
    end
  end

  // Body rows, none for a resume without a new checkpoint
  logic body_busy;
  logic bank_busy;

  assign cp_count = cp_count_t'(limit_r >> 1) + cp_count_t'(1);
  assign resume = rec_r.hdr.op == OP_RESUME;
  assign keep = holds_context(rec_r.hdr);
  assign body_needed = !resume || (cp_count != base_cps_r);

  bth_gmd_body u_body (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_begin        (accept),
      .i_load         (accept && accept_resume && accept_rows),
      .i_start        (tail_done && !abort_r && body_needed),
      .i_resume       (resume),
      .i_keep         (keep),
      .i_ctx          (rec_r.hdr.ctx),
      .i_n            (rec_r.hdr.profile.n),
      .i_ext          (rec_r.hdr.profile.ext),
      .i_check        (rec_r.hdr.profile.check),
      .i_tail         (rec_r.tail),
      .i_steps        (steps),
      .i_cp_count     (cp_count),
      .i_first_step   (base_steps_r),
      .i_first_cp     (base_cps_r),
      .i_stop         (abort_r),
      .o_script_index (body_index),
      .i_script       (body_steps),
      .o_cp_index     (body_cp_index),
      .i_cp           (body_cp),
      .i_next_cp_steps(body_next_cp_steps),
      .o_out_valid    (o_body_valid),
      .i_out_ready    (i_body_ready),
      .o_out          (o_body),
      .o_busy         (body_busy),
      .o_bank_busy    (bank_busy),
      .o_done         (body_done),
      .o_stopped      (body_stopped)
  );

  // Pass header, starting row and end of pass
  assign o_hdr_valid = hdr_valid_r;
  assign o_hdr = '{
          hdr: rec_r.hdr,
          slot: rec_r.slot,
          held: rec_r.held,
          m_max: limit_r,
          base_cps: base_cps_r,
          synd: rec_r.synd,
          rel_sum: rec_r.rel_sum,
          tail_rel: rec_r.tail_rel,
          tail: rec_r.tail
      };

  assign o_start_row = '{
          check: rec_r.hdr.profile.check,
          tau: rec_r.tau,
          sigma: rec_r.sigma,
          deriv: rec_r.tail_deriv,
          poly: rec_r.tail_poly
      };

  // Offer the end only after every other beat of the pass is taken and the bank is quiet
  assign o_end_valid = (state_r == ST_END) && !hdr_valid_r && !o_tail_valid && !o_body_valid &&
      !bank_busy;
  assign o_end = '{aborted: aborted_r, steps: steps, checkpoints: cp_count};

  assign o_busy = (state_r != ST_IDLE);

`ifndef SYNTHESIS
  property p_tail_in_pass;
    @(posedge i_clk) disable iff (!i_rst_n) tail_busy |-> (state_r == ST_TAIL);
  endproperty
  a_tail_in_pass :
  assert property (p_tail_in_pass);

  property p_body_in_pass;
    @(posedge i_clk) disable iff (!i_rst_n) body_busy |-> (state_r == ST_BODY);
  endproperty
  a_body_in_pass :
  assert property (p_body_in_pass);

  // A resume without a new checkpoint repeats the saved script exactly
  property p_resume_script_kept;
    @(posedge i_clk) disable iff (!i_rst_n)
    (tail_done && !abort_r && resume) |->
        (cp_count >= base_cps_r) && (body_needed || (steps == base_steps_r));
  endproperty
  a_resume_script_kept :
  assert property (p_resume_script_kept);

  property p_held_in_range;
    @(posedge i_clk) disable iff (!i_rst_n) accept |-> (i_rec.held <= i_rec.hdr.profile.check);
  endproperty
  a_held_in_range :
  assert property (p_held_in_range);

  logic hdr_held;
  logic end_held;

  assign hdr_held = o_hdr_valid && !i_hdr_ready;
  assign end_held = o_end_valid && !i_end_ready;

  property p_hdr_stable;
    @(posedge i_clk) disable iff (!i_rst_n) hdr_held |=> (o_hdr_valid && $stable(
        o_hdr
    ));
  endproperty
  a_hdr_stable :
  assert property (p_hdr_stable);

  property p_end_stable;
    @(posedge i_clk) disable iff (!i_rst_n) end_held |=> (o_end_valid && $stable(
        o_end
    ));
  endproperty
  a_end_stable :
  assert property (p_end_stable);

  // The replay inputs hold from the header to the end of the pass
  property p_start_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r != ST_IDLE) |=> $stable(
        o_start_row
    );
  endproperty
  a_start_stable :
  assert property (p_start_stable);
`endif

  // Stop the build when the tail row cannot carry one lane per check symbol
  if (LANES != CHK_MAX) begin : g_lanes_check
    $error("bth_gmd needs LANES equal to CHK_MAX");
  end

endmodule
