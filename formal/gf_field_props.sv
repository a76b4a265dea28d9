// GF(2^8) multiplier and inverse properties

module gf_field_props
  import bth_pkg::*;
(
    input sym_t i_a,
    input sym_t i_b
);

  sym_t product;
  sym_t inverse;
  sym_t check_product;
  sym_t expected_product;
  sym_t expected_inverse;
  logic [SYM_W:0] log_sum;
  logic [SYM_W-1:0] product_log;

  bth_gf_mul u_mul (
      .i_a      (i_a),
      .i_b      (i_b),
      .o_product(product)
  );

  bth_gf_inv u_inv (
      .i_a      (i_a),
      .o_inverse(inverse)
  );

  bth_gf_mul u_check_mul (
      .i_a      (i_a),
      .i_b      (inverse),
      .o_product(check_product)
  );

  // Add logarithms modulo 255
  assign log_sum = {1'b0, bth_gf_tables_pkg::gf_log_table(i_a)} +
      {1'b0, bth_gf_tables_pkg::gf_log_table(i_b)};
  assign product_log = (log_sum >= (SYM_W + 1)'(FIELD_ORDER)) ?
      SYM_W'(log_sum - (SYM_W + 1)'(FIELD_ORDER)) : log_sum[SYM_W-1:0];

  // Look up the reference results
  assign expected_product = ((i_a == '0) || (i_b == '0)) ? '0 :
      bth_gf_tables_pkg::gf_exp_table(product_log);
  assign expected_inverse = (i_a == '0) ? '0 :
      bth_gf_tables_pkg::gf_exp_table(SYM_W'(FIELD_ORDER) - bth_gf_tables_pkg::gf_log_table(i_a));

  // Compare with the tables
  always_comb begin
    a_mul_table : assert (product == expected_product);
    a_inv_table : assert (inverse == expected_inverse);
    a_inv_product : assert ((i_a == '0) || (check_product == sym_t'(1)));
  end

endmodule
