// GF(2^8) multiplier and inverse testbench

module tb_gf;
  import bth_pkg::*;

  localparam int unsigned TABLE_SIZE = FIELD_ORDER + 1;
  localparam int unsigned PAIRS = TABLE_SIZE * TABLE_SIZE;
  localparam int unsigned WATCHDOG_CYCLES = PAIRS + 100;
  localparam int unsigned REPORT_EVERY = PAIRS / 8;

  logic clk;
  logic running;
  sym_t a;
  sym_t b;
  sym_t product;
  sym_t inverse;
  sym_t check_product;
  sym_t expected_product;
  sym_t expected_inverse;
  sym_t exp_table[TABLE_SIZE];
  sym_t log_table[TABLE_SIZE];
  int unsigned product_checks;
  int unsigned inverse_checks;
  int unsigned mismatches;
  int unsigned cycles;

  bth_gf_mul u_mul (
      .i_a      (a),
      .i_b      (b),
      .o_product(product)
  );

  bth_gf_inv u_inv (
      .i_a      (a),
      .o_inverse(inverse)
  );

  bth_gf_mul u_check_mul (
      .i_a      (a),
      .i_b      (inverse),
      .o_product(check_product)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Reference results from the log and antilog tables
  always_comb begin
    if ((a == '0) || (b == '0)) begin
      expected_product = '0;
    end else begin
      expected_product = exp_table[(int'(log_table[a])+int'(log_table[b]))%FIELD_ORDER];
    end
    if (a == '0) begin
      expected_inverse = '0;
    end else begin
      expected_inverse = exp_table[(FIELD_ORDER-int'(log_table[a]))%FIELD_ORDER];
    end
  end

  // Count the samples that the properties check
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (running) begin
      product_checks <= product_checks + 1;
      if (b == '0) begin
        inverse_checks <= inverse_checks + 1;
      end
    end
    if (cycles > WATCHDOG_CYCLES) begin
      $fatal(1, "FAIL: tb_gf watchdog after %0d cycles", cycles);
    end
  end

  // Load the tables and check that they agree with each other
  task automatic load_tables();
    string vec_dir;
    if (!$value$plusargs("VEC_DIR=%s", vec_dir)) begin
      $fatal(1, "FAIL: +VEC_DIR=<dir> is required");
    end
    $readmemh({vec_dir, "/exp.hex"}, exp_table);
    $readmemh({vec_dir, "/log.hex"}, log_table);
    for (int power = 0; power < FIELD_ORDER; power++) begin
      if (int'(log_table[exp_table[power]]) != power) begin
        $fatal(1, "FAIL: tables in %s disagree at power %0d", vec_dir, power);
      end
    end
    $display("tb_gf: tables loaded from %s", vec_dir);
  endtask

  initial begin
    running = 1'b0;
    a = '0;
    b = '0;
    product_checks = 0;
    inverse_checks = 0;
    mismatches = 0;
    cycles = 0;
    load_tables();

    // Sweep every operand pair, one per cycle
    @(posedge clk);
    for (int pair = 0; pair < PAIRS; pair++) begin
      running <= 1'b1;
      {a, b} <= (2 * SYM_W)'(pair);
      if ((pair > 0) && (pair % REPORT_EVERY == 0)) begin
        $display("tb_gf: %0d of %0d pairs applied", pair, PAIRS);
      end
      @(posedge clk);
    end
    running <= 1'b0;
    repeat (2) @(posedge clk);

    // Report
    if (product_checks != PAIRS || inverse_checks != TABLE_SIZE) begin
      $fatal(1, "FAIL: checked %0d products and %0d inverses, expected %0d and %0d",
             product_checks, inverse_checks, PAIRS, TABLE_SIZE);
    end
    if (mismatches != 0) begin
      $fatal(1, "FAIL: %0d mismatches", mismatches);
    end
    $display("PASS: tb_gf checked %0d products and %0d inverses", product_checks, inverse_checks);
    $finish;
  end

  property p_mul_table;
    @(posedge clk) running |-> (product == expected_product);
  endproperty
  a_mul_table :
  assert property (p_mul_table)
  else begin
    mismatches++;
    $error("FAIL: %02h * %02h gave %02h, expected %02h", a, b, product, expected_product);
  end

  property p_inv_table;
    @(posedge clk) running |-> (inverse == expected_inverse);
  endproperty
  a_inv_table :
  assert property (p_inv_table)
  else begin
    mismatches++;
    $error("FAIL: inverse of %02h gave %02h, expected %02h", a, inverse, expected_inverse);
  end

  property p_inv_product;
    @(posedge clk) (running && (a != '0)) |-> (check_product == sym_t'(1));
  endproperty
  a_inv_product :
  assert property (p_inv_product)
  else begin
    mismatches++;
    $error("FAIL: %02h times its inverse %02h gave %02h", a, inverse, check_product);
  end

endmodule
