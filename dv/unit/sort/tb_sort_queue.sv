// Soft queue checks, run beside the sort testbench

module tb_sort_queue
  import bth_pkg::*;
#(
    parameter int unsigned WORDS = 4000
) (
    input  logic clk,
    input  logic start,
    output logic done,
    output int   mismatches
);

  localparam int RESET_CYCLES = int'(RESET_CYCLES_MIN) + 2;
  localparam int WATCHDOG_CYCLES = 2000;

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
  logic sort_valid;
  logic sort_ready;
  logic resume_valid;
  logic resume_ready;
  soft_req_t out_word;
  logic busy;

  // Reference: words in the array, the word in the head register and the free slots
  entry_s waiting[$];
  int offered;
  int arrivals;
  int served;
  int served_resumes;
  int both_pushed;
  int max_waiting;
  int cycle;
  int last_progress;
  int push_pct;
  int pop_pct;
  int payloads;
  int payloads_dropped;
  int payloads_held;
  int bypassed;
  slot_state_e slot_state[WS_SLOTS];
  bit slot_drop[WS_SLOTS];
  soft_req_t sent[WS_SLOTS];

  bth_sort_queue u_queue (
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
      .o_busy         (busy)
  );

  function automatic void fail(string message);
    $display("FAIL: [queue] %s (cycle %0d)", message, cycle);
    mismatches++;
    if (mismatches >= 10) begin
      $fatal(1, "FAIL: too many mismatches");
    end
  endfunction

  // Oldest word of the highest-priority queue
  function automatic int best_entry();
    int best;
    best = -1;
    foreach (waiting[i]) begin
      if (best < 0 || waiting[i].queue < waiting[best].queue ||
          (waiting[i].queue == waiting[best].queue && waiting[i].order < waiting[best].order)) begin
        best = i;
      end
    end
    return best;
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
    waiting.push_back(entry);
  endfunction

  // Check the offered word, then move the reference with the handshakes of this edge. The
  // queue moves its best waiting word into its head register when the head is empty or taken,
  // so a word is offered from the cycle after that choice until it is taken.
  task automatic step();
    int best;
    bit taken;
    taken = 1'b0;
    if (busy != (waiting.size() != 0 || offered >= 0) ||
        (sort_valid || resume_valid) != (offered >= 0)) begin
      fail($sformatf(
           "valid %0d/%0d busy %0d with %0d words waiting and head %0d",
           sort_valid,
           resume_valid,
           busy,
           waiting.size(),
           offered
           ));
    end
    if (sort_valid && resume_valid) begin
      fail("word offered on both outputs");
    end
    if ((word_valid && !word_ready) || (res_valid && !res_ready)) begin
      fail("a word with its own slot is refused");
    end
    if (payload_free != !res_valid) begin
      fail($sformatf("payload port free %0d with RESUME valid %0d", payload_free, res_valid));
    end
    if (u_queue.load && u_queue.bypass_r) begin
      bypassed++;
    end
    if (sort_valid || resume_valid) begin
      if (offered < 0) begin
        fail("no word to compare");
      end else if (int'(out_word.slot) != offered) begin
        fail($sformatf(
             "offers slot %0d (queue %0d), expected slot %0d",
             out_word.slot,
             out_word.hdr.queue_id,
             offered
             ));
      end else if (out_word != sent[offered]) begin
        fail($sformatf("slot %0d payload changed in the queue", out_word.slot));
      end else if (resume_valid != (out_word.hdr.op == OP_RESUME)) begin
        fail($sformatf("slot %0d offered on the wrong output", out_word.slot));
      end
      taken = resume_valid ? resume_ready : sort_ready;
      if (taken) begin
        if (offered >= 0) begin
          slot_state[offered] = SLOT_FREE;
        end
        served++;
        if (resume_valid) begin
          served_resumes++;
        end
        last_progress = cycle;
      end
    end

    // Move the best waiting word into the head, before this edge's arrivals
    if (offered < 0 || taken) begin
      offered = -1;
      best = best_entry();
      if (best >= 0) begin
        offered = waiting[best].slot;
        waiting.delete(best);
      end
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
    if (waiting.size() + int'(offered >= 0) > max_waiting) begin
      max_waiting = waiting.size() + int'(offered >= 0);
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

  // Drive the hard path's words and the RESUMEs for the next edge, and the readies. A word of
  // the hard path writes its payload as its record is taken and arrives some cycles later,
  // unless the hard decision succeeds and its slot is freed instead.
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
    sort_ready   <= ($urandom % 100) < pop_pct;
    resume_ready <= ($urandom % 100) < pop_pct;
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
    sort_ready = 1'b0;
    resume_ready = 1'b0;
    offered = -1;
    arrivals = 0;
    served = 0;
    served_resumes = 0;
    both_pushed = 0;
    max_waiting = 0;
    payloads = 0;
    payloads_dropped = 0;
    payloads_held = 0;
    bypassed = 0;
    cycle = 0;
    for (int s = 0; s < int'(WS_SLOTS); s++) begin
      slot_state[s] = SLOT_FREE;
      slot_drop[s]  = 1'b0;
    end
    wait (start);
    repeat (RESET_CYCLES) @(posedge clk);
    rst_n = 1'b1;
    last_progress = 0;
    $display("tb_sort_queue: %0d words through the soft queue in phases of load", WORDS);
    while (served < WORDS) begin
      @(posedge clk);
      cycle++;
      step();

      // Alternate a filling phase, a draining phase and a balanced phase
      push_pct = (cycle / 500 % 3 == 0) ? 90 : ((cycle / 500 % 3 == 1) ? 20 : 60);
      pop_pct  = (cycle / 500 % 3 == 0) ? 10 : ((cycle / 500 % 3 == 1) ? 90 : 50);
      drive();
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [queue] no word served for %0d cycles", WATCHDOG_CYCLES);
      end
    end
    payload_write <= 1'b0;
    word_valid <= 1'b0;
    res_valid <= 1'b0;
    sort_ready <= 1'b0;
    resume_ready <= 1'b0;
    $display("tb_sort_queue: %0d words served in %0d cycles, %0d of them RESUMEs", served, cycle,
             served_resumes);
    $display("tb_sort_queue: %0d cycles with both inputs, at most %0d words waiting", both_pushed,
             max_waiting);
    $display(
        "tb_sort_queue: %0d payloads written, %0d of them never queued, %0d held off by a RESUME",
        payloads, payloads_dropped, payloads_held);
    $display("tb_sort_queue: %0d RESUMEs offered from the header register", bypassed);
    if (served_resumes == 0 || both_pushed == 0 || max_waiting != int'(WS_SLOTS) ||
        payloads_dropped == 0 || payloads_held == 0 || bypassed == 0) begin
      fail({
           "a queue case did not run: RESUMEs, both inputs at once, every slot waiting, ",
           "a payload never queued or held off, or a RESUME from the header register"
           });
    end
    done = 1'b1;
  end

endmodule
