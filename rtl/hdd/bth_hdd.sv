// Hard-decision decoder

module bth_hdd
  import bth_pkg::*;
  import bth_hdd_pkg::*;
#(
    parameter int unsigned ENGINES = SOFT_ENGINES
) (
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_rec_valid,
    output logic                         o_rec_ready,
    input  synd_rec_t                    i_rec,
    input  logic          [ ENGINES-1:0] i_hard_valid,
    output logic          [ ENGINES-1:0] o_hard_ready,
    input  resume_hard_t  [ ENGINES-1:0] i_hard,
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
    output logic          [ ENGINES-1:0] o_verdict_valid,
    input  logic          [ ENGINES-1:0] i_verdict_ready,
    output hard_verdict_t [ ENGINES-1:0] o_verdict,
    input  logic          [NUM_TAGS-1:0] i_abort_tags,
    output logic                         o_busy
);

  localparam int unsigned INDEX_W = (ENGINES > 1) ? $clog2(ENGINES) : 1;

  typedef logic [INDEX_W-1:0] index_t;

  // Engine of a context slot. This is slot_engine() of the package whenever ENGINES equals
  // SOFT_ENGINES, and it also serves a unit test that sets ENGINES alone.
  function automatic index_t engine_of(ws_slot_t slot);
    return slot_pinned(slot) ? index_t'((32'(slot) - STREAM_SLOTS) % ENGINES) : '0;
  endfunction

  logic                        res_rec_valid;
  logic                        res_rec_ready;
  synd_rec_t                   res_rec;
  logic                        res_busy;
  logic                        rec_valid;
  logic                        rec_ready;
  synd_rec_t                   rec;
  logic                        pick_resume;
  logic                        resume_last_r;
  logic                        hard_valid;
  logic                        hard_ready;
  resume_hard_t                hard;
  index_t                      hard_pick;
  index_t                      hard_last_r;
  logic                        verdict_valid;
  logic                        verdict_ready;
  hard_verdict_t               verdict;
  ws_slot_t                    verdict_slot;
  index_t                      verdict_engine;
  logic          [ENGINES-1:0] verdict_push_ready;
  logic          [ENGINES-1:0] verdict_pop_valid;
  logic          [ENGINES-1:0] verdict_left;
  logic                        loc_valid;
  logic                        loc_ready;
  loc_job_t                    loc_job;
  logic                        read_valid;
  logic                        read_ready;
  read_job_t                   read_job;
  logic                        fix_valid;
  logic                        fix_ready;
  fix_job_t                    fix_job;
  logic                        bm_busy;
  logic                        chien_busy;
  logic                        out_busy;

  // Pick the next engine after the last one served. A requester holds its request until it is
  // taken, so the pick may move while the erasure unit is busy.
  always_comb begin
    hard_pick = hard_last_r;
    for (int step = ENGINES; step >= 1; step--) begin
      if (i_hard_valid[(32'(hard_last_r)+step)%ENGINES]) begin
        hard_pick = index_t'((32'(hard_last_r) + step) % ENGINES);
      end
    end
  end

  assign hard_valid = |i_hard_valid;
  assign hard = i_hard[hard_pick];

  always_comb begin
    o_hard_ready = '0;
    o_hard_ready[hard_pick] = hard_ready;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_last_r <= index_t'(ENGINES - 1);
    end else if (hard_valid && hard_ready) begin
      hard_last_r <= hard_pick;
    end
  end

  // Erasures of a RESUME's combined word
  bth_hdd_resume u_resume (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (hard_valid),
      .o_req_ready   (hard_ready),
      .i_req         (hard),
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
      .o_verdict_slot (verdict_slot),
      .i_abort_tags   (i_abort_tags),
      .o_busy         (out_busy)
  );

  // Keep the verdicts on the core clock until bth_sel takes them, one queue per engine. RESUME
  // passes of an engine reach its bth_sel in the order of their hard requests, so a queue keeps
  // them apart even when a tag that the hard path has completed is issued again while its soft
  // pass is still under way.
  assign verdict_engine = engine_of(verdict_slot);
  assign verdict_ready  = verdict_push_ready[verdict_engine];

  for (genvar e = 0; e < ENGINES; e++) begin : g_verdict
    logic [VERDICT_COUNT_W-1:0] count;

    bth_fifo #(
        .WIDTH($bits(hard_verdict_t)),
        .DEPTH(VERDICT_DEPTH)
    ) u_verdict_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(verdict_valid && (verdict_engine == index_t'(e))),
        .o_push_ready(verdict_push_ready[e]),
        .i_push_data (verdict),
        .o_pop_valid (verdict_pop_valid[e]),
        .i_pop_ready (i_verdict_ready[e]),
        .o_pop_data  (o_verdict[e]),
        .o_count     (count)
    );

    assign o_verdict_valid[e] = i_rst_n && verdict_pop_valid[e];
    assign verdict_left[e] = count != '0;
  end

  assign o_busy = res_busy || bm_busy || chien_busy || out_busy || (verdict_left != '0);

`ifndef SYNTHESIS
  logic [WS_SLOTS-1:0] held_r;
  logic [WS_SLOTS-1:0] stored_r;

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
        held_r[verdict_slot] <= 1'b0;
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

  // A verdict names the context slot of a RESUME
  property p_verdict_slot;
    @(posedge i_clk) disable iff (!i_rst_n) verdict_valid |-> slot_pinned(
        verdict_slot
    );
  endproperty
  a_verdict_slot :
  assert property (p_verdict_slot);

  // Each context slot has one engine
  property p_verdict_engine;
    @(posedge i_clk) disable iff (!i_rst_n)
    (verdict_valid && (ENGINES == SOFT_ENGINES)) |-> (32'(verdict_engine) == 32'(slot_engine(
        verdict_slot
    )));
  endproperty
  a_verdict_engine :
  assert property (p_verdict_engine);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_sva
    property p_verdict_stable;
      @(posedge i_clk) disable iff (!i_rst_n)
      (o_verdict_valid[e] && !i_verdict_ready[e]) |=> (o_verdict_valid[e] && $stable(
          o_verdict[e]
      ));
    endproperty
    a_verdict_stable :
    assert property (p_verdict_stable);

    property p_hard_held;
      @(posedge i_clk) disable iff (!i_rst_n)
      (i_hard_valid[e] && !o_hard_ready[e]) |=> (i_hard_valid[e] && $stable(
          i_hard[e]
      ));
    endproperty
    a_hard_held :
    assert property (p_hard_held);

  end

  // Takes of other engines while a request waits, at most one per other engine
  logic [ENGINES-1:0][INDEX_W:0] passed_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      passed_r <= '0;
    end else begin
      for (int e = 0; e < int'(ENGINES); e++) begin
        if (!i_hard_valid[e] || o_hard_ready[e]) begin
          passed_r[e] <= '0;
        end else if (hard_valid && hard_ready) begin
          passed_r[e] <= passed_r[e] + 1'b1;
        end
      end
    end
  end

  for (genvar e = 0; e < ENGINES; e++) begin : g_fair_sva
    property p_hard_fair;
      @(posedge i_clk) disable iff (!i_rst_n) 32'(passed_r[e]) < ENGINES;
    endproperty
    a_hard_fair :
    assert property (p_hard_fair);
  end

  property p_hard_ready_picked;
    @(posedge i_clk) disable iff (!i_rst_n) $onehot0(
        o_hard_ready
    );
  endproperty
  a_hard_ready_picked :
  assert property (p_hard_ready_picked);

  property p_rec_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_rec_valid && !o_rec_ready) |=> i_rec_valid;
  endproperty
  a_rec_held :
  assert property (p_rec_held);
`endif

endmodule
