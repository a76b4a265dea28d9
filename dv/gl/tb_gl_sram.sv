// SRAM macro model check

`timescale 1ns / 1ps

module tb_gl_sram;

  localparam int ADDR_W = 6;
  localparam int WIDTH = 32;
  localparam int DEPTH = 2 ** ADDR_W;
  localparam int RANDOM_EDGES = 2000;

  logic              clk;
  logic              a_men;
  logic              a_wen;
  logic              a_ren;
  logic [ADDR_W-1:0] a_addr;
  logic [ WIDTH-1:0] a_din;
  logic [ WIDTH-1:0] a_dout;
  logic              b_men;
  logic              b_wen;
  logic              b_ren;
  logic [ADDR_W-1:0] b_addr;
  logic [ WIDTH-1:0] b_din;
  logic [ WIDTH-1:0] b_dout;
  logic [ WIDTH-1:0] mask;
  logic [ WIDTH-1:0] single_dout;
  logic [ WIDTH-1:0] unmasked_dout;

  logic [ WIDTH-1:0] expected      [DEPTH];
  logic [ WIDTH-1:0] expected_dout;
  int                errors;
  int                reads;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Two-port macro, port A writes and port B reads as the RAM wrapper uses it
  RM_IHPSG13_2P_64x32_c2 u_two_port (
      .A_CLK (clk),
      .A_MEN (a_men),
      .A_WEN (a_wen),
      .A_REN (a_ren),
      .A_ADDR(a_addr),
      .A_DIN (a_din),
      .A_DLY (1'b1),
      .A_DOUT(a_dout),
      .B_CLK (clk),
      .B_MEN (b_men),
      .B_WEN (b_wen),
      .B_REN (b_ren),
      .B_ADDR(b_addr),
      .B_DIN (b_din),
      .B_DLY (1'b1),
      .B_DOUT(b_dout)
  );

  // One-port macro with bit mask, driven from port A
  RM_IHPSG13_1P_64x64_c2_bm_bist u_one_port (
      .A_CLK      (clk),
      .A_MEN      (a_men),
      .A_WEN      (a_wen),
      .A_REN      (a_ren),
      .A_ADDR     (a_addr),
      .A_DIN      ({a_din, a_din}),
      .A_DLY      (1'b1),
      .A_DOUT     ({single_dout, unmasked_dout}),
      .A_BM       ({mask, 32'h0}),
      .A_BIST_CLK (1'b0),
      .A_BIST_EN  (1'b0),
      .A_BIST_MEN (1'b0),
      .A_BIST_WEN (1'b0),
      .A_BIST_REN (1'b0),
      .A_BIST_ADDR(6'h00),
      .A_BIST_DIN (64'h0),
      .A_BIST_BM  (64'h0)
  );

  task automatic check(string what, logic [WIDTH-1:0] seen, logic [WIDTH-1:0] want);
    if (seen !== want) begin
      errors++;
      if (errors <= 10) $display("ERROR %s: %h, expected %h", what, seen, want);
    end
  endtask

  initial begin
    errors = 0;
    reads = 0;
    {a_men, a_wen, a_ren, b_men, b_wen, b_ren} = '0;
    a_addr = '0;
    b_addr = '0;
    a_din = '0;
    b_din = '0;
    mask = '1;
    @(negedge clk);

    // Fill the two-port array through port A, every word
    for (int row = 0; row < DEPTH; row++) begin
      {a_men, a_wen, a_ren} = 3'b110;
      a_addr = ADDR_W'(row);
      a_din = $urandom;
      expected[row] = a_din;
      @(negedge clk);
    end
    a_men = 1'b0;

    // Random writes on A and reads on B at different rows, checked a cycle later
    for (int step = 0; step < RANDOM_EDGES; step++) begin
      a_men  = $urandom_range(0, 1);
      a_wen  = $urandom_range(0, 1);
      a_ren  = 1'b0;
      a_addr = $urandom;
      a_din  = $urandom;
      b_men  = $urandom_range(0, 1);
      b_ren  = $urandom_range(0, 1);
      b_addr = $urandom;
      if (b_addr == a_addr) b_addr = b_addr + 1'b1;
      if (b_men && b_ren) expected_dout = expected[b_addr];
      if (a_men && a_wen) expected[a_addr] = a_din;
      @(negedge clk);
      if (b_men && b_ren) begin
        reads++;
        check($sformatf("read of row %0d", b_addr), b_dout, expected_dout);
      end else if (reads != 0) begin
        check("held read data", b_dout, expected_dout);
      end
    end

    // A write with read enable also drives the written word out
    {a_men, a_wen, a_ren} = 3'b111;
    a_addr = 6'd5;
    a_din = 32'h1234_5678;
    expected[5] = a_din;
    @(negedge clk);
    check("write-through", a_dout, 32'h1234_5678);

    // A write without read enable leaves the output alone
    {a_men, a_wen, a_ren} = 3'b110;
    a_addr = 6'd6;
    a_din = 32'hCAFE_F00D;
    expected[6] = a_din;
    @(negedge clk);
    check("output after a plain write", a_dout, 32'h1234_5678);

    // A read of the row written on the edge before returns the new word
    {a_men, a_wen, a_ren} = 3'b110;
    a_addr = 6'd12;
    a_din = 32'h600D_0012;
    expected[12] = a_din;
    @(negedge clk);
    {a_men, a_wen, a_ren} = 3'b000;
    {b_men, b_wen, b_ren} = 3'b101;
    b_addr = 6'd12;
    @(negedge clk);
    check("read after a write of the same row", b_dout, 32'h600D_0012);

    // A read and a write of one row on one edge make the read data unknown
    {a_men, a_wen, a_ren} = 3'b110;
    {b_men, b_wen, b_ren} = 3'b101;
    a_addr = 6'd9;
    b_addr = 6'd9;
    a_din = 32'h0F0F_0F0F;
    @(negedge clk);
    check("read of the row being written", b_dout, 'x);
    {a_men, a_wen, a_ren, b_men, b_wen, b_ren} = '0;

    // An unknown memory enable on a write spoils the addressed row only
    {a_men, a_wen, a_ren} = 3'bx10;
    a_addr = 6'd10;
    @(negedge clk);
    {a_men, a_wen, a_ren} = 3'b101;
    @(negedge clk);
    check("row after a write of unknown enable", a_dout, 'x);
    a_addr = 6'd11;
    @(negedge clk);
    check("neighbour of that row", a_dout, expected[11]);

    // The bit mask of the one-port macro keeps the bits whose mask bit is low
    {a_men, a_wen, a_ren} = 3'b110;
    a_addr = 6'd20;
    mask = '1;
    a_din = 32'hAAAA_AAAA;
    @(negedge clk);
    mask  = 32'h0000_FFFF;
    a_din = 32'h5555_5555;
    @(negedge clk);
    {a_men, a_wen, a_ren} = 3'b101;
    @(negedge clk);
    check("masked write", single_dout, 32'hAAAA_5555);
    a_men = 1'b0;

    $display("sram: %0d reads checked", reads);
    if (errors == 0 && reads != 0) $display("PASS tb_gl_sram");
    else $display("FAIL tb_gl_sram, %0d errors", errors);
    $finish;
  end

endmodule
