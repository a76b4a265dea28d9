// Soft queue

module bth_sort_queue
  import bth_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_word_valid,
    output logic      o_word_ready,
    input  soft_req_t i_word,
    input  logic      i_res_valid,
    output logic      o_res_ready,
    input  soft_req_t i_res,
    output logic      o_sort_valid,
    input  logic      i_sort_ready,
    output logic      o_resume_valid,
    input  logic      i_resume_ready,
    output soft_req_t o_out,
    output logic      o_busy
);

  localparam int unsigned DEPTH = WS_SLOTS;

  typedef logic [DEPTH-1:0] entry_mask_t;
  typedef logic [WS_SLOT_W-1:0] entry_idx_t;

  // One entry per word-store slot, and the arrival order, older_r[i][j] set when entry i came
  // before entry j
  soft_req_t   entry_r      [DEPTH];
  entry_mask_t valid_r;
  entry_mask_t valid_nxt;
  entry_mask_t older_r      [DEPTH];

  // Offered word, out of the array
  logic        head_valid_r;
  soft_req_t   head_r;
  logic        load;

  logic        push_word;
  logic        push_res;
  logic        out_resume;
  logic        out_ready;
  logic        pop;
  queue_t      best_queue;
  entry_mask_t candidate;
  entry_mask_t winner;
  entry_idx_t  winner_index;

  // Every slot has its own entry, so neither input is ever refused
  assign o_word_ready = i_rst_n;
  assign o_res_ready = i_rst_n;
  assign push_word = i_word_valid && o_word_ready;
  assign push_res = i_res_valid && o_res_ready;
  assign o_busy = (valid_r != '0) || head_valid_r;

  // Find the highest-priority queue that has a word waiting
  always_comb begin
    best_queue = queue_t'(NUM_QUEUES - 1);
    for (int e = 0; e < DEPTH; e++) begin
      if (valid_r[e] && entry_r[e].hdr.queue_id < best_queue) begin
        best_queue = entry_r[e].hdr.queue_id;
      end
    end
  end

  // Take its oldest word, the one no other candidate came before
  always_comb begin
    for (int e = 0; e < DEPTH; e++) begin
      candidate[e] = valid_r[e] && (entry_r[e].hdr.queue_id == best_queue);
    end
    for (int e = 0; e < DEPTH; e++) begin
      winner[e] = candidate[e];
      for (int other = 0; other < DEPTH; other++) begin
        if (candidate[other] && older_r[other][e]) begin
          winner[e] = 1'b0;
        end
      end
    end
    winner_index = '0;
    for (int e = 0; e < DEPTH; e++) begin
      if (winner[e]) begin
        winner_index = entry_idx_t'(e);
      end
    end
  end

  // Move the winner into the head register, so that the consumers start from a register. The
  // offered word stays there until it is taken, even if a more urgent one arrives. A RESUME
  // goes to bth_ctx_resume and every other word to bth_sort.
  assign load = (valid_r != '0) && (!head_valid_r || pop);
  assign o_out = head_r;
  assign out_resume = head_r.hdr.op == OP_RESUME;
  assign o_sort_valid = i_rst_n && head_valid_r && !out_resume;
  assign o_resume_valid = i_rst_n && head_valid_r && out_resume;
  assign out_ready = out_resume ? i_resume_ready : i_sort_ready;
  assign pop = i_rst_n && head_valid_r && out_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r <= 1'b0;
    end else if (load) begin
      head_valid_r <= 1'b1;
    end else if (pop) begin
      head_valid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (load) begin
      head_r <= entry_r[winner_index];
    end
  end

  // Update the valid bits and the arrival order. Both inputs can push in one cycle, and the
  // hard path's word then counts as the older one.
  always_comb begin
    valid_nxt = valid_r;
    if (load) begin
      valid_nxt[winner_index] = 1'b0;
    end
    if (push_word) begin
      valid_nxt[i_word.slot] = 1'b1;
    end
    if (push_res) begin
      valid_nxt[i_res.slot] = 1'b1;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  for (genvar e = 0; e < DEPTH; e++) begin : g_order
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        older_r[e] <= '0;
      end else if (push_word && (i_word.slot == entry_idx_t'(e))) begin
        older_r[e] <= '0;
        if (push_res) begin
          older_r[e][i_res.slot] <= 1'b1;
        end
      end else if (push_res && (i_res.slot == entry_idx_t'(e))) begin
        older_r[e] <= '0;
      end else if (valid_r[e]) begin
        if (push_word) begin
          older_r[e][i_word.slot] <= 1'b1;
        end
        if (push_res) begin
          older_r[e][i_res.slot] <= 1'b1;
        end
      end
    end
  end

  // Entry payloads need no reset, every use is qualified by a valid bit
  always_ff @(posedge i_clk) begin
    if (push_word) begin
      entry_r[i_word.slot] <= i_word;
    end
    if (push_res) begin
      entry_r[i_res.slot] <= i_res;
    end
  end

`ifndef SYNTHESIS
  // A waiting word holds a stream slot, or the slot of the context that its job claimed
  property p_word_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_word_valid |-> (i_word.hdr.op == OP_DECODE) &&
        ((32'(i_word.slot) < STREAM_SLOTS) ||
        (i_word.hdr.park && (32'(i_word.slot) == STREAM_SLOTS + 32'(i_word.hdr.ctx))));
  endproperty
  a_word_slot :
  assert property (p_word_slot);

  property p_res_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> (i_res.hdr.op == OP_RESUME) &&
        (32'(i_res.slot) == STREAM_SLOTS + 32'(i_res.hdr.ctx));
  endproperty
  a_res_slot :
  assert property (p_res_slot);

  // A slot holds one word at a time
  property p_word_slot_free;
    @(posedge i_clk) disable iff (!i_rst_n) push_word |-> !valid_r[i_word.slot];
  endproperty
  a_word_slot_free :
  assert property (p_word_slot_free);

  property p_res_slot_free;
    @(posedge i_clk) disable iff (!i_rst_n) push_res |-> !valid_r[i_res.slot];
  endproperty
  a_res_slot_free :
  assert property (p_res_slot_free);

  property p_inputs_distinct;
    @(posedge i_clk) disable iff (!i_rst_n) (push_word && push_res) |-> (i_word.slot != i_res.slot);
  endproperty
  a_inputs_distinct :
  assert property (p_inputs_distinct);

  property p_one_winner;
    @(posedge i_clk) disable iff (!i_rst_n) load |-> $onehot(
        winner
    );
  endproperty
  a_one_winner :
  assert property (p_one_winner);

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (head_valid_r && !out_ready) |=> (head_valid_r && $stable(
        o_out
    ) && $stable(
        o_sort_valid
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  // The offered word has left the array, so its slot cannot be pushed again until it is taken
  property p_head_slot_empty;
    @(posedge i_clk) disable iff (!i_rst_n) head_valid_r |-> !valid_r[head_r.slot];
  endproperty
  a_head_slot_empty :
  assert property (p_head_slot_empty);
`endif

endmodule
