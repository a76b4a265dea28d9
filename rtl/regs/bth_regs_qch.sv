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

  logic qreqn_sync;
  logic qdeny_r;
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

  // Deny every request and keep the core clock running
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      qdeny_r   <= 1'b0;
      qactive_r <= 1'b0;
    end else begin
      qdeny_r   <= !qreqn_sync;
      qactive_r <= i_core_busy || i_apb_active;
    end
  end

  assign o_qacceptn = 1'b1;
  assign o_qdeny = qdeny_r;
  assign o_qactive = qactive_r;
  assign o_core_clk_enable = 1'b1;

`ifndef SYNTHESIS
  // Keep the assertions laid out by hand because the formatter splits system function calls
  // verilog_format: off

  // Run state out of reset
  property p_reset_run;
    @(posedge i_clk)
    !i_rst_n |=> (o_qacceptn && !o_qdeny);
  endproperty
  a_reset_run : assert property (p_reset_run);

  // Accept and deny are exclusive
  property p_accept_deny_exclusive;
    @(posedge i_clk) disable iff (!i_rst_n)
    !(!o_qacceptn && o_qdeny);
  endproperty
  a_accept_deny_exclusive : assert property (p_accept_deny_exclusive);

  // Deny rises only on a pending request
  property p_deny_rise;
    @(posedge i_clk) disable iff (!i_rst_n)
    $rose(o_qdeny) |-> $past(!i_qreqn && o_qacceptn);
  endproperty
  a_deny_rise : assert property (p_deny_rise);

  // Deny falls only after the request is withdrawn
  property p_deny_fall;
    @(posedge i_clk) disable iff (!i_rst_n)
    $fell(o_qdeny) |-> $past(i_qreqn);
  endproperty
  a_deny_fall : assert property (p_deny_fall);

  // Deny holds while the request stays low
  property p_deny_hold;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_qdeny && !i_qreqn) |=> o_qdeny;
  endproperty
  a_deny_hold : assert property (p_deny_hold);

  // Controller keeps a request until it sees an answer
  property p_request_held;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!i_qreqn && o_qacceptn && !o_qdeny) |=> (!i_qreqn || o_qdeny || !o_qacceptn);
  endproperty
  a_request_held : assert property (p_request_held);

  // Controller keeps the request high until deny has fallen
  property p_request_after_deny;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_qreqn && o_qdeny) |=> (i_qreqn || !o_qdeny);
  endproperty
  a_request_after_deny : assert property (p_request_after_deny);

  // Clock keeps running while requests are denied
  property p_clock_running;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_qacceptn |-> o_core_clk_enable;
  endproperty
  a_clock_running : assert property (p_clock_running);

  // verilog_format: on
`endif

endmodule
