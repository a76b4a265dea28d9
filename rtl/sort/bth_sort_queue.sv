// Soft queue

module bth_sort_queue
  import bth_pkg::*;
(
    input  logic      i_clk,
    input  logic      i_rst_n,
    input  logic      i_payload_write,
    output logic      o_payload_free,
    input  soft_req_t i_payload,
    input  logic      i_word_valid,
    output logic      o_word_ready,
    input  ws_slot_t  i_word_slot,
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
  localparam int unsigned PAIRS = DEPTH * (DEPTH - 1) / 2;

  typedef logic [DEPTH-1:0] entry_mask_t;
  typedef logic [PAIRS-1:0] order_t;

  // Header and syndromes of a word, kept in the RAM at its slot
  typedef struct packed {
    job_hdr_t           hdr;
    sym_t [CHK_MAX-1:0] synd;
  } payload_t;

  // Bit of the entry pair (first, second), first below second, set when first came before second
  function automatic int unsigned pair(int unsigned first, int unsigned second);
    return first * (2 * DEPTH - first - 1) / 2 + second - first - 1;
  endfunction

  // Per-slot fields of the choice
  entry_mask_t valid_r;
  entry_mask_t valid_nxt;
  queue_t      queue_r        [DEPTH];
  queue_t      queue_nxt      [DEPTH];
  order_t      order_r;
  order_t      order_nxt;

  // Winner of the entries after this edge, and the RAM word read for it
  ws_slot_t    winner_r;
  ws_slot_t    winner_nxt;
  logic        fresh_r;
  logic        bypass_r;
  job_hdr_t    res_hdr_r;
  logic        want_read;
  logic        collide;
  logic        read;
  payload_t    read_data;

  // Offered word
  logic        head_valid_r;
  soft_req_t   head_r;
  logic        load;

  logic        push_word;
  logic        push_res;
  logic        payload_write;
  entry_mask_t word_hit;
  entry_mask_t res_hit;
  entry_mask_t push_hit;
  entry_mask_t payload_hit;
  logic        out_resume;
  logic        out_ready;
  logic        pop;
  logic        ram_write;
  ws_slot_t    ram_write_slot;
  payload_t    ram_write_data;

  // Every slot has its own entry, so neither input is ever refused. A RESUME takes the RAM write
  // port first, and bth_hdd holds back its record in that cycle.
  assign o_word_ready = i_rst_n;
  assign o_res_ready = i_rst_n;
  assign o_payload_free = i_rst_n && !i_res_valid;
  assign push_word = i_word_valid && o_word_ready;
  assign push_res = i_res_valid && o_res_ready;
  assign payload_write = i_payload_write && o_payload_free;
  assign o_busy = (valid_r != '0) || head_valid_r;

  always_comb begin
    for (int e = 0; e < int'(DEPTH); e++) begin
      word_hit[e] = push_word && (i_word_slot == ws_slot_t'(e));
      res_hit[e] = push_res && (i_res.slot == ws_slot_t'(e));
      payload_hit[e] = payload_write && (i_payload.slot == ws_slot_t'(e));
    end
  end

  assign push_hit = word_hit | res_hit;

  // Write the payload of a word as bth_hdd takes its record, and a RESUME's header as it arrives
  assign ram_write = payload_write || push_res;
  assign ram_write_slot = push_res ? i_res.slot : i_payload.slot;
  assign ram_write_data = push_res ? payload_t
'{hdr: i_res.hdr, synd: '0}
      : payload_t
'{hdr: i_payload.hdr, synd: i_payload.synd};

  bth_ram_tp #(
      .DEPTH(DEPTH),
      .WIDTH($bits(payload_t))
  ) u_payload_ram (
      .i_clk      (i_clk),
      .i_wr_enable(ram_write),
      .i_wr_addr  (ram_write_slot),
      .i_wr_data  (ram_write_data),
      .i_rd_enable(read),
      .i_rd_addr  (winner_nxt),
      .o_rd_data  (read_data)
  );

  // Update the valid bits, queues and arrival order. Both inputs can push in one cycle, and the
  // hard path's word then counts as the older one.
  always_comb begin
    valid_nxt = valid_r;
    if (load) begin
      valid_nxt[winner_r] = 1'b0;
    end
    valid_nxt = valid_nxt | push_hit;
  end

  always_comb begin
    for (int e = 0; e < int'(DEPTH); e++) begin
      queue_nxt[e] = queue_r[e];
      if (res_hit[e]) begin
        queue_nxt[e] = i_res.hdr.queue_id;
      end else if (payload_hit[e]) begin
        queue_nxt[e] = i_payload.hdr.queue_id;
      end
    end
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
    for (int e = 0; e < int'(DEPTH); e++) begin
      if (res_hit[e] || payload_hit[e]) begin
        queue_r[e] <= queue_nxt[e];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_word || push_res) begin
      order_r <= order_nxt;
    end
  end

  // Choose on the entries after this edge: the highest-priority queue that has a word waiting,
  // then its oldest word, the one no other candidate came before
  logic        [NUM_QUEUES-1:0] queue_waiting;
  queue_t                       best_queue;
  entry_mask_t                  candidate;
  entry_mask_t                  winner;

  always_comb begin
    queue_waiting = '0;
    for (int e = 0; e < int'(DEPTH); e++) begin
      if (valid_nxt[e]) begin
        queue_waiting[queue_nxt[e]] = 1'b1;
      end
    end
    best_queue = queue_t'(NUM_QUEUES - 1);
    for (int q = int'(NUM_QUEUES) - 1; q >= 0; q--) begin
      if (queue_waiting[q]) begin
        best_queue = queue_t'(q);
      end
    end
  end

  always_comb begin
    for (int e = 0; e < int'(DEPTH); e++) begin
      candidate[e] = valid_nxt[e] && (queue_nxt[e] == best_queue);
    end
    for (int e = 0; e < int'(DEPTH); e++) begin
      winner[e] = candidate[e];
      for (int other = 0; other < e; other++) begin
        if (candidate[other] && order_nxt[pair(other, e)]) begin
          winner[e] = 1'b0;
        end
      end
      for (int other = e + 1; other < int'(DEPTH); other++) begin
        if (candidate[other] && !order_nxt[pair(e, other)]) begin
          winner[e] = 1'b0;
        end
      end
    end
    winner_nxt = '0;
    for (int e = 0; e < int'(DEPTH); e++) begin
      if (winner[e]) begin
        winner_nxt = winner_nxt | ws_slot_t'(e);
      end
    end
  end

  // Read the winner's payload once, so that it waits at the RAM output. A RESUME written in the
  // same cycle is not read, because the macros define no result for that collision, and its
  // header is taken from a register on the next cycle instead.
  assign want_read = (valid_nxt != '0) && (!fresh_r || (winner_nxt != winner_r));
  assign collide = push_res && (i_res.slot == winner_nxt);
  assign read = want_read && !collide;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fresh_r <= 1'b0;
    end else if (read) begin
      fresh_r <= 1'b1;
    end else if (want_read || load) begin
      fresh_r <= 1'b0;
    end
  end

  // The winner index is used only while an entry is valid or the RAM output is fresh, and the
  // bypass flag is low through reset because no RESUME is taken then
  always_ff @(posedge i_clk) begin
    if (valid_nxt != '0) begin
      winner_r <= winner_nxt;
    end
    bypass_r <= want_read && collide;
  end

  always_ff @(posedge i_clk) begin
    if (push_res) begin
      res_hdr_r <= i_res.hdr;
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
      head_r.hdr  <= bypass_r ? res_hdr_r : read_data.hdr;
      head_r.slot <= winner_r;
      head_r.synd <= bypass_r ? '0 : read_data.synd;
    end
  end

`ifndef SYNTHESIS
  // Slots whose payload has been written and not yet offered
  entry_mask_t stored_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      stored_r <= '0;
    end else begin
      if (load) begin
        stored_r[winner_r] <= 1'b0;
      end
      if (ram_write) begin
        stored_r[ram_write_slot] <= 1'b1;
      end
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
    @(posedge i_clk) disable iff (!i_rst_n) payload_write |-> !valid_r[i_payload.slot] &&
        !push_hit[i_payload.slot] && !(head_valid_r && (head_r.slot == i_payload.slot));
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

  // A slot holds one word at a time
  property p_word_slot_free;
    @(posedge i_clk) disable iff (!i_rst_n) push_word |-> !valid_r[i_word_slot];
  endproperty
  a_word_slot_free :
  assert property (p_word_slot_free);

  property p_res_slot_free;
    @(posedge i_clk) disable iff (!i_rst_n) push_res |-> !valid_r[i_res.slot];
  endproperty
  a_res_slot_free :
  assert property (p_res_slot_free);

  property p_inputs_distinct;
    @(posedge i_clk) disable iff (!i_rst_n) (push_word && push_res) |-> (i_word_slot != i_res.slot);
  endproperty
  a_inputs_distinct :
  assert property (p_inputs_distinct);

  property p_one_winner;
    @(posedge i_clk) disable iff (!i_rst_n) (valid_nxt != '0) |-> $onehot(
        winner
    );
  endproperty
  a_one_winner :
  assert property (p_one_winner);

  // The winner's payload is at the RAM output or in the RESUME register whenever it may load
  property p_winner_ready;
    @(posedge i_clk) disable iff (!i_rst_n) (valid_r != '0) |-> (fresh_r || bypass_r) &&
        valid_r[winner_r];
  endproperty
  a_winner_ready :
  assert property (p_winner_ready);

  property p_no_collision;
    @(posedge i_clk) disable iff (!i_rst_n) !(ram_write && read && (ram_write_slot == winner_nxt));
  endproperty
  a_no_collision :
  assert property (p_no_collision);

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
