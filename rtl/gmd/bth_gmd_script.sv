// Step script and checkpoint table

module bth_gmd_script
  import bth_pkg::*;
  import bth_gmd_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_step_valid,
    input  step_idx_t         i_step_index,
    input  step_t             i_step,
    input  logic              i_cp_valid,
    input  checkpoint_t       i_cp,
    input  step_idx_t         i_body_index,
    output step_t       [1:0] o_body_steps,
    input  cp_idx_t           i_body_cp_index,
    output checkpoint_t       o_body_cp,
    output step_count_t       o_body_next_steps
);

  step_t       script_r[STEP_MAX];
  checkpoint_t cp_r    [  CP_MAX];

  // Write one step and one checkpoint a cycle, the checkpoint at m/2
  always_ff @(posedge i_clk) begin
    if (i_step_valid) begin
      script_r[i_step_index] <= i_step;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_cp_valid) begin
      cp_r[cp_idx_t'(i_cp.m>>1)] <= i_cp;
    end
  end

  // Read two consecutive steps for the body rows
  step_idx_t body_next_index;

  assign body_next_index = i_body_index + step_idx_t'(1);
  assign o_body_steps[0] = script_r[i_body_index];
  assign o_body_steps[1] = script_r[body_next_index];

  // Read the checkpoint and the one after it, zero past the table
  cp_idx_t body_next_cp;

  assign body_next_cp = i_body_cp_index + cp_idx_t'(1);

  always_comb begin
    o_body_cp = '0;
    o_body_next_steps = '0;
    if (32'(i_body_cp_index) < CP_MAX) begin
      o_body_cp = cp_r[i_body_cp_index];
    end
    if (32'(body_next_cp) < CP_MAX) begin
      o_body_next_steps = cp_r[body_next_cp].steps;
    end
  end

`ifndef SYNTHESIS
  property p_cp_in_table;
    @(posedge i_clk) i_cp_valid |-> (32'(i_cp.m >> 1) < CP_MAX);
  endproperty
  a_cp_in_table :
  assert property (p_cp_in_table);
`endif

endmodule
