// Soft engine gate enable and pass count

module bth_soft_pass
  import bth_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_test_mode,
    input  logic              i_sort_valid,
    input  logic              i_sort_ready,
    input  logic              i_resume_valid,
    input  logic              i_resume_ready,
    input  logic              i_res_out_valid,
    input  logic              i_res_out_ready,
    input  logic              i_sel_out_valid,
    input  logic              i_free_valid,
    input  logic        [2:0] i_rd_valid,
    input  logic        [2:0] i_rd_rsp_valid,
    input  logic              i_sort_busy,
    input  logic              i_resume_busy,
    input  logic              i_newt_busy,
    input  logic              i_gmd_busy,
    input  logic              i_sel_busy,
    input  logic              i_sel_hdr_ready,
    output logic              o_clk_enable,
    output logic              o_force_open,
    output pass_count_t       o_passes,
    output logic              o_busy
);

  logic units_busy;

  assign units_busy = i_sort_busy || i_resume_busy || i_newt_busy || i_gmd_busy || i_sel_busy;

  // Run the engine while its head register holds a word or any unit of it works. Its outputs
  // toward the core clock and its read responses also hold the clock open, so that a stopped
  // engine never holds a valid, a free pulse or an unanswered read.
  assign o_clk_enable = i_sort_valid || i_resume_valid || units_busy || i_sel_out_valid ||
      i_res_out_valid || i_free_valid || (i_rd_valid != '0) || (i_rd_rsp_valid != '0);

  // Open the gate in test mode and in reset
  assign o_force_open = i_test_mode || !i_rst_n;

  // Pass count, on the core clock so that it settles while the engine's clock is stopped. A
  // pass starts when a word is taken from the head register. It ends once, either when bth_sel
  // goes back to idle (outcome written, failed, aborted, or dropped after an ok verdict) or
  // when bth_ctx_resume sends the outcome of a RESUME that it ended itself.
  logic        pass_take;
  logic        sel_running_r;
  logic        sel_end;
  logic        resume_end;
  pass_count_t passes_r;

  assign pass_take  = (i_sort_valid && i_sort_ready) || (i_resume_valid && i_resume_ready);
  assign resume_end = i_res_out_valid && i_res_out_ready;

  // Find bth_sel's return to idle one core cycle late, from its header ready
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sel_running_r <= 1'b0;
    end else begin
      sel_running_r <= !i_sel_hdr_ready;
    end
  end

  assign sel_end = sel_running_r && i_sel_hdr_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passes_r <= '0;
    end else begin
      passes_r <= passes_r + pass_count_t'(pass_take) - pass_count_t'(sel_end) -
          pass_count_t'(resume_end);
    end
  end

  assign o_passes = passes_r;
  assign o_busy   = units_busy || (passes_r != '0);

`ifndef SYNTHESIS
  logic [PASS_COUNT_W+1:0] passes_wide;

  assign passes_wide = (PASS_COUNT_W + 2)'(passes_r) + (PASS_COUNT_W + 2)'(pass_take);

  // Count never goes below zero or above the word store slots
  property p_passes_no_underflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    passes_wide >= ((PASS_COUNT_W + 2)'(sel_end) + (PASS_COUNT_W + 2)'(resume_end));
  endproperty
  a_passes_no_underflow :
  assert property (p_passes_no_underflow);

  property p_passes_no_overflow;
    @(posedge i_clk) disable iff (!i_rst_n)
    passes_wide - (PASS_COUNT_W + 2)'(sel_end) - (PASS_COUNT_W + 2)'(resume_end) <=
        (PASS_COUNT_W + 2)'(WS_SLOTS);
  endproperty
  a_passes_no_overflow :
  assert property (p_passes_no_overflow);

  // Count is back at zero whenever every unit is idle and no end is still to be counted
  property p_passes_idle;
    @(posedge i_clk) disable iff (!i_rst_n)
    (!units_busy && !sel_end && !resume_end && !pass_take) |-> (passes_r == '0);
  endproperty
  a_passes_idle :
  assert property (p_passes_idle);

  // A pass is still counted while a unit ahead of bth_sel works on it
  property p_passes_busy;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_sort_busy || i_newt_busy || i_gmd_busy) |-> (passes_r != '0);
  endproperty
  a_passes_busy :
  assert property (p_passes_busy);
`endif

endmodule
