// GF(2^8) multiplier

module bth_gf_mul
  import bth_pkg::*;
(
    input  sym_t i_a,
    input  sym_t i_b,
    output sym_t o_product
);

  assign o_product = bth_gf_pkg::gf_mul(i_a, i_b);

endmodule
