// Soft queue checks, run beside the sort testbench

module tb_sort_queue
  import bth_pkg::*;
#(
    parameter int unsigned ENGINES = 1,
    parameter int unsigned WORDS = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   mismatches
);

  localparam int RESET_CYCLES = int'(RESET_CYCLES_MIN) + 2;
  localparam int WATCHDOG_CYCLES = 2000;
  localparam int PASSES_MAX = 4;

  typedef struct {
    int slot;
    int queue;
    int order;
  } entry_s;

  typedef enum int {
    SLOT_FREE,
    SLOT_TAKEN,
    SLOT_QUEUED
  } slot_state_e;

  typedef enum int {
    HEAD_EMPTY,
    HEAD_LOADING,
    HEAD_OFFERED
  } head_state_e;

  logic rst_n;
  logic payload_write;
  logic payload_free;
  soft_req_t payload;
  logic word_valid;
  logic word_ready;
  ws_slot_t word_slot;
  logic res_valid;
  logic res_ready;
  soft_req_t res_in;
  logic [ENGINES-1:0] sort_valid;
  logic [ENGINES-1:0] sort_ready;
  logic [ENGINES-1:0] resume_valid;
  logic [ENGINES-1:0] resume_ready;
  soft_req_t [ENGINES-1:0] out_word;
  pass_count_t [ENGINES-1:0] passes_in;
  logic busy;

  // Reference: words in the array, each engine's head register and pass count, and the slots
  entry_s waiting[$];
  head_state_e head_state[ENGINES];
  entry_s head[ENGINES];
  int passes[ENGINES];
  slot_state_e slot_state[WS_SLOTS];
  bit slot_drop[WS_SLOTS];
  soft_req_t sent[WS_SLOTS];
  int pushed[WS_SLOTS];
  int delivered[WS_SLOTS];

  // Progress and the cases seen
  int arrivals;
  int served;
  int served_resumes;
  int served_by[ENGINES];
  int unpinned_by[ENGINES];
  int both_pushed;
  int both_taken;
  int max_waiting;
  int cycle;
  int last_progress;
  int push_pct;
  int pop_pct;
  int end_pct;
  int payloads;
  int payloads_dropped;
  int payloads_held;
  int give_ways;
  int give_ways_resume;
  int strands;
  int ties;
  int unpinned_moves;
  int room_moves;
  int tie_others;
  int take_with_move;

  bth_sort_queue #(
      .ENGINES(ENGINES)
  ) u_queue (
      .i_clk          (clk),
      .i_rst_n        (rst_n),
      .i_payload_write(payload_write),
      .o_payload_free (payload_free),
      .i_payload      (payload),
      .i_word_valid   (word_valid),
      .o_word_ready   (word_ready),
      .i_word_slot    (word_slot),
      .i_res_valid    (res_valid),
      .o_res_ready    (res_ready),
      .i_res          (res_in),
      .o_sort_valid   (sort_valid),
      .i_sort_ready   (sort_ready),
      .o_resume_valid (resume_valid),
      .i_resume_ready (resume_ready),
      .o_out          (out_word),
      .i_passes       (passes_in),
      .o_busy         (busy)
  );

  function automatic void fail(string message);
    $display("FAIL: [queue %0d] %s (cycle %0d)", ENGINES, message, cycle);
    mismatches++;
    if (mismatches >= 10) begin
      $fatal(1, "FAIL: too many mismatches");
    end
  endfunction

  function automatic bit pinned(int slot);
    return slot >= int'(STREAM_SLOTS);
  endfunction

  function automatic int pin_engine(int slot);
    return (slot - int'(STREAM_SLOTS)) % int'(ENGINES);
  endfunction

  // Whether entry a goes before entry b: queue priority first, then age
  function automatic bit goes_first(entry_s a, entry_s b);
    return a.queue < b.queue || (a.queue == b.queue && a.order < b.order);
  endfunction

  // Whether an engine can receive an entry in this cycle: into a free head register any entry it
  // may run, in place of an offered word only one of a more urgent queue, and an unpinned entry
  // only while the engine would not be stranded after the move
  function automatic bit can_receive(int engine, entry_s entry, bit head_free, bit swap, int held,
                                     int fewest);
    bit allowed;
    if (pinned(entry.slot)) begin
      allowed = pin_engine(entry.slot) == engine;
    end else begin
      allowed = head_free ? (held == fewest) : (held <= fewest + 1);
    end
    return allowed && (head_free || (swap && entry.queue < head[engine].queue));
  endfunction

  // A word of the hard path in a stream slot or a context slot, or a RESUME in a context slot
  function automatic soft_req_t random_word(ws_slot_t slot, bit resume);
    soft_req_t word;
    word = '0;
    word.hdr.tag = tag_t'($urandom);
    word.hdr.queue_id = queue_t'($urandom_range(NUM_QUEUES - 1, 0));
    word.hdr.op = resume ? OP_RESUME : OP_DECODE;
    word.hdr.profile.n = len_t'($urandom_range(255, 16));
    word.hdr.profile.check = chk_t'($urandom_range(32, 2));
    word.hdr.park = resume ? 1'(($urandom)) : (32'(slot) >= STREAM_SLOTS);
    word.hdr.ctx = (32'(slot) >= STREAM_SLOTS) ? ctx_t'(32'(slot) - STREAM_SLOTS) : ctx_t'($urandom);
    word.slot = slot;
    if (!resume) begin
      for (int j = 0; j < int'(CHK_MAX); j++) begin
        word.synd[j] = sym_t'($urandom);
      end
    end
    return word;
  endfunction

  function automatic void arrive(int slot);
    entry_s entry;
    entry.slot  = slot;
    entry.queue = int'(sent[slot].hdr.queue_id);
    entry.order = arrivals++;
    if (pushed[slot] != delivered[slot]) begin
      fail($sformatf("slot %0d pushed again before its word was taken", slot));
    end
    pushed[slot]++;
    waiting.push_back(entry);
  endfunction

  // Check each engine's offered word, then move the reference by the rules with the handshakes
  // and pass counts of this edge. An entry moved into a head register is offered from the
  // second cycle after the move, once the RAM has read its payload.
  task automatic step();
    bit taken[ENGINES];
    bit head_free[ENGINES];
    bit swap[ENGINES];
    bit strand[ENGINES];
    bit any_taken;
    int held[ENGINES];
    int fewest;
    int best;
    int receivers;
    int mover;
    int taken_count;
    int occupied;
    bit heads_busy;

    // Compare the outputs
    heads_busy = 1'b0;
    for (int e = 0; e < int'(ENGINES); e++) begin
      heads_busy |= head_state[e] != HEAD_EMPTY;
    end
    if (busy != (waiting.size() != 0 || heads_busy)) begin
      fail($sformatf("busy %0d with %0d words waiting", busy, waiting.size()));
    end
    if ((word_valid && !word_ready) || (res_valid && !res_ready)) begin
      fail("a word with its own slot is refused");
    end
    if (payload_free != !res_valid) begin
      fail($sformatf("payload port free %0d with RESUME valid %0d", payload_free, res_valid));
    end
    taken_count = 0;
    any_taken = 1'b0;
    for (int e = 0; e < int'(ENGINES); e++) begin
      taken[e] = 1'b0;
      if ((sort_valid[e] || resume_valid[e]) != (head_state[e] == HEAD_OFFERED)) begin
        fail($sformatf("engine %0d valid %0d/%0d, expected head state %s", e, sort_valid[e],
                       resume_valid[e], head_state[e].name()));
      end else if (head_state[e] == HEAD_OFFERED) begin
        if (int'(out_word[e].slot) != head[e].slot) begin
          fail($sformatf("engine %0d offers slot %0d (queue %0d), expected slot %0d (queue %0d)", e,
                         out_word[e].slot, out_word[e].hdr.queue_id, head[e].slot,
                         head[e].queue));
        end else if (out_word[e] != sent[head[e].slot]) begin
          fail($sformatf("slot %0d payload changed in the queue", out_word[e].slot));
        end else if (resume_valid[e] != (out_word[e].hdr.op == OP_RESUME) ||
                     (sort_valid[e] && resume_valid[e])) begin
          fail($sformatf("slot %0d offered on the wrong output", out_word[e].slot));
        end
        taken[e] = resume_valid[e] ? resume_ready[e] : sort_ready[e];
      end
      if (taken[e]) begin
        taken_count++;
        any_taken = 1'b1;
      end
    end
    if (taken_count > 1) begin
      both_taken++;
    end

    // Choose by the rules on the state before this edge
    fewest = -1;
    for (int e = 0; e < int'(ENGINES); e++) begin
      held[e] = passes[e] + int'(head_state[e] != HEAD_EMPTY);
      head_free[e] = head_state[e] == HEAD_EMPTY || taken[e];
      swap[e] = head_state[e] == HEAD_OFFERED && !taken[e];
      if (fewest < 0 || held[e] < fewest) begin
        fewest = held[e];
      end
    end
    best = -1;
    foreach (waiting[i]) begin
      for (int e = 0; e < int'(ENGINES); e++) begin
        if (can_receive(e, waiting[i], head_free[e], swap[e], held[e], fewest) &&
            (best < 0 || goes_first(waiting[i], waiting[best]))) begin
          best = i;
        end
      end
    end
    mover = -1;
    receivers = 0;
    if (best >= 0) begin
      for (int e = 0; e < int'(ENGINES); e++) begin
        if (can_receive(e, waiting[best], head_free[e], swap[e], held[e], fewest)) begin
          receivers++;
          if (mover < 0 || held[e] < held[mover]) begin
            mover = e;
          end
        end
      end
    end
    for (int e = 0; e < int'(ENGINES); e++) begin
      strand[e] = swap[e] && !pinned(head[e].slot) && held[e] >= fewest + 2;
    end

    // Deliver the words taken, exactly once and on the right engine
    for (int e = 0; e < int'(ENGINES); e++) begin
      if (taken[e]) begin
        int slot;
        slot = head[e].slot;
        if (pushed[slot] != delivered[slot] + 1) begin
          fail($sformatf("slot %0d taken with %0d pushes and %0d deliveries", slot, pushed[slot],
                         delivered[slot]));
        end
        if (pinned(slot) && pin_engine(slot) != e) begin
          fail($sformatf("slot %0d pinned to engine %0d taken by engine %0d", slot,
                         pin_engine(slot), e));
        end
        delivered[slot]++;
        slot_state[slot] = SLOT_FREE;
        served++;
        served_by[e]++;
        if (!pinned(slot)) begin
          unpinned_by[e]++;
        end
        if (sent[slot].hdr.op == OP_RESUME) begin
          served_resumes++;
        end
        passes[e]++;
        last_progress = cycle;
        head_state[e] = HEAD_EMPTY;
      end
    end

    // Give back the words that give way or are stranded, keeping their age
    for (int e = 0; e < int'(ENGINES); e++) begin
      bit give_way;
      give_way = mover == e && !head_free[e];
      if (give_way || strand[e]) begin
        if (give_way) begin
          give_ways++;
          if (sent[head[e].slot].hdr.op == OP_RESUME) begin
            give_ways_resume++;
          end
        end else begin
          strands++;
        end
        waiting.push_back(head[e]);
        head_state[e] = HEAD_EMPTY;
      end else if (head_state[e] == HEAD_LOADING) begin
        head_state[e] = HEAD_OFFERED;
      end
    end

    // Move one entry. The entry given back above is not a candidate of this cycle.
    if (mover >= 0) begin
      entry_s moved;
      moved = waiting[best];
      if (!pinned(moved.slot) && ENGINES > 1) begin
        unpinned_moves++;
        if (receivers > 1 && held[0] == held[1]) begin
          ties++;
        end
        if (receivers == 1 && held[mover] > fewest) begin
          room_moves++;
        end
        if (receivers == 1 && mover != 0 && held[0] == held[mover]) begin
          tie_others++;
        end
      end
      if (any_taken) begin
        take_with_move++;
      end
      waiting.delete(best);
      head[mover] = moved;
      head_state[mover] = HEAD_LOADING;
    end

    // Both inputs in one cycle take the hard path's word as the older one
    if (word_valid && word_ready) begin
      arrive(int'(word_slot));
    end
    if (res_valid && res_ready) begin
      arrive(int'(res_in.slot));
    end
    if (word_valid && res_valid) begin
      both_pushed++;
    end
    occupied = waiting.size();
    for (int e = 0; e < int'(ENGINES); e++) begin
      occupied += int'(head_state[e] != HEAD_EMPTY);
    end
    if (occupied > max_waiting) begin
      max_waiting = occupied;
    end
  endtask

  function automatic int pick(slot_state_e state, int first, int last);
    int found[$];
    for (int s = first; s <= last; s++) begin
      if (slot_state[s] == state) begin
        found.push_back(s);
      end
    end
    if (found.size() == 0) begin
      return -1;
    end
    return found[$urandom%found.size()];
  endfunction

  // Drive the hard path's words and the RESUMEs for the next edge, the readies and the pass
  // counts. A word of the hard path writes its payload as its record is taken and arrives some
  // cycles later, unless the hard decision succeeds and its slot is freed instead. An engine
  // with its pipeline full takes no word.
  task automatic drive();
    int slot;
    bit res_push;
    res_push = 1'b0;
    slot = -1;
    if (arrivals < WORDS && ($urandom % 100) < push_pct) begin
      slot = pick(SLOT_TAKEN, 0, int'(WS_SLOTS) - 1);
    end
    if (slot >= 0 && slot_drop[slot]) begin
      slot_state[slot] = SLOT_FREE;
      payloads_dropped++;
      slot = -1;
    end
    if (slot >= 0) begin
      slot_state[slot] = SLOT_QUEUED;
      word_valid <= 1'b1;
      word_slot  <= ws_slot_t'(slot);
    end else begin
      word_valid <= 1'b0;
      word_slot  <= '0;
    end

    slot = -1;
    if (arrivals < WORDS && ($urandom % 100) < push_pct) begin
      slot = pick(SLOT_FREE, int'(STREAM_SLOTS), int'(WS_SLOTS) - 1);
    end
    if (slot >= 0) begin
      slot_state[slot] = SLOT_QUEUED;
      sent[slot] = random_word(ws_slot_t'(slot), 1'b1);
      res_push = 1'b1;
      res_valid <= 1'b1;
      res_in <= sent[slot];
    end else begin
      res_valid <= 1'b0;
      res_in <= '0;
    end

    // Take a record only while no RESUME holds the write port
    slot = -1;
    if (arrivals < WORDS && ($urandom % 100) < push_pct) begin
      slot = pick(SLOT_FREE, 0, int'(WS_SLOTS) - 1);
      if (slot >= 0 && res_push) begin
        payloads_held++;
        slot = -1;
      end
    end
    if (slot >= 0) begin
      slot_state[slot] = SLOT_TAKEN;
      slot_drop[slot] = ($urandom % 100) < 15;
      sent[slot] = random_word(ws_slot_t'(slot), 1'b0);
      payloads++;
      payload_write <= 1'b1;
      payload <= sent[slot];
    end else begin
      payload_write <= 1'b0;
      payload <= '0;
    end

    for (int e = 0; e < int'(ENGINES); e++) begin
      if (passes[e] > 0 && ($urandom % 100) < end_pct) begin
        passes[e]--;
      end
      passes_in[e] <= pass_count_t'(passes[e]);
      sort_ready[e] <= passes[e] < PASSES_MAX && ($urandom % 100) < pop_pct;
      resume_ready[e] <= passes[e] < PASSES_MAX && ($urandom % 100) < pop_pct;
    end
  endtask

  initial begin
    done = 1'b0;
    mismatches = 0;
    rst_n = 1'b0;
    payload_write = 1'b0;
    payload = '0;
    word_valid = 1'b0;
    word_slot = '0;
    res_valid = 1'b0;
    res_in = '0;
    sort_ready = '0;
    resume_ready = '0;
    passes_in = '0;
    arrivals = 0;
    served = 0;
    served_resumes = 0;
    both_pushed = 0;
    both_taken = 0;
    max_waiting = 0;
    payloads = 0;
    payloads_dropped = 0;
    payloads_held = 0;
    give_ways = 0;
    give_ways_resume = 0;
    strands = 0;
    ties = 0;
    unpinned_moves = 0;
    room_moves = 0;
    tie_others = 0;
    take_with_move = 0;
    cycle = 0;
    for (int e = 0; e < int'(ENGINES); e++) begin
      head_state[e] = HEAD_EMPTY;
      passes[e] = 0;
      served_by[e] = 0;
      unpinned_by[e] = 0;
    end
    for (int s = 0; s < int'(WS_SLOTS); s++) begin
      slot_state[s] = SLOT_FREE;
      slot_drop[s] = 1'b0;
      pushed[s] = 0;
      delivered[s] = 0;
    end
    wait (start);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    last_progress = 0;
    $display("tb_sort_queue: %0d words through the soft queue in phases of load, engine count %0d",
             WORDS, ENGINES);
    while (served < WORDS) begin
      @(posedge clk);
      cycle++;
      step();

      // Alternate a filling phase, a draining phase and a balanced phase
      push_pct = (cycle / 500 % 3 == 0) ? 90 : ((cycle / 500 % 3 == 1) ? 20 : 60);
      pop_pct  = (cycle / 500 % 3 == 0) ? 10 : ((cycle / 500 % 3 == 1) ? 90 : 50);
      end_pct  = (cycle / 500 % 3 == 0) ? 5 : ((cycle / 500 % 3 == 1) ? 40 : 20);
      drive();
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [queue %0d] no word served for %0d cycles", ENGINES, WATCHDOG_CYCLES);
      end
    end
    payload_write <= 1'b0;
    word_valid <= 1'b0;
    res_valid <= 1'b0;
    sort_ready <= '0;
    resume_ready <= '0;

    // Every word pushed was taken exactly once
    for (int s = 0; s < int'(WS_SLOTS); s++) begin
      if (pushed[s] != delivered[s]) begin
        fail($sformatf("slot %0d pushed %0d times and taken %0d times", s, pushed[s],
                       delivered[s]));
      end
    end
    $display("tb_sort_queue: engine count %0d, %0d words served in %0d cycles, %0d of them RESUMEs",
             ENGINES, served, cycle, served_resumes);
    for (int e = 0; e < int'(ENGINES); e++) begin
      $display("tb_sort_queue: engine %0d took %0d words, %0d of them unpinned", e, served_by[e],
               unpinned_by[e]);
    end
    $display("tb_sort_queue: %0d cycles with both inputs, at most %0d words waiting", both_pushed,
             max_waiting);
    $display(
        "tb_sort_queue: %0d payloads written, %0d of them never queued, %0d held off by a RESUME",
        payloads, payloads_dropped, payloads_held);
    $display("tb_sort_queue: %0d give-ways (%0d of a RESUME), %0d words stranded, %0d moves on a take",
             give_ways, give_ways_resume, strands, take_with_move);
    if (ENGINES > 1) begin
      $display("tb_sort_queue: %0d unpinned moves, %0d on a tie, %0d to engine 1 on a tie, %0d above the fewest",
               unpinned_moves, ties, tie_others, room_moves);
      $display("tb_sort_queue: %0d cycles with two takes", both_taken);
    end
    if (served_resumes == 0 || both_pushed == 0 || max_waiting != int'(WS_SLOTS) ||
        payloads_dropped == 0 || payloads_held == 0 || give_ways == 0 || give_ways_resume == 0 ||
        take_with_move == 0) begin
      fail({
           "a queue case did not run: RESUMEs, both inputs at once, every slot waiting, ",
           "a payload never queued or held off, a give-way of a word or a RESUME, or a move on a take"
           });
    end
    if (ENGINES > 1 && (strands == 0 || ties == 0 || tie_others == 0 || room_moves == 0 ||
        both_taken == 0 || unpinned_by[0] == 0 || unpinned_by[1] == 0)) begin
      fail({"a case of two engines did not run: stranding, a tie, a tie taken by engine 1, ",
            "a move above the fewest passes, two takes, unpinned words on each"});
    end
    done = 1'b1;
  end

endmodule
