// Context resume and record

module bth_ctx_resume
  import bth_pkg::*;
  import bth_ctx_pkg::*;
(
    input  logic                         i_clk,
    input  logic                         i_rst_n,
    input  logic                         i_req_valid,
    output logic                         o_req_ready,
    input  soft_req_t                    i_req,
    input  logic          [ NUM_CTX-1:0] i_req_err,
    output logic                         o_rd_valid,
    input  logic                         i_rd_ready,
    output ws_rd_req_t                   o_rd,
    input  logic                         i_rd_rsp_valid,
    input  ws_row_data_t                 i_rd_rsp_data,
    input  logic                         i_sort_valid,
    output logic                         o_sort_ready,
    input  soft_req_t                    i_sort_req,
    input  pos_t          [ CHK_MAX-1:0] i_sort_tail,
    input  rel_t          [ CHK_MAX-1:0] i_sort_tail_rel,
    input  chk_t                         i_sort_tail_count,
    input  rel_sum_t                     i_sort_rel_sum,
    output logic                         o_tail_valid,
    input  logic                         i_tail_ready,
    output soft_req_t                    o_tail_req,
    output pos_t          [ CHK_MAX-1:0] o_tail,
    output rel_t          [ CHK_MAX-1:0] o_tail_rel,
    output chk_t                         o_tail_count,
    output rel_sum_t                     o_rel_sum,
    output resume_lanes_t                o_resume,
    output logic                         o_hard_valid,
    input  logic                         i_hard_ready,
    output resume_hard_t                 o_hard,
    output logic                         o_out_valid,
    input  logic                         i_out_ready,
    output out_beat_t                    o_out,
    input  logic          [NUM_TAGS-1:0] i_abort_tags,
    output logic                         o_busy
);

  typedef logic [CHK_IDX_W-1:0] idx_t;

  // Merge register toward bth_newt
  logic                          tail_valid_r;
  soft_req_t                     tail_req_r;
  pos_t            [CHK_MAX-1:0] tail_r;
  rel_t            [CHK_MAX-1:0] tail_rel_r;
  chk_t                          tail_count_r;
  rel_sum_t                      rel_sum_r;
  resume_lanes_t                 resume_r;
  logic                          tail_fire;
  logic                          tail_has_ctx;
  logic                          merge_free;
  logic                          load_resume;
  logic                          load_sort;

  // Hard decision request of the combined word
  logic                          hard_valid_r;
  resume_hard_t                  hard_r;
  logic                          hard_needed;
  logic                          hard_load;
  logic                          hard_sent_r;

  // Capture of the record after a context job leaves
  logic                          capture_r;
  record_row_idx_t               capture_row_r;
  record_t                       capture_record;
  record_padded_t                capture_bits;

  // Record RAM
  logic                          ram_enable;
  record_addr_t                  ram_addr;
  record_row_t                   ram_wdata;
  record_row_t                   ram_rdata;

  // Resume job
  logic                          build_load_valid;
  logic                          build_load_grant;
  record_addr_t                  build_load_addr;
  logic                          build_synd_valid;
  logic                          build_done;
  job_hdr_t                      build_hdr;
  logic                          build_err;
  logic                          build_aborted;
  sym_t            [CHK_MAX-1:0] build_synd;
  pos_t            [CHK_MAX-1:0] build_tail;
  rel_t            [CHK_MAX-1:0] build_tail_rel;
  rel_sum_t                      build_rel_sum;
  resume_lanes_t                 build_lanes;
  logic                          build_busy;
  logic                          give_up;
  logic                          resume_wait;
  logic                          load_outcome;

  // Outcome register toward bth_dma
  logic                          out_valid_r;
  out_beat_t                     out_r;

  bth_ctx_resume_build u_build (
      .i_clk         (i_clk),
      .i_rst_n       (i_rst_n),
      .i_req_valid   (i_req_valid),
      .o_req_ready   (o_req_ready),
      .i_req         (i_req),
      .i_req_err     (i_req_err),
      .o_rd_valid    (o_rd_valid),
      .i_rd_ready    (i_rd_ready),
      .o_rd          (o_rd),
      .i_rd_rsp_valid(i_rd_rsp_valid),
      .i_rd_rsp_data (i_rd_rsp_data),
      .o_load_valid  (build_load_valid),
      .i_load_grant  (build_load_grant),
      .o_load_addr   (build_load_addr),
      .i_load_data   (ram_rdata),
      .o_synd_valid  (build_synd_valid),
      .o_done        (build_done),
      .i_release     (load_resume || load_outcome),
      .o_hdr         (build_hdr),
      .o_err         (build_err),
      .o_aborted     (build_aborted),
      .o_synd        (build_synd),
      .o_tail        (build_tail),
      .o_tail_rel    (build_tail_rel),
      .o_rel_sum     (build_rel_sum),
      .o_lanes       (build_lanes),
      .i_abort_tags  (i_abort_tags),
      .o_busy        (build_busy)
  );

  // Ask for the hard decision as soon as the syndromes of the combined word are formed. From
  // then on the RESUME must reach bth_sel even when it is aborted, because bth_sel waits for the
  // verdict of every such pass, so only a RESUME without a hard request can give up here.
  assign hard_needed = build_hdr.profile.policy != POLICY_SOFT_ALWAYS;
  assign give_up = (build_err || build_aborted) && !hard_sent_r;
  assign hard_load = build_synd_valid && hard_needed && !hard_sent_r && !give_up && !hard_valid_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_sent_r <= 1'b0;
    end else if (load_resume || load_outcome) begin
      hard_sent_r <= 1'b0;
    end else if (hard_load) begin
      hard_sent_r <= 1'b1;
    end
  end

  // Serve a finished resume ahead of the sort, and only into an empty register
  assign resume_wait = build_done && !give_up && (hard_sent_r || !hard_needed);
  assign load_outcome = build_done && give_up && !out_valid_r;

  assign merge_free = !tail_valid_r && !capture_r;
  assign load_resume = merge_free && resume_wait;
  assign o_sort_ready = i_rst_n && merge_free && !resume_wait;
  assign load_sort = o_sort_ready && i_sort_valid;
  assign tail_fire = tail_valid_r && i_tail_ready;
  assign tail_has_ctx = holds_context(tail_req_r.hdr);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_valid_r <= 1'b0;
    end else if (load_resume || load_sort) begin
      tail_valid_r <= 1'b1;
    end else if (tail_fire) begin
      tail_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_resume) begin
      tail_req_r.hdr <= build_hdr;
      tail_req_r.slot <= ws_slot_t'(STREAM_SLOTS) + ws_slot_t'(build_hdr.ctx);
      tail_req_r.synd <= build_synd;
      tail_r <= build_tail;
      tail_rel_r <= build_tail_rel;
      tail_count_r <= build_hdr.profile.check;
      rel_sum_r <= build_rel_sum;
      resume_r <= build_lanes;
    end else if (load_sort) begin
      tail_req_r <= i_sort_req;
      tail_r <= i_sort_tail;
      tail_rel_r <= i_sort_tail_rel;
      tail_count_r <= i_sort_tail_count;
      rel_sum_r <= i_sort_rel_sum;
      for (int lane = 0; lane < CHK_MAX; lane++) begin
        resume_r.source[lane] <= idx_t'(lane);
      end
      resume_r.arrived <= '0;
      resume_r.value   <= '0;
    end
  end

  assign o_tail_valid = tail_valid_r;
  assign o_tail_req = tail_req_r;
  assign o_tail = tail_r;
  assign o_tail_rel = tail_rel_r;
  assign o_tail_count = tail_count_r;
  assign o_rel_sum = rel_sum_r;
  assign o_resume = resume_r;

  // Ask for the hard decision of the combined word, with the held positions as symbol 0
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hard_valid_r <= 1'b0;
    end else if (hard_load) begin
      hard_valid_r <= 1'b1;
    end else if (i_hard_ready) begin
      hard_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (hard_load) begin
      hard_r <= '{
          hdr: build_hdr,
          slot: ws_slot_t'(STREAM_SLOTS) + ws_slot_t'(build_hdr.ctx),
          held: build_hdr.profile.punct,
          synd: build_synd
      };
    end
  end

  assign o_hard_valid = i_rst_n && hard_valid_r;
  assign o_hard = hard_r;

  // Write the record of a context job row by row from the merge register, which holds still
  // until the last row is written
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_r <= 1'b0;
      capture_row_r <= '0;
    end else if (tail_fire && tail_has_ctx) begin
      capture_r <= 1'b1;
      capture_row_r <= '0;
    end else if (capture_r) begin
      capture_r <= (capture_row_r != record_row_idx_t'(RECORD_ROWS - 1));
      capture_row_r <= capture_row_r + record_row_idx_t'(1);
    end
  end

  assign capture_record = '{
          synd: tail_req_r.synd,
          tail: tail_r,
          tail_rel: tail_rel_r,
          rel_sum: rel_sum_r
      };
  assign capture_bits = record_padded_t'(capture_record);

  // Give the RAM to the capture first, then to the record load
  assign build_load_grant = !capture_r;
  assign ram_enable = capture_r || build_load_valid;
  assign ram_addr = capture_r ? {tail_req_r.hdr.ctx, capture_row_r} : build_load_addr;
  assign ram_wdata = record_row_t'(capture_bits >> (32'(capture_row_r) * RECORD_ROW_W));

  bth_ram_sp #(
      .DEPTH(RECORD_DEPTH),
      .WIDTH(RECORD_ROW_W)
  ) u_record_ram (
      .i_clk   (i_clk),
      .i_enable(ram_enable),
      .i_write (capture_r),
      .i_addr  (ram_addr),
      .i_wdata (ram_wdata),
      .o_rdata (ram_rdata)
  );

  // Report a failed or aborted resume on its own
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (load_outcome) begin
      out_valid_r <= 1'b1;
    end else if (i_out_ready) begin
      out_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load_outcome) begin
      out_r <= out_outcome_beat(build_hdr.tag,
                                outcome_of(build_aborted ? RES_ABORTED : RES_DATA_READ_ERR, '0));
    end
  end

  assign o_out_valid = out_valid_r;
  assign o_out = out_r;

  assign o_busy = build_busy || tail_valid_r || capture_r || out_valid_r || hard_valid_r;

`ifndef SYNTHESIS
  localparam int unsigned TAIL_PAYLOAD_W = $bits(
      soft_req_t
  ) + CHK_MAX * (POS_W + REL_W) + CHK_W + REL_SUM_W + $bits(
      resume_lanes_t
  );

  logic [TAIL_PAYLOAD_W-1:0] tail_payload;

  assign tail_payload = {o_tail_req, o_tail, o_tail_rel, o_tail_count, o_rel_sum, o_resume};

  property p_tail_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_tail_valid && !i_tail_ready) |=> (o_tail_valid && $stable(
        tail_payload
    ));
  endproperty
  a_tail_stable :
  assert property (p_tail_stable);

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
        o_out
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  property p_hard_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_hard_valid && !i_hard_ready) |=> (o_hard_valid && $stable(
        o_hard
    ));
  endproperty
  a_hard_stable :
  assert property (p_hard_stable);

  property p_sort_input_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_sort_valid && !o_sort_ready) |=> (i_sort_valid && $stable(
        i_sort_req
    ) && $stable(
        i_sort_tail
    ) && $stable(
        i_sort_tail_rel
    ) && $stable(
        i_sort_tail_count
    ) && $stable(
        i_sort_rel_sum
    ));
  endproperty
  a_sort_input_stable :
  assert property (p_sort_input_stable);

  // No stability check of the request. The soft queue may replace or withdraw a word it offers
  // before the word is taken (give-way, stranding), and the request is sampled only at the take.

  property p_capture_context_only;
    @(posedge i_clk) disable iff (!i_rst_n) (capture_r && (capture_row_r == '0)) |-> $past(
        tail_fire && tail_has_ctx
    );
  endproperty
  a_capture_context_only :
  assert property (p_capture_context_only);

  property p_capture_holds_merge;
    @(posedge i_clk) disable iff (!i_rst_n) capture_r |-> (!o_sort_ready && !o_tail_valid &&
        $stable(
        capture_record
    ));
  endproperty
  a_capture_holds_merge :
  assert property (p_capture_holds_merge);

  property p_resume_first;
    @(posedge i_clk) disable iff (!i_rst_n) resume_wait |-> !load_sort;
  endproperty
  a_resume_first :
  assert property (p_resume_first);

  // A sort record takes no new symbol
  property p_sort_lanes;
    @(posedge i_clk) disable iff (!i_rst_n) load_sort |=> (o_resume.arrived == '0);
  endproperty
  a_sort_lanes :
  assert property (p_sort_lanes);

  property p_no_request_after_failure;
    @(posedge i_clk) disable iff (!i_rst_n) load_resume |-> !give_up;
  endproperty
  a_no_request_after_failure :
  assert property (p_no_request_after_failure);

  // A RESUME that sent its hard request leaves as a pass, and one that did not sent none
  property p_hard_before_pass;
    @(posedge i_clk) disable iff (!i_rst_n) load_resume |-> (hard_sent_r == hard_needed);
  endproperty
  a_hard_before_pass :
  assert property (p_hard_before_pass);

  property p_no_outcome_after_hard;
    @(posedge i_clk) disable iff (!i_rst_n) load_outcome |-> !hard_sent_r;
  endproperty
  a_no_outcome_after_hard :
  assert property (p_no_outcome_after_hard);

  property p_hard_only_resume;
    @(posedge i_clk) disable iff (!i_rst_n)
    hard_load |-> ((build_hdr.op == OP_RESUME) && (build_hdr.profile.policy != POLICY_SOFT_ALWAYS));
  endproperty
  a_hard_only_resume :
  assert property (p_hard_only_resume);

  property p_busy;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_tail_valid || o_out_valid || o_hard_valid || capture_r || build_busy) |-> o_busy;
  endproperty
  a_busy :
  assert property (p_busy);
`endif

endmodule
