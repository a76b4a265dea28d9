// Body row step unit

module bth_gmd_body_step
  import bth_pkg::*;
  import bth_gmd_pkg::*;
(
    /* verilator lint_off UNUSEDSIGNAL */
    // A body lane needs the location of the point, not its lane index
    input  step_t           i_step,
    /* verilator lint_on UNUSEDSIGNAL */
    input  lane_vec_t       i_location,
    input  lane_vec_t [1:0] i_lambda,
    input  lane_vec_t [1:0] i_dlambda,
    input  lane_vec_t [1:0] i_k,
    output lane_vec_t [1:0] o_lambda,
    output lane_vec_t [1:0] o_dlambda,
    output lane_vec_t [1:0] o_k
);

  reg_set_e target;
  logic shift;

  assign target = i_step.target;
  assign shift  = i_step.kind == STEP_SHIFT;

  // The factor of the other set is b, which a shift leaves at zero
  always_comb begin
    o_lambda  = i_lambda;
    o_dlambda = i_dlambda;
    o_k       = i_k;
    for (int i = 0; i < int'(LANES); i++) begin
      sym_t factor_target;
      sym_t factor_a;
      sym_t factor_b;
      factor_target = shift ? (i_location[i] ^ i_step.location) : i_step.a;
      factor_a = (target == SET_A) ? factor_target : i_step.b;
      factor_b = (target == SET_B) ? factor_target : i_step.b;
      o_lambda[target][i] = gf_mul_late(factor_a, i_lambda[SET_A][i]) ^
          gf_mul_late(factor_b, i_lambda[SET_B][i]);
      o_dlambda[target][i] = gf_mul_late(factor_a, i_dlambda[SET_A][i]) ^
          gf_mul_late(factor_b, i_dlambda[SET_B][i]) ^ (shift ? i_lambda[target][i] : '0);
      o_k[target][i] = gf_mul_late(factor_a, i_k[SET_A][i]) ^ gf_mul_late(factor_b, i_k[SET_B][i]);
    end
  end

endmodule
