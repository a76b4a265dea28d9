// Context claim hold copy

module bth_cmdq_hold
  import bth_pkg::*;
#(
    parameter int unsigned CONTEXT_COUNT = NUM_CTX
) (
    input  logic                     i_clk,
    input  logic                     i_rst_n,
    input  logic                     i_grant_valid,
    input  ctx_t                     i_grant_ctx,
    input  tag_t                     i_grant_tag,
    input  logic                     i_stat_sent_valid,
    input  tag_t                     i_stat_sent_tag,
    input  logic                     i_tag_free_valid,
    input  tag_t                     i_tag_free,
    output logic [CONTEXT_COUNT-1:0] o_held,
    output logic [CONTEXT_COUNT-1:0] o_hold_ends
);

  // Copy of the table's hold, per context
  logic [CONTEXT_COUNT-1:0] busy_r;
  logic [CONTEXT_COUNT-1:0] busy_nxt;
  logic [CONTEXT_COUNT-1:0] writing_r;
  logic [CONTEXT_COUNT-1:0] writing_nxt;
  tag_t [CONTEXT_COUNT-1:0] owner_r;
  logic sent_valid_r;
  tag_t sent_tag_r;

  logic [CONTEXT_COUNT-1:0] grant_hit;
  logic [CONTEXT_COUNT-1:0] busy;
  tag_t [CONTEXT_COUNT-1:0] owner;
  logic [CONTEXT_COUNT-1:0] sent_hit;
  logic [CONTEXT_COUNT-1:0] held;
  logic [CONTEXT_COUNT-1:0] free_hit;

  // Match a status write start one cycle late, against the owner of that cycle, because the
  // tag that names it is on the slowest path of the status unit. A grant only reaches a context
  // that is not busy, so the owner has not changed in between.
  always_comb begin
    for (int c = 0; c < CONTEXT_COUNT; c++) begin
      grant_hit[c] = i_grant_valid && (i_grant_ctx == ctx_t'(c));
      sent_hit[c] = sent_valid_r && busy_r[c] && (sent_tag_r == owner_r[c]);
      held[c] = writing_r[c] || sent_hit[c];
    end
  end

  // Take the grant in the cycle of its response, when the table already shows the context busy
  always_comb begin
    for (int c = 0; c < CONTEXT_COUNT; c++) begin
      busy[c] = busy_r[c] || grant_hit[c];
      owner[c] = grant_hit[c] ? i_grant_tag : owner_r[c];
      free_hit[c] = busy[c] && i_tag_free_valid && (i_tag_free == owner[c]);
      busy_nxt[c] = busy[c] && !free_hit[c];
      writing_nxt[c] = busy_nxt[c] && held[c] && !grant_hit[c];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r       <= '0;
      writing_r    <= '0;
      sent_valid_r <= 1'b0;
    end else begin
      busy_r       <= busy_nxt;
      writing_r    <= writing_nxt;
      sent_valid_r <= i_stat_sent_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    sent_tag_r <= i_stat_sent_tag;
  end

  always_ff @(posedge i_clk) begin
    for (int c = 0; c < CONTEXT_COUNT; c++) begin
      if (grant_hit[c]) begin
        owner_r[c] <= i_grant_tag;
      end
    end
  end

  assign o_held = held;
  assign o_hold_ends = held & free_hit;

`ifndef SYNTHESIS
  for (genvar c = 0; c < CONTEXT_COUNT; c++) begin : g_ctx_sva
    property p_writing_while_busy;
      @(posedge i_clk) disable iff (!i_rst_n) o_held[c] |-> busy_r[c];
    endproperty
    a_writing_while_busy :
    assert property (p_writing_while_busy);

    property p_hold_ends_by_free;
      @(posedge i_clk) disable iff (!i_rst_n) o_hold_ends[c] |=> !o_held[c];
    endproperty
    a_hold_ends_by_free :
    assert property (p_hold_ends_by_free);
  end
`endif

endmodule
