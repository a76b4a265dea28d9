// Q-Channel device interface

module bth_regs_qch (
    input  logic i_clk,
    input  logic i_rst_n,
    input  logic i_qreqn,
    output logic o_qacceptn,
    output logic o_qdeny,
    output logic o_qactive,
    input  logic i_core_busy,
    input  logic i_apb_active,
    output logic o_core_clk_enable
);

  typedef enum logic [2:0] {
    ST_RUN,
    ST_REQUEST,
    ST_STOPPED,
    ST_EXIT,
    ST_DENIED
  } qch_state_e;

  logic qreqn_sync;
  qch_state_e state_r;
  qch_state_e state_nxt;
  logic qacceptn_r;
  logic qacceptn_nxt;
  logic qdeny_r;
  logic qdeny_nxt;
  logic clk_enable_r;
  logic clk_enable_nxt;
  logic qactive_r;

  // Synchronize the request
  bth_sync #(
      .RESET_VALUE(1'b1)
  ) u_qreqn_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_async(i_qreqn),
      .o_sync (qreqn_sync)
  );

  // Step the handshake
  always_comb begin
    state_nxt = state_r;
    qacceptn_nxt = qacceptn_r;
    qdeny_nxt = qdeny_r;
    clk_enable_nxt = clk_enable_r;
    case (state_r)
      ST_RUN: begin
        if (!qreqn_sync) begin
          state_nxt = ST_REQUEST;
        end
      end

      // Close the gate on the edge that lowers QACCEPTn. The core is idle in this cycle, so its last
      // edge changes nothing, and bth_regs holds any register write that lands on that edge.
      ST_REQUEST: begin
        if (i_core_busy) begin
          state_nxt = ST_DENIED;
          qdeny_nxt = 1'b1;
        end else begin
          state_nxt = ST_STOPPED;
          qacceptn_nxt = 1'b0;
          clk_enable_nxt = 1'b0;
        end
      end

      ST_STOPPED: begin
        if (qreqn_sync) begin
          state_nxt = ST_EXIT;
          clk_enable_nxt = 1'b1;
        end
      end

      // Raise the accept on the first core edge after the gate opens
      ST_EXIT: begin
        state_nxt = ST_RUN;
        qacceptn_nxt = 1'b1;
      end

      ST_DENIED: begin
        if (qreqn_sync) begin
          state_nxt = ST_RUN;
          qdeny_nxt = 1'b0;
        end
      end

      // Recover unused encodings
      default: begin
        state_nxt = ST_RUN;
        qacceptn_nxt = 1'b1;
        qdeny_nxt = 1'b0;
        clk_enable_nxt = 1'b1;
      end
    endcase
  end

  // Hold the outputs in flops, since the controller samples them asynchronously
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= ST_RUN;
      qacceptn_r   <= 1'b1;
      qdeny_r      <= 1'b0;
      clk_enable_r <= 1'b1;
      qactive_r    <= 1'b0;
    end else begin
      state_r      <= state_nxt;
      qacceptn_r   <= qacceptn_nxt;
      qdeny_r      <= qdeny_nxt;
      clk_enable_r <= clk_enable_nxt;
      qactive_r    <= i_core_busy || i_apb_active;
    end
  end

  assign o_qacceptn = qacceptn_r;
  assign o_qdeny = qdeny_r;
  assign o_qactive = qactive_r;
  assign o_core_clk_enable = clk_enable_r;

`ifndef SYNTHESIS
  // Keep the assertions laid out by hand because the formatter splits system function calls
  // verilog_format: off

  // Controller lowers QREQn only in the run state
  property p_request_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    ($past(i_rst_n) && $fell(i_qreqn)) |-> (o_qacceptn && !o_qdeny);
  endproperty
  a_request_held : assert property (p_request_held);

  // Controller raises QREQn only after an answer
  property p_withdraw_after_answer;
    @(posedge i_clk) disable iff (!i_rst_n)
    ($past(i_rst_n) && $rose(i_qreqn)) |-> (!o_qacceptn || o_qdeny);
  endproperty
  a_withdraw_after_answer : assert property (p_withdraw_after_answer);

  // Run state out of reset
  property p_reset_run;
    @(posedge i_clk)
    !i_rst_n |=> (o_qacceptn && !o_qdeny && o_core_clk_enable && !o_qactive);
  endproperty
  a_reset_run : assert property (p_reset_run);

  // Accept and deny never both asserted
  property p_accept_deny_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_qacceptn || !o_qdeny;
  endproperty
  a_accept_deny_exclusive : assert property (p_accept_deny_exclusive);

  // Accept and deny never change together
  property p_one_output_change;
    @(posedge i_clk) disable iff (!i_rst_n)
    !($changed(o_qacceptn) && $changed(o_qdeny));
  endproperty
  a_one_output_change : assert property (p_one_output_change);

  // Deny rises only with accept high
  property p_deny_rise_accept_high;
    @(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_qdeny) |-> (o_qacceptn && $past(o_qacceptn));
  endproperty
  a_deny_rise_accept_high : assert property (p_deny_rise_accept_high);

  // Deny rises only after the synchronized request. Check two samples, not three, because a request
  // that changes on the clock edge can reach the first flop one sample before it is seen here.
  property p_deny_after_request;
    @(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_qdeny) |-> ($past(!i_qreqn, 1) && $past(!i_qreqn, 2));
  endproperty
  a_deny_after_request : assert property (p_deny_after_request);

  // Accept falls only after the request passed the synchronizer
  property p_accept_after_request;
    @(posedge i_clk) disable iff (!i_rst_n)
    $fell(o_qacceptn) |-> ($past(!i_qreqn, 1) && $past(!i_qreqn, 2));
  endproperty
  a_accept_after_request : assert property (p_accept_after_request);

  // Accept only a quiescent core
  property p_accept_quiescent;
    @(posedge i_clk) disable iff (!i_rst_n)
    $fell(o_qacceptn) |-> $past(!i_core_busy);
  endproperty
  a_accept_quiescent : assert property (p_accept_quiescent);

  // Core clock stopped only while accepted
  property p_clock_stopped_accepted;
    @(posedge i_clk) disable iff (!i_rst_n)
    !o_core_clk_enable |-> !o_qacceptn;
  endproperty
  a_clock_stopped_accepted : assert property (p_clock_stopped_accepted);

  // Core clock running before accept rises
  property p_clock_before_exit;
    @(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_qacceptn) |-> $past(o_core_clk_enable);
  endproperty
  a_clock_before_exit : assert property (p_clock_before_exit);

  // Exit and continue only after the request is withdrawn
  property p_exit_after_withdraw;
    @(posedge i_clk) disable iff (!i_rst_n)
    ($rose(o_qacceptn) || $fell(o_qdeny)) |->
        ($past(i_qreqn, 1) && $past(i_qreqn, 2));
  endproperty
  a_exit_after_withdraw : assert property (p_exit_after_withdraw);

  // Outputs match the state
  property p_outputs_match_state;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_qacceptn == !(state_r == ST_STOPPED || state_r == ST_EXIT)) &&
        (o_qdeny == (state_r == ST_DENIED)) &&
        (o_core_clk_enable == (state_r != ST_STOPPED));
  endproperty
  a_outputs_match_state : assert property (p_outputs_match_state);

  // Activity flag follows core work and APB accesses
  property p_qactive;
    @(posedge i_clk) disable iff (!i_rst_n)
    $past(i_rst_n) |-> (o_qactive == $past(i_core_busy || i_apb_active));
  endproperty
  a_qactive : assert property (p_qactive);

  // verilog_format: on
`endif

endmodule
