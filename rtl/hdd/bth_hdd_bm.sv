// Hard-path Berlekamp-Massey stage

module bth_hdd_bm
  import bth_pkg::*;
  import bth_hdd_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_rec_valid,
    output logic      o_rec_ready,
    input  synd_rec_t i_rec,
    output logic      o_payload_write,
    input  logic      i_payload_free,
    output soft_req_t o_payload,
    output logic      o_job_valid,
    input  logic      i_job_ready,
    output loc_job_t  o_job,
    output logic      o_busy
);

  import bth_gf_pkg::gf_mul;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_STEP,
    ST_EVAL,
    ST_DONE
  } state_e;

  localparam int unsigned STEP_SUM_W = CHK_W + 1;

  state_e                     state_r;
  hdd_word_t                  word_r;
  logic                       soft_always_r;
  logic                       soft_on_fail_r;
  logic                       decode_r;
  result_e                    result_r;
  len_t                       erasures_r;
  logic                       ext_erased_r;
  logic                       ext_err_r;
  logic                       closed_r;
  chk_t                       base_r;
  logic       [CHK_IDX_W-1:0] step_r;
  chk_t                       length_r;
  sym_t                       gamma_r;
  sym_t       [  CHK_MAX-1:0] synd_r;
  loc_poly_t                  lambda_r;
  loc_poly_t                  prev_r;
  loc_poly_t                  window_r;
  loc_poly_t                  eras_r;
  eval_poly_t                 omega_r;

  // Decisions taken on the record alone
  logic                       accept;
  logic                       all_held;
  logic                       run;
  logic                       soft_always;
  logic                       soft_on_fail;
  logic                       soft_capable;
  result_e                    early_result;
  chk_t                       cyclic_erasures;

  // Take a record only while the soft queue's payload RAM is free to write
  assign o_rec_ready = i_rst_n && (state_r == ST_IDLE) && i_payload_free;
  assign accept = i_rec_valid && o_rec_ready;

  assign all_held = mask_count(i_rec.hdr.profile.punct) == i_rec.hdr.profile.check;
  assign cyclic_erasures = chk_t'(i_rec.erasures - len_t'(i_rec.ext_erased));

  // A word whose policy skips the hard decision goes to the soft path undecoded
  always_comb begin
    run = 1'b0;
    soft_always = 1'b0;
    early_result = RES_FAILED;
    if (i_rec.in_err) begin
      early_result = RES_DATA_READ_ERR;
    end else if (i_rec.hdr.profile.policy == POLICY_SOFT_ALWAYS) begin
      soft_always = 1'b1;
    end else if (all_held) begin
      early_result = RES_FAILED;
    end else if (i_rec.zero) begin
      early_result = RES_OK;
    end else if (i_rec.too_many || i_rec.erasures == len_t'(i_rec.hdr.profile.check)) begin
      early_result = RES_FAILED;
    end else begin
      run = 1'b1;
    end
  end

  // Words that go to the soft path when the hard decision fails. A RESUME's soft pass is already
  // under way, so it never goes.
  assign soft_on_fail = (i_rec.hdr.op != OP_RESUME) &&
      ((i_rec.hdr.profile.policy == POLICY_SOFT_ON_FAIL) || i_rec.hdr.park);
  assign soft_capable = soft_always || (soft_on_fail && (run || (early_result == RES_FAILED)));

  // Write the header and syndromes of every word that may go to the soft path into the soft
  // queue's RAM now, so that the later stages carry only its slot. Error-free words end here
  // and write nothing.
  assign o_payload_write = accept && soft_capable;
  assign o_payload = '{hdr: i_rec.hdr, slot: i_rec.slot, synd: i_rec.synd};

  // Step datapath
  sym_t                       delta;
  sym_t                       update_delta;
  logic                       delta_zero;
  logic                       last_step;
  logic                       active;
  logic                       close;
  logic                       lengthen;
  logic      [STEP_SUM_W-1:0] step_sum;
  sym_t                       next_synd;
  loc_poly_t                  lambda_step;

  // Discrepancy in stage STEP, evaluator coefficient in stage EVAL
  always_comb begin
    delta = '0;
    for (int j = 0; j < int'(LOC_TERMS); j++) begin
      delta = delta ^ gf_mul(lambda_r[j], window_r[j]);
    end
  end

  assign delta_zero = delta == '0;
  assign last_step = chk_t'(step_r) == word_r.check - chk_t'(1);
  assign active = chk_t'(step_r) >= base_r;
  assign step_sum = STEP_SUM_W'(step_r) + STEP_SUM_W'(base_r);
  assign lengthen = !delta_zero && ({length_r, 1'b0} <= step_sum);

  // Decide the extension value on the last syndrome when the others fix the locator
  assign close = last_step && word_r.ext &&
      (ext_erased_r || ({length_r, 1'b0} <= STEP_SUM_W'(word_r.check) - STEP_SUM_W'(2) +
                                            STEP_SUM_W'(base_r)));

  // Hold the update operand at zero outside the steps
  assign update_delta = (state_r == ST_STEP) ? delta : '0;

  always_comb begin
    for (int j = 0; j < int'(LOC_TERMS); j++) begin
      lambda_step[j] = gf_mul(gamma_r, lambda_r[j]);
      if (j > 0) begin
        lambda_step[j] = lambda_step[j] ^ gf_mul(update_delta, prev_r[j-1]);
      end
    end
  end

  assign next_synd = (32'(step_r) + 1 < CHK_MAX) ? synd_r[step_r+CHK_IDX_W'(1)] : '0;

  // Sequence the word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (accept) begin
            state_r <= run ? ST_STEP : ST_DONE;
          end
        end
        ST_STEP: begin
          if (last_step) begin
            state_r <= ST_EVAL;
          end
        end
        ST_EVAL: begin
          if (last_step) begin
            state_r <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (i_job_ready) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Latch the word and its early result
  always_ff @(posedge i_clk) begin
    if (accept) begin
      word_r <= '{
          tag: i_rec.hdr.tag,
          resume: i_rec.hdr.op == OP_RESUME,
          slot: i_rec.slot,
          n: i_rec.hdr.profile.n,
          ext: i_rec.hdr.profile.ext,
          check: i_rec.hdr.profile.check,
          first_root: i_rec.hdr.profile.first_root
      };
      soft_always_r <= soft_always;
      soft_on_fail_r <= soft_on_fail;
      decode_r <= run;
      result_r <= early_result;
      erasures_r <= i_rec.erasures;
      ext_erased_r <= i_rec.ext_erased;
    end
  end

  // Keep the syndromes only of words that are decoded
  always_ff @(posedge i_clk) begin
    if (accept && run) begin
      synd_r <= i_rec.synd;
    end
  end

  // Load the datapath only for words that need decoding
  always_ff @(posedge i_clk) begin
    if (accept && run) begin
      base_r <= cyclic_erasures;
      step_r <= '0;
      length_r <= cyclic_erasures;
      gamma_r <= sym_t'(1);
      lambda_r <= i_rec.eras_loc;
      prev_r <= i_rec.eras_loc;
      eras_r <= i_rec.eras_loc;
      window_r <= {{CHK_MAX{SYM_W'(0)}}, i_rec.synd[0]};
      omega_r <= '0;
      ext_err_r <= 1'b0;
      closed_r <= 1'b0;
    end else if (state_r == ST_STEP) begin
      step_r <= last_step ? '0 : step_r + CHK_IDX_W'(1);
      window_r <= last_step ? {{CHK_MAX{SYM_W'(0)}}, synd_r[0]} :
          {window_r[LOC_TERMS-2:0], next_synd};

      // Inversionless update, skipped while the erasure steps pass
      if (active && close) begin
        ext_err_r <= !delta_zero && !ext_erased_r;
        closed_r  <= 1'b1;
      end else if (active) begin
        if (!delta_zero) begin
          lambda_r <= lambda_step;
        end
        if (lengthen) begin
          prev_r   <= lambda_r;
          length_r <= chk_t'(step_sum) + chk_t'(1) - length_r;
          gamma_r  <= delta;
        end else begin
          prev_r <= {prev_r[LOC_TERMS-2:0], SYM_W'(0)};
        end
      end
    end else if (state_r == ST_EVAL) begin
      step_r   <= last_step ? '0 : step_r + CHK_IDX_W'(1);
      window_r <= {window_r[LOC_TERMS-2:0], next_synd};
      if (!(closed_r && last_step)) begin
        omega_r[step_r] <= delta;
      end
    end
  end

  // Locator degree
  chk_t degree;

  always_comb begin
    degree = '0;
    for (int j = 0; j < int'(LOC_TERMS); j++) begin
      if (lambda_r[j] != '0) begin
        degree = chk_t'(j);
      end
    end
  end

  assign o_job_valid = i_rst_n && (state_r == ST_DONE);
  assign o_job = '{
          word: word_r,
          soft_always: soft_always_r,
          soft_on_fail: soft_on_fail_r,
          decode: decode_r,
          result: result_r,
          erasures: erasures_r,
          ext_err: ext_err_r,
          length: length_r,
          degree: degree,
          lambda: lambda_r,
          omega: omega_r,
          gamma: eras_r
      };

  assign o_busy = state_r != ST_IDLE;

`ifndef SYNTHESIS
  logic omega_short;

  // The evaluator degree stays below the register length
  always_comb begin
    omega_short = 1'b1;
    for (int j = 0; j < int'(CHK_MAX); j++) begin
      if (chk_t'(j) >= length_r && omega_r[j] != '0) begin
        omega_short = 1'b0;
      end
    end
  end

  property p_job_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_job_valid && !i_job_ready) |=> (o_job_valid && $stable(
        o_job
    ));
  endproperty
  a_job_stable :
  assert property (p_job_stable);

  property p_omega_short;
    @(posedge i_clk) disable iff (!i_rst_n) (o_job_valid && decode_r) |-> omega_short;
  endproperty
  a_omega_short :
  assert property (p_omega_short);

  property p_length_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r != ST_IDLE && decode_r) |-> (length_r <= word_r.check);
  endproperty
  a_length_bounded :
  assert property (p_length_bounded);

  property p_no_decode_on_early_exit;
    @(posedge i_clk) disable iff (!i_rst_n) (accept && i_rec.zero) |=> (state_r == ST_DONE);
  endproperty
  a_no_decode_on_early_exit :
  assert property (p_no_decode_on_early_exit);
`endif

endmodule
