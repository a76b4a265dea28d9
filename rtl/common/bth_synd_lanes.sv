// Syndrome lanes by Horner

module bth_synd_lanes
  import bth_pkg::*;
(
    input  logic               i_clk,
    input  logic               i_clear,
    input  logic               i_update,
    input  logic               i_cyclic,
    input  sym_t               i_scaled,
    input  sym_t               i_symbol,
    input  chk_t               i_check,
    output sym_t [CHK_MAX-1:0] o_synd,
    output sym_t [CHK_MAX-1:0] o_synd_nxt
);

  import bth_gf_pkg::gf_mul;
  import bth_gf_pkg::gf_alpha_pow;

  sym_t [CHK_MAX-1:0] synd_r;

  // Step every lane, the extension into the last one only
  for (genvar j = 0; j < CHK_MAX; j++) begin : g_lane
    localparam sym_t ALPHA_J = gf_alpha_pow(SYM_W'(j));
    logic lane_on;
    sym_t base;

    assign lane_on = chk_t'(j) < i_check;
    assign base = i_clear ? '0 : synd_r[j];

    always_comb begin
      o_synd_nxt[j] = base;
      if (i_update && lane_on && i_cyclic) begin
        o_synd_nxt[j] = gf_mul(base, ALPHA_J) ^ i_scaled;
      end else if (i_update && lane_on && chk_t'(j) == i_check - chk_t'(1)) begin
        o_synd_nxt[j] = base ^ i_symbol;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_clear || (i_update && lane_on)) begin
        synd_r[j] <= o_synd_nxt[j];
      end
    end
  end

  assign o_synd = synd_r;

`ifndef SYNTHESIS
  // The lanes hold the next value one cycle later
  property p_nxt_taken;
    @(posedge i_clk) 1'b1 |=> (o_synd == $past(
        o_synd_nxt
    ));
  endproperty
  a_nxt_taken :
  assert property (p_nxt_taken);

  property p_clear_zero;
    @(posedge i_clk) (i_clear && !i_update) |-> (o_synd_nxt == '0);
  endproperty
  a_clear_zero :
  assert property (p_clear_zero);

  property p_idle_hold;
    @(posedge i_clk) (!i_clear && !i_update) |-> (o_synd_nxt == o_synd);
  endproperty
  a_idle_hold :
  assert property (p_idle_hold);

  for (genvar j = 0; j < CHK_MAX; j++) begin : g_lane_check
    logic last_lane;

    assign last_lane = (chk_t'(j) + chk_t'(1)) == i_check;

    property p_off_lane_hold;
      @(posedge i_clk) (!i_clear && (chk_t'(j) >= i_check)) |-> (o_synd_nxt[j] == o_synd[j]);
    endproperty
    a_off_lane_hold :
    assert property (p_off_lane_hold);

    // Only the last lane takes the extension symbol
    property p_extension_last_lane;
      @(posedge i_clk)
      (!i_clear && i_update && !i_cyclic && !last_lane) |-> (o_synd_nxt[j] == o_synd[j]);
    endproperty
    a_extension_last_lane :
    assert property (p_extension_last_lane);
  end
`endif

endmodule
