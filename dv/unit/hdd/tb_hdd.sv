// Hard-path unit testbench

// Two engines on the RTL. A netlist has the ports of the engine count it was built with.
module tb_hdd #(
`ifdef BTH_GATE_LEVEL
    parameter int ENGINES = int'(bth_pkg::SOFT_ENGINES)
`else
    parameter int ENGINES = 2
`endif
);
  import bth_pkg::*;

  localparam int RESET_CYCLES = int'(RESET_CYCLES_MIN) + 2;
  localparam int WATCHDOG_CYCLES = 40000;
  localparam int SLOT_COUNT = int'(STREAM_SLOTS);
  localparam int STORE_SLOTS = int'(WS_SLOTS);
  localparam int SWEEP_FIRST = 28;
  localparam int SWEEP_LAST = 47;
  localparam real STREAM_RATE_MIN = 0.95;
  localparam int PAIRED_TAGS = 12;
  localparam int DRAIN_CYCLES = 1000;
  `include "build_size.svh"

  // Fields that DECODE words and RESUME records share, and the outcome they must give
  typedef struct {
    string name;
    int tag;
    int n;
    int ext;
    int check;
    int first_root;
    chk_mask_t held;
    int thresh;
    int abort;
    int policy;
    int park;
    int ctx;
    byte unsigned synd[$];
    int result;
    int errors;
    int erasures;
    byte unsigned data[$];
  } job_s;

  typedef struct {
    job_s job;
    bit handed;
    byte unsigned sent_sym[$];
    byte unsigned sent_rel[$];
    bit sent_err[$];
    byte unsigned full_sym[$];
    byte unsigned full_rel[$];
    int hdr_cycle;
  } word_s;

  typedef struct {
    int due;
    int slot;
    int row;
    bit hard;
  } read_s;

  // RESUME record and what must come of it
  typedef struct {
    job_s job;
    byte unsigned slot_sym[$];
    byte unsigned slot_rel[$];
    int count;
    int ext_erased;
    byte unsigned locator[$];
    bit sent;
    int engine;
    bit offered;
    int sent_cycle;
    bit verdict_taken;
    bit outcome_seen;
    int data_seen;
  } resume_s;

  // Ports of the pair
  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  in_beat_t in_beat;
  logic alloc_valid;
  logic alloc_ready;
  ws_slot_t alloc_slot;
  logic wr_valid;
  logic wr_ready;
  ws_wr_t wr;
  logic rec_valid;
  logic rec_ready;
  synd_rec_t rec;
  logic syn_res_valid;
  soft_req_t syn_res;
  logic [NUM_CTX-1:0] syn_res_err;
  logic rd_valid;
  logic rd_ready;
  ws_rd_req_t rd;
  logic rsp_valid;
  ws_row_data_t rsp_data;
  logic free_valid;
  ws_slot_t free_slot;
  logic payload_write;
  logic payload_free;
  soft_req_t payload;
  logic soft_valid;
  logic soft_ready;
  ws_slot_t soft_slot;
  logic out_valid;
  logic out_ready;
  out_beat_t out_beat;
  logic [NUM_TAGS-1:0] abort_tags;
  logic [ENGINES-1:0] hard_valid;
  logic [ENGINES-1:0] hard_ready;
  resume_hard_t [ENGINES-1:0] hard_req;
  logic hard_rd_valid;
  logic hard_rd_ready;
  ws_rd_req_t hard_rd;
  logic hard_rsp_valid;
  logic [ENGINES-1:0] verdict_valid;
  logic [ENGINES-1:0] verdict_ready;
  hard_verdict_t [ENGINES-1:0] verdict;
  logic syn_busy;
  logic hdd_busy;

  // Set being run and its progress
  word_s words[$];
  string set_name;
  string vec_dir;
  int running;
  int send_index;
  int beat_index;
  int expect_index;
  int soft_index;
  int checked_soft;
  int payload_writes;
  int payload_held;
  int data_seen;
  int cycle;
  int mismatches;
  int mismatches_max = 10;
  int checked_words;
  int checked_symbols;
  int first_hdr_cycle;
  int last_beat_cycle;
  int stall_cycles;
  int park_headers;
  int park_headers_unoffered;

  // Traffic knobs, percentages of cycles
  int gap_pct;
  int alloc_pct;
  int wr_pct;
  int rd_pct;
  int out_pct;
  int soft_pct;
  int free_pct;
  int latency_min;
  int latency_max;

  // Word store model, stream slots first, then one slot per context
  bit slot_used[STORE_SLOTS];
  soft_req_t stored[STORE_SLOTS];
  bit stored_valid[STORE_SLOTS];
  bit slot_release[STORE_SLOTS];
  bit slot_done[STORE_SLOTS];
  int slot_word[STORE_SLOTS];
  int slot_written[STORE_SLOTS];
  byte unsigned slot_sym[STORE_SLOTS][N_MAX];
  byte unsigned slot_rel[STORE_SLOTS][N_MAX];
  read_s reads[$];
  int last_due;

  // RESUME records sent beside the DECODE stream
  resume_s resumes[$];
  bit resume_mode;
  int resume_next[ENGINES];
  int resume_taken[ENGINES];
  int passed[ENGINES];
  int contended_takes;
  int resume_finished;
  int checked_resumes;
  int checked_verdicts;
  int engine_verdicts[ENGINES];
`ifndef BTH_GATE_LEVEL
  int checked_records;
  int record_cycles_max;
`else
  bit out_left[STORE_SLOTS];
