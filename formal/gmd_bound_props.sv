// Soft pass bound proof harness

module gmd_bound_props #(
    parameter  int unsigned LANES       = 4,
    parameter  int unsigned CHECK_MAX   = 4,
    localparam int unsigned LANE_W      = $clog2(LANES),
    localparam int unsigned LIMIT_W     = $clog2(CHECK_MAX + 3),
    localparam int unsigned STEP_W      = $clog2(2 * CHECK_MAX + 1),
    localparam int unsigned ORDER_W     = $clog2(2 * CHECK_MAX + 2),
    localparam int unsigned COUNT_W     = 6,
    localparam int unsigned STEP_BOUND  = 2 * CHECK_MAX,
    localparam int unsigned CYCLE_BOUND = STEP_BOUND + CHECK_MAX / 2 + 1
) (
    input logic               i_clk,
    input logic               i_rst_n,
    input logic               i_start,
    input logic [LIMIT_W-1:0] i_limit,
    input logic [  LANES-1:0] i_nonzero_a,
    input logic [  LANES-1:0] i_nonzero_b,
    input logic               i_cp_ready
);

  logic               busy;
  logic               done;
  logic               step;
  logic               step_force;
  logic               step_target;
  logic [ LANE_W-1:0] step_point;
  logic [  LANES-1:0] point_onehot;
  logic [ STEP_W-1:0] steps;
  logic               cp_valid;
  logic [LIMIT_W-1:0] cp_m;
  logic               cp_low;
  logic [ORDER_W-1:0] cp_order;

  // The discrepancy flags are free inputs, so the bound holds for any data
  bth_gmd_ctrl #(
      .LANES    (LANES),
      .CHECK_MAX(CHECK_MAX)
  ) u_ctrl (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_start       (i_start),
      .i_limit       (i_limit),
      .i_nonzero_a   (i_nonzero_a),
      .i_nonzero_b   (i_nonzero_b),
      .i_cp_ready    (i_cp_ready),
      .o_busy        (busy),
      .o_done        (done),
      .o_step        (step),
      .o_step_force  (step_force),
      .o_step_target (step_target),
      .o_step_point  (step_point),
      .o_point_onehot(point_onehot),
      .o_steps       (steps),
      .o_cp_valid    (cp_valid),
      .o_cp_m        (cp_m),
      .o_cp_low      (cp_low),
      .o_cp_order    (cp_order)
  );

  // Start in reset
  logic started_r = 1'b0;

  always_ff @(posedge i_clk) begin
    started_r <= 1'b1;
  end

  always_comb begin
    if (!started_r) begin
      assume (!i_rst_n);
    end
  end

  // Start only while idle, with an even attempt limit up to d-1
  always_comb begin
    if (started_r && i_rst_n && i_start) begin
      assume (!busy && (i_limit <= LIMIT_W'(CHECK_MAX)) && !i_limit[0]);
    end
  end

  // Follow the pass: its limit, its cycles, its checkpoints and whether the output ever stalled
  logic [LIMIT_W-1:0] limit_r;
  logic [COUNT_W-1:0] cycles_r;
  logic [COUNT_W-1:0] work_r;
  logic [COUNT_W-1:0] checkpoints_r;
  logic               ready_always_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      limit_r <= '0;
      cycles_r <= '0;
      work_r <= '0;
      checkpoints_r <= '0;
      ready_always_r <= 1'b1;
    end else if (i_start) begin
      limit_r <= i_limit;
      cycles_r <= '0;
      work_r <= '0;
      checkpoints_r <= '0;
      ready_always_r <= 1'b1;
    end else if (busy) begin
      if (cycles_r != '1) begin
        cycles_r <= cycles_r + COUNT_W'(1);
      end
      if ((step || cp_valid) && (work_r != '1)) begin
        work_r <= work_r + COUNT_W'(1);
      end
      if (cp_valid && (checkpoints_r != '1)) begin
        checkpoints_r <= checkpoints_r + COUNT_W'(1);
      end
      if (!i_cp_ready) begin
        ready_always_r <= 1'b0;
      end
    end
  end

  logic check;
  logic [COUNT_W-1:0] step_limit;
  logic [COUNT_W-1:0] work_limit;

  assign check = started_r && i_rst_n;
  assign step_limit = COUNT_W'(limit_r) << 1;
  assign work_limit = step_limit + COUNT_W'(limit_r >> 1) + COUNT_W'(1);

  // The step count never passes 2M, and M is at most d-1
  always_comb begin
    if (check && busy) begin
      assert (COUNT_W'(steps) <= step_limit);
    end
  end

  always_comb begin
    if (check && step) begin
      assert (COUNT_W'(steps) < step_limit);
    end
  end

  // The pass ends within 2(d-1) steps of its start
  always_comb begin
    if (check && done) begin
      assert (!step && (COUNT_W'(steps) <= COUNT_W'(STEP_BOUND)));
    end
  end

  // Every cycle the output does not stall makes a step or a checkpoint
  always_comb begin
    if (check && busy && i_cp_ready) begin
      assert (step || cp_valid);
    end
  end

  // Steps and checkpoints together take at most 2M + M/2 + 1 cycles
  always_comb begin
    if (check && busy) begin
      assert (work_r < work_limit);
    end
  end

  // With the output never stalled, the pass ends within 2(d-1) + (d-1)/2 + 1 cycles
  always_comb begin
    if (check && busy && ready_always_r) begin
      assert (cycles_r < COUNT_W'(CYCLE_BOUND));
    end
  end

  // Every step acts on one lane below the limit, and a force acts on the high set
  always_comb begin
    if (check && step) begin
      assert ((COUNT_W'(step_point) < COUNT_W'(limit_r)) &&
              (point_onehot == (LANES'(1) << step_point)));
    end
  end

  always_comb begin
    if (check && step && step_force) begin
      assert (step_target != cp_low);
    end
  end

  // Attempts close once each, in order, and the last one ends the pass
  always_comb begin
    if (check && cp_valid) begin
      assert (COUNT_W'(cp_m) == (checkpoints_r << 1));
    end
  end

  always_comb begin
    if (check && done) begin
      assert (cp_m == limit_r);
    end
  end

  // The low order never passes the limit
  always_comb begin
    if (check && cp_valid) begin
      assert (COUNT_W'(cp_order) <= COUNT_W'(limit_r));
    end
  end

  // Reach the bound, so the proof is not vacuous
  always_comb begin
    if (check) begin
      cover (done && (COUNT_W'(steps) == COUNT_W'(STEP_BOUND)));
    end
  end

endmodule
