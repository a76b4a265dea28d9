// Job tag table

module bth_cmdq_tags
  import bth_pkg::*;
#(
    parameter int unsigned QUEUE_COUNT = NUM_QUEUES,
    parameter int unsigned TAG_COUNT   = NUM_TAGS,
    parameter int unsigned TAG_LIMIT   = TAGS_PER_QUEUE_MAX
) (
    input  logic                          i_clk,
    input  logic                          i_rst_n,
    input  logic                          i_alloc_valid,
    input  tag_t                          i_alloc_tag,
    input  queue_t                        i_alloc_queue,
    input  logic        [           15:0] i_alloc_user_tag,
    input  ctx_t                          i_alloc_ctx,
    input  logic                          i_issue_valid,
    input  tag_t                          i_issue_tag,
    input  logic                          i_done_valid,
    input  tag_t                          i_done_tag,
    input  outcome_t                      i_done_outcome,
    input  logic                          i_cpl_valid,
    output logic                          o_cpl_ready,
    input  completion_t                   i_cpl,
    input  logic                          i_free_valid,
    input  tag_t                          i_free_tag,
    input  logic        [QUEUE_COUNT-1:0] i_aborted,
    input  tag_t                          i_read_tag,
    output outcome_t                      o_read_outcome,
    output logic        [           15:0] o_read_user_tag,
    output ctx_t                          o_read_ctx,
    output logic        [  TAG_COUNT-1:0] o_free,
    output logic        [  TAG_COUNT-1:0] o_done,
    output logic        [  TAG_COUNT-1:0] o_abort_tags
);

  localparam int unsigned TAG_INDEX_W = (TAG_COUNT > 1) ? $clog2(TAG_COUNT) : 1;

  logic [TAG_COUNT-1:0] used_r;
  logic [TAG_COUNT-1:0] issued_r;
  logic [TAG_COUNT-1:0] done_r;
  queue_t queue_r[TAG_COUNT];
  logic [15:0] user_tag_r[TAG_COUNT];
  ctx_t ctx_r[TAG_COUNT];
  outcome_t outcome_r[TAG_COUNT];
  logic [TAG_INDEX_W-1:0] read_index;

  // Completions always have a place in the table
  assign o_cpl_ready = 1'b1;

  for (genvar t = 0; t < TAG_COUNT; t++) begin : g_tag
    logic alloc;
    logic issue;
    logic self_done;
    logic cpl_done;
    logic free;

    assign alloc = i_alloc_valid && (i_alloc_tag == tag_t'(t));
    assign issue = i_issue_valid && (i_issue_tag == tag_t'(t));
    assign self_done = i_done_valid && (i_done_tag == tag_t'(t));
    assign cpl_done = i_cpl_valid && (i_cpl.tag == tag_t'(t));
    assign free = i_free_valid && (i_free_tag == tag_t'(t));

    // Tag life cycle
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        used_r[t]   <= 1'b0;
        issued_r[t] <= 1'b0;
        done_r[t]   <= 1'b0;
        queue_r[t]  <= '0;
      end else begin
        if (alloc) begin
          used_r[t]   <= 1'b1;
          issued_r[t] <= 1'b0;
          done_r[t]   <= 1'b0;
          queue_r[t]  <= i_alloc_queue;
        end else if (free) begin
          used_r[t] <= 1'b0;
        end
        if (issue) begin
          issued_r[t] <= 1'b1;
        end
        if (self_done || cpl_done) begin
          done_r[t] <= 1'b1;
        end
      end
    end

    // Record fields
    always_ff @(posedge i_clk) begin
      if (alloc) begin
        user_tag_r[t] <= i_alloc_user_tag;
        ctx_r[t] <= i_alloc_ctx;
      end
      if (cpl_done) begin
        outcome_r[t] <= i_cpl.outcome;
      end else if (self_done) begin
        outcome_r[t] <= i_done_outcome;
      end
    end

    assign o_abort_tags[t] = used_r[t] && i_aborted[queue_r[t]];
  end

  assign o_free = ~used_r;
  assign o_done = done_r;

  assign read_index = i_read_tag[TAG_INDEX_W-1:0];
  assign o_read_outcome = outcome_r[read_index];
  assign o_read_user_tag = user_tag_r[read_index];
  assign o_read_ctx = ctx_r[read_index];

`ifndef SYNTHESIS
  function automatic int unsigned queue_tags(logic [TAG_COUNT-1:0] used, queue_t queue_id);
    int unsigned count;
    count = 0;
    for (int t = 0; t < TAG_COUNT; t++) begin
      if (used[t] && (queue_r[t] == queue_id)) begin
        count++;
      end
    end
    return count;
  endfunction

  property p_alloc_free_tag;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_alloc_valid |-> (32'(i_alloc_tag) < TAG_COUNT) && !used_r[i_alloc_tag[TAG_INDEX_W-1:0]];
  endproperty
  a_alloc_free_tag :
  assert property (p_alloc_free_tag);

  property p_issue_once;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_issue_valid |-> used_r[i_issue_tag[TAG_INDEX_W-1:0]]
        && !issued_r[i_issue_tag[TAG_INDEX_W-1:0]] && !done_r[i_issue_tag[TAG_INDEX_W-1:0]];
  endproperty
  a_issue_once :
  assert property (p_issue_once);

  property p_cpl_for_issued_tag;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_cpl_valid |-> (32'(i_cpl.tag) < TAG_COUNT) && used_r[i_cpl.tag[TAG_INDEX_W-1:0]]
        && issued_r[i_cpl.tag[TAG_INDEX_W-1:0]] && !done_r[i_cpl.tag[TAG_INDEX_W-1:0]];
  endproperty
  a_cpl_for_issued_tag :
  assert property (p_cpl_for_issued_tag);

  property p_self_done_not_issued;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_done_valid |-> used_r[i_done_tag[TAG_INDEX_W-1:0]]
        && !issued_r[i_done_tag[TAG_INDEX_W-1:0]] && !done_r[i_done_tag[TAG_INDEX_W-1:0]];
  endproperty
  a_self_done_not_issued :
  assert property (p_self_done_not_issued);

  property p_one_done_per_tag;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_cpl_valid && i_done_valid) |-> (i_cpl.tag != i_done_tag);
  endproperty
  a_one_done_per_tag :
  assert property (p_one_done_per_tag);

  property p_free_done_tag;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_free_valid |-> used_r[i_free_tag[TAG_INDEX_W-1:0]] && done_r[i_free_tag[TAG_INDEX_W-1:0]];
  endproperty
  a_free_done_tag :
  assert property (p_free_done_tag);

  property p_alloc_not_freed;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_alloc_valid && i_free_valid) |-> (i_alloc_tag != i_free_tag);
  endproperty
  a_alloc_not_freed :
  assert property (p_alloc_not_freed);

  for (genvar q = 0; q < QUEUE_COUNT; q++) begin : g_limit
    property p_queue_tag_limit;
      @(posedge i_clk) disable iff (!i_rst_n) queue_tags(
          used_r, queue_t'(q)
      ) <= TAG_LIMIT;
    endproperty
    a_queue_tag_limit :
    assert property (p_queue_tag_limit);
  end
`endif

endmodule
