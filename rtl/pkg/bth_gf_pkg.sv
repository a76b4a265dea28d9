// GF(2^8) arithmetic

package bth_gf_pkg;

  import bth_pkg::SYM_W;
  import bth_pkg::FIELD_POLY;
  import bth_pkg::sym_t;

  // Multiply, bit-parallel with reduction by the field polynomial
  function automatic sym_t gf_mul(sym_t a, sym_t b);
    logic [2*SYM_W-2:0] product;
    product = '0;
    for (int i = 0; i < SYM_W; i++) begin
      if (b[i]) begin
        product = product ^ ((2 * SYM_W - 1)'(a) << i);
      end
    end
    for (int i = 2 * SYM_W - 2; i >= SYM_W; i--) begin
      if (product[i]) begin
        product = product ^ ((2 * SYM_W - 1)'(FIELD_POLY) << (i - SYM_W));
      end
    end
    return product[SYM_W-1:0];
  endfunction

  // Multiply by alpha
  function automatic sym_t gf_mul_alpha(sym_t a);
    return gf_mul(a, sym_t'(2));
  endfunction

  // Inverse, zero maps to zero
  function automatic sym_t gf_inv(sym_t a);
    return bth_gf_tables_pkg::gf_inv_table(a);
  endfunction

  // Alpha to a power in 0..255
  function automatic sym_t gf_alpha_pow(logic [SYM_W-1:0] power);
    return bth_gf_tables_pkg::gf_exp_table(power);
  endfunction

  // Log base alpha, zero maps to zero
  function automatic logic [SYM_W-1:0] gf_log(sym_t a);
    return bth_gf_tables_pkg::gf_log_table(a);
  endfunction

  // Exponent sum modulo 255
  function automatic logic [SYM_W-1:0] gf_exp_add(logic [SYM_W-1:0] a, logic [SYM_W-1:0] b);
    logic [SYM_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    if (sum >= (SYM_W + 1)'(bth_pkg::FIELD_ORDER)) begin
      sum = sum - (SYM_W + 1)'(bth_pkg::FIELD_ORDER);
    end
    return sum[SYM_W-1:0];
  endfunction

endpackage
