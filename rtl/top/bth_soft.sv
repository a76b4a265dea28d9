// Soft decision engine

module bth_soft
  import bth_pkg::*;
  import bth_gmd_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_test_mode,
    input  logic                         i_sort_valid,
    output logic                         o_sort_ready,
    input  logic                         i_resume_valid,
    output logic                         o_resume_ready,
    input  soft_req_t                    i_req,
    input  logic          [ NUM_CTX-1:0] i_req_err,
    output logic          [         2:0] o_rd_valid,
    input  logic          [         2:0] i_rd_ready,
    output ws_rd_req_t    [         2:0] o_rd,
    input  logic          [         2:0] i_rd_rsp_valid,
    input  ws_row_data_t                 i_rd_rsp_data,
    output logic                         o_free_valid,
    output ws_slot_t                     o_free_slot,
    output logic                         o_hard_valid,
    input  logic                         i_hard_ready,
    output resume_hard_t                 o_hard,
    input  logic                         i_verdict_valid,
    output logic                         o_verdict_ready,
    input  hard_verdict_t                i_verdict,
    output logic                         o_sel_out_valid,
    input  logic                         i_sel_out_ready,
    output out_beat_t                    o_sel_out,
    output logic                         o_res_out_valid,
    input  logic                         i_res_out_ready,
    output out_beat_t                    o_res_out,
    input  logic          [NUM_TAGS-1:0] i_abort_tags,
    output pass_count_t                  o_passes,
    output logic                         o_busy
);

  // Word store readers of the engine
  localparam int unsigned READ_SORT = 0;
  localparam int unsigned READ_SEL = 1;
  localparam int unsigned READ_RESUME = 2;

  // Links between the units
  logic                        sort_tail_valid;
  logic                        sort_tail_ready;
  soft_req_t                   sort_tail_req;
  pos_t          [CHK_MAX-1:0] sort_tail;
  rel_t          [CHK_MAX-1:0] sort_tail_rel;
  chk_t                        sort_tail_count;
  rel_sum_t                    sort_rel_sum;
  logic                        newt_req_valid;
  logic                        newt_req_ready;
  soft_req_t                   newt_req;
  pos_t          [CHK_MAX-1:0] newt_tail;
  rel_t          [CHK_MAX-1:0] newt_tail_rel;
  chk_t                        newt_tail_count;
  rel_sum_t                    newt_rel_sum;
  resume_lanes_t               newt_resume;
  logic                        tail_rec_valid;
  logic                        tail_rec_ready;
  tail_rec_t                   tail_rec;
  logic                        gmd_hdr_valid;
  logic                        gmd_hdr_ready;
  gmd_hdr_t                    gmd_hdr;
  logic                        gmd_tail_valid;
  logic                        gmd_tail_ready;
  gmd_tail_cp_t                gmd_tail;
  logic                        gmd_body_valid;
  logic                        gmd_body_ready;
  gmd_body_cp_t                gmd_body;
  logic                        gmd_end_valid;
  logic                        gmd_end_ready;
  gmd_end_t                    gmd_end;
  gmd_start_t                  gmd_start_row;
  logic                        sort_busy;
  logic                        resume_busy;
  logic                        newt_busy;
  logic                        gmd_busy;
  logic                        sel_busy;

  // Engine clock
  logic                        clk_enable;
  logic                        force_open;
  logic                        soft_clk;

  // Gate enable and pass count, on the core clock
  bth_soft_pass u_pass (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_test_mode    (i_test_mode),
      .i_sort_valid   (i_sort_valid),
      .i_sort_ready   (o_sort_ready),
      .i_resume_valid (i_resume_valid),
      .i_resume_ready (o_resume_ready),
      .i_res_out_valid(o_res_out_valid),
      .i_res_out_ready(i_res_out_ready),
      .i_sel_out_valid(o_sel_out_valid),
      .i_free_valid   (o_free_valid),
      .i_rd_valid     (o_rd_valid),
      .i_rd_rsp_valid (i_rd_rsp_valid),
      .i_sort_busy    (sort_busy),
      .i_resume_busy  (resume_busy),
      .i_newt_busy    (newt_busy),
      .i_gmd_busy     (gmd_busy),
      .i_sel_busy     (sel_busy),
      .i_sel_hdr_ready(gmd_hdr_ready),
      .o_clk_enable   (clk_enable),
      .o_force_open   (force_open),
      .o_passes       (o_passes),
      .o_busy         (o_busy)
  );

  // Clock gate of the engine, fed by the core clock
  bth_clock_gate u_soft_gate (
      .i_clk       (i_clk),
      .i_enable    (clk_enable),
      .i_force_open(force_open),
      .o_gclk      (soft_clk)
  );

  // Reliability sort
  bth_sort u_sort (
      .i_clk         (soft_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_sort_valid),
      .o_req_ready   (o_sort_ready),
      .i_req         (i_req),
      .o_rd_valid    (o_rd_valid[READ_SORT]),
      .i_rd_ready    (i_rd_ready[READ_SORT]),
      .o_rd          (o_rd[READ_SORT]),
      .i_rd_rsp_valid(i_rd_rsp_valid[READ_SORT]),
      .i_rd_rsp_data (i_rd_rsp_data),
      .o_tail_valid  (sort_tail_valid),
      .i_tail_ready  (sort_tail_ready),
      .o_tail_req    (sort_tail_req),
      .o_tail        (sort_tail),
      .o_tail_rel    (sort_tail_rel),
      .o_tail_count  (sort_tail_count),
      .o_rel_sum     (sort_rel_sum),
      .o_busy        (sort_busy)
  );

  // Resume requests, and the record of every pass that may park, on the way to bth_newt
  bth_ctx_resume u_ctx_resume (
      .i_clk            (soft_clk),
      .i_rst_n          (i_rst_n),
      .i_req_valid      (i_resume_valid),
      .o_req_ready      (o_resume_ready),
      .i_req            (i_req),
      .i_req_err        (i_req_err),
      .o_rd_valid       (o_rd_valid[READ_RESUME]),
      .i_rd_ready       (i_rd_ready[READ_RESUME]),
      .o_rd             (o_rd[READ_RESUME]),
      .i_rd_rsp_valid   (i_rd_rsp_valid[READ_RESUME]),
      .i_rd_rsp_data    (i_rd_rsp_data),
      .i_sort_valid     (sort_tail_valid),
      .o_sort_ready     (sort_tail_ready),
      .i_sort_req       (sort_tail_req),
      .i_sort_tail      (sort_tail),
      .i_sort_tail_rel  (sort_tail_rel),
      .i_sort_tail_count(sort_tail_count),
      .i_sort_rel_sum   (sort_rel_sum),
      .o_tail_valid     (newt_req_valid),
      .i_tail_ready     (newt_req_ready),
      .o_tail_req       (newt_req),
      .o_tail           (newt_tail),
      .o_tail_rel       (newt_tail_rel),
      .o_tail_count     (newt_tail_count),
      .o_rel_sum        (newt_rel_sum),
      .o_resume         (newt_resume),
      .o_hard_valid     (o_hard_valid),
      .i_hard_ready     (i_hard_ready),
      .o_hard           (o_hard),
      .o_out_valid      (o_res_out_valid),
      .i_out_ready      (i_res_out_ready),
      .o_out            (o_res_out),
      .i_abort_tags     (i_abort_tags),
      .o_busy           (resume_busy)
  );

  // Erasure decoder
  bth_newt u_newt (
      .i_clk       (soft_clk),
      .i_rst_n     (i_rst_n),
      .i_req_valid (newt_req_valid),
      .o_req_ready (newt_req_ready),
      .i_req       (newt_req),
      .i_tail      (newt_tail),
      .i_tail_rel  (newt_tail_rel),
      .i_tail_count(newt_tail_count),
      .i_rel_sum   (newt_rel_sum),
      .i_resume    (newt_resume),
      .o_rec_valid (tail_rec_valid),
      .i_rec_ready (tail_rec_ready),
      .o_rec       (tail_rec),
      .o_busy      (newt_busy)
  );

  // Modified Berlekamp-Massey passes
  bth_gmd u_gmd (
      .i_clk       (soft_clk),
      .i_rst_n     (i_rst_n),
      .i_rec_valid (tail_rec_valid),
      .o_rec_ready (tail_rec_ready),
      .i_rec       (tail_rec),
      .o_hdr_valid (gmd_hdr_valid),
      .i_hdr_ready (gmd_hdr_ready),
      .o_hdr       (gmd_hdr),
      .o_tail_valid(gmd_tail_valid),
      .i_tail_ready(gmd_tail_ready),
      .o_tail      (gmd_tail),
      .o_body_valid(gmd_body_valid),
      .i_body_ready(gmd_body_ready),
      .o_body      (gmd_body),
      .o_end_valid (gmd_end_valid),
      .i_end_ready (gmd_end_ready),
      .o_end       (gmd_end),
      .o_start_row (gmd_start_row),
      .i_abort_tags(i_abort_tags),
      .o_busy      (gmd_busy)
  );

  // Soft decision and write-out
  bth_sel u_sel (
      .i_clk          (soft_clk),
      .i_rst_n        (i_rst_n),
      .i_hdr_valid    (gmd_hdr_valid),
      .o_hdr_ready    (gmd_hdr_ready),
      .i_hdr          (gmd_hdr),
      .i_tail_valid   (gmd_tail_valid),
      .o_tail_ready   (gmd_tail_ready),
      .i_tail         (gmd_tail),
      .i_body_valid   (gmd_body_valid),
      .o_body_ready   (gmd_body_ready),
      .i_body         (gmd_body),
      .i_end_valid    (gmd_end_valid),
      .o_end_ready    (gmd_end_ready),
      .i_end          (gmd_end),
      .i_start_row    (gmd_start_row),
      .o_rd_valid     (o_rd_valid[READ_SEL]),
      .i_rd_ready     (i_rd_ready[READ_SEL]),
      .o_rd           (o_rd[READ_SEL]),
      .i_rd_rsp_valid (i_rd_rsp_valid[READ_SEL]),
      .i_rd_rsp_data  (i_rd_rsp_data),
      .o_free_valid   (o_free_valid),
      .o_free_slot    (o_free_slot),
      .o_out_valid    (o_sel_out_valid),
      .i_out_ready    (i_sel_out_ready),
      .o_out          (o_sel_out),
      .i_verdict_valid(i_verdict_valid),
      .o_verdict_ready(o_verdict_ready),
      .i_verdict      (i_verdict),
      .i_abort_tags   (i_abort_tags),
      .o_busy         (sel_busy)
  );

`ifndef SYNTHESIS
  // Handshakes toward the core clock hold while the engine's clock is stopped
  logic stopped_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stopped_r <= 1'b0;
    end else begin
      stopped_r <= !clk_enable && !i_test_mode;
    end
  end

  property p_stopped_stable;
    @(posedge i_clk) disable iff (!i_rst_n) stopped_r |-> $stable(
        {
          o_sort_ready,
          o_resume_ready,
          o_hard_valid,
          o_hard,
          o_rd_valid,
          o_rd,
          o_res_out_valid,
          o_res_out,
          o_free_valid,
          o_sel_out_valid,
          o_sel_out,
          o_verdict_ready,
          sort_busy,
          newt_busy,
          gmd_busy,
          sel_busy,
          resume_busy
        }
    );
  endproperty
  a_stopped_stable :
  assert property (p_stopped_stable);
`endif

endmodule
