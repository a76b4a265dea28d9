// Clock gate wrapper

module bth_clock_gate (
    input  logic i_clk,
    input  logic i_enable,
    input  logic i_force_open,
    output logic o_gclk
);

`ifdef BTH_IHP_CELLS
  sg13g2_slgcp_1 u_icg (
      .CLK (i_clk),
      .GATE(i_enable),
      .SCE (i_force_open),
      .GCLK(o_gclk)
  );
`else
  logic enable_latched;

  // Latch the enable while the clock is low
  always_latch begin
    if (!i_clk) begin
      enable_latched = i_enable | i_force_open;
    end
  end

  assign o_gclk = i_clk & enable_latched;
`endif

endmodule
