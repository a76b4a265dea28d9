// Soft queue

module bth_sort_queue
  import bth_pkg::*;
#(
    parameter int unsigned DEPTH = STREAM_SLOTS
) (
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_in_valid,
    output logic      o_in_ready,
    input  soft_req_t i_in,
    output logic      o_out_valid,
    input  logic      i_out_ready,
    output soft_req_t o_out,
    output logic      o_busy
);

  localparam int unsigned INDEX_W = (DEPTH > 1) ? $clog2(DEPTH) : 1;

  typedef logic [DEPTH-1:0] entry_mask_t;
  typedef logic [INDEX_W-1:0] entry_idx_t;

  // Entries and their arrival order, older_r[i][j] set when entry i came before entry j
  soft_req_t   entry_r      [DEPTH];
  entry_mask_t valid_r;
  entry_mask_t valid_nxt;
  entry_mask_t older_r      [DEPTH];

  // Choice held while the consumer stalls
  logic        lock_r;
  entry_idx_t  lock_index_r;

  logic        push;
  logic        pop;
  entry_idx_t  free_index;
  queue_t      best_queue;
  entry_mask_t candidate;
  entry_mask_t winner;
  entry_idx_t  winner_index;
  entry_idx_t  out_index;

  assign o_in_ready = i_rst_n && (valid_r != '1);
  assign push = i_in_valid && o_in_ready;
  assign o_out_valid = i_rst_n && (valid_r != '0);
  assign pop = o_out_valid && i_out_ready;
  assign o_busy = valid_r != '0;

  // Fill the lowest free entry
  always_comb begin
    free_index = '0;
    for (int e = DEPTH - 1; e >= 0; e--) begin
      if (!valid_r[e]) begin
        free_index = entry_idx_t'(e);
      end
    end
  end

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

  // Keep the offered word until it is taken, even if a more urgent one arrives
  assign out_index = lock_r ? lock_index_r : winner_index;
  assign o_out = entry_r[out_index];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      lock_r <= 1'b0;
      lock_index_r <= '0;
    end else begin
      lock_r <= o_out_valid && !i_out_ready;
      lock_index_r <= out_index;
    end
  end

  // Update the valid bits and the arrival order
  always_comb begin
    valid_nxt = valid_r;
    if (pop) begin
      valid_nxt[out_index] = 1'b0;
    end
    if (push) begin
      valid_nxt[free_index] = 1'b1;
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
      end else if (push && free_index == entry_idx_t'(e)) begin
        older_r[e] <= '0;
      end else if (push && valid_r[e]) begin
        older_r[e][free_index] <= 1'b1;
      end
    end
  end

  // Entry payloads need no reset, every use is qualified by a valid bit
  always_ff @(posedge i_clk) begin
    if (push) begin
      entry_r[free_index] <= i_in;
    end
  end

`ifndef SYNTHESIS
  // A waiting word holds a stream slot, or the slot of the context that its job claimed
  property p_word_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_in_valid |-> ((32'(i_in.slot) < STREAM_SLOTS) ||
        (i_in.hdr.park && (32'(i_in.slot) == STREAM_SLOTS + 32'(i_in.hdr.ctx))));
  endproperty
  a_word_slot :
  assert property (p_word_slot);

  logic slot_shared;

  always_comb begin
    slot_shared = 1'b0;
    for (int e = 0; e < DEPTH; e++) begin
      if (valid_r[e] && i_in_valid && entry_r[e].slot == i_in.slot) begin
        slot_shared = 1'b1;
      end
    end
  end

  property p_slot_unique;
    @(posedge i_clk) disable iff (!i_rst_n) !slot_shared;
  endproperty
  a_slot_unique :
  assert property (p_slot_unique);

  property p_one_winner;
    @(posedge i_clk) disable iff (!i_rst_n) o_out_valid |-> $onehot(
        winner
    );
  endproperty
  a_one_winner :
  assert property (p_one_winner);

  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_out_valid && !i_out_ready) |=> (o_out_valid && $stable(
        o_out
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  property p_in_held;
    @(posedge i_clk) disable iff (!i_rst_n) (i_in_valid && !o_in_ready) |=> (i_in_valid && $stable(
        i_in
    ));
  endproperty
  a_in_held :
  assert property (p_in_held);
`endif

endmodule
