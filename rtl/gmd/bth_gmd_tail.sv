// Tail row lanes

module bth_gmd_tail
  import bth_pkg::*;
  import bth_gmd_pkg::*;
(
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start,
    input  chk_t         i_check,
    input  attempt_t     i_limit,
    input  lane_vec_t    i_sigma,
    input  lane_vec_t    i_tau,
    output logic         o_busy,
    output logic         o_done,
    output logic         o_step_valid,
    output step_idx_t    o_step_index,
    output step_t        o_step,
    output step_count_t  o_steps,
    output logic         o_cp_valid,
    output checkpoint_t  o_cp,
    output logic         o_out_valid,
    input  logic         i_out_ready,
    output gmd_tail_cp_t o_out
);

  localparam int unsigned SETS = 2;

  // Lane values of both sets
  lane_vec_t   [  SETS-1:0] lambda_r;
  lane_vec_t   [  SETS-1:0] dlambda_r;
  lane_vec_t   [  SETS-1:0] delta_r;
  lane_vec_t   [  SETS-1:0] ddelta_r;

  // Control
  logic        [ LANES-1:0] nonzero_a;
  logic        [ LANES-1:0] nonzero_b;
  logic                     cp_ready;
  logic                     step;
  logic                     step_force;
  logic                     target_bit;
  reg_set_e                 target;
  logic        [LANE_W-1:0] step_point;
  logic        [ LANES-1:0] point_onehot;
  logic                     cp_valid;
  attempt_t                 cp_m;
  logic                     cp_low_bit;
  reg_set_e                 cp_low;
  order_t                   cp_order;
  step_count_t              steps;

  always_comb begin
    for (int j = 0; j < int'(LANES); j++) begin
      nonzero_a[j] = delta_r[SET_A][j] != '0;
      nonzero_b[j] = delta_r[SET_B][j] != '0;
    end
  end

  bth_gmd_ctrl #(
      .LANES    (LANES),
      .CHECK_MAX(CHK_MAX)
  ) u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_limit       (i_limit),
      .i_nonzero_a   (nonzero_a),
      .i_nonzero_b   (nonzero_b),
      .i_cp_ready    (cp_ready),
      .o_busy        (o_busy),
      .o_done        (o_done),
      .o_step        (step),
      .o_step_force  (step_force),
      .o_step_target (target_bit),
      .o_step_point  (step_point),
      .o_point_onehot(point_onehot),
      .o_steps       (steps),
      .o_cp_valid    (cp_valid),
      .o_cp_m        (cp_m),
      .o_cp_low      (cp_low_bit),
      .o_cp_order    (cp_order)
  );

  assign target = reg_set_e'(target_bit);
  assign cp_low = reg_set_e'(cp_low_bit);

  // Select the point values with the one-hot point
  sym_t delta_a_point;
  sym_t delta_b_point;
  sym_t location;

  always_comb begin
    delta_a_point = '0;
    delta_b_point = '0;
    location = '0;
    for (int j = 0; j < int'(LANES); j++) begin
      delta_a_point = delta_a_point | (delta_r[SET_A][j] & {SYM_W{point_onehot[j]}});
      delta_b_point = delta_b_point | (delta_r[SET_B][j] & {SYM_W{point_onehot[j]}});
      location = location | (i_tau[j] & {SYM_W{point_onehot[j]}});
    end
  end

  // Step every lane
  lane_vec_t factor_a;
  lane_vec_t factor_b;
  lane_vec_t lambda_nxt;
  lane_vec_t dlambda_nxt;
  lane_vec_t delta_nxt;
  lane_vec_t ddelta_nxt;

  // A force scales each set by the other set's discrepancy at the point, so the factors
  // need no target select
  always_comb begin
    for (int j = 0; j < int'(LANES); j++) begin
      sym_t shift_factor;
      shift_factor = i_tau[j] ^ location;
      if (step_force) begin
        factor_a[j] = delta_b_point;
        factor_b[j] = delta_a_point;
      end else begin
        factor_a[j] = (target == SET_A) ? shift_factor : '0;
        factor_b[j] = (target == SET_B) ? shift_factor : '0;
      end
    end
  end

  // Scale both sets and add
  always_comb begin
    for (int j = 0; j < int'(LANES); j++) begin
      sym_t lambda_old;
      sym_t delta_old;
      lambda_old = lambda_r[target][j];
      delta_old = delta_r[target][j];
      lambda_nxt[j] = gf_mul_late(lambda_r[SET_A][j], factor_a[j]) ^
          gf_mul_late(lambda_r[SET_B][j], factor_b[j]);
      dlambda_nxt[j] = gf_mul_late(dlambda_r[SET_A][j], factor_a[j]) ^
          gf_mul_late(dlambda_r[SET_B][j], factor_b[j]) ^ (step_force ? '0 : lambda_old);
      delta_nxt[j] = gf_mul_late(delta_r[SET_A][j], factor_a[j]) ^
          gf_mul_late(delta_r[SET_B][j], factor_b[j]);
      ddelta_nxt[j] = gf_mul_late(ddelta_r[SET_A][j], factor_a[j]) ^
          gf_mul_late(ddelta_r[SET_B][j], factor_b[j]) ^ (step_force ? '0 : delta_old);
    end
  end

  // Load the starting row, then update the target set on each step
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      for (int j = 0; j < int'(LANES); j++) begin
        logic active;
        active = chk_t'(j) < i_check;
        lambda_r[SET_A][j]  <= active ? sym_t'(1) : '0;
        dlambda_r[SET_A][j] <= '0;
        delta_r[SET_A][j]   <= active ? i_sigma[j] : '0;
        ddelta_r[SET_A][j]  <= '0;
        lambda_r[SET_B][j]  <= '0;
        dlambda_r[SET_B][j] <= '0;
        delta_r[SET_B][j]   <= active ? sym_t'(1) : '0;
        ddelta_r[SET_B][j]  <= '0;
      end
    end else if (step) begin
      lambda_r[target]  <= lambda_nxt;
      dlambda_r[target] <= dlambda_nxt;
      delta_r[target]   <= delta_nxt;
      ddelta_r[target]  <= ddelta_nxt;
    end
  end

  // Record the step, with a the low set's discrepancy and b the high set's
  always_comb begin
    o_step = '{
        kind: step_force ? STEP_FORCE : STEP_SHIFT,
        target: target,
        point: step_point,
        location: location,
        a: '0,
        b: '0
    };
    if (step_force) begin
      o_step.a = (target == SET_A) ? delta_b_point : delta_a_point;
      o_step.b = (target == SET_A) ? delta_a_point : delta_b_point;
    end
  end

  assign o_step_valid = step;
  assign o_step_index = step_idx_t'(steps);
  assign o_steps = steps;
  assign o_cp_valid = cp_valid;
  assign o_cp = '{m: cp_m, steps: steps, low: cp_low, order: cp_order};

  // Hold each checkpoint's values until bth_sel takes them
  logic out_valid_r;
  gmd_tail_cp_t out_r;

  assign cp_ready = !out_valid_r || i_out_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (cp_valid) begin
      out_valid_r <= 1'b1;
    end else if (i_out_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (cp_valid) begin
      out_r <= '{
          cp: o_cp,
          lambda: lambda_r[cp_low],
          dlambda: dlambda_r[cp_low],
          delta: delta_r[cp_low],
          ddelta: ddelta_r[cp_low]
      };
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out = out_r;

`ifndef SYNTHESIS
  // Lanes before the point are met by both sets
  logic behind_clear;

  always_comb begin
    behind_clear = 1'b1;
    for (int j = 0; j < int'(LANES); j++) begin
      if ((j < int'(step_point)) && ((delta_r[SET_A][j] != '0) || (delta_r[SET_B][j] != '0))) begin
        behind_clear = 1'b0;
      end
    end
  end

  property p_behind_clear;
    @(posedge i_clk) disable iff (!i_rst_n) step |-> behind_clear;
  endproperty
  a_behind_clear :
  assert property (p_behind_clear);

  // A catch-up shift never meets a zero discrepancy
  property p_catch_up_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n)
    (step && !step_force && (target != cp_low)) |->
        (((target == SET_A) ? delta_a_point : delta_b_point) != '0);
  endproperty
  a_catch_up_nonzero :
  assert property (p_catch_up_nonzero);

  // A force clears the high set at the point, which is the other set in the shift after it
  property p_force_clears;
    @(posedge i_clk) disable iff (!i_rst_n)
    (step && step_force) |=> (((target == SET_A) ? delta_b_point : delta_a_point) == '0);
  endproperty
  a_force_clears :
  assert property (p_force_clears);

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (out_valid_r && !i_out_ready) |=> (out_valid_r && $stable(
        out_r
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);
`endif

endmodule
