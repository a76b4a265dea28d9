// Soft queue

module bth_sort_queue
  import bth_pkg::*;
#(
    parameter int unsigned ENGINES = SOFT_ENGINES
) (
    input  logic                      i_clk,
    input  logic                      i_rst_n,
    input  logic                      i_payload_write,
    output logic                      o_payload_free,
    input  soft_req_t                 i_payload,
    input  logic                      i_word_valid,
    output logic                      o_word_ready,
    input  ws_slot_t                  i_word_slot,
    input  logic                      i_res_valid,
    output logic                      o_res_ready,
    input  soft_req_t                 i_res,
    output logic        [ENGINES-1:0] o_sort_valid,
    input  logic        [ENGINES-1:0] i_sort_ready,
    output logic        [ENGINES-1:0] o_resume_valid,
    input  logic        [ENGINES-1:0] i_resume_ready,
    output soft_req_t   [ENGINES-1:0] o_out,
    input  pass_count_t [ENGINES-1:0] i_passes,
    output logic                      o_busy
);

  localparam int unsigned DEPTH = WS_SLOTS;
  localparam int unsigned PAIRS = DEPTH * (DEPTH - 1) / 2;
  localparam int unsigned HELD_W = PASS_COUNT_W + 1;

  typedef logic [DEPTH-1:0] entry_mask_t;
  typedef logic [PAIRS-1:0] order_t;
  typedef queue_t [DEPTH-1:0] entry_queues_t;
  typedef logic [HELD_W-1:0] held_t;

  // Header and syndromes of a word, kept in the RAM at its slot
  typedef struct packed {
    job_hdr_t           hdr;
    sym_t [CHK_MAX-1:0] synd;
  } payload_t;

  // Bit of the entry pair (first, second), first below second, set when first came before second
  function automatic int unsigned pair(int unsigned first, int unsigned second);
    return first * (2 * DEPTH - first - 1) / 2 + second - first - 1;
  endfunction

  // Oldest entry of the highest-priority queue among the masked entries, one-hot
  function automatic entry_mask_t first_of(entry_mask_t mask, entry_queues_t queues, order_t order);
    logic [NUM_QUEUES-1:0] waiting;
    queue_t best_queue;
    entry_mask_t candidate;
    entry_mask_t winner;
    waiting = '0;
    for (int s = 0; s < int'(DEPTH); s++) begin
      if (mask[s]) begin
        waiting[queues[s]] = 1'b1;
      end
    end
    best_queue = queue_t'(NUM_QUEUES - 1);
    for (int q = int'(NUM_QUEUES) - 1; q >= 0; q--) begin
      if (waiting[q]) begin
        best_queue = queue_t'(q);
      end
    end
    for (int s = 0; s < int'(DEPTH); s++) begin
      candidate[s] = mask[s] && (queues[s] == best_queue);
    end
    for (int s = 0; s < int'(DEPTH); s++) begin
      winner[s] = candidate[s];
      for (int other = 0; other < s; other++) begin
        if (candidate[other] && order[pair(other, s)]) begin
          winner[s] = 1'b0;
        end
      end
      for (int other = s + 1; other < int'(DEPTH); other++) begin
        if (candidate[other] && !order[pair(s, other)]) begin
          winner[s] = 1'b0;
        end
      end
    end
    return winner;
  endfunction

  function automatic ws_slot_t slot_of(entry_mask_t onehot);
    ws_slot_t slot;
    slot = '0;
    for (int s = 0; s < int'(DEPTH); s++) begin
      if (onehot[s]) begin
        slot = slot | ws_slot_t'(s);
      end
    end
    return slot;
  endfunction

  // Context slots of an engine, counted with this instance's engine count
  function automatic logic pinned_to(ws_slot_t slot, int unsigned engine);
    return slot_pinned(slot) && ((32'(slot) - STREAM_SLOTS) % ENGINES == engine);
  endfunction

  // Array of entries
  entry_mask_t   valid_r;
  entry_mask_t   valid_nxt;
  entry_queues_t queue_r;
  order_t        order_r;
  order_t        order_nxt;

  // Head registers, loading for one cycle while the RAM reads their payload
  logic          [ENGINES-1:0] head_valid_r;
  logic          [ENGINES-1:0] head_loading_r;
  soft_req_t     [ENGINES-1:0] head_r;
  logic          [ENGINES-1:0] offered;
  logic          [ENGINES-1:0] out_resume;
  logic          [ENGINES-1:0] taken;
  logic          [ENGINES-1:0] head_free;
  held_t         [ENGINES-1:0] held;

  // Choice of this cycle
  held_t                       fewest;
  entry_mask_t                 stream_mask;
  logic          [ENGINES-1:0] swap;
  logic          [ENGINES-1:0] unpinned_ok;
  entry_mask_t   [ENGINES-1:0] receive;
  logic          [ENGINES-1:0] move_in;
  logic          [ENGINES-1:0] give_way;
  logic          [ENGINES-1:0] strand;
  logic          [ENGINES-1:0] give_back;
  entry_mask_t                 movable;
  entry_mask_t                 chosen;
  entry_mask_t                 returned;
  ws_slot_t                    chosen_slot;
  logic                        move;
  int unsigned                 mover;
  logic                        mover_found;
  payload_t                    read_data;

  logic          push_word;
  logic          push_res;
  logic          payload_write;
  entry_mask_t   word_hit;
  entry_mask_t   res_hit;
  entry_mask_t   push_hit;
  entry_mask_t   payload_hit;
  logic          ram_write;
  ws_slot_t      ram_write_slot;
  payload_t      ram_write_data;

  // Every slot has its own entry, so neither input is ever refused. A RESUME takes the RAM write
  // port first, and bth_hdd holds back its record in that cycle.
  assign o_word_ready = i_rst_n;
  assign o_res_ready = i_rst_n;
  assign o_payload_free = i_rst_n && !i_res_valid;
  assign push_word = i_word_valid && o_word_ready;
  assign push_res = i_res_valid && o_res_ready;
  assign payload_write = i_payload_write && o_payload_free;
  assign o_busy = (valid_r != '0) || (head_valid_r != '0);

  always_comb begin
    for (int s = 0; s < int'(DEPTH); s++) begin
      word_hit[s] = push_word && (i_word_slot == ws_slot_t'(s));
      res_hit[s] = push_res && (i_res.slot == ws_slot_t'(s));
      payload_hit[s] = payload_write && (i_payload.slot == ws_slot_t'(s));
    end
  end

  assign push_hit = word_hit | res_hit;

  // Write the payload of a word as bth_hdd takes its record, and a RESUME's header as it arrives
  assign ram_write = payload_write || push_res;
  assign ram_write_slot = push_res ? i_res.slot : i_payload.slot;
  assign ram_write_data = push_res ? payload_t'{hdr: i_res.hdr, synd: '0}
      : payload_t'{hdr: i_payload.hdr, synd: i_payload.synd};

  // Read the payload of the entry moved in this cycle. An entry is in the array only after its
  // write, so a read never meets a write to the same slot.
  bth_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH($bits(payload_t))
  ) u_payload_ram (
      .i_clk      (i_clk),
      .i_wr_enable(ram_write),
      .i_wr_addr  (ram_write_slot),
      .i_wr_data  (ram_write_data),
      .i_rd_enable(move),
      .i_rd_addr  (chosen_slot),
      .o_rd_data  (read_data)
  );

  // Offer each head register to its engine's bth_sort, or to its bth_ctx_resume for a RESUME
  always_comb begin
    for (int e = 0; e < int'(ENGINES); e++) begin
      offered[e] = i_rst_n && head_valid_r[e] && !head_loading_r[e];
      out_resume[e] = head_r[e].hdr.op == OP_RESUME;
      o_sort_valid[e] = offered[e] && !out_resume[e];
      o_resume_valid[e] = offered[e] && out_resume[e];
      taken[e] = out_resume[e] ? (o_resume_valid[e] && i_resume_ready[e])
          : (o_sort_valid[e] && i_sort_ready[e]);
      head_free[e] = !head_valid_r[e] || taken[e];
      held[e] = held_t'(i_passes[e]) + held_t'(head_valid_r[e]);
    end
  end

  assign o_out = head_r;

  // Fewest passes held by an engine
  always_comb begin
    fewest = held[0];
    for (int e = 1; e < int'(ENGINES); e++) begin
      if (held[e] < fewest) begin
        fewest = held[e];
      end
    end
  end

  // Entries each engine can receive in this cycle: into a free head register any entry it may
  // run, in place of an offered word only one of a strictly more urgent queue. An unpinned entry
  // needs an engine that still holds at most one pass above the fewest after the move, because
  // stranding would send it back otherwise. An unpinned word offered by an engine that holds two
  // passes above the fewest is stranded.
  always_comb begin
    for (int s = 0; s < int'(DEPTH); s++) begin
      stream_mask[s] = !slot_pinned(ws_slot_t'(s));
    end
    for (int e = 0; e < int'(ENGINES); e++) begin
      swap[e] = offered[e] && !taken[e];
      unpinned_ok[e] = head_free[e] ? (held[e] == fewest) : (held[e] <= fewest + held_t'(1));
      for (int s = 0; s < int'(DEPTH); s++) begin
        receive[e][s] = valid_r[s] &&
            (pinned_to(ws_slot_t'(s), e) || (stream_mask[s] && unpinned_ok[e])) &&
            (head_free[e] || (swap[e] && (queue_r[s] < head_r[e].hdr.queue_id)));
      end
      strand[e] = swap[e] && !slot_pinned(head_r[e].slot) && (held[e] >= fewest + held_t'(2));
    end
  end

  // Move the most urgent entry that an engine can receive, and an unpinned one to the engine
  // holding the fewest passes among those that can receive it, the lowest on a tie
  always_comb begin
    movable = '0;
    for (int e = 0; e < int'(ENGINES); e++) begin
      movable = movable | receive[e];
    end
    chosen = first_of(movable, queue_r, order_r);
    chosen_slot = slot_of(chosen);
    mover = 0;
    mover_found = 1'b0;
    for (int e = 0; e < int'(ENGINES); e++) begin
      if (((receive[e] & chosen) != '0) && (!mover_found || (held[e] < held[mover]))) begin
        mover = e;
        mover_found = 1'b1;
      end
    end
    move = mover_found;
    returned = '0;
    for (int e = 0; e < int'(ENGINES); e++) begin
      move_in[e] = move && (mover == e);
      give_way[e] = move_in[e] && !head_free[e];
      give_back[e] = give_way[e] || strand[e];
      if (give_back[e]) begin
        returned[head_r[e].slot] = 1'b1;
      end
    end
  end

  // Update the array. Both inputs can push in one cycle, and the hard path's word then counts as
  // the older one. A word given back keeps its order bits, so it keeps its age.
  always_comb begin
    valid_nxt = (valid_r & ~chosen) | returned | push_hit;
  end

  always_comb begin
    order_nxt = order_r;
    for (int first = 0; first < int'(DEPTH); first++) begin
      for (int second = first + 1; second < int'(DEPTH); second++) begin
        if (push_hit[first]) begin
          order_nxt[pair(first, second)] = word_hit[first] && push_hit[second];
        end else if (push_hit[second]) begin
          order_nxt[pair(first, second)] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= valid_nxt;
    end
  end

  // Queues and order need no reset, each is read only while its entries are valid
  always_ff @(posedge i_clk) begin
    for (int s = 0; s < int'(DEPTH); s++) begin
      if (res_hit[s]) begin
        queue_r[s] <= i_res.hdr.queue_id;
      end else if (payload_hit[s]) begin
        queue_r[s] <= i_payload.hdr.queue_id;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_word || push_res) begin
      order_r <= order_nxt;
    end
  end

  // Update the head registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      head_valid_r   <= '0;
      head_loading_r <= '0;
    end else begin
      for (int e = 0; e < int'(ENGINES); e++) begin
        if (move_in[e]) begin
          head_valid_r[e] <= 1'b1;
        end else if (taken[e] || give_back[e]) begin
          head_valid_r[e] <= 1'b0;
        end
      end
      head_loading_r <= move_in;
    end
  end

  always_ff @(posedge i_clk) begin
    for (int e = 0; e < int'(ENGINES); e++) begin
      if (move_in[e]) begin
        head_r[e].slot <= chosen_slot;
      end
      if (head_loading_r[e]) begin
        head_r[e].hdr  <= read_data.hdr;
        head_r[e].synd <= read_data.synd;
      end
    end
  end

`ifndef SYNTHESIS
  // Slots whose payload has been written and not yet offered
  entry_mask_t stored_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r <= '0;
    end else begin
      for (int e = 0; e < int'(ENGINES); e++) begin
        if (move_in[e]) begin
          stored_r[chosen_slot] <= 1'b0;
        end
      end
      if (ram_write) begin
        stored_r[ram_write_slot] <= 1'b1;
      end
    end
  end

  // Slots pushed and not yet taken, and where each of them is
  entry_mask_t pending_r;
  entry_mask_t taken_mask;
  logic [ENGINES-1:0] head_hit[DEPTH];

  always_comb begin
    taken_mask = '0;
    for (int e = 0; e < int'(ENGINES); e++) begin
      if (taken[e]) begin
        taken_mask[head_r[e].slot] = 1'b1;
      end
    end
    for (int s = 0; s < int'(DEPTH); s++) begin
      for (int e = 0; e < int'(ENGINES); e++) begin
        head_hit[s][e] = head_valid_r[e] && (head_r[e].slot == ws_slot_t'(s));
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r <= '0;
    end else begin
      pending_r <= (pending_r & ~taken_mask) | push_hit;
    end
  end

  // A word's payload is written while bth_hdd holds its slot, before the word arrives
  property p_payload_op;
    @(posedge i_clk) disable iff (!i_rst_n) i_payload_write |-> (i_payload.hdr.op == OP_DECODE) &&
        ((32'(i_payload.slot) < STREAM_SLOTS) ||
        (i_payload.hdr.park && (32'(i_payload.slot) == STREAM_SLOTS + 32'(i_payload.hdr.ctx))));
  endproperty
  a_payload_op :
  assert property (p_payload_op);

  property p_payload_free;
    @(posedge i_clk) disable iff (!i_rst_n) i_payload_write |-> o_payload_free;
  endproperty
  a_payload_free :
  assert property (p_payload_free);

  property p_payload_slot_idle;
    @(posedge i_clk) disable iff (!i_rst_n) payload_write |-> !pending_r[i_payload.slot] &&
        !push_hit[i_payload.slot];
  endproperty
  a_payload_slot_idle :
  assert property (p_payload_slot_idle);

  property p_word_stored;
    @(posedge i_clk) disable iff (!i_rst_n) push_word |-> stored_r[i_word_slot];
  endproperty
  a_word_stored :
  assert property (p_word_stored);

  // A RESUME holds the slot of its context and carries no syndromes
  property p_res_slot;
    @(posedge i_clk) disable iff (!i_rst_n) i_res_valid |-> (i_res.hdr.op == OP_RESUME) &&
        (32'(i_res.slot) == STREAM_SLOTS + 32'(i_res.hdr.ctx)) && (i_res.synd == '0);
  endproperty
  a_res_slot :
  assert property (p_res_slot);

  // A slot holds one word at a time, from its push until an engine takes it
  property p_word_slot_free;
    @(posedge i_clk) disable iff (!i_rst_n) push_word |-> !pending_r[i_word_slot];
  endproperty
  a_word_slot_free :
  assert property (p_word_slot_free);

  property p_res_slot_free;
    @(posedge i_clk) disable iff (!i_rst_n) push_res |-> !pending_r[i_res.slot];
  endproperty
  a_res_slot_free :
  assert property (p_res_slot_free);

  property p_inputs_distinct;
    @(posedge i_clk) disable iff (!i_rst_n) (push_word && push_res) |-> (i_word_slot != i_res.slot);
  endproperty
  a_inputs_distinct :
  assert property (p_inputs_distinct);

  // One entry moves per cycle, into one engine
  property p_one_move;
    @(posedge i_clk) disable iff (!i_rst_n) 1'b1 |-> $onehot0(move_in) && $onehot0(chosen) &&
        (move == (move_in != '0)) && ((chosen & ~valid_r) == '0);
  endproperty
  a_one_move :
  assert property (p_one_move);

  property p_no_collision;
    @(posedge i_clk) disable iff (!i_rst_n) !(ram_write && move && (ram_write_slot == chosen_slot));
  endproperty
  a_no_collision :
  assert property (p_no_collision);

  for (genvar e = 0; e < ENGINES; e++) begin : g_engine_checks
    property p_passes_range;
      @(posedge i_clk) disable iff (!i_rst_n) 1'b1 |-> (i_passes[e] <= pass_count_t'(WS_SLOTS));
    endproperty
    a_passes_range :
    assert property (p_passes_range);

    // A take wins over a give-way or a return, and otherwise the offer holds
    property p_take_wins;
      @(posedge i_clk) disable iff (!i_rst_n) taken[e] |-> !give_back[e];
    endproperty
    a_take_wins :
    assert property (p_take_wins);

    property p_out_stable;
      @(posedge i_clk) disable iff (!i_rst_n) (offered[e] && !taken[e] && !give_back[e]) |=>
          (offered[e] && $stable(o_out[e]) && $stable(o_sort_valid[e]) &&
          $stable(o_resume_valid[e]));
    endproperty
    a_out_stable :
    assert property (p_out_stable);

    // An engine takes only a pushed word, and a pinned word only on its own engine
    property p_take_pending;
      @(posedge i_clk) disable iff (!i_rst_n) taken[e] |-> pending_r[head_r[e].slot];
    endproperty
    a_take_pending :
    assert property (p_take_pending);

    property p_take_pinned;
      @(posedge i_clk) disable iff (!i_rst_n) taken[e] |-> !slot_pinned(head_r[e].slot) ||
          pinned_to(head_r[e].slot, e);
    endproperty
    a_take_pinned :
    assert property (p_take_pinned);

    for (genvar other = e + 1; other < ENGINES; other++) begin : g_pair
      property p_take_once;
        @(posedge i_clk) disable iff (!i_rst_n) (taken[e] && taken[other]) |->
            (head_r[e].slot != head_r[other].slot);
      endproperty
      a_take_once :
      assert property (p_take_once);
    end
  end

  // Every pending word is in exactly one place, the array or one head register, and nothing else
  // is anywhere
  for (genvar s = 0; s < DEPTH; s++) begin : g_slot_checks
    property p_one_place;
      @(posedge i_clk) disable iff (!i_rst_n) 1'b1 |->
          (pending_r[s] ? $onehot({valid_r[s], head_hit[s]}) : ({valid_r[s], head_hit[s]} == '0));
    endproperty
    a_one_place :
    assert property (p_one_place);
  end
`endif

endmodule
