// Tail row control

module bth_gmd_ctrl #(
    parameter  int unsigned LANES     = 32,
    parameter  int unsigned CHECK_MAX = 32,
    localparam int unsigned LANE_W    = $clog2(LANES),
    localparam int unsigned LIMIT_W   = $clog2(CHECK_MAX + 3),
    localparam int unsigned STEP_W    = $clog2(2 * CHECK_MAX + 1),
    localparam int unsigned ORDER_W   = $clog2(2 * CHECK_MAX + 2)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic               i_start,
    input  logic [LIMIT_W-1:0] i_limit,
    input  logic [  LANES-1:0] i_nonzero_a,
    input  logic [  LANES-1:0] i_nonzero_b,
    input  logic               i_cp_ready,
    output logic               o_busy,
    output logic               o_done,
    output logic               o_step,
    output logic               o_step_force,
    output logic               o_step_target,
    output logic [ LANE_W-1:0] o_step_point,
    output logic [  LANES-1:0] o_point_onehot,
    output logic [ STEP_W-1:0] o_steps,
    output logic               o_cp_valid,
    output logic [LIMIT_W-1:0] o_cp_m,
    output logic               o_cp_low,
    output logic [ORDER_W-1:0] o_cp_order
);

  // Pass state
  logic               running_r;
  logic               pending_r;
  logic               low_r;
  logic [ORDER_W-1:0] order_a_r;
  logic [ORDER_W-1:0] order_b_r;
  logic [LIMIT_W-1:0] limit_r;
  logic [LIMIT_W-1:0] next_m_r;
  logic [LIMIT_W-1:0] high_point_r;
  logic [ LANE_W-1:0] point_r;
  logic [ STEP_W-1:0] steps_r;

  // Search of the low set
  logic [  LANES-1:0] nonzero_low;
  logic [  LANES-1:0] nonzero_high;
  logic [  LANES-1:0] lane_open;
  logic [  LANES-1:0] below_next;
  logic [  LANES-1:0] below_after;
  logic [  LANES-1:0] candidates;
  logic [  LANES-1:0] seen;
  logic [  LANES-1:0] first;
  logic [  LANES-1:0] high_onehot;
  logic [  LANES-1:0] pending_onehot;
  logic [ LANE_W-1:0] first_index;
  logic [LIMIT_W-1:0] next_m_after;
  logic               found;
  logic               cp_due;
  logic               cp_last;
  logic               catch_up;
  logic               high_hit;

  assign nonzero_low  = low_r ? i_nonzero_b : i_nonzero_a;
  assign nonzero_high = low_r ? i_nonzero_a : i_nonzero_b;
  assign next_m_after = next_m_r + LIMIT_W'(2);

  // Lane masks from the counters
  always_comb begin
    for (int j = 0; j < int'(LANES); j++) begin
      lane_open[j] = (j >= int'(high_point_r)) && (j < int'(limit_r));
      below_next[j] = j < int'(next_m_r);
      below_after[j] = j < int'(next_m_after);
      high_onehot[j] = j == int'(high_point_r);
      pending_onehot[j] = j == int'(point_r);
    end
  end

  assign candidates = nonzero_low & lane_open;

  // Find the first candidate with a log-depth prefix OR
  always_comb begin
    seen = candidates;
    for (int span = 1; span < int'(LANES); span = span * 2) begin
      seen = seen | (seen << span);
    end
    first = candidates & ~(seen << 1);
  end

  always_comb begin
    first_index = '0;
    for (int j = 0; j < int'(LANES); j++) begin
      if (first[j]) begin
        first_index = first_index | LANE_W'(j);
      end
    end
  end

  assign found = |candidates;
  assign cp_due = !(|(candidates & below_next));
  assign cp_last = (|(candidates & below_after)) || (next_m_r == limit_r);
  assign catch_up = !(|(candidates & high_onehot));
  assign high_hit = |(first & nonzero_high);

  // Decide the cycle
  logic record;
  logic finish;
  logic step;
  logic shift_low;
  logic force_high;
  logic catch_step;

  assign record = running_r && !pending_r && cp_due && i_cp_ready;
  assign finish = record && (next_m_r == limit_r);
  assign step = running_r && (pending_r || (found && (!cp_due || (record && cp_last))));
  assign catch_step = !pending_r && catch_up;
  assign force_high = !pending_r && !catch_up && high_hit;
  assign shift_low = pending_r || (!catch_up && !high_hit);

  // Orders after a shift of the low set
  logic [ORDER_W-1:0] order_low;
  logic [ORDER_W-1:0] order_high;
  logic [ORDER_W-1:0] order_low_shifted;
  logic [ORDER_W-1:0] order_high_shifted;

  assign order_low = low_r ? order_b_r : order_a_r;
  assign order_high = low_r ? order_a_r : order_b_r;
  assign order_low_shifted = order_low + ORDER_W'(2);
  assign order_high_shifted = order_high + ORDER_W'(2);

  // Sequence the pass
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      running_r <= 1'b0;
      pending_r <= 1'b0;
    end else if (i_start) begin
      running_r <= 1'b1;
      pending_r <= 1'b0;
    end else begin
      if (finish) begin
        running_r <= 1'b0;
      end
      if (step) begin
        pending_r <= force_high;
      end
    end
  end

  // Counters and orders
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      low_r <= 1'b0;
      order_a_r <= '0;
      order_b_r <= ORDER_W'(1);
      limit_r <= '0;
      next_m_r <= '0;
      high_point_r <= '0;
      point_r <= '0;
      steps_r <= '0;
    end else if (i_start) begin
      low_r <= 1'b0;
      order_a_r <= '0;
      order_b_r <= ORDER_W'(1);
      limit_r <= i_limit;
      next_m_r <= '0;
      high_point_r <= '0;
      steps_r <= '0;
    end else begin
      if (record) begin
        next_m_r <= next_m_after;
      end
      if (step) begin
        steps_r <= steps_r + STEP_W'(1);
      end

      // Catch the high set up by one lane
      if (step && catch_step) begin
        high_point_r <= high_point_r + LIMIT_W'(1);
        if (low_r) begin
          order_a_r <= order_high_shifted;
        end else begin
          order_b_r <= order_high_shifted;
        end
      end

      // Owe the shift of the low set after a force
      if (step && force_high) begin
        point_r <= first_index;
      end

      // Shift the low set past the point and swap when its order passes the other
      if (step && shift_low) begin
        high_point_r <= LIMIT_W'(pending_r ? point_r : first_index) + LIMIT_W'(1);
        if (low_r) begin
          order_b_r <= order_low_shifted;
        end else begin
          order_a_r <= order_low_shifted;
        end
        if (order_low_shifted > order_high) begin
          low_r <= !low_r;
        end
      end
    end
  end

  assign o_busy = running_r;
  assign o_done = finish;
  assign o_step = step;
  assign o_step_force = force_high;
  assign o_step_target = shift_low ? low_r : !low_r;
  assign o_steps = steps_r;
  assign o_cp_valid = record;
  assign o_cp_m = next_m_r;
  assign o_cp_low = low_r;
  assign o_cp_order = order_low;

  // Point of the step
  always_comb begin
    if (pending_r) begin
      o_step_point   = point_r;
      o_point_onehot = pending_onehot;
    end else if (catch_up) begin
      o_step_point   = LANE_W'(high_point_r);
      o_point_onehot = high_onehot;
    end else begin
      o_step_point   = first_index;
      o_point_onehot = first;
    end
  end

`ifndef SYNTHESIS
  // Count the work cycles of the pass, leaving out stalls on the checkpoint output
  logic [STEP_W:0] work_r;
  logic [STEP_W:0] step_limit;
  logic stalled;

  assign stalled = running_r && !pending_r && cp_due && !i_cp_ready;
  assign step_limit = (STEP_W + 1)'({limit_r, 1'b0});

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_start) begin
      work_r <= '0;
    end else if (running_r && !stalled) begin
      work_r <= work_r + (STEP_W + 1)'(1);
    end
  end

  // The step count never passes 2M
  property p_steps_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) running_r |-> (STEP_W + 1)'(steps_r) <= step_limit;
  endproperty
  a_steps_bounded :
  assert property (p_steps_bounded);

  property p_step_in_budget;
    @(posedge i_clk) disable iff (!i_rst_n) step |-> (STEP_W + 1)'(steps_r) < step_limit;
  endproperty
  a_step_in_budget :
  assert property (p_step_in_budget);

  // The pass ends within 2(d-1) steps of its start
  property p_end_in_steps;
    @(posedge i_clk) disable iff (!i_rst_n)
    finish |-> !step && ((STEP_W + 1)'(steps_r) <= (STEP_W + 1)'(2 * CHECK_MAX));
  endproperty
  a_end_in_steps :
  assert property (p_end_in_steps);

  // Steps and checkpoints together take at most 2M + M/2 + 1 cycles
  property p_end_in_cycles;
    @(posedge i_clk) disable iff (!i_rst_n)
    running_r |-> work_r < step_limit + (STEP_W + 1)'(limit_r / 2) + (STEP_W + 1)'(1);
  endproperty
  a_end_in_cycles :
  assert property (p_end_in_cycles);

  property p_progress;
    @(posedge i_clk) disable iff (!i_rst_n) (running_r && !stalled) |-> (step || record);
  endproperty
  a_progress :
  assert property (p_progress);

  // The orders sum to 2 p_high + 1, and the low one never passes the limit
  property p_orders_paired;
    @(posedge i_clk) disable iff (!i_rst_n)
    running_r |-> (ORDER_W + 1)'(order_a_r) + (ORDER_W + 1)'(order_b_r) ==
        (ORDER_W + 1)'({high_point_r, 1'b1});
  endproperty
  a_orders_paired :
  assert property (p_orders_paired);

  property p_low_order_bounded;
    @(posedge i_clk) disable iff (!i_rst_n) record |-> int'(order_low) <= int'(limit_r);
  endproperty
  a_low_order_bounded :
  assert property (p_low_order_bounded);

  property p_points_in_order;
    @(posedge i_clk) disable iff (!i_rst_n) running_r |-> high_point_r <= limit_r;
  endproperty
  a_points_in_order :
  assert property (p_points_in_order);

  property p_no_start_while_busy;
    @(posedge i_clk) disable iff (!i_rst_n) i_start |-> !running_r;
  endproperty
  a_no_start_while_busy :
  assert property (p_no_start_while_busy);
`endif

endmodule
