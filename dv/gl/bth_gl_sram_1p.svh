// One-port SRAM macro shell

`ifndef BTH_GL_SRAM_1P_SVH
`define BTH_GL_SRAM_1P_SVH

// Declare a one-port macro with bit mask and BIST pins
`define BTH_GL_SRAM_1P(NAME, ADDR_BITS, DATA_BITS) \
module NAME ( \
    input  logic                 A_CLK, \
    input  logic                 A_MEN, \
    input  logic                 A_WEN, \
    input  logic                 A_REN, \
    input  logic [ADDR_BITS-1:0] A_ADDR, \
    input  logic [DATA_BITS-1:0] A_DIN, \
    input  logic                 A_DLY, \
    output logic [DATA_BITS-1:0] A_DOUT, \
    input  logic [DATA_BITS-1:0] A_BM, \
    input  logic                 A_BIST_CLK, \
    input  logic                 A_BIST_EN, \
    input  logic                 A_BIST_MEN, \
    input  logic                 A_BIST_WEN, \
    input  logic                 A_BIST_REN, \
    input  logic [ADDR_BITS-1:0] A_BIST_ADDR, \
    input  logic [DATA_BITS-1:0] A_BIST_DIN, \
    input  logic [DATA_BITS-1:0] A_BIST_BM \
); \
  bth_gl_sram #( \
      .ADDR_W(ADDR_BITS), \
      .WIDTH (DATA_BITS) \
  ) u_core ( \
      .i_a_clk   (A_CLK), \
      .i_a_enable(A_MEN), \
      .i_a_write (A_WEN), \
      .i_a_read  (A_REN), \
      .i_a_addr  (A_ADDR), \
      .i_a_data  (A_DIN), \
      .i_a_mask  (A_BM), \
      .i_a_delay (A_DLY), \
      .i_a_bist  (A_BIST_EN), \
      .o_a_data  (A_DOUT), \
      .i_b_clk   (1'b0), \
      .i_b_enable(1'b0), \
      .i_b_write (1'b0), \
      .i_b_read  (1'b0), \
      .i_b_addr  ('0), \
      .i_b_data  ('0), \
      .i_b_mask  ('0), \
      .i_b_delay (1'b1), \
      .i_b_bist  (1'b0), \
      .o_b_data  () \
  ); \
endmodule

`endif
