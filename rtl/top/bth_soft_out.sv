// Soft engine output arbiter

module bth_soft_out
  import bth_pkg::*;
#(
    parameter int unsigned ENGINES = SOFT_ENGINES
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    input  logic      [ENGINES-1:0] i_valid,
    output logic      [ENGINES-1:0] o_ready,
    input  out_beat_t [ENGINES-1:0] i_beat,
    output logic                    o_valid,
    input  logic                    i_ready,
    output out_beat_t               o_beat
);

  localparam int unsigned GRANT_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  typedef logic [GRANT_W-1:0] grant_t;

  // A job is held from its first offered beat until its outcome beat is taken
  logic   holding_r;
  grant_t held_r;
  grant_t last_r;
  grant_t pick;
  grant_t grant;
  logic   take;
  logic   job_end;

  // Pick the first engine that offers, starting after the one served last
  always_comb begin
    pick = last_r;
    for (int step = ENGINES; step >= 1; step--) begin
      if (i_valid[(32'(last_r)+32'(step))%ENGINES]) begin
        pick = grant_t'((32'(last_r) + 32'(step)) % ENGINES);
      end
    end
  end

  assign grant = holding_r ? held_r : pick;
  assign o_valid = i_valid[grant];
  assign o_beat = i_beat[grant];
  assign take = o_valid && i_ready;
  assign job_end = take && o_beat.is_outcome;

  always_comb begin
    o_ready = '0;
    o_ready[grant] = i_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      holding_r <= 1'b0;
      held_r <= '0;
      last_r <= grant_t'(ENGINES - 1);
    end else begin
      if (job_end) begin
        holding_r <= 1'b0;
        last_r <= grant;
      end else if (o_valid) begin
        holding_r <= 1'b1;
      end
      if (o_valid) begin
        held_r <= grant;
      end
    end
  end

`ifndef SYNTHESIS
  tag_t job_tag_r;

  always_ff @(posedge i_clk) begin
    if (o_valid) begin
      job_tag_r <= o_beat.tag;
    end
  end

  // Grant stays on one engine from the first offered beat of a job to its outcome
  property p_grant_held;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !job_end) |=> (holding_r && (grant == $past(
        grant
    )));
  endproperty
  a_grant_held :
  assert property (p_grant_held);

  property p_job_one_tag;
    @(posedge i_clk) disable iff (!i_rst_n) (holding_r && o_valid) |-> (o_beat.tag == job_tag_r);
  endproperty
  a_job_one_tag :
  assert property (p_job_one_tag);

  // Every beat taken at the output is exactly one beat taken from one engine
  property p_one_beat;
    @(posedge i_clk) disable iff (!i_rst_n) $countones(
        i_valid & o_ready
    ) == 32'(take);
  endproperty
  a_one_beat :
  assert property (p_one_beat);

  // A beat that waits for its grant stays offered and unchanged
  for (genvar engine = 0; engine < int'(ENGINES); engine++) begin : g_held
    property p_input_held;
      @(posedge i_clk) disable iff (!i_rst_n)
      (i_valid[engine] && !o_ready[engine]) |=> (i_valid[engine] && $stable(
          i_beat[engine]
      ));
    endproperty
    a_input_held :
    assert property (p_input_held);
  end

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_valid && !i_ready) |=> (o_valid && $stable(
        o_beat
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  // An engine that offers is served within the next job
  logic [ENGINES-1:0] passed_over_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_over_r <= '0;
    end else begin
      for (int engine = 0; engine < int'(ENGINES); engine++) begin
        if (take && (grant == grant_t'(engine))) begin
          passed_over_r[engine] <= 1'b0;
        end else if (job_end && i_valid[engine]) begin
          passed_over_r[engine] <= 1'b1;
        end
      end
    end
  end

  property p_round_robin;
    @(posedge i_clk) disable iff (!i_rst_n) (job_end && (passed_over_r != '0)) |-> passed_over_r[grant];
  endproperty
  a_round_robin :
  assert property (p_round_robin);
`endif

endmodule
