// Hard-decision decoder

module bth_hdd
  import bth_pkg::*;
  import bth_hdd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_rec_valid,
    output logic                         o_rec_ready,
    input  synd_rec_t                    i_rec,
    input  logic                         i_hard_valid,
    output logic                         o_hard_ready,
    input  resume_hard_t                 i_hard,
    output logic                         o_hard_rd_valid,
    input  logic                         i_hard_rd_ready,
    output ws_rd_req_t                   o_hard_rd,
    input  logic                         i_hard_rd_rsp_valid,
    output logic                         o_rd_valid,
    input  logic                         i_rd_ready,
    output ws_rd_req_t                   o_rd,
    input  logic                         i_rd_rsp_valid,
    input  ws_row_data_t                 i_rd_rsp_data,
    output logic                         o_free_valid,
    output ws_slot_t                     o_free_slot,
    output logic                         o_payload_write,
    input  logic                         i_payload_free,
    output soft_req_t                    o_payload,
    output logic                         o_soft_valid,
    input  logic                         i_soft_ready,
    output ws_slot_t                     o_soft_slot,
    output logic                         o_out_valid,
    input  logic                         i_out_ready,
    output out_beat_t                    o_out,
    output logic                         o_verdict_valid,
    input  logic                         i_verdict_ready,
    output hard_verdict_t                o_verdict,
    input  logic          [NUM_TAGS-1:0] i_abort_tags,
    output logic                         o_busy
);

  logic                                res_rec_valid;
  logic                                res_rec_ready;
  synd_rec_t                           res_rec;
  logic                                res_busy;
  logic                                rec_valid;
  logic                                rec_ready;
  synd_rec_t                           rec;
  logic                                pick_resume;
  logic                                resume_last_r;
  logic                                verdict_valid;
  logic                                verdict_ready;
  hard_verdict_t                       verdict;
  logic          [VERDICT_COUNT_W-1:0] verdict_count;
  logic                                verdict_pop_valid;
  logic                                loc_valid;
  logic                                loc_ready;
  loc_job_t                            loc_job;
  logic                                read_valid;
  logic                                read_ready;
  read_job_t                           read_job;
  logic                                fix_valid;
  logic                                fix_ready;
  fix_job_t                            fix_job;
  logic                                bm_busy;
  logic                                chien_busy;
  logic                                out_busy;

  // Erasures of a RESUME's combined word
  bth_hdd_resume u_resume (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_hard_valid),
      .o_req_ready   (o_hard_ready),
      .i_req         (i_hard),
      .o_rd_valid    (o_hard_rd_valid),
      .i_rd_ready    (i_hard_rd_ready),
      .o_rd          (o_hard_rd),
      .i_rd_rsp_valid(i_hard_rd_rsp_valid),
      .i_rd_rsp_data (i_rd_rsp_data),
      .o_rec_valid   (res_rec_valid),
      .i_rec_ready   (res_rec_ready),
      .o_rec         (res_rec),
      .o_busy        (res_busy)
  );

  // Alternate between the two record sources when both wait
  assign pick_resume = res_rec_valid && (!i_rec_valid || !resume_last_r);
  assign rec_valid = i_rec_valid || res_rec_valid;
  assign rec = pick_resume ? res_rec : i_rec;
  assign o_rec_ready = rec_ready && !pick_resume;
  assign res_rec_ready = rec_ready && pick_resume;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      resume_last_r <= 1'b0;
    end else if (rec_valid && rec_ready) begin
      resume_last_r <= pick_resume;
    end
  end

  // Stage 1: locator and evaluator
  bth_hdd_bm u_bm (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_rec_valid    (rec_valid),
      .o_rec_ready    (rec_ready),
      .i_rec          (rec),
      .o_payload_write(o_payload_write),
      .i_payload_free (i_payload_free),
      .o_payload      (o_payload),
      .o_job_valid    (loc_valid),
      .i_job_ready    (loc_ready),
      .o_job          (loc_job),
      .o_busy         (bm_busy)
  );

  // Stage 2: Chien search, Forney values and the decision
  bth_hdd_chien u_chien (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_job_valid (loc_valid),
      .o_job_ready (loc_ready),
      .i_job       (loc_job),
      .o_read_valid(read_valid),
      .i_read_ready(read_ready),
      .o_read      (read_job),
      .o_fix_valid (fix_valid),
      .i_fix_ready (fix_ready),
      .o_fix       (fix_job),
      .o_busy      (chien_busy)
  );

  // Stage 3: read back, correct and output
  bth_hdd_out u_out (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_read_valid   (read_valid),
      .o_read_ready   (read_ready),
      .i_read         (read_job),
      .i_fix_valid    (fix_valid),
      .o_fix_ready    (fix_ready),
      .i_fix          (fix_job),
      .o_rd_valid     (o_rd_valid),
      .i_rd_ready     (i_rd_ready),
      .o_rd           (o_rd),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .i_rd_rsp_data  (i_rd_rsp_data),
      .o_free_valid   (o_free_valid),
      .o_free_slot    (o_free_slot),
      .o_soft_valid   (o_soft_valid),
      .i_soft_ready   (i_soft_ready),
      .o_soft_slot    (o_soft_slot),
      .o_out_valid    (o_out_valid),
      .i_out_ready    (i_out_ready),
      .o_out          (o_out),
      .o_verdict_valid(verdict_valid),
      .i_verdict_ready(verdict_ready),
      .o_verdict      (verdict),
      .i_abort_tags   (i_abort_tags),
      .o_busy         (out_busy)
  );

  // Keep the verdicts on the core clock until bth_sel takes them. RESUME passes reach bth_sel
  // in the order of their hard requests, so a queue keeps them apart even when a tag that the
  // hard path has completed is issued again while its soft pass is still under way.
  bth_fifo #(
      .WIDTH($bits(hard_verdict_t)),
      .DEPTH(VERDICT_DEPTH)
  ) u_verdict_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(verdict_valid),
      .o_push_ready(verdict_ready),
      .i_push_data (verdict),
      .o_pop_valid (verdict_pop_valid),
      .i_pop_ready (i_verdict_ready),
      .o_pop_data  (o_verdict),
      .o_count     (verdict_count)
  );

  assign o_verdict_valid = i_rst_n && verdict_pop_valid;

  assign o_busy = res_busy || bm_busy || chien_busy || out_busy || (verdict_count != '0);

`ifndef SYNTHESIS
  logic [WS_SLOTS-1:0] held_r;
  logic [WS_SLOTS-1:0] stored_r;

  // Slot of each tag's RESUME, for the failed verdict that keeps its slot
  ws_slot_t [NUM_TAGS-1:0] tag_slot_r;

  always_ff @(posedge i_clk) begin
    if (res_rec_valid && res_rec_ready) begin
      tag_slot_r[res_rec.hdr.tag] <= res_rec.slot;
    end
  end

  // Slots taken with a record and not yet freed or handed on
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_r <= '0;
    end else begin
      if (rec_valid && rec_ready) begin
        held_r[rec.slot] <= 1'b1;
      end
      if (o_free_valid) begin
        held_r[o_free_slot] <= 1'b0;
      end
      if (o_soft_valid && i_soft_ready) begin
        held_r[o_soft_slot] <= 1'b0;
      end
      if (verdict_valid && verdict_ready && !verdict.ok) begin
        held_r[tag_slot_r[verdict.tag]] <= 1'b0;
      end
    end
  end

  property p_slot_taken_once;
    @(posedge i_clk) disable iff (!i_rst_n) (rec_valid && rec_ready) |-> !held_r[rec.slot];
  endproperty
  a_slot_taken_once :
  assert property (p_slot_taken_once);

  property p_slot_freed_once;
    @(posedge i_clk) disable iff (!i_rst_n) o_free_valid |-> held_r[o_free_slot];
  endproperty
  a_slot_freed_once :
  assert property (p_slot_freed_once);

  property p_soft_slot_held;
    @(posedge i_clk) disable iff (!i_rst_n) o_soft_valid |-> held_r[o_soft_slot];
  endproperty
  a_soft_slot_held :
  assert property (p_soft_slot_held);

  // Slots whose record wrote its payload as it was taken
  always_ff @(posedge i_clk) begin
    if (rec_valid && rec_ready) begin
      stored_r[rec.slot] <= o_payload_write;
    end
  end

  property p_soft_slot_stored;
    @(posedge i_clk) disable iff (!i_rst_n) o_soft_valid |-> stored_r[o_soft_slot];
  endproperty
  a_soft_slot_stored :
  assert property (p_soft_slot_stored);

  property p_payload_with_record;
    @(posedge i_clk) disable iff (!i_rst_n) o_payload_write |-> (rec_valid && rec_ready &&
        (o_payload.slot == rec.slot) && i_payload_free);
  endproperty
  a_payload_with_record :
  assert property (p_payload_with_record);

  property p_verdict_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_verdict_valid && !i_verdict_ready) |=> (o_verdict_valid && $stable(
        o_verdict
    ));
  endproperty
  a_verdict_stable :
  assert property (p_verdict_stable);

  property p_hard_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_hard_valid && !o_hard_ready) |=> i_hard_valid;
  endproperty
  a_hard_held :
  assert property (p_hard_held);

  property p_rec_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_rec_valid && !o_rec_ready) |=> i_rec_valid;
  endproperty
  a_rec_held :
  assert property (p_rec_held);
`endif

endmodule
