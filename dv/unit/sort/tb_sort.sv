// Reliability sort unit testbench

module tb_sort;
  import bth_pkg::*;

  localparam int RESET_CYCLES = int'(RESET_CYCLES_MIN) + 2;
  localparam int WATCHDOG_CYCLES = 5000;
  localparam int STORE_LATENCY = 2;
  localparam int PASS_OVERHEAD = 8;

  typedef struct {
    string name;
    int tag;
    int slot;
    int n;
    int check;
    logic [31:0] punct;
    byte unsigned store[N_MAX];
    int tail[$];
    int tail_rel[CHK_MAX];
    int rel_sum;
    soft_req_t req;
    int accept_cycle;
    int done_cycle;
  } word_s;

  typedef struct {
    int due;
    int row;
  } read_s;

  logic clk;
  logic rst_n;
  logic req_valid;
  logic req_ready;
  soft_req_t req;
  logic rd_valid;
  logic rd_ready;
  ws_rd_req_t rd;
  logic rsp_valid;
  ws_row_data_t rsp_data;
  logic tail_valid;
  logic tail_ready;
  soft_req_t tail_req;
  pos_t [CHK_MAX-1:0] tail;
  rel_t [CHK_MAX-1:0] tail_rel;
  chk_t tail_count;
  rel_sum_t rel_sum;
  logic busy;

  // Set being run and its progress
  word_s words[$];
  string set_name;
  string vec_dir;
  int running;
  int send_index;
  int expect_index;
  int reads_seen;
  int cycle;
  int mismatches;
  int mismatches_max = 10;
  int checked_words;
  int checked_places;

  // Traffic knobs, percentages of cycles
  int gap_pct;
  int rd_pct;
  int out_pct;
  int latency_min;
  int latency_max;

  read_s reads[$];
  int last_due;

  bth_sort u_sort (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_req_valid   (req_valid),
      .o_req_ready   (req_ready),
      .i_req         (req),
      .o_rd_valid    (rd_valid),
      .i_rd_ready    (rd_ready),
      .o_rd          (rd),
      .i_rd_rsp_valid(rsp_valid),
      .i_rd_rsp_data (rsp_data),
      .o_tail_valid  (tail_valid),
      .i_tail_ready  (tail_ready),
      .o_tail_req    (tail_req),
      .o_tail        (tail),
      .o_tail_rel    (tail_rel),
      .o_tail_count  (tail_count),
      .o_rel_sum     (rel_sum),
      .o_busy        (busy)
  );

  // Soft queue ahead of the sort, checked on its own with one engine and with two
  logic queue_start;
  logic queue_done;
  int queue_mismatches;
  logic queue_2_done;
  int queue_2_mismatches;

  tb_sort_queue #(
      .ENGINES(1)
  ) u_queue_check (
      .clk       (clk),
      .start     (queue_start),
      .done      (queue_done),
      .mismatches(queue_mismatches)
  );

  tb_sort_queue #(
      .ENGINES(2)
  ) u_queue_check_2 (
      .clk       (clk),
      .start     (queue_start),
      .done      (queue_2_done),
      .mismatches(queue_2_mismatches)
  );

  `include "set_check.svh"

  function automatic int row_count(int n);
    return (n + int'(WS_ROW_SYMS) - 1) / int'(WS_ROW_SYMS);
  endfunction

  // Request payload with random fields that must pass through unchanged
  function automatic soft_req_t make_req(word_s word);
    soft_req_t value;
    value = '0;
    value.hdr.tag = tag_t'(word.tag);
    value.hdr.queue_id = queue_t'($urandom);
    value.hdr.op = OP_DECODE;
    value.hdr.park = 1'($urandom);
    value.hdr.ctx = ctx_t'($urandom);
    value.hdr.profile.n = len_t'(word.n);
    value.hdr.profile.ext = (word.n == int'(N_MAX));
    value.hdr.profile.check = chk_t'(word.check);
    value.hdr.profile.first_root = sym_t'($urandom);
    value.hdr.profile.punct = word.punct;
    value.hdr.profile.policy = POLICY_SOFT_ALWAYS;
    value.hdr.profile.accept = gd_t'($urandom);
    value.slot = ws_slot_t'(word.slot);
    for (int i = 0; i < int'(CHK_MAX); i++) begin
      value.synd[i] = sym_t'($urandom);
    end
    return value;
  endfunction

  // Read one vector file
  `include "vector_file.svh"

  task automatic load_set(string name);
    int fd;
    int count;
    int value;
    string token;
    word_s word;
    words.delete();
    set_name = name;
    fd = open_vector_file(vec_dir, name);
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token != "word") begin
        $fatal(1, "FAIL: bad vector line starting with %s", token);
      end
      word.tail.delete();
      if ($fscanf(
              fd,
              "%s %d %d %d %d %h",
              word.name,
              word.tag,
              word.slot,
              word.n,
              word.check,
              word.punct
          ) != 6) begin
        $fatal(1, "FAIL: bad word line %0d in %s", words.size(), name);
      end
      for (int t = 0; t < int'(N_MAX); t++) begin
        if ($fscanf(fd, "%h", value) != 1) begin
          $fatal(1, "FAIL: short store row in word %0d of %s", words.size(), name);
        end
        word.store[t] = 8'(value);
      end
      if ($fscanf(fd, "%s %d", token, count) != 2 || token != "expect") begin
        $fatal(1, "FAIL: bad expect line in word %0d of %s", words.size(), name);
      end
      for (int i = 0; i < count; i++) begin
        if ($fscanf(fd, "%d", value) != 1) begin
          $fatal(1, "FAIL: short tail in word %0d of %s", words.size(), name);
        end
        word.tail.push_back(value);
      end
      if ($fscanf(fd, "%s %d", token, word.rel_sum) != 2 || token != "rel") begin
        $fatal(1, "FAIL: bad reliability line in word %0d of %s", words.size(), name);
      end
      for (int i = 0; i < int'(CHK_MAX); i++) begin
        if ($fscanf(fd, "%h", word.tail_rel[i]) != 1) begin
          $fatal(1, "FAIL: short tail reliabilities in word %0d of %s", words.size(), name);
        end
      end
      word.req = make_req(word);
      word.accept_cycle = -1;
      word.done_cycle = -1;
      words.push_back(word);
    end
    $fclose(fd);
    $display("tb_sort: loaded %0d words of set %s", words.size(), name);
  endtask

  // Request driver
  task automatic drive_request();
    if (req_valid && req_ready) begin
      words[send_index].accept_cycle = cycle;
      send_index++;
      reads_seen = 0;
    end
    if (req_valid && !req_ready) begin
      return;
    end
    if (running == 0 || send_index >= words.size() || send_index > expect_index || chance(
            gap_pct
        )) begin
      req_valid <= 1'b0;
      req <= '0;
    end else begin
      req_valid <= 1'b1;
      req <= words[send_index].req;
    end
  endtask

  // Word store: in-order row responses after a random latency
  task automatic model_store();
    if (rd_valid && rd_ready) begin
      read_s request;
      int rows;
      if (expect_index >= words.size() || send_index != expect_index + 1) begin
        fail("row read with no word in the sort");
      end else begin
        rows = row_count(words[expect_index].n);
        if (int'(rd.slot) != words[expect_index].slot) begin
          fail($sformatf("read of slot %0d, expected %0d", rd.slot, words[expect_index].slot));
        end
        if (reads_seen >= 2 * rows || int'(rd.row) != reads_seen % rows) begin
          fail($sformatf(
               "%s: read %0d of row %0d, expected row %0d of %0d reads",
               words[expect_index].name,
               reads_seen,
               rd.row,
               reads_seen % rows,
               2 * rows
               ));
        end
      end
      reads_seen++;
      request.row = int'(rd.row);
      request.due = cycle + latency_min + int'($urandom % (latency_max - latency_min + 1));
      if (request.due <= last_due) begin
        request.due = last_due + 1;
      end
      last_due = request.due;
      reads.push_back(request);
    end

    if (reads.size() != 0 && reads[0].due <= cycle) begin
      ws_row_data_t row;
      for (int i = 0; i < int'(WS_ROW_SYMS); i++) begin
        row.rel[i] = rel_t'(words[expect_index].store[reads[0].row*int'(WS_ROW_SYMS)+i]);
        row.sym[i] = sym_t'($urandom);
      end
      rsp_valid <= 1'b1;
      rsp_data  <= row;
      void'(reads.pop_front());
    end else begin
      rsp_valid <= 1'b0;
      rsp_data  <= '0;
    end
    rd_ready <= chance(rd_pct);
  endtask

  // Tail checker
  task automatic check_output();
    if (tail_valid && expect_index < words.size() && words[expect_index].done_cycle < 0) begin
      words[expect_index].done_cycle = cycle;
    end
    if (tail_valid && tail_ready) begin
      if (expect_index >= words.size() || send_index != expect_index + 1) begin
        fail("tail with no word in the sort");
      end else begin
        word_s word;
        word = words[expect_index];
        if (tail_req != word.req) begin
          fail($sformatf("%s: request fields changed on the way through", word.name));
        end
        if (int'(tail_count) != word.tail.size()) begin
          fail($sformatf("%s: tail count %0d, expected %0d", word.name, tail_count, word.tail.size()
               ));
        end
        if (reads.size() != 0 || reads_seen != 2 * row_count(word.n)) begin
          fail(
              $sformatf(
              "%s: tail out after %0d reads with %0d in flight", word.name, reads_seen, reads.size()
              ));
        end
        foreach (word.tail[i]) begin
          if (int'(tail[i]) != word.tail[i]) begin
            fail($sformatf(
                 "%s (n %0d, d-1 %0d, punct %08x): tail place %0d is position %0d, expected %0d",
                 word.name,
                 word.n,
                 word.check,
                 word.punct,
                 i,
                 tail[i],
                 word.tail[i]
                 ));
          end
          checked_places++;
        end
        if (int'(rel_sum) != word.rel_sum) begin
          fail($sformatf("%s: reliability sum %0d, expected %0d", word.name, rel_sum, word.rel_sum));
        end
        for (int i = 0; i < int'(CHK_MAX); i++) begin
          if (int'(tail_rel[i]) != word.tail_rel[i]) begin
            fail($sformatf(
                 "%s: reliability of tail lane %0d is %0d, expected %0d",
                 word.name,
                 i,
                 tail_rel[i],
                 word.tail_rel[i]
                 ));
          end
        end
        expect_index++;
        checked_words++;
      end
    end
    tail_ready <= chance(out_pct);
  endtask

  // Clear the models while reset is held, and check that nothing moves
  task automatic hold_reset();
    if (req_ready || rd_valid || tail_valid || busy) begin
      fail("a port is active during reset");
    end
    req_valid <= 1'b0;
    req <= '0;
    rd_ready <= 1'b0;
    rsp_valid <= 1'b0;
    rsp_data <= '0;
    tail_ready <= 1'b0;
    reads.delete();
    last_due = 0;
  endtask

  initial begin
    req_valid = 1'b0;
    req = '0;
    rd_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp_data = '0;
    tail_ready = 1'b0;
    running = 0;
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n) begin
        hold_reset();
      end else begin
        model_store();
        drive_request();
        check_output();
      end
    end
  end

  task automatic set_knobs(int gaps, int ready, int latency_low, int latency_high);
    gap_pct = gaps;
    rd_pct = ready;
    out_pct = ready;
    latency_min = latency_low;
    latency_max = latency_high;
  endtask

  task automatic apply_reset();
    running = 0;
    rst_n   = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Send a whole set and wait for every tail
  task automatic run_set(string name, int stop_after);
    int start;
    int progress;
    load_set(name);
    send_index = 0;
    expect_index = 0;
    reads_seen = 0;
    start = cycle;
    progress = cycle;
    running = 1;
    while (expect_index < words.size()) begin
      int seen_before;
      seen_before = expect_index;
      @(negedge clk);
      if (expect_index != seen_before) begin
        progress = cycle;
        if (expect_index % 100 == 0) begin
          $display("tb_sort: [%s] %0d of %0d tails checked", name, expect_index, words.size());
        end
      end
      if (cycle - progress > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [%s] no tail for %0d cycles (word %0d of %0d)", name, WATCHDOG_CYCLES,
               expect_index, words.size());
      end
      if (stop_after > 0 && cycle - start >= stop_after) begin
        $display("tb_sort: [%s] reset after %0d cycles with %0d of %0d tails out", name,
                 stop_after, expect_index, words.size());
        apply_reset();
        return;
      end
    end
    running = 0;
    repeat (10) @(negedge clk);
    if (busy) begin
      fail("busy after the last tail");
    end
    $display("tb_sort: [%s] %0d tails out in %0d cycles", name, words.size(), cycle - start);
  endtask

  // Cycles from acceptance to the tail against two passes of n/8 rows
  task automatic report_timing();
    foreach (words[i]) begin
      int cycles;
      int rows;
      cycles = words[i].done_cycle - words[i].accept_cycle;
      rows   = row_count(words[i].n);
      $display("tb_sort: [timing] n %3d d-1 %2d: %3d cycles for two passes of %2d rows",
               words[i].n, words[i].check, cycles, rows);
      if (cycles > 2 * rows + PASS_OVERHEAD) begin
        fail($sformatf(
             "n %0d takes %0d cycles, more than %0d", words[i].n, cycles, 2 * rows + PASS_OVERHEAD
             ));
      end
    end
  endtask

  initial begin
    vec_dir = vector_folder();
    mismatches = 0;
    checked_words = 0;
    checked_places = 0;
    last_due = 0;
    queue_start = 1'b1;
    apply_reset();

    $display("tb_sort: directed cases, random stalls");
    set_knobs(20, 60, 1, 6);
    run_set("directed", 0);

    $display("tb_sort: random words, random stalls");
    set_knobs(10, 75, 1, 12);
    run_set("random", 0);

    $display("tb_sort: reset in mid traffic, then the directed cases again");
    set_knobs(0, 90, 1, 4);
    run_set("random", 2000);
    set_knobs(40, 40, 2, 20);
    run_set("directed", 0);

    $display("tb_sort: cycles per word with the word store's latency and no stalls");
    set_knobs(0, 100, STORE_LATENCY, STORE_LATENCY);
    run_set("timing", 0);
    report_timing();

    wait (queue_done && queue_2_done);
    mismatches += queue_mismatches + queue_2_mismatches;
    if (mismatches != 0) begin
      $fatal(1, "FAIL: %0d mismatches", mismatches);
    end
    $display("tb_sort: %0d tails with %0d places checked", checked_words, checked_places);
    $display("PASS");
    $finish;
  end

endmodule
