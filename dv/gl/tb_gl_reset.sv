// Gate-level reset from unknown state

`timescale 1ns / 100fs

module tb_gl_reset;

  localparam int RESET_CYCLES = `RESET_CYCLES_MIN;
  localparam int AFTER_CYCLES = 64;
  localparam int CONTROLS = 11;
  localparam realtime CLOCK_HALF = 7.8125ns;

  logic                 clk;
  logic                 rst_n;

  // Control outputs, in the order of the names below
  logic                 pready;
  logic                 pslverr;
  logic                 awvalid;
  logic                 wvalid;
  logic                 bready;
  logic                 arvalid;
  logic                 rready;
  logic                 irq;
  logic                 qacceptn;
  logic                 qdeny;
  logic                 qactive;

  // Other outputs
  logic  [        31:0] prdata;
  logic  [         3:0] awid;
  logic  [        31:0] awaddr;
  logic  [         7:0] awlen;
  logic  [         2:0] awsize;
  logic  [         1:0] awburst;
  logic                 awlock;
  logic  [         3:0] awcache;
  logic  [         2:0] awprot;
  logic  [         3:0] awqos;
  logic  [        63:0] wdata;
  logic  [         7:0] wstrb;
  logic                 wlast;
  logic  [         3:0] arid;
  logic  [        31:0] araddr;
  logic  [         7:0] arlen;
  logic  [         2:0] arsize;
  logic  [         1:0] arburst;
  logic                 arlock;
  logic  [         3:0] arcache;
  logic  [         2:0] arprot;
  logic  [         3:0] arqos;

  logic  [CONTROLS-1:0] controls;
  logic  [CONTROLS-1:0] reset_values;
  string                names        [CONTROLS];
  int                   errors;
  int                   settled_edge;
  int                   reset_cycles;

  assign controls = {
    pready, pslverr, awvalid, wvalid, bready, arvalid, rready, irq, qacceptn, qdeny, qactive
  };

  // Reset values from the Reset and Q-Channel sections of the specification
  assign reset_values = {1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b0, 1'b1, 1'b0, 1'b0};

  initial begin
    names = '{
        "o_pready",
        "o_pslverr",
        "o_awvalid",
        "o_wvalid",
        "o_bready",
        "o_arvalid",
        "o_rready",
        "o_irq",
        "o_qacceptn",
        "o_qdeny",
        "o_qactive"
    };
  end

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  // Every input idle from time 0, QREQn high as reset requires
  bth_top u_dut (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_test_mode(1'b0),
      .i_psel     (1'b0),
      .i_penable  (1'b0),
      .i_pwrite   (1'b0),
      .i_paddr    (12'h000),
      .i_pwdata   (32'h0000_0000),
      .i_pstrb    (4'h0),
      .i_pprot    (3'b000),
      .o_pready   (pready),
      .o_prdata   (prdata),
      .o_pslverr  (pslverr),
      .o_awvalid  (awvalid),
      .i_awready  (1'b0),
      .o_awid     (awid),
      .o_awaddr   (awaddr),
      .o_awlen    (awlen),
      .o_awsize   (awsize),
      .o_awburst  (awburst),
      .o_awlock   (awlock),
      .o_awcache  (awcache),
      .o_awprot   (awprot),
      .o_awqos    (awqos),
      .o_wvalid   (wvalid),
      .i_wready   (1'b0),
      .o_wdata    (wdata),
      .o_wstrb    (wstrb),
      .o_wlast    (wlast),
      .i_bvalid   (1'b0),
      .o_bready   (bready),
      .i_bid      (4'h0),
      .i_bresp    (2'b00),
      .o_arvalid  (arvalid),
      .i_arready  (1'b0),
      .o_arid     (arid),
      .o_araddr   (araddr),
      .o_arlen    (arlen),
      .o_arsize   (arsize),
      .o_arburst  (arburst),
      .o_arlock   (arlock),
      .o_arcache  (arcache),
      .o_arprot   (arprot),
      .o_arqos    (arqos),
      .i_rvalid   (1'b0),
      .o_rready   (rready),
      .i_rid      (4'h0),
      .i_rdata    (64'h0),
      .i_rresp    (2'b00),
      .i_rlast    (1'b0),
      .o_irq      (irq),
      .i_qreqn    (1'b1),
      .o_qacceptn (qacceptn),
      .o_qdeny    (qdeny),
      .o_qactive  (qactive)
  );

  // Report each control output that is unknown, or off its reset value when asked
  function automatic int check_controls(string when, bit at_reset_value, bit report);
    int bad;
    bad = 0;
    for (int index = 0; index < CONTROLS; index++) begin
      if (controls[CONTROLS-1-index] !== 1'b0 && controls[CONTROLS-1-index] !== 1'b1) begin
        bad++;
        if (report) $display("ERROR %s: %s is %b", when, names[index], controls[CONTROLS-1-index]);
      end else if (at_reset_value && controls[CONTROLS-1-index] !== reset_values[CONTROLS-1-index]) begin
        bad++;
        if (report) begin
          $display("ERROR %s: %s is %b, its reset value is %b", when, names[index],
                   controls[CONTROLS-1-index], reset_values[CONTROLS-1-index]);
        end
      end
    end
    return bad;
  endfunction

  initial begin
    realtime start;
    errors = 0;
    settled_edge = 0;

    // A shorter reset can be asked for, to see the check fail
    if (!$value$plusargs("RESET_CYCLES=%d", reset_cycles)) reset_cycles = RESET_CYCLES;
    rst_n = (reset_cycles == 0);
    start = $realtime;
    $display("reset: holding i_rst_n low for %0d cycles from unknown state, minimum %0d",
             reset_cycles, RESET_CYCLES);

    // Note the first reset edge after which every control output holds its reset value
    for (int edge_count = 1; edge_count <= reset_cycles; edge_count++) begin
      @(negedge clk);
      if (check_controls("", 1'b1, 1'b0) == 0) begin
        if (settled_edge == 0) settled_edge = edge_count;
      end else begin
        settled_edge = 0;
      end
      $display("reset: edge %0d, %0d control outputs unknown or off their reset value", edge_count,
               check_controls("", 1'b1, 1'b0));
    end

    // Check the last reset cycle, then release reset on this falling edge
    errors += check_controls($sformatf("end of reset (%0d cycles)", reset_cycles), 1'b1, 1'b1);
    rst_n = 1'b1;
    $display("reset: released after %0.3f ns", $realtime - start);

    // Every control output stays known while the inputs stay idle
    for (int cycle = 1; cycle <= AFTER_CYCLES; cycle++) begin
      @(negedge clk);
      errors += check_controls($sformatf("cycle %0d after reset", cycle), 1'b0, 1'b1);
    end

    if (settled_edge != 0) begin
      $display("reset: every control output at its reset value from edge %0d of %0d", settled_edge,
               reset_cycles);
    end
    if (errors == 0) begin
      $display("PASS tb_gl_reset");
    end else begin
      $display("FAIL tb_gl_reset, %0d errors", errors);
    end
    $finish;
  end

endmodule
