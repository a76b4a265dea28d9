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

  logic rst_n;
  logic in_valid;
  logic in_ready;
  soft_req_t in_word;
  logic out_valid;
  logic out_ready;
  soft_req_t out_word;
  logic busy;

  // Reference: waiting words, the word offered last cycle and the free slots
  entry_s waiting[$];
  int offered;
  int arrivals;
  int served;
  int cycle;
  int last_progress;
  int push_pct;
  int pop_pct;
  bit slot_free[STREAM_SLOTS];
  soft_req_t sent[STREAM_SLOTS];

  bth_sort_queue u_queue (
      .i_clk      (clk),
      .i_rst_n    (rst_n),
      .i_in_valid (in_valid),
      .o_in_ready (in_ready),
      .i_in       (in_word),
      .o_out_valid(out_valid),
      .i_out_ready(out_ready),
      .o_out      (out_word),
      .o_busy     (busy)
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

  function automatic soft_req_t random_word(ws_slot_t slot);
    soft_req_t word;
    word = '0;
    word.hdr.tag = tag_t'($urandom);
    word.hdr.queue_id = queue_t'($urandom_range(NUM_QUEUES - 1, 0));
    word.hdr.op = OP_DECODE;
    word.hdr.profile.n = len_t'($urandom_range(255, 16));
    word.hdr.profile.check = chk_t'($urandom_range(32, 2));
    word.slot = slot;
    for (int j = 0; j < int'(CHK_MAX); j++) begin
      word.synd[j] = sym_t'($urandom);
    end
    return word;
  endfunction

  // Check the offered word, then move the reference with the handshakes of this edge
  task automatic step();
    int expect_index;
    if (busy != (waiting.size() != 0) || out_valid != (waiting.size() != 0)) begin
      fail($sformatf("valid %0d busy %0d with %0d words waiting", out_valid, busy, waiting.size()));
    end
    if (in_valid && !in_ready) begin
      fail("a word with its own slot is refused");
    end
    if (out_valid) begin
      expect_index = -1;
      if (offered >= 0) begin
        foreach (waiting[i]) begin
          if (waiting[i].slot == offered) begin
            expect_index = i;
          end
        end
      end else begin
        expect_index = best_entry();
      end
      if (expect_index < 0) begin
        fail("no word to compare");
      end else if (int'(out_word.slot) != waiting[expect_index].slot) begin
        fail($sformatf("offers slot %0d (queue %0d), expected slot %0d (queue %0d)", out_word.slot,
                       out_word.hdr.queue_id, waiting[expect_index].slot,
                       waiting[expect_index].queue));
      end else if (out_word != sent[waiting[expect_index].slot]) begin
        fail($sformatf("slot %0d payload changed in the queue", out_word.slot));
      end
      if (out_ready) begin
        if (expect_index >= 0) begin
          slot_free[waiting[expect_index].slot] = 1'b1;
          waiting.delete(expect_index);
        end
        offered = -1;
        served++;
        last_progress = cycle;
      end else begin
        offered = int'(out_word.slot);
      end
    end
    if (in_valid && in_ready) begin
      entry_s entry;
      entry.slot  = int'(in_word.slot);
      entry.queue = int'(in_word.hdr.queue_id);
      entry.order = arrivals++;
      waiting.push_back(entry);
    end
  endtask

  // Drive one new word into a free slot, and the ready, for the next edge
  task automatic drive();
    int free_slots[$];
    for (int s = 0; s < int'(STREAM_SLOTS); s++) begin
      if (slot_free[s]) begin
        free_slots.push_back(s);
      end
    end
    if (arrivals < WORDS && free_slots.size() != 0 && ($urandom % 100) < push_pct) begin
      int slot;
      slot = free_slots[$urandom%free_slots.size()];
      slot_free[slot] = 1'b0;
      sent[slot] = random_word(ws_slot_t'(slot));
      in_valid <= 1'b1;
      in_word <= sent[slot];
    end else begin
      in_valid <= 1'b0;
      in_word  <= '0;
    end
    out_ready <= ($urandom % 100) < pop_pct;
  endtask

  initial begin
    done = 1'b0;
    mismatches = 0;
    rst_n = 1'b0;
    in_valid = 1'b0;
    in_word = '0;
    out_ready = 1'b0;
    offered = -1;
    arrivals = 0;
    served = 0;
    cycle = 0;
    for (int s = 0; s < int'(STREAM_SLOTS); s++) begin
      slot_free[s] = 1'b1;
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
      pop_pct = (cycle / 500 % 3 == 0) ? 10 : ((cycle / 500 % 3 == 1) ? 90 : 50);
      drive();
      if (cycle - last_progress > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [queue] no word served for %0d cycles", WATCHDOG_CYCLES);
      end
    end
    in_valid  <= 1'b0;
    out_ready <= 1'b0;
    $display("tb_sort_queue: %0d words served in %0d cycles", served, cycle);
    done = 1'b1;
  end

endmodule