`endif
  int resume_hard_done;

  bth_syn u_syn (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_in_valid   (in_valid),
      .o_in_ready   (in_ready),
      .i_in         (in_beat),
      .o_alloc_valid(alloc_valid),
      .i_alloc_ready(alloc_ready),
      .i_alloc_slot (alloc_slot),
      .o_wr_valid   (wr_valid),
      .i_wr_ready   (wr_ready),
      .o_wr         (wr),
      .o_rec_valid  (rec_valid),
      .i_rec_ready  (rec_ready),
      .o_rec        (rec),
      .o_res_valid  (syn_res_valid),
      .i_res_ready  (1'b1),
      .o_res        (syn_res),
      .o_res_err    (syn_res_err),
      .i_abort_tags (abort_tags),
      .o_busy       (syn_busy)
  );

  // The vectors hold no RESUME, so bth_syn never offers one
  always @(posedge clk) begin
    if (rst_n && syn_res_valid) begin
      $fatal(1, "FAIL: RESUME request %h with errors %h and no RESUME sent", syn_res, syn_res_err);
    end
  end

  bth_hdd #(
      .ENGINES(ENGINES)
  ) u_hdd (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_rec_valid        (rec_valid),
      .o_rec_ready        (rec_ready),
      .i_rec              (rec),
      .i_hard_valid       (hard_valid),
      .o_hard_ready       (hard_ready),
      .i_hard             (hard_req),
      .o_hard_rd_valid    (hard_rd_valid),
      .i_hard_rd_ready    (hard_rd_ready),
      .o_hard_rd          (hard_rd),
      .i_hard_rd_rsp_valid(hard_rsp_valid),
      .o_rd_valid         (rd_valid),
      .i_rd_ready         (rd_ready),
      .o_rd               (rd),
      .i_rd_rsp_valid     (rsp_valid),
      .i_rd_rsp_data      (rsp_data),
      .o_free_valid       (free_valid),
      .o_free_slot        (free_slot),
      .o_payload_write    (payload_write),
      .i_payload_free     (payload_free),
      .o_payload          (payload),
      .o_soft_valid       (soft_valid),
      .i_soft_ready       (soft_ready),
      .o_soft_slot        (soft_slot),
      .o_out_valid        (out_valid),
      .i_out_ready        (out_ready),
      .o_out              (out_beat),
      .o_verdict_valid    (verdict_valid),
      .i_verdict_ready    (verdict_ready),
      .o_verdict          (verdict),
      .i_abort_tags       (abort_tags),
      .o_busy             (hdd_busy)
  );

  `include "set_check.svh"

  // Read the job fields at the start of a record
  function automatic void read_job(int fd, string what, output job_s job);
    longint unsigned held;
    job.synd.delete();
    job.data.delete();
    if ($fscanf(
            fd,
            "%s %d %d %d %d %d %h %d %d %d %d %d",
            job.name,
            job.tag,
            job.n,
            job.ext,
            job.check,
            job.first_root,
            held,
            job.thresh,
            job.abort,
            job.policy,
            job.park,
            job.ctx
        ) != 12) begin
      $fatal(1, "FAIL: bad job fields in %s", what);
    end

    // Refuse vectors of another build size rather than cut them down
    if (job.check > int'(CHK_MAX) || (held >> CHK_MAX) != 0) begin
      $fatal(1, "FAIL: %s has d-1 %0d and held positions %0h, beyond the %0d check symbols of this build",
             what, job.check, held, CHK_MAX);
    end
    job.held = chk_mask_t'(held);
  endfunction

  function automatic void read_keyword(int fd, string keyword, string what);
    string token;
    if ($fscanf(fd, "%s", token) != 1 || token != keyword) begin
      $fatal(1, "FAIL: no %s line in %s", keyword, what);
    end
  endfunction

  function automatic void read_bytes(int fd, int count, string what, output byte unsigned list[$]);
    logic [7:0] value;
    list.delete();
    for (int i = 0; i < count; i++) begin
      if ($fscanf(fd, "%h", value) != 1) begin
        $fatal(1, "FAIL: short %s", what);
      end
      list.push_back(value);
    end
  endfunction

  // Read the rest of an expect line and the data symbols after it
  function automatic void read_outcome(int fd, string what, inout job_s job);
    int count;
    if ($fscanf(fd, "%h %d %d %d", job.result, job.errors, job.erasures, count) != 4) begin
      $fatal(1, "FAIL: bad expect line in %s", what);
    end
    read_bytes(fd, count, {"data list in ", what}, job.data);
  endfunction

  // Read one vector file
  task automatic load_set(string name);
    int fd;
    int count;
    logic [7:0] value;
    logic [7:0] rel_value;
    int err_value;
    string token;
    string what;
    word_s word;
    words.delete();
    set_name = name;
    fd = open_vectors(vec_dir, name);
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token != "word") begin
        $fatal(1, "FAIL: bad vector line starting with %s", token);
      end
      what = $sformatf("word %0d of %s", words.size(), name);
      word.sent_sym.delete();
      word.sent_rel.delete();
      word.sent_err.delete();
      word.full_sym.delete();
      word.full_rel.delete();
      word.hdr_cycle = -1;
      read_job(fd, what, word.job);
      if ($fscanf(fd, "%d", count) != 1) begin
        $fatal(1, "FAIL: no symbol count in %s", what);
      end
      for (int i = 0; i < count; i++) begin
        if ($fscanf(fd, "%h %h %d", value, rel_value, err_value) != 3) begin
          $fatal(1, "FAIL: short symbol list in %s", what);
        end
        word.sent_sym.push_back(value);
        word.sent_rel.push_back(rel_value);
        word.sent_err.push_back(err_value != 0);
      end
      void'($fscanf(fd, "%s", token));
      word.handed = token == "soft";
      if (word.handed) begin
        word.job.result   = -1;
        word.job.errors   = 0;
        word.job.erasures = 0;
        read_bytes(fd, word.job.check, {"syndrome list in ", what}, word.job.synd);
      end else begin
        if (token != "expect") begin
          $fatal(1, "FAIL: bad expect line in %s", what);
        end
        read_outcome(fd, what, word.job);
      end

      // Expand to every position, held-back ones as zero
      begin
        int sent;
        sent = 0;
        for (int t = 0; t < word.job.n; t++) begin
          if (t >= word.job.n - word.job.check &&
              word.job.held[t-(word.job.n-word.job.check)]) begin
            word.full_sym.push_back(8'h00);
            word.full_rel.push_back(8'h00);
          end else begin
            word.full_sym.push_back(word.sent_sym[sent]);
            word.full_rel.push_back(word.sent_rel[sent]);
            sent++;
          end
        end
        if (sent != word.sent_sym.size()) begin
          $fatal(1, "FAIL: %s sends %0d symbols, expected %0d", what, word.sent_sym.size(), sent);
        end
      end
      words.push_back(word);
    end
    $fclose(fd);
    $display("tb_hdd: loaded %0d words of set %s", words.size(), name);
  endtask

  // Read one file of RESUME records
  task automatic load_resumes(string name);
    int fd;
    logic [7:0] value;
    logic [7:0] rel_value;
    string token;
    string what;
    resume_s word;
    resumes.delete();
    fd = open_vectors(vec_dir, name);
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token != "resume") begin
        $fatal(1, "FAIL: bad RESUME line starting with %s", token);
      end
      what = $sformatf("RESUME %0d of %s", resumes.size(), name);
      word.slot_sym.delete();
      word.slot_rel.delete();
      word.sent = 1'b0;
      word.offered = 1'b0;
      word.verdict_taken = 1'b0;
      word.outcome_seen = 1'b0;
      word.data_seen = 0;
      read_job(fd, what, word.job);
      for (int t = 0; t < word.job.n; t++) begin
        if ($fscanf(fd, "%h %h", value, rel_value) != 2) begin
          $fatal(1, "FAIL: short slot in %s", what);
        end
        word.slot_sym.push_back(value);
        word.slot_rel.push_back(rel_value);
      end
      read_keyword(fd, "synd", what);
      read_bytes(fd, word.job.check, {"syndrome list in ", what}, word.job.synd);
      read_keyword(fd, "record", what);
      if ($fscanf(fd, "%d %d", word.count, word.ext_erased) != 2) begin
        $fatal(1, "FAIL: bad record line in %s", what);
      end
      read_bytes(fd, int'(CHK_MAX) + 1, {"locator in ", what}, word.locator);
      read_keyword(fd, "expect", what);
      read_outcome(fd, what, word.job);
      word.engine = word.job.ctx % ENGINES;
      resumes.push_back(word);
    end
    $fclose(fd);
    $display("tb_hdd: loaded %0d RESUME records of set %s", resumes.size(), name);
  endtask

  // Build a job header from the fields that DECODE and RESUME records share
  function automatic job_hdr_t job_hdr(op_e op, job_s job);
    job_hdr_t hdr;
    hdr = '0;
    hdr.tag = tag_t'(job.tag);
    hdr.op = op;
    hdr.profile.n = len_t'(job.n);
    hdr.profile.ext = job.ext[0];
    hdr.profile.check = chk_t'(job.check);
    hdr.profile.first_root = sym_t'(job.first_root);
    hdr.profile.punct = job.held;
    hdr.profile.policy = policy_e'(job.policy);
    hdr.profile.erase_thresh = rel_t'(job.thresh);
    hdr.park = job.park[0];
    hdr.ctx = ctx_t'(job.ctx);
    return hdr;
  endfunction

  function automatic in_beat_t make_beat(int index, int beat);
    in_sym_t data;
    data.sym = words[index].sent_sym[beat];
    data.rel = rel_t'(words[index].sent_rel[beat]);
    data.err = words[index].sent_err[beat];
    return in_data_beat(data, beat == words[index].sent_sym.size() - 1);
  endfunction

  // Input driver
  task automatic drive_input();
    if (in_valid && in_ready) begin
      if (beat_index < 0) begin
        words[send_index].hdr_cycle = cycle;
        if (first_hdr_cycle < 0) begin
          first_hdr_cycle = cycle;
        end
        if (words[send_index].job.abort == 1) begin
          abort_tags[words[send_index].job.tag] <= 1'b1;
        end
        beat_index = 0;
      end else begin
        beat_index++;
        last_beat_cycle = cycle;
        if (beat_index == words[send_index].sent_sym.size()) begin
          send_index++;
          beat_index = -1;
        end
      end
    end
    if (in_valid && !in_ready) begin
      stall_cycles++;
    end
    if (in_valid && !in_ready) begin
      return;
    end
    if (running == 0 || send_index >= words.size() || chance(gap_pct)) begin
      in_valid <= 1'b0;
      in_beat  <= '0;
    end else begin
      in_valid <= 1'b1;
      in_beat <= (beat_index < 0) ? in_hdr_beat(
          job_hdr(OP_DECODE, words[send_index].job)
      ) : make_beat(
          send_index, beat_index
      );
    end
  endtask

  // Take a slot for the word whose header is accepted, with stale contents
  function automatic void open_slot(int slot);
    if (slot_used[slot]) begin
      fail($sformatf("slot %0d taken while still held", slot));
    end
    slot_used[slot] = 1'b1;
    slot_done[slot] = 1'b0;
    slot_word[slot] = send_index;
    slot_written[slot] = 0;
    stored_valid[slot] = 1'b0;
    for (int t = 0; t < int'(N_MAX); t++) begin
      slot_sym[slot][t] = 8'($urandom);
      slot_rel[slot][t] = 8'($urandom % 16);
    end
  endfunction

  // Word store: slots, symbol writes, row reads and frees
  task automatic model_store();
    int free_count;
    int pick;
    bit park_offered;

    // A DECODE with PARK never asks for a stream slot and uses its context's slot
    park_offered = in_valid && in_beat.is_hdr && beat_hdr(in_beat.payload).park;
    if (alloc_valid && park_offered) begin
      fail($sformatf(
           "%s (word %0d): stream slot requested for a word with PARK",
           words[send_index].job.name,
           send_index
           ));
    end
    if (alloc_valid && alloc_ready) begin
      open_slot(int'(alloc_slot));
    end
    if (park_offered && in_ready) begin
      open_slot(SLOT_COUNT + words[send_index].job.ctx);
      park_headers++;
      if (!alloc_ready) begin
        park_headers_unoffered++;
      end
    end

    if (wr_valid && wr_ready) begin
      int slot;
      int pos;
      slot = int'(wr.slot);
      pos  = int'(wr.pos);
      if (slot >= STORE_SLOTS || !slot_used[slot] || slot_done[slot]) begin
        fail($sformatf("write to slot %0d that is not being filled", slot));
      end else begin
        int index;
        index = slot_word[slot];
        if (pos != slot_written[slot]) begin
          fail($sformatf("write to position %0d, expected %0d", pos, slot_written[slot]));
        end else if (wr.sym != words[index].full_sym[pos] ||
                     8'(wr.rel) != words[index].full_rel[pos]) begin
          fail($sformatf(
               "write of %s position %0d is %02x/%0d, expected %02x/%0d",
               words[index].job.name,
               pos,
               wr.sym,
               wr.rel,
               words[index].full_sym[pos],
               words[index].full_rel[pos]
               ));
        end
        if (wr.last != (pos == words[index].job.n - 1)) begin
          fail($sformatf("last flag wrong at position %0d", pos));
        end
        if (wr.partial || wr.row_last != (wr.last || pos % 8 == 7)) begin
          fail($sformatf("row flags wrong at position %0d", pos));
        end
        slot_sym[slot][pos] = wr.sym;
        slot_rel[slot][pos] = 8'(wr.rel);
        slot_written[slot]++;
        if (wr.last) begin
          slot_done[slot] = 1'b1;
        end
      end
    end

    for (int reader = 0; reader < 2; reader++) begin
      if (reader == 0 ? (rd_valid && rd_ready) : (hard_rd_valid && hard_rd_ready)) begin
        read_s request;
        request.hard = reader == 1;
        request.slot = request.hard ? int'(hard_rd.slot) : int'(rd.slot);
        request.row  = request.hard ? int'(hard_rd.row) : int'(rd.row);
        request.due  = cycle + latency_min + int'($urandom % (latency_max - latency_min + 1));
        if (request.due <= last_due) begin
          request.due = last_due + 1;
        end
        last_due = request.due;
        if (request.slot >= STORE_SLOTS || !slot_used[request.slot] || !slot_done[request.slot]) begin
          fail($sformatf("read of slot %0d before its word is stored", request.slot));
        end
        if (request.hard && request.slot < SLOT_COUNT) begin
          fail($sformatf("RESUME read of stream slot %0d", request.slot));
        end
        reads.push_back(request);
      end
    end

    if (reads.size() != 0 && reads[0].due <= cycle) begin
      ws_row_data_t row;
      for (int i = 0; i < int'(WS_ROW_SYMS); i++) begin
        row.sym[i] = slot_sym[reads[0].slot][reads[0].row*WS_ROW_SYMS+i];
        row.rel[i] = rel_t'(slot_rel[reads[0].slot][reads[0].row*WS_ROW_SYMS+i]);
      end
      rsp_valid <= !reads[0].hard;
      hard_rsp_valid <= reads[0].hard;
      rsp_data <= row;
      void'(reads.pop_front());
    end else begin
      rsp_valid <= 1'b0;
      hard_rsp_valid <= 1'b0;
      rsp_data <= '0;
    end

    // A failed RESUME keeps its slot, which the bench takes back once its rows have drained
    for (int s = SLOT_COUNT; s < STORE_SLOTS; s++) begin
      bit reading;
`ifndef BTH_GATE_LEVEL
      reading = (u_hdd.u_out.state_r == u_hdd.u_out.WR_DRAIN) && (int'(u_hdd.u_out.cur_r.slot) == s);
`else
      // The output stage's state is inside the netlist, so the slot counts as read until the
      // stage reads another slot or bth_hdd is idle. The stage may pause for a few cycles
      // between the data rows of a failed RESUME, so an empty read queue alone is not enough.
      if ((rd_valid && rd_ready && int'(rd.slot) != s) || !hdd_busy) begin
        out_left[s] = 1'b1;
      end
      reading = !out_left[s] || (rd_valid && int'(rd.slot) == s);
`endif
      foreach (reads[i]) begin
        reading = reading || (reads[i].slot == s);
      end
      if (slot_release[s] && !reading) begin
        slot_release[s] = 1'b0;
        slot_used[s] = 1'b0;
      end
    end

    if (free_valid) begin
      int slot;
      slot = int'(free_slot);
      if (slot >= STORE_SLOTS || !slot_used[slot]) begin
        fail($sformatf("free of slot %0d that is not held", slot));
      end
      foreach (reads[i]) begin
        if (reads[i].slot == slot) begin
          fail($sformatf("slot %0d freed with a read outstanding", slot));
        end
      end
      slot_used[slot] = 1'b0;
    end

    // Offer a random free slot
    free_count = 0;
    for (int s = 0; s < SLOT_COUNT; s++) begin
      free_count += slot_used[s] ? 0 : 1;
    end
    if (free_count != 0 && chance(alloc_pct)) begin
      pick = int'($urandom % free_count);
      for (int s = 0; s < SLOT_COUNT; s++) begin
        if (!slot_used[s]) begin
          if (pick == 0) begin
            alloc_slot <= ws_slot_t'(s);
          end
          pick--;
        end
      end
      alloc_ready <= 1'b1;
    end else begin
      alloc_ready <= 1'b0;
    end
    wr_ready <= chance(wr_pct);

    // The store grants one reader a cycle
    begin
      bit decode_read;
      bit hard_read;
      decode_read = chance(rd_pct);
      hard_read   = chance(rd_pct);
      if (decode_read && hard_read) begin
        decode_read = chance(50);
        hard_read   = !decode_read;
      end
      rd_ready <= decode_read;
      hard_rd_ready <= hard_read;
    end
  endtask

  // Words that leave on the soft stream skip the output stream, unless an abort at the header
  // completes them in the hard path
  function automatic bit leaves_soft(int index);
    return words[index].handed && words[index].job.abort != 1;
  endfunction

  function automatic void skip_soft_outputs();
    while (expect_index < words.size() && leaves_soft(expect_index)) begin expect_index++;
        end
  endfunction

  function automatic void skip_hard_outputs();
    while (soft_index < words.size() && !leaves_soft(soft_index)) begin soft_index++;
        end
  endfunction

  // Soft queue's payload RAM, written as a record is taken. Only a word that may go to the soft
  // path writes, so an error-free word must not.
  task automatic store_payload();
    if (payload_write) begin
      int slot;
      slot = int'(payload.slot);
      payload_writes++;
      if (!payload_free) begin
        fail($sformatf("slot %0d payload written while the port is busy", slot));
      end
      if (slot >= STORE_SLOTS || !slot_used[slot] || slot_word[slot] < 0) begin
        fail($sformatf("payload written for slot %0d, which holds no DECODE word", slot));
      end else if (words[slot_word[slot]].job.result == int'(RES_OK) &&
                   words[slot_word[slot]].job.policy != int'(POLICY_SOFT_ALWAYS)) begin
        fail($sformatf(
             "%s (word %0d): error-free word writes its payload",
             words[slot_word[slot]].job.name,
             slot_word[slot]
             ));
      end else begin
        stored[slot] = payload;
        stored_valid[slot] = 1'b1;
      end
    end
    if (rec_valid && !rec_ready && !payload_free) begin
      payload_held++;
    end
    payload_free <= chance(free_pct);
  endtask

  // Soft request checker, which then stands in for the soft path and frees the slot
  task automatic check_soft();
    skip_hard_outputs();
    if (soft_valid && soft_ready) begin
      if (soft_index >= words.size()) begin
        fail("soft request with no word expected");
      end else begin
        int slot;
        int index;
        soft_req_t soft_req;
        index = soft_index;
        slot  = int'(soft_slot);
        if (slot >= STORE_SLOTS || !stored_valid[slot]) begin
          fail($sformatf(
               "%s (word %0d): slot %0d handed on without its payload",
               words[index].job.name,
               index,
               slot
               ));
          soft_req = '0;
        end else begin
          soft_req = stored[slot];
        end
        if (int'(soft_req.slot) != slot) begin
          fail($sformatf("slot %0d holds the payload written for slot %0d", slot, soft_req.slot));
        end
        if (int'(soft_req.hdr.tag) != words[index].job.tag ||
            int'(soft_req.hdr.profile.n) != words[index].job.n ||
            int'(soft_req.hdr.profile.check) != words[index].job.check ||
            int'(soft_req.hdr.profile.policy) != words[index].job.policy ||
            int'(soft_req.hdr.park) != words[index].job.park ||
            soft_req.hdr.op != OP_DECODE) begin
          fail($sformatf("%s (word %0d): soft request header differs", words[index].job.name, index
               ));
        end
        if (slot >= STORE_SLOTS || !slot_used[slot] || !slot_done[slot] || slot_word[slot] != index) begin
          fail($sformatf(
               "%s (word %0d): soft request names slot %0d", words[index].job.name, index, slot));
        end
        for (int j = 0; j < words[index].job.check; j++) begin
          if (soft_req.synd[j] != words[index].job.synd[j]) begin
            fail($sformatf(
                 "%s (word %0d): S_%0d is %02x, expected %02x",
                 words[index].job.name,
                 index,
                 j,
                 soft_req.synd[j],
                 words[index].job.synd[j]
                 ));
          end
        end
        foreach (reads[i]) begin
          if (reads[i].slot == slot) begin
            fail($sformatf("slot %0d handed on with a read outstanding", slot));
          end
        end
        if (slot < STORE_SLOTS) begin
          slot_used[slot] = 1'b0;
        end
        soft_index++;
        checked_soft++;
        skip_hard_outputs();
      end
    end
    soft_ready <= chance(soft_pct);
  endtask

  // Data beat of one word store row, or of the rest of the data in the last row
  function automatic int check_row(string name, byte unsigned data[$], int first);
    int want;
    want = (data.size() - first < int'(WS_ROW_SYMS)) ? data.size() - first : int'(WS_ROW_SYMS);
    if (want < 1) begin
      return 1;
    end
    if (int'(out_beat.count) != want) begin
      fail($sformatf(
           "%s: data beat at symbol %0d has %0d symbols, expected %0d",
           name,
           first,
           out_beat.count,
           want
           ));
    end
    for (int i = 0; i < want; i++) begin
      if (out_beat.payload[i*SYM_W+:SYM_W] != data[first+i]) begin
        fail($sformatf(
             "%s: data %0d is %02x, expected %02x",
             name,
             first + i,
             out_beat.payload[i*SYM_W+:SYM_W],
             data[first+i]
             ));
      end
    end
    checked_symbols += want;
    return want;
  endfunction

  // Data beat of a job, which must not come after an abort at the header
  function automatic int check_data_beat(job_s job, string label, int first);
    if (job.abort == 1 || first >= job.data.size()) begin
      fail($sformatf(
           "%s: data beat %0d beyond %0d", label, first, (job.abort == 1) ? 0 : job.data.size()));
    end
    return check_row(job.name, job.data, first);
  endfunction

  // Outcome beat of a job after data_count data symbols
  function automatic void check_outcome(job_s job, string label, int data_count);
    outcome_t outcome;
    bit aborted;
    int result;
    int errors;
    int erasures;
    outcome = outcome_t'(out_beat.payload);

    // An abort wins unless it came after every data beat had left
    aborted = job.abort == 1 || (job.abort == 2 && (data_count < job.data.size() ||
                                                    outcome.result == RES_ABORTED));
    result = aborted ? int'(RES_ABORTED) : job.result;
    errors = aborted ? 0 : job.errors;
    erasures = aborted ? 0 : job.erasures;
    if (int'(outcome.result) != result || int'(outcome.errors) != errors ||
        int'(outcome.erasures) != erasures) begin
      fail($sformatf(
           "%s, n %0d, d-1 %0d: outcome %02x errors %0d erasures %0d, expected %02x %0d %0d",
           label,
           job.n,
           job.check,
           outcome.result,
           outcome.errors,
           outcome.erasures,
           result,
           errors,
           erasures
           ));
    end
    if (outcome.detail != '0 || outcome.soft_path || outcome.parked || outcome.gd != '0) begin
      fail($sformatf("%s: outcome has soft-path fields set", label));
    end
    if (job.abort == 0 && data_count != job.data.size()) begin
      fail($sformatf("%s: %0d data beats, expected %0d", label, data_count, job.data.size()));
    end
  endfunction

  // Output checker
  task automatic check_output();
    skip_soft_outputs();
    if (out_valid && out_ready && resume_mode && int'(out_beat.tag) >= PAIRED_TAGS) begin
      check_resume_beat();
    end else if (out_valid && out_ready) begin
      if (expect_index >= words.size()) begin
        fail("output beat with no word expected");
      end else begin
        job_s  job;
        string label;
        job   = words[expect_index].job;
        label = $sformatf("%s (word %0d)", job.name, expect_index);
        if (int'(out_beat.tag) != job.tag) begin
          fail($sformatf("tag %0d, expected %0d", out_beat.tag, job.tag));
        end
        if (out_beat.is_outcome && out_beat.count != '0) begin
          fail($sformatf("word %0d: outcome beat with a count of %0d", expect_index, out_beat.count
               ));
        end
        if (!out_beat.is_outcome) begin
          if (job.abort == 2 && data_seen == 0) begin
            abort_tags[job.tag] <= 1'b1;
          end
          data_seen += check_data_beat(job, label, data_seen);
        end else begin
          check_outcome(job, label, data_seen);
          abort_tags[job.tag] <= 1'b0;
          data_seen = 0;
          expect_index++;
          checked_words++;
          skip_soft_outputs();
        end
      end
    end
    out_ready <= chance(out_pct);
  endtask

  // Pending RESUME of a tag, -1 when none
  function automatic int resume_of_tag(int tag);
    foreach (resumes[i]) begin
      if (resumes[i].sent && resumes[i].job.tag == tag && !resume_finished_at(i)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic bit resume_outputs(int index);
    return resumes[index].job.result == int'(RES_OK) ||
        resumes[index].job.result == int'(RES_CORRECTED);
  endfunction

  function automatic bit resume_finished_at(int index);
    return resumes[index].verdict_taken && (resumes[index].outcome_seen || !resume_outputs(index));
  endfunction

  // Next RESUME of an engine in file order, or the end of the list
  function automatic int next_of_engine(int engine, int from);
    int index;
    index = from;
    while (index < resumes.size() && resumes[index].engine != engine) begin
      index++;
    end
    return index;
  endfunction

  // A tag that is offered, or taken and not finished, has a RESUME pending
  function automatic bit tag_pending(int tag);
    foreach (resumes[i]) begin
      if (resumes[i].offered && resumes[i].job.tag == tag && !resume_finished_at(i)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Requests of every engine, each held until it is taken. Only one request is taken a cycle,
  // and no engine may be passed twice by another while it waits.
  task automatic drive_hard();
    int takes;
    takes = 0;
    for (int e = 0; e < ENGINES; e++) begin
      if (hard_valid[e] && hard_ready[e]) begin
        int index;
        index = resume_next[e];
        resumes[index].sent = 1'b1;
        resumes[index].sent_cycle = cycle;
        resume_next[e] = next_of_engine(e, index + 1);
        resume_taken[e]++;
        takes++;
        for (int other = 0; other < ENGINES; other++) begin
          if (other != e && hard_valid[other]) begin
            passed[other]++;
            contended_takes++;
            if (passed[other] >= ENGINES) begin
              fail(
                  $sformatf(
                  "engine %0d passed %0d times while its RESUME request waits", other, passed[other]
                  ));
            end
          end
        end
        passed[e] = 0;
      end
    end
    if (takes > 1) begin
      fail($sformatf("%0d RESUME requests taken in one cycle", takes));
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (hard_valid[e] && !hard_ready[e]) begin
        continue;
      end
      hard_valid[e] <= 1'b0;
      hard_req[e]   <= '0;
      passed[e] = 0;
      if (!resume_mode || running == 0 || resume_next[e] >= resumes.size() || chance(gap_pct)) begin
        continue;
      end
      if (tag_pending(
              resumes[resume_next[e]].job.tag
          ) || slot_release[SLOT_COUNT+resumes[resume_next[e]].job.ctx]) begin
        continue;
      end
      begin
        int slot;
        resume_hard_t request;
        resume_s word;
        resumes[resume_next[e]].offered = 1'b1;
        word = resumes[resume_next[e]];
        slot = SLOT_COUNT + word.job.ctx;
        if (slot_used[slot]) begin
          fail($sformatf("%s: context slot %0d still held", word.job.name, slot));
        end
        slot_used[slot] = 1'b1;
        slot_done[slot] = 1'b1;
        slot_word[slot] = -1;
        stored_valid[slot] = 1'b0;
        for (int t = 0; t < int'(N_MAX); t++) begin
          slot_sym[slot][t] = (t < word.job.n) ? word.slot_sym[t] : 8'($urandom);
          slot_rel[slot][t] = (t < word.job.n) ? word.slot_rel[t] : 8'($urandom % 16);
        end
        request = '0;
        request.hdr = job_hdr(OP_RESUME, word.job);
        request.slot = ws_slot_t'(slot);
        request.held = word.job.held;
        for (int j = 0; j < int'(CHK_MAX); j++) begin
          request.synd[j] = (j < word.job.check) ? word.job.synd[j] : 8'($urandom);
        end
        hard_valid[e] <= 1'b1;
        hard_req[e]   <= request;
        if (word.job.abort == 1) begin
          abort_tags[word.job.tag] <= 1'b1;
        end
      end
    end
  endtask

`ifndef BTH_GATE_LEVEL
  // Record of the erasure unit against the fields bth_syn forms for the combined word. The
  // locator counts only when the word has at most d-1 erasures. The record passes inside
  // bth_hdd, so a build on a netlist leaves out this check and the record timing.
  task automatic check_record();
    synd_rec_t got;
    int index;
    bit zero;
    if (!(u_hdd.res_rec_valid && u_hdd.res_rec_ready)) begin
      return;
    end
    got   = u_hdd.res_rec;
    index = resume_of_tag(int'(got.hdr.tag));
    if (index < 0) begin
      fail($sformatf("RESUME record of tag %0d with no RESUME pending", got.hdr.tag));
      return;
    end
    zero = 1'b1;
    foreach (resumes[index].job.synd[j]) begin
      zero = zero && (resumes[index].job.synd[j] == 0);
    end
    if (int'(got.erasures) != resumes[index].count ||
        got.too_many != (resumes[index].count > resumes[index].job.check) ||
        int'(got.ext_erased) != resumes[index].ext_erased || got.zero != zero || got.in_err ||
        int'(got.slot) != SLOT_COUNT + resumes[index].job.ctx ||
        got.hdr != job_hdr(
            OP_RESUME, resumes[index].job
        )) begin
      fail($sformatf(
           "%s: record erasures %0d too_many %0d ext %0d zero %0d, expected %0d %0d %0d %0d",
           resumes[index].job.name,
           got.erasures,
           got.too_many,
           got.ext_erased,
           got.zero,
           resumes[index].count,
           resumes[index].count > resumes[index].job.check,
           resumes[index].ext_erased,
           zero
           ));
    end
    for (int j = 0; j < int'(CHK_MAX); j++) begin
      if (got.synd[j] != ((j < resumes[index].job.check) ? resumes[index].job.synd[j] : 8'h00))
      begin
        fail($sformatf("%s: record S_%0d is %02x", resumes[index].job.name, j, got.synd[j]));
      end
    end
    if (resumes[index].count <= resumes[index].job.check) begin
      for (int i = 0; i <= int'(CHK_MAX); i++) begin
        if (got.eras_loc[i] != resumes[index].locator[i]) begin
          fail($sformatf(
               "%s: erasure locator coefficient %0d is %02x, expected %02x",
               resumes[index].job.name,
               i,
               got.eras_loc[i],
               resumes[index].locator[i]
               ));
        end
      end
    end
    checked_records++;
  endtask

  // Cycles from a request to its record, for long words while the store answers every read
  bit res_rec_valid_r;

  always @(posedge clk) begin
    if (rst_n && resume_mode && rd_pct == 100 && u_hdd.res_rec_valid && !res_rec_valid_r) begin
      int index;
      index = resume_of_tag(int'(u_hdd.res_rec.hdr.tag));
      if (index >= 0 && resumes[index].job.n >= 248 &&
          cycle - resumes[index].sent_cycle > record_cycles_max) begin
        record_cycles_max = cycle - resumes[index].sent_cycle;
      end
    end
    res_rec_valid_r <= rst_n && u_hdd.res_rec_valid;
  end
`endif

  // Data and outcome beats of a RESUME that the hard path decides
  task automatic check_resume_beat();
    int index;
    string label;
    index = resume_of_tag(int'(out_beat.tag));
    if (index < 0) begin
      fail($sformatf("output beat of tag %0d with no RESUME pending", out_beat.tag));
      return;
    end
    if (!resume_outputs(index) || resumes[index].outcome_seen) begin
      fail($sformatf(
           "%s: output beat from a RESUME whose hard decision fails (result %02x)",
           resumes[index].job.name,
           resumes[index].job.result
           ));
      return;
    end
    label = $sformatf("%s (RESUME %0d)", resumes[index].job.name, index);
    if (!out_beat.is_outcome) begin
      resumes[index].data_seen +=
          check_data_beat(resumes[index].job, label, resumes[index].data_seen);
    end else begin
      check_outcome(resumes[index].job, label, resumes[index].data_seen);
      resumes[index].outcome_seen = 1'b1;
      abort_tags[resumes[index].job.tag] <= 1'b0;
      checked_resumes++;
      if (resume_finished_at(index)) begin
        resume_finished++;
      end
    end
  endtask

  // Take verdicts at random. Each engine must get the verdicts of its own RESUME requests, in
  // the order they were taken.
  task automatic take_verdicts();
    for (int e = 0; e < ENGINES; e++) begin
      if (verdict_valid[e] && verdict_ready[e]) begin
        int index;
        int tag;
        tag   = int'(verdict[e].tag);
        index = -1;
        foreach (resumes[i]) begin
          if (index < 0 && resumes[i].engine == e && resumes[i].sent && !resumes[i].verdict_taken)
          begin
            index = i;
          end
        end
        if (!resume_mode || index < 0) begin
          fail($sformatf("engine %0d: verdict for tag %0d with no RESUME waiting for one", e, tag));
        end else if (resumes[index].job.tag != tag) begin
          fail($sformatf(
               "engine %0d: verdict for tag %0d, expected %s on tag %0d first",
               e,
               tag,
               resumes[index].job.name,
               resumes[index].job.tag
               ));
        end else begin
          ws_slot_t slot;
          slot = ws_slot_t'(SLOT_COUNT + resumes[index].job.ctx);
          if (verdict[e].ok != resume_outputs(index)) begin
            fail($sformatf(
                 "%s: verdict ok %0d, expected %0d (result %02x)",
                 resumes[index].job.name,
                 verdict[e].ok,
                 resume_outputs(
                     index
                 ),
                 resumes[index].job.result
                 ));
          end
          if (!verdict[e].ok) begin
            if (!slot_used[slot]) begin
              fail($sformatf("%s: failed RESUME freed its slot", resumes[index].job.name));
            end
            slot_release[slot] = 1'b1;
`ifdef BTH_GATE_LEVEL
            out_left[slot] = 1'b0;
`endif
            abort_tags[tag] <= 1'b0;
          end else begin
            resume_hard_done++;
          end
          resumes[index].verdict_taken = 1'b1;
          checked_verdicts++;
          engine_verdicts[e]++;
          if (resume_finished_at(index)) begin
            resume_finished++;
          end
        end
      end
      verdict_ready[e] <= resume_mode && chance(soft_pct);
    end
  endtask

  // Clear the models while reset is held, and check that nothing moves
  task automatic hold_reset();
    if (in_ready || alloc_valid || wr_valid || rec_valid || rec_ready || rd_valid || free_valid ||
        out_valid || soft_valid || payload_write || hard_ready != '0 || hard_rd_valid ||
        verdict_valid != '0) begin
      fail("a port is active during reset");
    end
    in_valid <= 1'b0;
    in_beat <= '0;
    alloc_ready <= 1'b0;
    wr_ready <= 1'b0;
    rd_ready <= 1'b0;
    rsp_valid <= 1'b0;
    rsp_data <= '0;
    out_ready <= 1'b0;
    soft_ready <= 1'b0;
    payload_free <= 1'b1;
    abort_tags <= '0;
    hard_valid <= '0;
    hard_req <= '0;
    hard_rd_ready <= 1'b0;
    hard_rsp_valid <= 1'b0;
    verdict_ready <= '0;
    reads.delete();
    last_due = 0;
    for (int s = 0; s < STORE_SLOTS; s++) begin
      slot_used[s] = 1'b0;
      slot_done[s] = 1'b0;
      slot_release[s] = 1'b0;
    end
  endtask

  initial begin
    in_valid = 1'b0;
    in_beat = '0;
    alloc_ready = 1'b0;
    alloc_slot = '0;
    wr_ready = 1'b0;
    rd_ready = 1'b0;
    rsp_valid = 1'b0;
    rsp_data = '0;
    out_ready = 1'b0;
    soft_ready = 1'b0;
    payload_free = 1'b1;
    abort_tags = '0;
    hard_valid = '0;
    hard_req = '0;
    hard_rd_ready = 1'b0;
    hard_rsp_valid = 1'b0;
    verdict_ready = '0;
    resume_mode = 1'b0;
    running = 0;
    cycle = 0;
    forever begin
      @(posedge clk);
      cycle++;
      if (!rst_n) begin
        hold_reset();
      end else begin
        model_store();
        drive_input();
        drive_hard();
`ifndef BTH_GATE_LEVEL
        check_record();
`endif
        check_output();
        store_payload();
        check_soft();
        take_verdicts();
      end
    end
  end

  task automatic set_knobs(int gaps, int ready, int latency_low, int latency_high);
    gap_pct = gaps;
    alloc_pct = ready;
    wr_pct = ready;
    rd_pct = ready;
    out_pct = ready;
    soft_pct = ready;
    free_pct = (ready == 100) ? 100 : 90;
    latency_min = latency_low;
    latency_max = latency_high;
  endtask

  task automatic apply_reset();
    running = 0;
    rst_n   = 1'b0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;
  endtask

  // Clear the stream counters and let the drivers start
  task automatic start_set();
    send_index = 0;
    beat_index = -1;
    expect_index = 0;
    soft_index = 0;
    data_seen = 0;
    first_hdr_cycle = -1;
    last_beat_cycle = -1;
    stall_cycles = 0;
    running = 1;
  endtask

  // Stop the drivers, let the pair drain and check that nothing is left
  task automatic finish_set();
    running = 0;
    repeat (40) @(negedge clk);

    // Wait out the rows of a failed RESUME, which drain after its verdict
    for (int wait_cycles = 0; wait_cycles < DRAIN_CYCLES && hdd_busy; wait_cycles++) begin
      @(negedge clk);
    end
    repeat (2) @(negedge clk);
    if (syn_busy || hdd_busy) begin
      fail("busy after the last outcome");
    end
    if (verdict_valid != '0) begin
      fail("a verdict is left after the set");
    end
    for (int s = 0; s < STORE_SLOTS; s++) begin
      if (slot_used[s]) begin
        fail($sformatf("slot %0d still held after the set", s));
      end
    end
  endtask

  // Send a whole set and wait for every outcome
  task automatic run_set(string name, int stop_after);
    int start;
    int progress;
    load_set(name);
    start_set();
    start = cycle;
    progress = cycle;
    while (expect_index < words.size() || soft_index < words.size()) begin
      int seen_before;
      seen_before = expect_index + soft_index;
      @(negedge clk);
      if (expect_index + soft_index != seen_before) begin
        progress = cycle;
      end
      if (cycle - progress > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [%s] no outcome for %0d cycles (word %0d of %0d)", name, WATCHDOG_CYCLES,
               expect_index, words.size());
      end
      if (stop_after > 0 && cycle - start >= stop_after) begin
        $display("tb_hdd: [%s] reset after %0d cycles with %0d of %0d words out", name, stop_after,
                 expect_index, words.size());
        apply_reset();
        return;
      end
    end
    finish_set();
    $display("tb_hdd: [%s] %0d words out in %0d cycles", name, words.size(), cycle - start);
  endtask

  // Send RESUME records on the second input while a DECODE stream runs on the lower tags
  task automatic run_resume_set(string name);
    int start;
    int progress;
    int hard_before;
    load_resumes(name);
    load_set({name, "_paired"});
    resume_mode = 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      resume_next[e] = next_of_engine(e, 0);
      passed[e] = 0;
    end
    resume_finished = 0;
    hard_before = resume_hard_done;
    start_set();
    start = cycle;
    progress = cycle;
    while (expect_index < words.size() || soft_index < words.size() ||
           resume_finished < resumes.size()) begin
      int seen_before;
      seen_before = expect_index + soft_index + resume_finished + checked_verdicts;
      @(negedge clk);
      if (expect_index + soft_index + resume_finished + checked_verdicts != seen_before) begin
        progress = cycle;
      end
      if (cycle - progress > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [%s] no progress for %0d cycles (DECODE %0d of %0d, RESUME %0d of %0d)",
               name, WATCHDOG_CYCLES, expect_index, words.size(), resume_finished, resumes.size());
      end
    end
    finish_set();
    resume_mode = 1'b0;
    $display(
        "tb_hdd: [%s] %0d RESUME records (%0d decided hard) beside %0d DECODE words in %0d cycles",
        name, resumes.size(), resume_hard_done - hard_before, words.size(), cycle - start);
  endtask

  // Received symbols per cycle over the whole stream
  task automatic report_stream();
    int  symbols;
    real rate;
    symbols = 0;
    foreach (words[i]) begin
      symbols += words[i].sent_sym.size();
    end
    rate = real'(symbols) / real'(last_beat_cycle - first_hdr_cycle + 1);
    $display(
        "tb_hdd: [stream] %0d words, %0d symbols in %0d cycles: %0.4f symbols per cycle, %0d input stalls",
        words.size(), symbols, last_beat_cycle - first_hdr_cycle + 1, rate, stall_cycles);
    if (rate < STREAM_RATE_MIN) begin
      fail($sformatf("stream rate %0.4f is below %0.2f", rate, STREAM_RATE_MIN));
    end
  endtask

  // Word period in each sweep group against n + 1 cycles of input
  task automatic report_sweep();
    int index;
    index = 0;
    while (index < words.size()) begin
      int first;
      int period_x100;
      int n;
      int check;
      first = index;
      while (index < words.size() && words[index].job.name == words[first].job.name) begin
        index++;
      end
      n = words[first].job.n;
      check = words[first].job.check;
      period_x100 = 100 * (words[first+SWEEP_LAST].hdr_cycle - words[first+SWEEP_FIRST].hdr_cycle) /
          (SWEEP_LAST - SWEEP_FIRST);
      $display("tb_hdd: [sweep] n %3d d-1 %2d: %0d.%02d cycles per word, input needs %0d", n,
               check, period_x100 / 100, period_x100 % 100, n + 1);
      if (n >= 2 * check + 1 && period_x100 != 100 * (n + 1)) begin
        fail($sformatf("n %0d d-1 %0d does not keep one position per cycle", n, check));
      end
    end
  endtask

  initial begin
    vec_dir = vector_folder();
    mismatches = 0;
    checked_words = 0;
    checked_symbols = 0;
    checked_soft = 0;
    payload_writes = 0;
    payload_held = 0;
    checked_resumes = 0;
    checked_verdicts = 0;
`ifndef BTH_GATE_LEVEL
    checked_records = 0;
    record_cycles_max = 0;
`endif
    resume_hard_done = 0;
    contended_takes  = 0;
    for (int e = 0; e < ENGINES; e++) begin
      engine_verdicts[e] = 0;
      resume_taken[e] = 0;
    end
    park_headers = 0;
    park_headers_unoffered = 0;
    last_due = 0;
    $display("tb_hdd: %s size, up to %0d check symbols, %0d stream slots and %0d word store slots",
             BUILD_SIZE, CHK_MAX, STREAM_SLOTS, STORE_SLOTS);
    apply_reset();

    $display("tb_hdd: directed cases, random stalls");
    set_knobs(20, 70, 1, 12);
    run_set("directed", 0);

    $display("tb_hdd: random words, random stalls");
    set_knobs(10, 80, 1, 20);
    run_set("random", 0);

    $display("tb_hdd: reset in mid traffic, then the directed cases again");
    set_knobs(0, 90, 1, 6);
    run_set("random", 3000);
    set_knobs(30, 50, 2, 30);
    run_set("directed", 0);

    $display("tb_hdd: RESUME records beside DECODE words, random stalls");
    set_knobs(20, 70, 1, 12);
    run_resume_set("resume_directed");
    set_knobs(10, 80, 1, 20);
    run_resume_set("resume_random");
    set_knobs(0, 100, 2, 4);
    run_resume_set("resume_random");

    $display("tb_hdd: back-to-back RS(255,%0d) words", N_MAX - 1 - CHK_MAX);
    set_knobs(0, 100, 2, 8);
    run_set("stream", 0);
    report_stream();

    $display("tb_hdd: one position per cycle against n");
    set_knobs(0, 100, 2, 8);
    run_set("sweep", 0);
    report_sweep();

    $display(
        "tb_hdd: %0d words with PARK kept in their context slots, %0d taken with no slot offered",
        park_headers, park_headers_unoffered);
    if (park_headers == 0 || park_headers_unoffered == 0) begin
      fail("no word with PARK was taken without a stream slot on offer");
    end
    if (mismatches != 0) begin
      $fatal(1, "FAIL: %0d mismatches", mismatches);
    end
    $display("tb_hdd: %0d outcomes, %0d soft requests and %0d data symbols checked", checked_words,
             checked_soft, checked_symbols);
    $display(
        "tb_hdd: %0d payloads written, %0d cycles with a record held off by a busy payload port",
        payload_writes, payload_held);
    if (checked_soft == 0 || payload_held == 0) begin
      $fatal(1, "FAIL: no soft request checked or no record held off by the payload port");
    end
    for (int e = 0; e < ENGINES; e++) begin
      $display("tb_hdd: engine %0d: %0d RESUME requests taken, %0d verdicts checked in its queue",
               e, resume_taken[e], engine_verdicts[e]);
      if (engine_verdicts[e] == 0) begin
        $fatal(1, "FAIL: no verdict checked for engine %0d", e);
      end
    end
    $display("tb_hdd: %0d RESUME requests taken while another engine's request waited",
             contended_takes);
    if (ENGINES > 1 && contended_takes == 0) begin
      $fatal(1, "FAIL: no two engines ever asked for a hard decision together");
    end
`ifndef BTH_GATE_LEVEL
    $display("tb_hdd: %0d RESUME records, %0d verdicts and %0d outcomes checked", checked_records,
             checked_verdicts, checked_resumes);
    $display(
        "tb_hdd: RESUME record of n >= 248 at most %0d cycles after its request, beside the DECODE stream with every read answered",
        record_cycles_max);
    if (checked_verdicts == 0 || checked_resumes == 0 || checked_records != checked_verdicts) begin
      $fatal(1, "FAIL: no RESUME verdict or outcome checked");
    end
`else
    $display("tb_hdd: %0d RESUME verdicts and %0d outcomes checked, records inside the netlist not checked",
             checked_verdicts, checked_resumes);
    if (checked_verdicts == 0 || checked_resumes == 0) begin
      $fatal(1, "FAIL: no RESUME verdict or outcome checked");
    end
`endif
    $display("PASS");
    $finish;
  end

endmodule
