// Q-Channel handshake proof harness

module qch_handshake_props (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_qreqn,
    input logic i_core_busy,
    input logic i_apb_active
);

  localparam int unsigned ANSWER_CYCLES_MAX = 8;
  localparam int unsigned WAIT_W = 4;

  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic clk_enable;

  bth_regs_qch u_qch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_qreqn          (i_qreqn),
      .o_qacceptn       (qacceptn),
      .o_qdeny          (qdeny),
      .o_qactive        (qactive),
      .i_core_busy      (i_core_busy),
      .i_apb_active     (i_apb_active),
      .o_core_clk_enable(clk_enable)
  );

  // Start in reset
  logic started_r = 1'b0;
  logic rst_n_q;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
    rst_n_q   <= i_rst_n;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Remember the last three cycles
  logic [2:0] qreqn_q;
  logic qacceptn_q;
  logic qdeny_q;
  logic clk_enable_q;
  logic core_busy_q;
  logic activity_q;

  always_ff @(posedge i_clk) begin
    qreqn_q      <= {qreqn_q[1:0], i_qreqn};
    qacceptn_q   <= qacceptn;
    qdeny_q      <= qdeny;
    clk_enable_q <= clk_enable;
    core_busy_q  <= i_core_busy;
    activity_q   <= i_core_busy || i_apb_active;
  end

  logic checked;
  logic in_step;
  logic after_reset;

  // Outputs are defined from the first reset edge, transitions from the first cycle out of reset
  assign checked = started_r;
  assign in_step = started_r && rst_n_q;
  assign after_reset = started_r && !rst_n_q;

  // Controller changes the request only when allowed
  always_comb begin
    if (in_step && i_rst_n) begin
      if (!i_qreqn && qreqn_q[0]) begin
        assume (qacceptn && !qdeny);
      end
      if (i_qreqn && !qreqn_q[0]) begin
        assume (!qacceptn || qdeny);
      end
    end
  end

  // Count the cycles from a change of the request while it waits for its answer
  logic waiting;
  logic [WAIT_W-1:0] wait_count_r;

  assign waiting = (!i_qreqn && qacceptn && !qdeny) || (i_qreqn && (!qacceptn || qdeny));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !waiting) begin
      wait_count_r <= '0;
    end else if (i_qreqn != qreqn_q[0]) begin
      wait_count_r <= WAIT_W'(1);
    end else if (wait_count_r != '1) begin
      wait_count_r <= wait_count_r + 1'b1;
    end
  end

  // Run state after a reset edge
  always_comb begin
    if (after_reset) begin
      assert (qacceptn && !qdeny && clk_enable && !qactive);
    end
  end

  // Accept and deny never both asserted
  always_comb begin
    if (checked) begin
      assert (qacceptn || !qdeny);
    end
  end

  // Accept and deny never change together
  always_comb begin
    if (in_step) begin
      assert ((qacceptn == qacceptn_q) || (qdeny == qdeny_q));
    end
  end

  // Deny rises only with accept high
  always_comb begin
    if (in_step) begin
      assert (!(qdeny && !qdeny_q) || (qacceptn && qacceptn_q));
    end
  end

  // Deny rises only after the synchronized request, three samples as the model has no edge races
  always_comb begin
    if (in_step) begin
      assert (!(qdeny && !qdeny_q) || (qreqn_q == 3'b000));
    end
  end

  // Accept falls only after the request passed the synchronizer
  always_comb begin
    if (in_step) begin
      assert (!(!qacceptn && qacceptn_q) || (qreqn_q == 3'b000));
    end
  end

  // Accept only a quiescent core
  always_comb begin
    if (in_step) begin
      assert (!(!qacceptn && qacceptn_q) || !core_busy_q);
    end
  end

  // Core clock stopped only while accepted
  always_comb begin
    if (checked) begin
      assert (clk_enable || !qacceptn);
    end
  end

  // Core clock running before accept rises
  always_comb begin
    if (in_step) begin
      assert (!(qacceptn && !qacceptn_q) || clk_enable_q);
    end
  end

  // Exit and continue only after the request is withdrawn
  always_comb begin
    if (in_step) begin
      assert (!((qacceptn && !qacceptn_q) || (!qdeny && qdeny_q)) || (qreqn_q == 3'b111));
    end
  end

  // Answer every change of the request in time
  always_comb begin
    if (checked) begin
      assert (!waiting || (wait_count_r < WAIT_W'(ANSWER_CYCLES_MAX)));
    end
  end

  // Activity flag follows core work and APB accesses
  always_comb begin
    if (in_step) begin
      assert (qactive == activity_q);
    end
  end

  // Reach an accept, a deny, an exit and a continue
  always_comb begin
    if (in_step) begin
      cover (!qacceptn && qacceptn_q);
      cover (qdeny && !qdeny_q);
      cover (qacceptn && !qacceptn_q);
      cover (!qdeny && qdeny_q);
    end
  end

endmodule
