// GF(2^8) inverse

module bth_gf_inv
  import bth_pkg::*;
(
    input  sym_t i_a,
    output sym_t o_inverse
);

  assign o_inverse = bth_gf_pkg::gf_inv(i_a);

endmodule
