// RM_IHPSG13_2P_64x32_c2 model

`timescale 1ns / 1ps

module RM_IHPSG13_2P_64x32_c2 (
    input  logic        A_CLK,
    input  logic        A_MEN,
    input  logic        A_WEN,
    input  logic        A_REN,
    input  logic [ 5:0] A_ADDR,
    input  logic [31:0] A_DIN,
    input  logic        A_DLY,
    output logic [31:0] A_DOUT,
    input  logic        B_CLK,
    input  logic        B_MEN,
    input  logic        B_WEN,
    input  logic        B_REN,
    input  logic [ 5:0] B_ADDR,
    input  logic [31:0] B_DIN,
    input  logic        B_DLY,
    output logic [31:0] B_DOUT
);

  // This macro has no bit mask, so every bit of a write is taken
  bth_gl_sram #(
      .ADDR_W(6),
      .WIDTH (32)
  ) u_core (
      .i_a_clk   (A_CLK),
      .i_a_enable(A_MEN),
      .i_a_write (A_WEN),
      .i_a_read  (A_REN),
      .i_a_addr  (A_ADDR),
      .i_a_data  (A_DIN),
      .i_a_mask  ('1),
      .i_a_delay (A_DLY),
      .i_a_bist  (1'b0),
      .o_a_data  (A_DOUT),
      .i_b_clk   (B_CLK),
      .i_b_enable(B_MEN),
      .i_b_write (B_WEN),
      .i_b_read  (B_REN),
      .i_b_addr  (B_ADDR),
      .i_b_data  (B_DIN),
      .i_b_mask  ('1),
      .i_b_delay (B_DLY),
      .i_b_bist  (1'b0),
      .o_b_data  (B_DOUT)
  );

endmodule
