// Hard-path Chien search and Forney stage

module bth_hdd_chien
  import bth_pkg::*;
  import bth_hdd_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_job_valid,
    output logic      o_job_ready,
    input  loc_job_t  i_job,
    output logic      o_read_valid,
    input  logic      i_read_ready,
    output read_job_t o_read,
    output logic      o_fix_valid,
    input  logic      i_fix_ready,
    output fix_job_t  o_fix,
    output logic      o_busy
);

  import bth_gf_pkg::gf_mul;
  import bth_gf_pkg::gf_inv;
  import bth_gf_pkg::gf_alpha_pow;
  import bth_gf_pkg::gf_exp_add;

  typedef enum logic [1:0] {
    ST_IDLE,
    ST_SCAN,
    ST_FLUSH,
    ST_DONE
  } state_e;

  localparam int unsigned LANE_CNT_W = $clog2(CHIEN_LANES + 1);
  localparam int unsigned WEIGHT_W = CHK_W + 2;

  typedef logic [CHIEN_LANES-1:0] lane_mask_t;

  // Constants alpha^-(i * lane) of one lane
  function automatic loc_poly_t lane_twiddles(int unsigned lane);
    loc_poly_t twiddle;
    for (int unsigned i = 0; i < LOC_TERMS; i++) begin
      twiddle[i] = alpha_neg_pow(lane * i);
    end
    return twiddle;
  endfunction

  state_e                       state_r;
  logic                         flush_last_r;
  tag_t                         tag_r;
  logic                         resume_r;
  ws_slot_t                     slot_r;
  chk_t                         check_r;
  logic                         decode_r;
  logic                         soft_always_r;
  logic                         soft_on_fail_r;
  result_e                      result_r;
  len_t                         erasures_r;
  logic                         ext_err_r;
  chk_t                         length_r;
  chk_t                         degree_r;
  len_t                         data_count_r;
  len_t                         code_len_r;
  len_t                         dist_r;
  sym_t                         exp_r;
  sym_t                         exp_step_r;
  sym_t       [CHIEN_LANES-1:0] exp_offset_r;

  // Chien registers, term i holding coefficient i times X^-i
  loc_poly_t                    lambda_r;
  eval_poly_t                   omega_r;
  loc_poly_t                    gamma_r;

  // Evaluation results, one row per lane
  lane_mask_t                   eval_valid_r;
  lane_mask_t                   eval_root_r;
  lane_mask_t                   eval_erased_r;
  sym_t       [CHIEN_LANES-1:0] eval_odd_r;
  sym_t       [CHIEN_LANES-1:0] eval_omega_r;
  sym_t       [CHIEN_LANES-1:0] eval_exp_r;
  pos_t       [CHIEN_LANES-1:0] eval_pos_r;

  // Error values, one row per lane
  lane_mask_t                   value_root_r;
  lane_mask_t                   value_erased_r;
  sym_t       [CHIEN_LANES-1:0] value_r;
  pos_t       [CHIEN_LANES-1:0] value_pos_r;

  // Totals and the correction list
  chk_t                         roots_r;
  chk_t                         clean_roots_r;
  logic                         zero_value_r;
  fix_cnt_t                     fix_count_r;
  pos_t       [    FIX_MAX-1:0] fix_pos_r;
  sym_t       [    FIX_MAX-1:0] fix_val_r;

  logic                         accept;
  logic                         fetch;
  logic                         fetch_r;
  logic                         scanning;
  logic                         last_scan;
  lane_mask_t                   lane_root;
  sym_t                         neg_root;

  // Start the row reads of every word that may have data as it arrives
  assign fetch = !i_job.soft_always && (i_job.decode || (i_job.result == RES_OK));

  assign o_job_ready = i_rst_n && (state_r == ST_IDLE) && (!fetch || i_read_ready);
  assign accept = i_job_valid && o_job_ready;
  assign o_read_valid = i_rst_n && i_job_valid && (state_r == ST_IDLE) && fetch;
  assign o_read = '{slot: i_job.word.slot, k: data_len(i_job.word.n, i_job.word.check)};
  assign scanning = state_r == ST_SCAN;
  assign last_scan = dist_r + len_t'(CHIEN_LANES) >= code_len_r;

  // Exponent of alpha^-b
  assign neg_root = (i_job.word.first_root == '0 || i_job.word.first_root == '1) ? '0 :
      sym_t'(FIELD_ORDER) - i_job.word.first_root;

  // Sequence the word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ST_IDLE;
      flush_last_r <= 1'b0;
    end else begin
      unique case (state_r)
        ST_IDLE: begin
          if (accept) begin
            state_r <= i_job.decode ? ST_SCAN : ST_DONE;
          end
        end
        ST_SCAN: begin
          if (last_scan) begin
            state_r <= ST_FLUSH;
            flush_last_r <= 1'b0;
          end
        end
        ST_FLUSH: begin
          flush_last_r <= 1'b1;
          if (flush_last_r) begin
            state_r <= ST_DONE;
          end
        end
        ST_DONE: begin
          if (i_fix_ready) begin
            state_r <= ST_IDLE;
          end
        end
        default: state_r <= ST_IDLE;
      endcase
    end
  end

  // Latch the word fields
  always_ff @(posedge i_clk) begin
    if (accept) begin
      tag_r <= i_job.word.tag;
      resume_r <= i_job.word.resume;
      slot_r <= i_job.word.slot;
      check_r <= i_job.word.check;
      decode_r <= i_job.decode;
      soft_always_r <= i_job.soft_always;
      soft_on_fail_r <= i_job.soft_on_fail;
      fetch_r <= fetch;
      result_r <= i_job.result;
      erasures_r <= i_job.erasures;
      ext_err_r <= i_job.ext_err;
      length_r <= i_job.length;
      degree_r <= i_job.degree;
      data_count_r <= data_len(i_job.word.n, i_job.word.check);
      code_len_r <= cyclic_len(i_job.word.n, i_job.word.ext);
    end
  end

  // Load the polynomials and walk positions from n'-1 downward
  always_ff @(posedge i_clk) begin
    if (accept && i_job.decode) begin
      dist_r <= '0;
      exp_r <= '0;
      exp_step_r <= exp_fold((2 * SYM_W)'(CHIEN_LANES) * (2 * SYM_W)'(neg_root));
      for (int p = 0; p < int'(CHIEN_LANES); p++) begin
        exp_offset_r[p] <= exp_fold((2 * SYM_W)'(p) * (2 * SYM_W)'(neg_root));
      end
    end else if (scanning) begin
      dist_r <= dist_r + len_t'(CHIEN_LANES);
      exp_r  <= gf_exp_add(exp_r, exp_step_r);
    end
  end

  for (genvar i = 0; i < LOC_TERMS; i++) begin : g_loc_term
    localparam sym_t STEP = alpha_neg_pow(CHIEN_LANES * i);

    always_ff @(posedge i_clk) begin
      if (accept && i_job.decode) begin
        lambda_r[i] <= i_job.lambda[i];
        gamma_r[i]  <= i_job.gamma[i];
      end else if (scanning) begin
        lambda_r[i] <= gf_mul(lambda_r[i], STEP);
        gamma_r[i]  <= gf_mul(gamma_r[i], STEP);
      end
    end
  end

  for (genvar i = 0; i < CHK_MAX; i++) begin : g_eval_term
    localparam sym_t STEP = alpha_neg_pow(CHIEN_LANES * i);

    always_ff @(posedge i_clk) begin
      if (accept && i_job.decode) begin
        omega_r[i] <= i_job.omega[i];
      end else if (scanning) begin
        omega_r[i] <= gf_mul(omega_r[i], STEP);
      end
    end
  end

  // Evaluate Lambda, its odd part, Omega and Gamma at four positions
  for (genvar p = 0; p < CHIEN_LANES; p++) begin : g_lane
    localparam loc_poly_t TWIDDLE = lane_twiddles(p);
    sym_t lambda_even;
    sym_t lambda_odd;
    sym_t omega_value;
    sym_t gamma_value;
    len_t distance;

    always_comb begin
      lambda_even = '0;
      lambda_odd  = '0;
      gamma_value = '0;
      omega_value = '0;
      for (int i = 0; i < int'(LOC_TERMS); i++) begin
        if (i % 2 == 1) begin
          lambda_odd = lambda_odd ^ gf_mul(lambda_r[i], TWIDDLE[i]);
        end else begin
          lambda_even = lambda_even ^ gf_mul(lambda_r[i], TWIDDLE[i]);
        end
        gamma_value = gamma_value ^ gf_mul(gamma_r[i], TWIDDLE[i]);
      end
      for (int i = 0; i < int'(CHK_MAX); i++) begin
        omega_value = omega_value ^ gf_mul(omega_r[i], TWIDDLE[i]);
      end
    end

    assign distance = dist_r + len_t'(p);
    assign lane_root[p] = (lambda_even ^ lambda_odd) == '0;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        eval_valid_r[p] <= 1'b0;
      end else begin
        eval_valid_r[p] <= scanning && (distance < code_len_r);
      end
    end

    always_ff @(posedge i_clk) begin
      if (scanning) begin
        eval_root_r[p] <= lane_root[p];
      end
    end

    // Load the Forney operands only at a root, so the value multipliers stay still between roots
    always_ff @(posedge i_clk) begin
      if (scanning && lane_root[p]) begin
        eval_erased_r[p] <= gamma_value == '0;
        eval_odd_r[p] <= lambda_odd;
        eval_omega_r[p] <= omega_value;
        eval_exp_r[p] <= gf_exp_add(exp_r, exp_offset_r[p]);
        eval_pos_r[p] <= pos_t'(code_len_r - len_t'(1) - distance);
      end
    end

    // Forney value X^-b Omega(X^-1) / Lambda_odd(X^-1), where X Lambda_odd is Lambda'
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        value_root_r[p] <= 1'b0;
      end else begin
        value_root_r[p] <= eval_valid_r[p] && eval_root_r[p];
      end
    end

    always_ff @(posedge i_clk) begin
      if (eval_valid_r[p] && eval_root_r[p]) begin
        value_erased_r[p] <= eval_erased_r[p];
        value_r[p] <= gf_mul(
            gf_mul(gf_alpha_pow(eval_exp_r[p]), eval_omega_r[p]), gf_inv(eval_odd_r[p])
        );
        value_pos_r[p] <= eval_pos_r[p];
      end
    end
  end

  // Count roots and collect data-position corrections
  lane_mask_t                   clean_root;
  lane_mask_t                   fix_want;
  logic       [ LANE_CNT_W-1:0] root_add;
  logic       [ LANE_CNT_W-1:0] clean_add;
  fix_cnt_t   [CHIEN_LANES-1:0] fix_index;
  fix_cnt_t                     fix_total;

  always_comb begin
    fix_cnt_t running;
    root_add  = '0;
    clean_add = '0;
    running   = fix_count_r;
    for (int p = 0; p < int'(CHIEN_LANES); p++) begin
      clean_root[p] = value_root_r[p] && !value_erased_r[p];
      fix_want[p] = value_root_r[p] && (len_t'(value_pos_r[p]) < data_count_r) &&
          (value_r[p] != '0);
      root_add = root_add + LANE_CNT_W'(value_root_r[p]);
      clean_add = clean_add + LANE_CNT_W'(clean_root[p]);
      fix_index[p] = running;
      running = running + fix_cnt_t'(fix_want[p]);
    end
    fix_total = running;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || accept) begin
      roots_r <= '0;
      clean_roots_r <= '0;
      zero_value_r <= 1'b0;
      fix_count_r <= '0;
    end else if (value_root_r != '0) begin
      roots_r <= roots_r + chk_t'(root_add);
      clean_roots_r <= clean_roots_r + chk_t'(clean_add);
      for (int p = 0; p < int'(CHIEN_LANES); p++) begin
        if (clean_root[p] && value_r[p] == '0) begin
          zero_value_r <= 1'b1;
        end
      end
      fix_count_r <= fix_total;
    end
  end

  for (genvar e = 0; e < FIX_MAX; e++) begin : g_fix
    always_ff @(posedge i_clk) begin
      for (int p = 0; p < int'(CHIEN_LANES); p++) begin
        if (fix_want[p] && fix_index[p] == fix_cnt_t'(e)) begin
          fix_pos_r[e] <= value_pos_r[p];
          fix_val_r[e] <= value_r[p];
        end
      end
    end
  end

  // Judge the word once every position is counted
  logic [WEIGHT_W-1:0] weight;
  chk_t                errors;
  logic                fail;
  logic                to_soft;
  logic [         7:0] erasures_byte;

  // Report 255 for a count of 256, which only an all-erased word reaches
  assign erasures_byte = erasures_r[N_W-1] ? '1 : erasures_r[7:0];

  assign errors = clean_roots_r + chk_t'(ext_err_r);
  assign weight = {1'b0, errors, 1'b0} + WEIGHT_W'(erasures_r);
  assign fail = (roots_r != degree_r) || (roots_r != length_r) ||
      (weight > WEIGHT_W'(check_r)) || zero_value_r;

  // Hand the word on when its policy asks for it or the hard decision fails
  assign to_soft = soft_always_r ||
      (soft_on_fail_r && (decode_r ? fail : (result_r == RES_FAILED)));

  always_comb begin
    o_fix = '0;
    o_fix.tag = tag_r;
    o_fix.resume = resume_r;
    o_fix.slot = slot_r;
    o_fix.k = data_count_r;
    o_fix.fetched = fetch_r;
    o_fix.fix_pos = fix_pos_r;
    o_fix.fix_val = fix_val_r;
    o_fix.to_soft = to_soft;
    if (to_soft) begin
      o_fix.has_data = 1'b0;
      o_fix.result = RES_FAILED;
      o_fix.errors = '0;
      o_fix.erasures = '0;
      o_fix.fix_count = '0;
    end else if (decode_r) begin
      o_fix.has_data = !fail;
      o_fix.result = fail ? RES_FAILED : RES_CORRECTED;
      o_fix.errors = fail ? '0 : 8'(errors);
      o_fix.erasures = fail ? '0 : erasures_byte;
      o_fix.fix_count = fail ? '0 : fix_count_r;
    end else begin
      o_fix.has_data = result_r == RES_OK;
      o_fix.result = result_r;
      o_fix.errors = '0;
      o_fix.erasures = (result_r == RES_OK) ? erasures_byte : '0;
      o_fix.fix_count = '0;
    end
  end

  assign o_fix_valid = i_rst_n && (state_r == ST_DONE);
  assign o_busy = state_r != ST_IDLE;

`ifndef SYNTHESIS
  property p_fix_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_fix_valid && !i_fix_ready) |=> (o_fix_valid && $stable(
        o_fix
    ));
  endproperty
  a_fix_stable :
  assert property (p_fix_stable);

  property p_no_data_after_failure;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_fix_valid && o_fix.result != RES_OK && o_fix.result != RES_CORRECTED) |-> !o_fix.has_data;
  endproperty
  a_no_data_after_failure :
  assert property (p_no_data_after_failure);

  property p_soft_has_no_data;
    @(posedge i_clk) disable iff (!i_rst_n) (o_fix_valid && o_fix.to_soft) |-> !o_fix.has_data;
  endproperty
  a_soft_has_no_data :
  assert property (p_soft_has_no_data);

  property p_soft_always_not_fetched;
    @(posedge i_clk) disable iff (!i_rst_n) (o_fix_valid && soft_always_r) |-> !o_fix.fetched;
  endproperty
  a_soft_always_not_fetched :
  assert property (p_soft_always_not_fetched);

  // A nonzero locator of degree 32 or less has at most 32 roots
  property p_list_fits;
    @(posedge i_clk) disable iff (!i_rst_n) fix_total <= fix_cnt_t'(FIX_MAX);
  endproperty
  a_list_fits :
  assert property (p_list_fits);

  // Forney operands change only with a root
  property p_forney_operands_still;
    @(posedge i_clk) disable iff (!i_rst_n) !(scanning && lane_root != '0) |=> $stable(
        eval_odd_r
    ) && $stable(
        eval_omega_r
    ) && $stable(
        eval_exp_r
    );
  endproperty
  a_forney_operands_still :
  assert property (p_forney_operands_still);

  property p_quiet_when_idle;
    @(posedge i_clk) disable iff (!i_rst_n) (state_r == ST_IDLE) |-> (eval_valid_r == '0);
  endproperty
  a_quiet_when_idle :
  assert property (p_quiet_when_idle);
`endif

endmodule
