// Soft decision unit testbench

module tb_sel;
  import bth_pkg::*;
  import bth_gmd_pkg::*;

  localparam int RESET_CYCLES = int'(RESET_CYCLES_MIN) + 2;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int SLOT_COUNT = int'(WS_SLOTS);
  localparam int TAIL_VALUES = 4 * LANES;
  localparam int BODY_VALUES = 3 * LANES;
  localparam int LATENCY_AIM = 80;
  localparam int WRITE_AIM = 110;
  localparam int ABORT_LAG = 4;
  localparam int FREE_LAG = 8;
  localparam int BUSY_LAG = 2;
  localparam int TAG_HALF = NUM_TAGS / 2;
  localparam int NOISE_W = 2048;
  localparam int VERDICT_LATE_PCT = 50;

  // One pass as bth_gmd hands it over, and the decision the model expects
  typedef struct {
    string name;
    int n;
    int ext;
    int check;
    int first_root;
    logic [31:0] punct;
    int held;
    int m_max;
    int steps;
    int checkpoints;
    int rows;
    int accept;
    int base_cps;
    int tag;
    int queue;
    int policy;
    int thresh;
    int park;
    int ctx;
    int op;
    logic [31:0] mask;
    sym_t [CHK_MAX-1:0] synd;
    int rel_sum;
    rel_t [CHK_MAX-1:0] tail_rel;
    pos_t [CHK_MAX-1:0] tail;
    gmd_start_t start;
    gmd_tail_cp_t tail_beats[$];
    gmd_body_cp_t body_beats[$];
    byte unsigned word[N_MAX];
    byte unsigned rel[N_MAX];
    int result;
    int errors;
    int erasures;
    int gd;
    int chosen_m;
    byte unsigned data[$];
  } sel_pass;

  // How one pass is driven
  typedef enum int {
    RUN_PLAIN,
    RUN_ABORT_AT_HEADER,
    RUN_ABORT_IN_INPUT,
    RUN_ABORT_IN_INPUT_CUT,
    RUN_ABORT_IN_OUTPUT,
    RUN_END_ABORTED
  } run_kind_e;

  // A pass between its header and its outcome
  typedef struct {
    int index;
    int serial;
    int tag;
    int slot;
    bit hdr_taken;
    int hdr_cycle;
    int data_seen;
    int abort_cycle;
    int tag_abort_cycle;
    int end_offer_cycle;
    int first_out_cycle;
    int last_data_cycle;
    bit measure;
    bit hard;
    bit verdict_taken;
  } flight_s;

  // Hard verdict of a RESUME pass, posted before its header or some cycles after its end beat
  typedef struct {
    int serial;
    int tag;
    bit ok;
    bit after_end;
    int delay;
  } verdict_s;

  typedef struct {
    int due;
    ws_row_data_t data;
  } response_s;

  // Ports
  logic clk;
  logic rst_n;
  logic hdr_valid;
  logic hdr_ready;
  gmd_hdr_t hdr;
  logic tail_valid;
  logic tail_ready;
  gmd_tail_cp_t tail_beat;
  logic body_valid;
  logic body_ready;
  gmd_body_cp_t body_beat;
  logic end_valid;
  logic end_ready;
  gmd_end_t end_beat;
  gmd_start_t start_row;
  logic rd_valid;
  logic rd_ready;
  ws_rd_req_t rd;
  logic rsp_valid;
  ws_row_data_t rsp_data;
  logic free_valid;
  ws_slot_t free_slot;
  logic out_valid;
  logic out_ready;
  out_beat_t out_beat;
  logic [NUM_TAGS-1:0] abort_tags;
  logic verdict_valid;
  logic verdict_ready;
  hard_verdict_t verdict;
  logic busy;

  // Aborts of the passes under test, and noise on the tags they do not use
  logic [NUM_TAGS-1:0] abort_own;
  logic [NUM_TAGS-1:0] abort_noise;
  logic [NUM_TAGS-1:0] own_half;

  assign own_half   = (tag_base == 0) ? NUM_TAGS'((1 << TAG_HALF) - 1) : ~NUM_TAGS'((1 << TAG_HALF) - 1);
  assign abort_tags = abort_own | (abort_noise & ~own_half);

  bth_sel u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_hdr_valid   (hdr_valid),
      .o_hdr_ready   (hdr_ready),
      .i_hdr         (hdr),
      .i_tail_valid  (tail_valid),
      .o_tail_ready  (tail_ready),
      .i_tail        (tail_beat),
      .i_body_valid  (body_valid),
      .o_body_ready  (body_ready),
      .i_body        (body_beat),
      .i_end_valid   (end_valid),
      .o_end_ready   (end_ready),
      .i_end         (end_beat),
      .i_start_row   (start_row),
      .o_rd_valid    (rd_valid),
      .i_rd_ready    (rd_ready),
      .o_rd          (rd),
      .i_rd_rsp_valid(rsp_valid),
      .i_rd_rsp_data (rsp_data),
      .o_free_valid  (free_valid),
      .o_free_slot   (free_slot),
      .o_out_valid   (out_valid),
      .i_out_ready   (out_ready),
      .o_out         (out_beat),
      .i_verdict_valid     (verdict_valid),
      .o_verdict_ready     (verdict_ready),
      .i_verdict           (verdict),
      .i_abort_tags  (abort_tags),
      .o_busy        (busy)
  );

  // Run state
  string vec_dir;
  string set_name;
  sel_pass passes[$];
  flight_s flight[$];
  int cycle;
  int idle_cycles;
  int mismatches;
  int mismatches_max;
  int serial_next;
  int tag_base;
  int reset_edges;
  int abandon_cycle;

  // Counters
  int passes_checked;
  int data_checked;
  int outcomes_checked;
  int corrected_seen;
  int failed_seen;
  int parked_seen;
  int aborted_seen;
  int park_aborted_seen;
  int reads_checked;
  int frees_checked;
  int latency_max;
  int latency_count;
  int first_latency_max;
  int first_latency_count;
  int resume_latency_max;
  int resume_latency_count;
  int write_latency_max;
  int first_write_latency_max;
  int resume_write_latency_max;
  int resumes_checked;
  int verdicts_failed;
  int verdicts_dropped;
  int verdicts_late;
  int verdicts_aborted;

  // Verdicts in pass order, as the hard path queues them
  verdict_s verdicts[$];
  bit verdict_measure;
  int verdict_ok_pct;

  // Traffic shape of the set being run
  int gap_pct;
  int rd_ready_pct;
  int latency_max_cycles;
  int out_ready_pct;
  int noise_pct;

  // Handshake counts kept by the monitors
  int hdr_taken_count;
  int tail_taken_count;
  int body_taken_count;
  int end_taken_count;

  // Word store
  byte unsigned ws_sym[SLOT_COUNT][N_MAX];
  byte unsigned ws_rel[SLOT_COUNT][N_MAX];
  bit slot_owned[SLOT_COUNT];
  bit slot_freed[SLOT_COUNT];
  bit slot_retired[SLOT_COUNT];
  int slot_retire_cycle[SLOT_COUNT];
  int slot_rows[SLOT_COUNT];
  response_s responses[$];
  int response_last_due;

  // Output and read request holding
  bit out_pending;
  out_beat_t out_held;
  int out_offer_cycle;
  bit rd_pending;
  ws_rd_req_t rd_held;
  int rd_offer_cycle;

  `include "set_check.svh"

  // Read one vector file
  `include "vector_file.svh"

  function automatic void read_syms(int fd, ref byte unsigned values[$], input int count,
                                    input string what);
    values.delete();
    read_bytes(fd, values, count, what);
  endfunction

  function automatic lane_vec_t lane_vec(byte unsigned values[$], int first);
    lane_vec_t vec;
    for (int j = 0; j < LANES; j++) begin
      vec[j] = sym_t'(values[first+j]);
    end
    return vec;
  endfunction

  task automatic load_set(string name);
    int fd;
    int pass_count;
    byte unsigned values[$];
    passes.delete();
    fd = open_vector_file(vec_dir, name);
    expect_token(fd, "passes");
    void'($fscanf(fd, "%d", pass_count));
    for (int index = 0; index < pass_count; index++) begin
      sel_pass p;
      expect_token(fd, "pass");
      void'($fscanf(fd, "%s", p.name));
      expect_token(fd, "code");
      if ($fscanf(
              fd,
              "%d %d %d %d %h %d %d %d %d %d %d %d",
              p.n,
              p.ext,
              p.check,
              p.first_root,
              p.punct,
              p.held,
              p.m_max,
              p.steps,
              p.checkpoints,
              p.rows,
              p.accept,
              p.base_cps
          ) != 12) begin
        $fatal(1, "FAIL: bad code line in %s", p.name);
      end
      expect_token(fd, "job");
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %h",
              p.tag,
              p.queue,
              p.policy,
              p.thresh,
              p.park,
              p.ctx,
              p.op,
              p.mask
          ) != 8) begin
        $fatal(1, "FAIL: bad job line in %s", p.name);
      end
      expect_token(fd, "synd");
      read_syms(fd, values, LANES, "syndrome");
      foreach (values[j]) p.synd[j] = sym_t'(values[j]);
      expect_token(fd, "relsum");
      void'($fscanf(fd, "%d", p.rel_sum));
      expect_token(fd, "tailrel");
      read_syms(fd, values, LANES, "tail reliability");
      foreach (values[j]) p.tail_rel[j] = rel_t'(values[j]);
      expect_token(fd, "tail");
      read_syms(fd, values, LANES, "tail");
      foreach (values[j]) p.tail[j] = pos_t'(values[j]);
      p.start.check = chk_t'(p.check);
      expect_token(fd, "tau");
      read_syms(fd, values, LANES, "tau");
      foreach (values[j]) p.start.tau[j] = sym_t'(values[j]);
      expect_token(fd, "sigma");
      read_syms(fd, values, LANES, "sigma");
      foreach (values[j]) p.start.sigma[j] = sym_t'(values[j]);
      expect_token(fd, "deriv");
      read_syms(fd, values, LANES, "deriv");
      foreach (values[j]) p.start.deriv[j] = sym_t'(values[j]);
      expect_token(fd, "poly");
      read_syms(fd, values, LANES + 1, "poly");
      foreach (values[j]) p.start.poly[j] = sym_t'(values[j]);

      // Tail checkpoints
      p.tail_beats.delete();
      for (int c = 0; c < p.checkpoints; c++) begin
        gmd_tail_cp_t beat;
        int fields[4];
        expect_token(fd, "tv");
        void'($fscanf(fd, "%d %d %d %d", fields[0], fields[1], fields[2], fields[3]));
        beat.cp.m = attempt_t'(fields[0]);
        beat.cp.steps = step_count_t'(fields[1]);
        beat.cp.low = reg_set_e'(fields[2]);
        beat.cp.order = order_t'(fields[3]);
        read_syms(fd, values, TAIL_VALUES, "tail value");
        beat.lambda  = lane_vec(values, 0);
        beat.dlambda = lane_vec(values, LANES);
        beat.delta   = lane_vec(values, 2 * LANES);
        beat.ddelta  = lane_vec(values, 3 * LANES);
        p.tail_beats.push_back(beat);
      end

      // Body beats, row by row, of the checkpoints from the base up
      p.body_beats.delete();
      for (int b = 0; b < p.rows * (p.checkpoints - p.base_cps); b++) begin
        gmd_body_cp_t beat;
        int body_row;
        int m;
        logic [31:0] roots;
        expect_token(fd, "bv");
        void'($fscanf(fd, "%d %d %h", body_row, m, roots));
        beat.row = body_row_t'(body_row);
        beat.cp  = p.tail_beats[p.base_cps+b%(p.checkpoints-p.base_cps)].cp;
        if (m != int'(beat.cp.m)) begin
          $fatal(1, "FAIL: body beats of %s out of order", p.name);
        end
        beat.roots = roots;
        read_syms(fd, values, BODY_VALUES, "body value");
        beat.lambda = lane_vec(values, 0);
        beat.dlambda = lane_vec(values, LANES);
        beat.k = lane_vec(values, 2 * LANES);
        p.body_beats.push_back(beat);
      end

      // Word store contents
      expect_token(fd, "word");
      read_syms(fd, values, p.n, "word");
      foreach (values[t]) p.word[t] = values[t];
      expect_token(fd, "rel");
      read_syms(fd, values, p.n, "reliability");
      foreach (values[t]) p.rel[t] = values[t];

      // Decision
      expect_token(fd, "expect");
      if ($fscanf(
              fd, "%d %d %d %d %d", p.result, p.errors, p.erasures, p.gd, p.chosen_m
          ) != 5) begin
        $fatal(1, "FAIL: bad expect line in %s", p.name);
      end
      p.data.delete();
      if (p.result == int'(RES_CORRECTED_SOFT)) begin
        expect_token(fd, "data");
        read_syms(fd, p.data, p.n - p.check, "data");
      end
      passes.push_back(p);
    end
    $fclose(fd);
    $display("tb_sel: [%s] loaded %0d passes", name, passes.size());
  endtask

  // Beats of a pass
  function automatic gmd_hdr_t hdr_of(int index, int tag, int slot);
    gmd_hdr_t h;
    h = '0;
    h.hdr.tag = tag_t'(tag);
    h.hdr.queue_id = queue_t'(passes[index].queue);
    h.hdr.op = op_e'(passes[index].op);
    h.hdr.profile.n = len_t'(passes[index].n);
    h.hdr.profile.ext = passes[index].ext[0];
    h.hdr.profile.check = chk_t'(passes[index].check);
    h.hdr.profile.first_root = sym_t'(passes[index].first_root);
    h.hdr.profile.punct = passes[index].punct;
    h.hdr.profile.policy = policy_e'(passes[index].policy);
    h.hdr.profile.erase_thresh = rel_t'(passes[index].thresh);
    h.hdr.profile.accept = gd_t'(passes[index].accept);
    h.hdr.park = passes[index].park[0];
    h.hdr.ctx = ctx_t'(passes[index].ctx);
    h.hdr.mask = passes[index].mask;
    h.slot = ws_slot_t'(slot);
    h.held = chk_t'(passes[index].held);
    h.m_max = attempt_t'(passes[index].m_max);
    h.base_cps = cp_count_t'(passes[index].base_cps);
    h.synd = passes[index].synd;
    h.rel_sum = rel_sum_t'(passes[index].rel_sum);
    h.tail_rel = passes[index].tail_rel;
    h.tail = passes[index].tail;
    return h;
  endfunction

  function automatic out_beat_t outcome_beat(int tag, result_e result, int errors, int erasures,
                                             int gd);
    outcome_t outcome;
    outcome = outcome_of(result, 8'd0);
    outcome.errors = 8'(errors);
    outcome.erasures = 8'(erasures);
    outcome.soft_path = (result != RES_ABORTED);
    outcome.parked = (result == RES_FAILED_PARKED);
    outcome.gd = gd_t'(gd);
    return out_outcome_beat(tag_t'(tag), outcome);
  endfunction

  function automatic out_beat_t expected_outcome(int index, int tag);
    if (passes[index].result == int'(RES_CORRECTED_SOFT)) begin
      return outcome_beat(tag, RES_CORRECTED_SOFT, passes[index].errors, passes[index].erasures,
                          passes[index].gd);
    end
    return outcome_beat(tag, result_e'(passes[index].result), 0, 0, 0);
  endfunction

  // Drive the valids low with garbage payloads, the readies and the other tags' aborts
  always @(negedge clk) begin
    out_ready <= chance(out_ready_pct);
    rd_ready  <= chance(rd_ready_pct);
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (chance(noise_pct)) begin
        abort_noise[t] <= ~abort_noise[t];
      end
    end
  end

  // Offer the next verdict once it is due, with garbage while none is offered
  always @(negedge clk) begin
    bit due;
    due = 1'b0;
    if (rst_n && verdicts.size() != 0) begin
      int owner;
      owner = -1;
      foreach (flight[i]) begin
        if (flight[i].serial == verdicts[0].serial) begin
          owner = i;
        end
      end
      if (owner < 0) begin
        fail($sformatf("verdict of pass %0d with the pass gone", verdicts[0].serial));
        void'(verdicts.pop_front());
      end else begin
        due = !verdicts[0].after_end || (flight[owner].end_offer_cycle >= 0 &&
            cycle >= flight[owner].end_offer_cycle + verdicts[0].delay);
      end
    end
    verdict_valid <= due;
    if (due) begin
      verdict <= '{tag: tag_t'(verdicts[0].tag), ok: verdicts[0].ok};
    end else begin
      verdict <= hard_verdict_t'($urandom);
    end
  end

  // Word store responses, in request order
  always @(negedge clk) begin
    if (!rst_n) begin
      rsp_valid <= 1'b0;
      rsp_data  <= ws_row_data_t'(noise() [$bits(ws_row_data_t)-1:0]);
    end else if (responses.size() != 0 && responses[0].due <= cycle) begin
      rsp_valid <= 1'b1;
      rsp_data  <= responses[0].data;
      void'(responses.pop_front());
    end else begin
      rsp_valid <= 1'b0;
      rsp_data  <= ws_row_data_t'(noise() [$bits(ws_row_data_t)-1:0]);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Monitors
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_edges++;
      if (reset_edges > 1 && (out_valid || rd_valid || free_valid)) begin
        fail("output, read or free valid in reset");
      end
    end else begin
      idle_cycles++;
      if (hdr_valid && hdr_ready) begin
        hdr_taken_count++;
        idle_cycles = 0;
        if (flight.size() == 0) begin
          fail("header taken with no pass driven");
        end else begin
          flight[$].hdr_taken = 1'b1;
          flight[$].hdr_cycle = cycle;
        end
      end
      if (tail_valid && tail_ready) begin
        tail_taken_count++;
        idle_cycles = 0;
      end
      if (body_valid && body_ready) begin
        body_taken_count++;
        idle_cycles = 0;
      end
      if (end_valid && end_ready) begin
        end_taken_count++;
        idle_cycles = 0;

        // An aborted end counts from the cycle it is taken
        if (end_beat.aborted && flight.size() != 0 && flight[$].abort_cycle < 0) begin
          flight[$].abort_cycle = cycle;
        end
      end
      watch_reads();
      watch_free();
      watch_verdict();
      watch_output();
      watch_busy();
      if (idle_cycles > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [%s] no progress for %0d cycles", set_name, WATCHDOG_CYCLES);
      end
    end
  end

  function automatic int flight_of_slot(int slot);
    foreach (flight[i]) begin
      if (flight[i].slot == slot) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Read requests: held until taken, owned slot, no new request after an abort
  function automatic void watch_reads();
    int slot;
    int row;
    int owner;
    if (rd_pending && (!rd_valid || rd != rd_held)) begin
      fail("read request dropped or changed before it was taken");
    end
    if (rd_valid && !rd_pending) begin
      rd_offer_cycle = cycle;
    end
    rd_pending = rd_valid && !rd_ready;
    rd_held = rd;
    if (!(rd_valid && rd_ready)) begin
      return;
    end
    idle_cycles = 0;
    reads_checked++;
    slot  = int'(rd.slot);
    row   = int'(rd.row);
    owner = flight_of_slot(slot);
    if (slot >= SLOT_COUNT || !slot_owned[slot] || slot_freed[slot] || owner < 0) begin
      fail($sformatf("read of slot %0d row %0d, which no pass in flight holds", slot, row));
    end else begin
      response_s response;
      if (row >= slot_rows[slot]) begin
        fail($sformatf(
             "%s: read of row %0d beyond the body rows", passes[flight[owner].index].name, row));
      end
      if (flight[owner].tag_abort_cycle >= 0 &&
          rd_offer_cycle > flight[owner].tag_abort_cycle + ABORT_LAG) begin
        fail($sformatf(
             "%s: read of row %0d offered %0d cycles after the abort",
             passes[flight[owner].index].name,
             row,
             rd_offer_cycle - flight[owner].tag_abort_cycle
             ));
      end
      for (int i = 0; i < WS_ROW_SYMS; i++) begin
        response.data.sym[i] = sym_t'(ws_sym[slot][8*row+i]);
        response.data.rel[i] = rel_t'(ws_rel[slot][8*row+i]);
      end
      response.due = cycle + 1 + int'($urandom % latency_max_cycles);
      if (response.due <= response_last_due) begin
        response.due = response_last_due + 1;
      end
      response_last_due = response.due;
      responses.push_back(response);
    end
  endfunction

  // Frees: exactly once per pass, never before a read, and soon after the outcome
  function automatic void watch_free();
    int slot;
    if (free_valid) begin
      slot = int'(free_slot);
      frees_checked++;
      if (slot >= SLOT_COUNT || !slot_owned[slot] || slot_freed[slot]) begin
        fail($sformatf("free of slot %0d, which is not held or already freed", slot));
      end else begin
        slot_freed[slot] = 1'b1;
        for (int t = 0; t < N_MAX; t++) begin
          ws_sym[slot][t] = byte'($urandom);
          ws_rel[slot][t] = byte'($urandom % 16);
        end
        if (slot_retired[slot]) begin
          slot_owned[slot] = 1'b0;
        end
      end
    end
    for (int s = 0; s < SLOT_COUNT; s++) begin
      if (slot_owned[s] && slot_retired[s] && !slot_freed[s] &&
          cycle == slot_retire_cycle[s] + FREE_LAG) begin
        fail($sformatf("slot %0d not freed %0d cycles after its outcome", s, FREE_LAG));
      end
    end
  endfunction

  // Verdict takes: only for the front pass, once, after the verdict is offered. An ok verdict
  // drops the pass with no output and no free.
  function automatic void watch_verdict();
    if (!verdict_ready) begin
      return;
    end
    idle_cycles = 0;
    if (!verdict_valid || verdicts.size() == 0) begin
      fail("verdict taken while none is offered");
      return;
    end
    if (flight.size() == 0 || !flight[0].hdr_taken || !flight[0].hard || flight[0].verdict_taken ||
        flight[0].serial != verdicts[0].serial) begin
      fail($sformatf("verdict of tag %0d taken with no hard pass waiting for it at the front",
                     verdicts[0].tag));
      return;
    end
    void'(verdicts.pop_front());
    flight[0].verdict_taken = 1'b1;
    if (flight[0].abort_cycle >= 0) begin
      verdicts_aborted++;
    end
    if (verdict.ok) begin
      if (flight[0].data_seen != 0) begin
        fail($sformatf("%s: data out before the ok verdict", passes[flight[0].index].name));
      end
      verdicts_dropped++;
      retire_dropped();
    end else begin
      verdicts_failed++;
    end
  endfunction

  // Pass dropped for its hard result: release the tag and the slot, which is not freed here
  function automatic void retire_dropped();
    int slot;
    slot = flight[0].slot;
    slot_owned[slot] = 1'b0;
    slot_freed[slot] = 1'b0;
    slot_retired[slot] = 1'b0;
    if (flight[0].abort_cycle >= 0) begin
      abort_own[flight[0].tag] = 1'b0;
    end
    passes_checked++;
    void'(flight.pop_front());
  endfunction

  // Output beats against the front pass
  function automatic void watch_output();
    out_beat_t want;
    int index;
    if (out_pending && (!out_valid || out_beat != out_held)) begin
      fail("output beat dropped or changed before it was taken");
    end
    if (out_valid && !out_pending) begin
      out_offer_cycle = cycle;
      if (flight.size() != 0 && flight[0].first_out_cycle < 0) begin
        flight[0].first_out_cycle = cycle;
      end
    end
    out_pending = out_valid && !out_ready;
    out_held = out_beat;
    if (!(out_valid && out_ready)) begin
      return;
    end
    idle_cycles = 0;
    if (flight.size() == 0 || !flight[0].hdr_taken) begin
      fail($sformatf("output beat %h prior its pass header", out_beat));
      return;
    end
    index = flight[0].index;
    if (flight[0].hard && !flight[0].verdict_taken) begin
      fail($sformatf("%s: output beat %h before the hard verdict", passes[index].name, out_beat));
    end

    // Data beat: the symbols up to the next word store row boundary or the end of the data
    if (!out_beat.is_outcome) begin
      int want_count;
      int first;
      first = flight[0].data_seen;
      if (first >= passes[index].data.size()) begin
        fail($sformatf("%s: extra data beat %h", passes[index].name, out_beat));
        return;
      end
      want_count = WS_ROW_SYMS - first % WS_ROW_SYMS;
      if (want_count > passes[index].data.size() - first) begin
        want_count = passes[index].data.size() - first;
      end
      if (out_beat.tag != tag_t'(flight[0].tag) || int'(out_beat.count) != want_count) begin
        fail($sformatf(
             "%s: data beat at symbol %0d has tag %0d and count %0d, expected tag %0d and count %0d",
             passes[index].name,
             first,
             out_beat.tag,
             out_beat.count,
             flight[0].tag,
             want_count
             ));
        want_count = (int'(out_beat.count) < want_count) ? int'(out_beat.count) : want_count;
      end
      for (int i = 0; i < want_count; i++) begin
        sym_t got;
        got = out_beat.payload[i*SYM_W+:SYM_W];
        if (got != sym_t'(passes[index].data[first+i])) begin
          fail($sformatf(
               "%s: data symbol %0d is %h, expected %h",
               passes[index].name,
               first + i,
               got,
               passes[index].data[first+i]
               ));
        end
      end
      if (flight[0].abort_cycle >= 0 && out_offer_cycle > flight[0].abort_cycle + ABORT_LAG) begin
        fail($sformatf(
             "%s: data beat at symbol %0d offered %0d cycles after the abort",
             passes[index].name,
             first,
             out_offer_cycle - flight[0].abort_cycle
             ));
      end
      flight[0].data_seen += (want_count > 0) ? want_count : 1;
      flight[0].last_data_cycle = out_offer_cycle;
      data_checked++;
      return;
    end

    // Outcome beat
    want = expected_outcome(index, flight[0].tag);
    if (flight[0].abort_cycle >= 0) begin
      out_beat_t aborted;
      aborted = outcome_beat(flight[0].tag, RES_ABORTED, 0, 0, 0);
      if (out_beat == aborted) begin
        aborted_seen++;
        if (passes[index].result == int'(RES_FAILED_PARKED)) begin
          park_aborted_seen++;
        end
      end else if (out_beat == want && flight[0].data_seen == passes[index].data.size() &&
                   out_offer_cycle <= flight[0].abort_cycle + ABORT_LAG) begin
        count_result(index);
      end else begin
        fail($sformatf(
             "%s: outcome %h after an abort, expected %h", passes[index].name, out_beat, aborted));
      end
    end else begin
      if (out_beat != want) begin
        fail($sformatf("%s: outcome %h, expected %h", passes[index].name, out_beat, want));
      end
      if (flight[0].data_seen != passes[index].data.size()) begin
        fail($sformatf(
             "%s: outcome after %0d of %0d data symbols",
             passes[index].name,
             flight[0].data_seen,
             passes[index].data.size()
             ));
      end
      count_result(index);
    end
    retire_front();
  endfunction

  function automatic void count_result(int index);
    if (passes[index].base_cps > 0) begin
      resumes_checked++;
    end
    if (passes[index].result == int'(RES_CORRECTED_SOFT)) begin
      corrected_seen++;
    end else if (passes[index].result == int'(RES_FAILED_PARKED)) begin
      parked_seen++;
    end else begin
      failed_seen++;
    end
  endfunction

  // Outcome taken: release the tag and hand the slot to the free check
  function automatic void retire_front();
    int slot;
    slot = flight[0].slot;
    slot_retired[slot] = 1'b1;
    slot_retire_cycle[slot] = cycle;
    if (slot_freed[slot]) begin
      slot_owned[slot] = 1'b0;
    end
    if (flight[0].abort_cycle >= 0) begin
      abort_own[flight[0].tag] = 1'b0;
    end
    if (flight[0].measure) begin
      int latency;
      latency = flight[0].first_out_cycle - flight[0].end_offer_cycle;
      $display("tb_sel: [%s] %s end beat to first output %0d cycles", set_name,
               passes[flight[0].index].name, latency);

      // Time to the last data beat of a corrected word
      if (flight[0].last_data_cycle >= 0) begin
        int write_latency;
        write_latency = flight[0].last_data_cycle - flight[0].end_offer_cycle;
        $display("tb_sel: [%s] %s end beat to last data beat %0d cycles", set_name,
                 passes[flight[0].index].name, write_latency);
        if (passes[flight[0].index].op == int'(OP_RESUME)) begin
          if (write_latency > resume_write_latency_max) resume_write_latency_max = write_latency;
        end else if (set_name == "worst") begin
          if (write_latency > write_latency_max) write_latency_max = write_latency;
        end else if (write_latency > first_write_latency_max) begin
          first_write_latency_max = write_latency;
        end
        if (write_latency > WRITE_AIM) begin
          fail($sformatf(
               "%s: %0d cycles from the end beat to the last data beat, aim %0d",
               passes[flight[0].index].name,
               write_latency,
               WRITE_AIM
               ));
        end
      end

      // Keep the worst RS(255,223) words, other first passes and RESUMEs apart
      if (passes[flight[0].index].op == int'(OP_RESUME)) begin
        resume_latency_count++;
        if (latency > resume_latency_max) resume_latency_max = latency;
      end else if (set_name == "worst") begin
        latency_count++;
        if (latency > latency_max) latency_max = latency;
      end else begin
        first_latency_count++;
        if (latency > first_latency_max) first_latency_max = latency;
      end
      if (latency > LATENCY_AIM) begin
        fail($sformatf(
             "%s: %0d cycles from the end beat to the first output, aim %0d",
             passes[flight[0].index].name,
             latency,
             LATENCY_AIM
             ));
      end
    end
    outcomes_checked++;
    passes_checked++;
    void'(flight.pop_front());
  endfunction

  // Busy while a taken pass has no outcome yet
  function automatic void watch_busy();
    foreach (flight[i]) begin
      if (flight[i].hdr_taken && cycle >= flight[i].hdr_cycle + BUSY_LAG && !busy) begin
        fail($sformatf("%s: busy low with the pass in flight", passes[flight[i].index].name));
        return;
      end
    end
  endfunction

  // Slot for a new pass, never one held by a pass in flight
  function automatic int claim_slot(int index);
    int slot;
    do begin
      slot = int'($urandom % SLOT_COUNT);
    end while (slot_owned[slot]);
    slot_owned[slot] = 1'b1;
    slot_freed[slot] = 1'b0;
    slot_retired[slot] = 1'b0;
    slot_rows[slot] = passes[index].rows * (LANES / WS_ROW_SYMS);
    for (int t = 0; t < N_MAX; t++) begin
      if (t < passes[index].n) begin
        ws_sym[slot][t] = passes[index].word[t];
        ws_rel[slot][t] = passes[index].rel[t];
      end else begin
        ws_sym[slot][t] = byte'($urandom);
        ws_rel[slot][t] = byte'($urandom % 16);
      end
    end
    return slot;
  endfunction

  // Offer one beat after a random gap and wait until it is taken
  task automatic wait_taken(ref int count, input int prior);
    while (count == prior) begin
      @(negedge clk);
      if (abandon()) return;
    end
  endtask

  // Reset trial cut short
  function automatic bit abandon();
    return abandon_cycle >= 0 && cycle >= abandon_cycle;
  endfunction

  task automatic gap();
    while (chance(
        gap_pct
    ) && !abandon()) begin
      @(negedge clk);
    end
  endtask

  function automatic logic [NOISE_W-1:0] noise();
    logic [NOISE_W-1:0] bits;
    for (int i = 0; i < NOISE_W / 32; i++) begin
      bits[i*32+:32] = $urandom;
    end
    return bits;
  endfunction

  task automatic send_hdr(gmd_hdr_t value);
    int prior;
    gap();
    prior = hdr_taken_count;
    hdr = value;
    hdr_valid = 1'b1;
    wait_taken(hdr_taken_count, prior);
    hdr_valid = 1'b0;
    hdr = gmd_hdr_t'(noise() [$bits(gmd_hdr_t)-1:0]);
  endtask

  task automatic send_tail(gmd_tail_cp_t value);
    int prior;
    gap();
    prior = tail_taken_count;
    tail_beat = value;
    tail_valid = 1'b1;
    wait_taken(tail_taken_count, prior);
    tail_valid = 1'b0;
    tail_beat  = gmd_tail_cp_t'(noise() [$bits(gmd_tail_cp_t)-1:0]);
  endtask

  task automatic send_body(gmd_body_cp_t value);
    int prior;
    gap();
    prior = body_taken_count;
    body_beat = value;
    body_valid = 1'b1;
    wait_taken(body_taken_count, prior);
    body_valid = 1'b0;
    body_beat  = gmd_body_cp_t'(noise() [$bits(gmd_body_cp_t)-1:0]);
  endtask

  function automatic gmd_start_t garbage_start();
    return gmd_start_t'(noise() [$bits(gmd_start_t)-1:0]);
  endfunction

  function automatic void raise_abort(int tag);
    if (flight.size() != 0 && flight[$].abort_cycle < 0) begin
      flight[$].abort_cycle = cycle;
      flight[$].tag_abort_cycle = cycle;
    end
    abort_own[tag] = 1'b1;
  endfunction

  // Drive one pass, aborting or cutting it as the kind asks
  task automatic drive_pass(int index, run_kind_e kind, bit measure);
    flight_s entry;
    int beats;
    int abort_at;
    int cut_at;
    int prior;
    bit cut;
    beats = passes[index].checkpoints +
        passes[index].rows * (passes[index].checkpoints - passes[index].base_cps);
    abort_at = -1;
    cut_at = beats + 1;
    if (kind == RUN_ABORT_IN_INPUT || kind == RUN_ABORT_IN_INPUT_CUT) begin
      abort_at = int'($urandom % beats);
    end
    if (kind == RUN_ABORT_IN_INPUT_CUT) begin
      cut_at = abort_at + int'($urandom % 3);
    end else if (kind == RUN_END_ABORTED) begin
      cut_at = int'($urandom % (beats + 1));
    end

    entry.index = index;
    entry.serial = serial_next++;
    entry.tag = tag_base + (passes[index].tag % TAG_HALF);
    entry.slot = claim_slot(index);
    entry.hdr_taken = 1'b0;
    entry.hdr_cycle = 0;
    entry.data_seen = 0;
    entry.abort_cycle = -1;
    entry.tag_abort_cycle = -1;
    entry.end_offer_cycle = -1;
    entry.first_out_cycle = -1;
    entry.last_data_cycle = -1;
    entry.measure = measure;
    entry.hard = passes[index].op == int'(OP_RESUME) && passes[index].policy != int'(POLICY_SOFT_ALWAYS);
    entry.verdict_taken = 1'b0;
    flight.push_back(entry);

    // Verdict of a RESUME pass: measured passes fail the hard decision with the verdict in place
    if (entry.hard) begin
      verdict_s posted;
      posted.serial = entry.serial;
      posted.tag = entry.tag;
      posted.ok = !measure && !verdict_measure && chance(verdict_ok_pct);
      posted.after_end = !measure && !verdict_measure && chance(VERDICT_LATE_PCT);
      posted.delay = int'($urandom % (chance(20) ? 600 : 40));
      if (posted.after_end) begin
        verdicts_late++;
      end
      verdicts.push_back(posted);
    end
    if (kind == RUN_ABORT_AT_HEADER) begin
      raise_abort(entry.tag);
    end

    // Header and the starting row behind it
    start_row = passes[index].start;
    send_hdr(hdr_of(index, entry.tag, entry.slot));
    if (abandon()) return;

    // Checkpoints, cut short when asked
    cut = 1'b0;
    for (int b = 0; b < beats; b++) begin
      if (b == abort_at) begin
        raise_abort(entry.tag);
      end
      if (b >= cut_at) begin
        cut = 1'b1;
        break;
      end
      if (b < passes[index].checkpoints) begin
        send_tail(passes[index].tail_beats[b]);
      end else begin
        send_body(passes[index].body_beats[b-passes[index].checkpoints]);
      end
      if (abandon()) return;
    end

    // End beat, then garbage on the starting row
    gap();
    prior = end_taken_count;
    end_beat.aborted = cut || kind == RUN_END_ABORTED;
    end_beat.steps = step_count_t'(passes[index].steps);
    end_beat.checkpoints = cp_count_t'(passes[index].checkpoints);
    end_valid = 1'b1;
    flight[$].end_offer_cycle = cycle;
    wait_taken(end_taken_count, prior);
    end_valid = 1'b0;
    end_beat  = gmd_end_t'($urandom);
    start_row = garbage_start();
  endtask

  // Abort during the write-out once some data beats are out
  task automatic abort_in_output(int index);
    int serial;
    int after;
    serial = serial_next;
    drive_pass(index, RUN_PLAIN, 1'b0);
    after = int'($urandom % (passes[index].data.size() + 1));
    while (flight.size() != 0 && flight[0].serial == serial && flight[0].data_seen < after) begin
      @(negedge clk);
    end
    if (flight.size() != 0 && flight[0].serial == serial) begin
      flight[0].abort_cycle = cycle;
      flight[0].tag_abort_cycle = cycle;
      abort_own[flight[0].tag] = 1'b1;
      $display("tb_sel: [%s] %s aborted after %0d of %0d data symbols", set_name,
               passes[index].name, flight[0].data_seen, passes[index].data.size());
    end
  endtask

  // Wait until every pass has its outcome and every slot is freed
  task automatic drain();
    int waited;
    waited = 0;
    while (flight.size() != 0 || slots_held() != 0 || responses.size() != 0 || verdicts.size() != 0) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [%s] %0d passes and %0d slots still held", set_name, flight.size(),
               slots_held());
      end
    end
    repeat (BUSY_LAG + 2) @(negedge clk);
    if (busy) begin
      fail("busy with no pass in flight");
    end
  endtask

  function automatic int slots_held();
    int count;
    count = 0;
    foreach (slot_owned[s]) count += int'(slot_owned[s]);
    return count;
  endfunction

  task automatic apply_reset();
    reset_edges = 0;
    rst_n = 1'b0;
    hdr_valid = 1'b0;
    tail_valid = 1'b0;
    body_valid = 1'b0;
    end_valid = 1'b0;
    abort_own = '0;
    abandon_cycle = -1;
    flight.delete();
    responses.delete();
    verdicts.delete();
    response_last_due = 0;
    out_pending = 1'b0;
    rd_pending = 1'b0;
    foreach (slot_owned[s]) begin
      slot_owned[s]   = 1'b0;
      slot_freed[s]   = 1'b0;
      slot_retired[s] = 1'b0;
    end
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic shape(int gaps, int rd_pct, int latency, int out_pct, int noise_rate);
    gap_pct = gaps;
    rd_ready_pct = rd_pct;
    latency_max_cycles = latency;
    out_ready_pct = out_pct;
    noise_pct = noise_rate;
  endtask

  // Run a set back to back under random traffic
  task automatic run_set(string name, bit measure);
    int start_passes;
    set_name = name;
    load_set(name);
    start_passes = passes_checked;
    tag_base = (tag_base == 0) ? TAG_HALF : 0;
    foreach (passes[i]) begin
      if (measure) begin
        shape(0, 100, 1, 100, 0);
        drive_pass(i, RUN_PLAIN, 1'b1);
        drain();
      end else begin
        shape(int'($urandom % 50), 30 + int'($urandom % 71), 1 + int'($urandom % (chance(20
              ) ? 24 : 6)), 20 + int'($urandom % 81), 2);
        drive_pass(i, RUN_PLAIN, 1'b0);
      end
      if (i % 50 == 49) begin
        $display("tb_sel: [%s] %0d of %0d passes driven", name, i + 1, passes.size());
      end
    end
    drain();
    $display("tb_sel: [%s] %0d passes checked", name, passes_checked - start_passes);
  endtask

  // Aborts of every kind, each pass alone, of any pass or of those that would park
  task automatic run_aborts(string name, int trials, bit parked_only);
    set_name = {"abort ", name};
    load_set(name);
    shape(20, 70, 3, 70, 2);
    for (int trial = 0; trial < trials; trial++) begin
      int index;
      run_kind_e kind;
      index = int'($urandom % passes.size());
      while (parked_only && passes[index].result != int'(RES_FAILED_PARKED)) begin
        index = int'($urandom % passes.size());
      end
      case (trial % 5)
        0: kind = RUN_ABORT_AT_HEADER;
        1: kind = RUN_ABORT_IN_INPUT;
        2: kind = RUN_ABORT_IN_INPUT_CUT;
        3: kind = RUN_END_ABORTED;
        default: kind = RUN_ABORT_IN_OUTPUT;
      endcase
      if (kind == RUN_ABORT_IN_OUTPUT) begin
        while (passes[index].result != int'(RES_CORRECTED_SOFT)) begin
          index = int'($urandom % passes.size());
        end
        abort_in_output(index);
      end else begin
        $display("tb_sel: [abort] %s as %s", passes[index].name, kind.name());
        drive_pass(index, kind, 1'b0);
      end
      drain();
      abort_own = '0;
    end
    $display("tb_sel: [abort %s] %0d aborted passes, %0d ABORTED outcomes so far", name, trials,
             aborted_seen);
  endtask

  // Reset in the middle of a pass, then a checked pass at once
  task automatic run_resets();
    set_name = "reset";
    load_set("special");
    shape(10, 80, 2, 80, 0);
    for (int trial = 0; trial < 8; trial++) begin
      int index;
      int delay;
      index = int'($urandom % passes.size());
      delay = 1 + int'($urandom % 400);
      $display("tb_sel: [reset] %s reset after %0d cycles", passes[index].name, delay);
      abandon_cycle = cycle + delay;
      drive_pass(index, RUN_PLAIN, 1'b0);
      while (!abandon()) @(negedge clk);
      apply_reset();
      drive_pass(int'($urandom % passes.size()), RUN_PLAIN, 1'b0);
      drain();
    end
  endtask

  initial begin
    vec_dir = vector_folder();
    if (!$value$plusargs("MAX_MISMATCHES=%d", mismatches_max)) begin
      mismatches_max = 10;
    end
    cycle = 0;
    idle_cycles = 0;
    mismatches = 0;
    serial_next = 0;
    tag_base = TAG_HALF;
    abandon_cycle = -1;
    abort_noise = '0;
    abort_own = '0;
    passes_checked = 0;
    data_checked = 0;
    outcomes_checked = 0;
    corrected_seen = 0;
    failed_seen = 0;
    parked_seen = 0;
    aborted_seen = 0;
    park_aborted_seen = 0;
    reads_checked = 0;
    frees_checked = 0;
    latency_max = 0;
    latency_count = 0;
    first_latency_max = 0;
    first_latency_count = 0;
    resume_latency_max = 0;
    resume_latency_count = 0;
    write_latency_max = 0;
    first_write_latency_max = 0;
    resume_write_latency_max = 0;
    resumes_checked = 0;
    verdicts_failed = 0;
    verdicts_dropped = 0;
    verdicts_late = 0;
    verdicts_aborted = 0;
    verdict_measure = 1'b0;
    verdict_ok_pct = 35;
    hdr_taken_count = 0;
    tail_taken_count = 0;
    body_taken_count = 0;
    end_taken_count = 0;
    hdr = '0;
    tail_beat = '0;
    body_beat = '0;
    end_beat = '0;
    start_row = garbage_start();
    set_name = "setup";
    shape(0, 100, 1, 100, 0);
    apply_reset();

    run_set("worst", 1'b1);
    run_set("special", 1'b0);
    run_set("random", 1'b0);
    run_set("park", 1'b0);

    // Context chains, each pass alone for the figures, then back to back
    run_set("chain", 1'b1);
    run_set("chain", 1'b0);
    run_aborts("special", 30, 1'b0);
    run_aborts("park", 8, 1'b1);

    // Aborted passes that park, RESUMEs among them, with no output abort
    run_aborts("chain", 4, 1'b1);

    // RESUME chains again with most hard verdicts ok, and aborted at every point
    verdict_ok_pct = 70;
    run_set("chain", 1'b0);
    run_aborts("chain", 20, 1'b0);
    verdict_ok_pct = 35;
    run_resets();
    run_set("worst", 1'b0);

    // Run the spoiled words last, so that a failure there leaves every other set checked
    run_set("tamper", 1'b0);

    $display(
        "tb_sel: %0d passes, %0d data beats, %0d outcomes (%0d corrected, %0d failed, %0d parked, %0d aborted, %0d of them parking jobs)",
        passes_checked, data_checked, outcomes_checked, corrected_seen, failed_seen, parked_seen,
        aborted_seen, park_aborted_seen);
    $display("tb_sel: %0d word store reads, %0d frees", reads_checked, frees_checked);
    $display(
        "tb_sel: worst RS(255,223) end beat to first output %0d cycles over %0d passes, aim %0d",
        latency_max, latency_count, LATENCY_AIM);
    $display("tb_sel: other first passes end beat to first output %0d cycles over %0d passes",
             first_latency_max, first_latency_count);
    $display("tb_sel: RESUME end beat to first output %0d cycles over %0d passes",
             resume_latency_max, resume_latency_count);
    $display("tb_sel: worst RS(255,223) end beat to last data beat %0d cycles, aim %0d",
             write_latency_max, WRITE_AIM);
    $display("tb_sel: other first passes end beat to last data beat %0d cycles",
             first_write_latency_max);
    $display("tb_sel: RESUME end beat to last data beat %0d cycles", resume_write_latency_max);
    $display("tb_sel: %0d RESUME outcomes with old candidates from the context", resumes_checked);
    $display(
        "tb_sel: hard verdicts taken: %0d failed, %0d ok and dropped, %0d of aborted passes, %0d posted after the end beat",
        verdicts_failed, verdicts_dropped, verdicts_aborted, verdicts_late);
    if (mismatches != 0 || corrected_seen == 0 || failed_seen == 0 || parked_seen == 0 ||
        aborted_seen == 0 || park_aborted_seen == 0 || latency_count == 0 ||
        resume_latency_count == 0 || resumes_checked == 0 || verdicts_failed == 0 ||
        verdicts_dropped == 0 || verdicts_aborted == 0 || verdicts_late == 0) begin
      $fatal(1, "FAIL: %0d mismatches", mismatches);
    end
    $display("PASS: tb_sel");
    $finish;
  end

  // Arm on a failed syndrome check, fire when the next candidate goes to the check
  logic retry_armed_r;

  always_ff @(posedge clk) begin
    if (!rst_n || u_dut.take_hdr) begin
      retry_armed_r <= 1'b0;
    end else if (u_dut.state_r == u_dut.ST_FIX && u_dut.fix_done && !u_dut.fix_pass) begin
      retry_armed_r <= 1'b1;
    end
  end

  cov_soft_retry :
  cover property (@(posedge clk) disable iff (!rst_n) retry_armed_r && u_dut.fix_start);

endmodule
