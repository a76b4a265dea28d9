// DMA unit testbench

module tb_dma;
  import bth_pkg::*;

  localparam int unsigned SEED_DEFAULT = 11;
  localparam int unsigned READ_LATENCY = 40;
  localparam int unsigned THROUGHPUT_JOBS = 200;
  localparam real THROUGHPUT_MIN = 0.95;
  localparam int unsigned PHASE_CYCLES_MAX = 400000;
  localparam int unsigned IDLE_CYCLES_MAX = 64;

  localparam int PROD_ENC = 0;
  localparam int PROD_HDD = 1;
  localparam int PROD_SEL = 2;
  localparam int PROD_RES = 3;
  localparam int PRODUCERS = 4;
  localparam int STREAM_ENC = 0;
  localparam int STREAM_DEC = 1;
  localparam int STREAMS = 2;

  localparam int MODE_MIXED = 0;
  localparam int MODE_THROUGHPUT = 1;
  localparam int MODE_ROWS = 2;

  localparam int ROW_SINGLE = 0;
  localparam int ROW_RANDOM = 1;
  localparam int ROW_FULL = 2;
  localparam real ROW_CYCLES_MAX = 1.05;
  localparam int unsigned ROW_JOBS = 100;

  localparam addr_t IN_BASE = 32'h1000_0000;
  localparam addr_t DESC_BASE = 32'h2000_0000;
  localparam addr_t DST_BASE = 32'h4000_0000;
  localparam addr_t STAT_BASE = 32'h6000_0000;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  class job_c;
    int unsigned  index;
    tag_t         tag;
    queue_t       queue_id;
    op_e          op;
    profile_t     profile;
    logic         park;
    ctx_t         ctx;
    chk_mask_t    mask;
    addr_t        src;
    addr_t        rel;
    addr_t        dst;
    int unsigned  in_len;
    bit           has_rel;
    int           stream;
    int unsigned  first_bad;
    int           producer;
    int           row_mode;
    longint       row_first;
    longint       row_last;
    int unsigned  rows_sent;
    byte unsigned out_data     [$];
    outcome_t     outcome;
    bit           abort;
    bit           outcome_only;
    int unsigned  abort_at;
    bit           write_err;
    bit           outcome_sent;
    int unsigned  in_seen;
  endclass

  typedef struct {
    queue_t      queue_id;
    logic [63:0] data;
    logic        err;
    logic        last;
  } desc_beat_s;

  typedef struct {
    addr_t        addr;
    logic [127:0] record;
    logic         err;
  } stat_s;

  // Knobs of one phase of random traffic, in percent, and its job counts
  typedef struct {
    int unsigned backpressure;
    int unsigned crossing;
    int unsigned long_jobs;
    int unsigned out_data;
    int unsigned write_err;
    int unsigned abort;
    int unsigned read_err;
    int unsigned desc_err;
    int unsigned stat_err;
    int unsigned wide;
    int unsigned jobs;
    int unsigned descs;
    int unsigned stats;
  } traffic_s;

  // DUT ports
  logic                          clk;
  logic                          rst_n;
  `include "bth_axi_signals.svh"
  logic                          desc_rd_valid;
  logic                          desc_rd_ready;
  desc_rd_req_t                  desc_rd;
  logic                          desc_rsp_valid;
  logic                          desc_rsp_ready;
  desc_rd_rsp_t                  desc_rsp;
  logic                          job_valid;
  logic                          job_ready;
  job_t                          job;
  logic         [   STREAMS-1:0] in_valid;
  logic         [   STREAMS-1:0] in_ready;
  in_beat_t                      in_beat            [ STREAMS];
  in_beat_t                      enc_beat;
  in_beat_t                      dec_beat;
  logic         [ PRODUCERS-1:0] out_valid;
  logic         [ PRODUCERS-1:0] out_ready;
  out_beat_t                     out_beat           [PRODUCERS];
  logic                          stat_wr_valid;
  logic                          stat_wr_ready;
  status_wr_t                    stat_wr;
  logic                          stat_rsp_valid;
  logic                          stat_rsp_err;
  logic                          cpl_valid;
  logic                          cpl_ready;
  completion_t                   cpl;
  logic         [  NUM_TAGS-1:0] abort_tags;
  logic                          busy;

  // Test state
  int unsigned                   seed;
  int unsigned                   rng;
  longint                        cycle;
  longint                        release_cycle;
  longint                        first_take_cycle;
  longint                        first_desc_cycle;
  longint                        first_stat_cycle;
  int                            errors;
  bit                            allow_in_reset;
  int                            resets_done;
  int unsigned                   reset_cycles;

  // Traffic knobs of the running phase
  int                            job_mode;
  int unsigned                   jobs_left;
  int unsigned                   desc_left;
  int unsigned                   stat_left;
  int unsigned                   job_gap_pct;
  int unsigned                   stream_stall_pct;
  int unsigned                   out_gap_pct;
  int unsigned                   cpl_stall_pct;
  int unsigned                   desc_gap_pct;
  int unsigned                   desc_rsp_stall_pct;
  int unsigned                   stat_gap_pct;
  int unsigned                   out_data_pct;
  int unsigned                   abort_pct;
  int unsigned                   read_err_pct;
  int unsigned                   write_err_pct;
  int unsigned                   desc_err_pct;
  int unsigned                   stat_err_pct;
  int unsigned                   cross_pct;
  int unsigned                   long_pct;
  int unsigned                   wide_pct;
  int unsigned                   sel_pct;

  // Scoreboard
  job_c                          job_cur;
  job_c                          stream_q           [ STREAMS]     [$];
  job_c                          prod_q             [PRODUCERS]     [$];
  job_c                          open_jobs          [NUM_TAGS];
  bit           [  NUM_TAGS-1:0] tag_used;
  bit           [  NUM_TAGS-1:0] tag_accepted;
  int unsigned                   prod_index         [PRODUCERS];
  desc_beat_s                    desc_exp           [       $];
  stat_s                         stat_cur;
  stat_s                         stat_exp           [       $];
  byte unsigned                  expect_mem         [int unsigned];
  bit                            preloaded          [int unsigned];
  bit                            wild               [int unsigned];
  addr_t                         in_arena;
  addr_t                         dst_arena;
  addr_t                         stat_arena;
  addr_t                         desc_arena;

  // Counters
  int unsigned                   jobs_made;
  int unsigned                   jobs_completed;
  int unsigned                   symbols_checked;
  int unsigned                   err_symbols;
  int unsigned                   bytes_written;
  int unsigned                   write_err_jobs;
  int unsigned                   abort_jobs;
  int unsigned                   early_abort_jobs;
  int unsigned                   page_crossings;
  int unsigned                   long_jobs;
  int unsigned                   full_jobs;
  int unsigned                   desc_beats_checked;
  int unsigned                   desc_err_beats;
  int unsigned                   stats_checked;
  int unsigned                   stat_err_count;
  int unsigned                   multi_open_cycles;
  int unsigned                   res_outcomes;
  int unsigned                   res_aborted;
  int unsigned                   res_beside_others;
  longint                        dec_first_cycle;
  longint                        dec_last_cycle;
  int unsigned                   dec_data_beats;
  int unsigned                   axi_reads;
  int unsigned                   axi_writes;
  int unsigned                   reads_open;
  int unsigned                   reads_open_max;
  int unsigned                   read_errors_sent;
  int unsigned                   write_errors_sent;
  int unsigned                   aw_taken;
  int unsigned                   wlast_taken;

  // Row counters
  int unsigned                   row_counts         [OUT_SYMS+1];
  int unsigned                   row_spills;
  int unsigned                   row_page_crossings;
  int unsigned                   row_aborts;
  int unsigned                   sel_outcome_only;
  int unsigned                   row_beats;
  int unsigned                   row_full_beats;
  longint                        row_cycles;
  longint                        row_job_cycles;
  int unsigned                   row_jobs;

  // Memory with AXI checks
  bth_axi_mem #(
      .ADDR_W      (AXI_ADDR_W),
      .DATA_W      (AXI_DATA_W),
      .ID_W        (AXI_ID_W),
      .READ_LATENCY(READ_LATENCY),
      .READS_MAX   (AXI_READS_MAX),
      .BURST_MAX   (AXI_BURST_MAX)
  ) u_mem (.*);

  bth_dma u_dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      `include "bth_axi_ports.svh"
      .i_desc_rd_valid (desc_rd_valid),
      .o_desc_rd_ready (desc_rd_ready),
      .i_desc_rd       (desc_rd),
      .o_desc_rsp_valid(desc_rsp_valid),
      .i_desc_rsp_ready(desc_rsp_ready),
      .o_desc_rsp      (desc_rsp),
      .i_job_valid     (job_valid),
      .o_job_ready     (job_ready),
      .i_job           (job),
      .o_enc_valid     (in_valid[STREAM_ENC]),
      .i_enc_ready     (in_ready[STREAM_ENC]),
      .o_enc           (enc_beat),
      .o_dec_valid     (in_valid[STREAM_DEC]),
      .i_dec_ready     (in_ready[STREAM_DEC]),
      .o_dec           (dec_beat),
      .i_enc_out_valid (out_valid[PROD_ENC]),
      .o_enc_out_ready (out_ready[PROD_ENC]),
      .i_enc_out       (out_beat[PROD_ENC]),
      .i_hdd_out_valid (out_valid[PROD_HDD]),
      .o_hdd_out_ready (out_ready[PROD_HDD]),
      .i_hdd_out       (out_beat[PROD_HDD]),
      .i_sel_out_valid (out_valid[PROD_SEL]),
      .o_sel_out_ready (out_ready[PROD_SEL]),
      .i_sel_out       (out_beat[PROD_SEL]),
      .i_res_out_valid (out_valid[PROD_RES]),
      .o_res_out_ready (out_ready[PROD_RES]),
      .i_res_out       (out_beat[PROD_RES]),
      .i_stat_wr_valid (stat_wr_valid),
      .o_stat_wr_ready (stat_wr_ready),
      .i_stat_wr       (stat_wr),
      .o_stat_rsp_valid(stat_rsp_valid),
      .o_stat_rsp_err  (stat_rsp_err),
      .o_cpl_valid     (cpl_valid),
      .i_cpl_ready     (cpl_ready),
      .o_cpl           (cpl),
      .i_abort_tags    (abort_tags),
      .o_busy          (busy)
  );

  assign in_beat[STREAM_ENC] = enc_beat;
  assign in_beat[STREAM_DEC] = dec_beat;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // Helpers
  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int unsigned rand_range(int unsigned lo, int unsigned hi);
    return lo + rand32() % (hi - lo + 1);
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rand32() % 100) < pct;
  endfunction

  function automatic void fail(string message);
    $display("FAIL: %s (cycle %0d)", message, cycle);
    errors++;
    if (errors >= 20) begin
      $fatal(1, "FAIL: too many mismatches");
    end
  endfunction

  // Memory model access
  function automatic bit read_err_at(addr_t addr);
    addr_t beat;
    beat = addr & ~addr_t'(7);
    return u_mem.error_for(1'b0, beat, beat + 8) != RESP_OKAY;
  endfunction

  function automatic bit write_err_at(addr_t addr);
    addr_t beat;
    beat = addr & ~addr_t'(7);
    return u_mem.error_for(1'b1, beat, beat + 8) != RESP_OKAY;
  endfunction

  function automatic void preload(addr_t addr, int unsigned len);
    for (int unsigned i = 0; i < len; i++) begin
      u_mem.poke(addr + addr_t'(i), 8'(rand32()));
      preloaded[addr+i] = 1'b1;
    end
  endfunction

  function automatic job_hdr_t hdr_of(job_c j);
    return
    '{
        tag: j.tag,
        queue_id: j.queue_id,
        op: j.op,
        profile: j.profile,
        park: j.park,
        ctx: j.ctx,
        mask: j.mask
    }
    ;
  endfunction

  function automatic job_t job_record(job_c j);
    return
    '{
        tag: j.tag,
        queue_id: j.queue_id,
        op: j.op,
        profile: j.profile,
        park: j.park,
        ctx: j.ctx,
        mask: j.mask,
        src: j.src,
        rel: j.rel,
        dst: j.dst
    }
    ;
  endfunction

  // Place a buffer after the last one, sometimes across a 4 KB boundary
  function automatic addr_t alloc(addr_t arena, int unsigned len);
    addr_t base;
    addr_t start;
    addr_t lo;
    addr_t page_end;
    base = arena + addr_t'(rand_range(16, 64));
    if (len >= 2 && chance(cross_pct)) begin
      page_end = ((base >> 12) + 1) << 12;
      lo = page_end - addr_t'(len - 1);
      if (lo < base) lo = base;
      start = lo + addr_t'(rand32() % (page_end - lo));
    end else begin
      start = base + addr_t'(rand32() % 8);
    end
    if (len >= 2 && (start >> 12) != ((start + len - 1) >> 12)) begin
      page_crossings++;
    end
    return start;
  endfunction

  // Fail one to three beats of a buffer, for reads or for writes
  function automatic void add_err_in(bit write, addr_t base, int unsigned len);
    addr_t lo;
    addr_t hi;
    addr_t end_beat;
    lo = (base + addr_t'(rand32() % len)) & ~addr_t'(7);
    hi = lo + addr_t'(8 * rand_range(1, 3));
    end_beat = (base + addr_t'(len) + 7) & ~addr_t'(7);
    if (hi > end_beat) hi = end_beat;
    u_mem.add_error(write, lo, hi, RESP_SLVERR);
  endfunction

  function automatic profile_t random_profile(bit long_code);
    profile_t profile;
    int unsigned check;
    logic [63:0] check_bits;
    profile = '0;
    if (chance(15)) begin
      profile.n   = len_t'(256);
      profile.ext = 1'b1;
    end else begin
      profile.n   = len_t'(long_code ? rand_range(200, 255) : rand_range(16, 255));
      profile.ext = 1'b0;
    end
    check = rand_range(2, 32);
    if (check >= int'(profile.n)) check = int'(profile.n) - 1;
    profile.check = chk_t'(check);
    profile.first_root = sym_t'(rand32());
    check_bits = (64'd1 << check) - 64'd1;
    profile.punct = chance(50) ? '0 : chk_mask_t'(64'(rand32()) & check_bits);
    profile.policy = policy_e'(rand32() % 3);
    profile.erase_thresh = rel_t'(rand32());
    profile.accept = gd_t'(rand32());
    return profile;
  endfunction

  function automatic chk_mask_t nonzero_mask(int unsigned check);
    logic [63:0] bits;
    bits = 64'(rand32()) & ((64'd1 << check) - 64'd1);
    if (bits == '0) bits[rand32()%check] = 1'b1;
    return chk_mask_t'(bits);
  endfunction

  // Build one job with its buffers, faults and expected results
  function automatic job_c make_job(tag_t tag);
    job_c j;
    int unsigned k;
    int unsigned out_len;
    j = new();
    j.index = jobs_made;
    jobs_made++;
    j.tag = tag;
    j.queue_id = queue_t'(rand32());
    j.park = 1'b0;
    j.ctx = '0;
    j.mask = '0;
    if (job_mode != MODE_MIXED) begin
      j.op = OP_DECODE;
      j.profile = PROFILE_RESET;
    end else begin
      case (rand32() % 4)
        0: j.op = OP_ENCODE;
        1: j.op = OP_RELEASE;
        2: j.op = OP_DECODE;
        default: j.op = OP_RESUME;
      endcase
      j.profile = random_profile(chance(long_pct));
    end
    k = int'(j.profile.n) - int'(j.profile.check);

    // Size the input
    case (j.op)
      OP_ENCODE: begin
        j.in_len   = k;
        j.has_rel  = 1'b0;
        j.stream   = STREAM_ENC;
        j.producer = PROD_ENC;
      end
      OP_RELEASE: begin
        j.mask = nonzero_mask(int'(j.profile.check));
        j.in_len = k;
        j.has_rel = 1'b0;
        j.stream = STREAM_ENC;
        j.producer = PROD_ENC;
      end
      OP_DECODE: begin
        j.park = logic'(rand32() % 2);
        j.ctx = j.park ? ctx_t'(rand32()) : '0;
        j.in_len = int'(j.profile.n) - $countones(j.profile.punct);
        j.has_rel = 1'b1;
        j.stream = STREAM_DEC;
        j.producer = chance(sel_pct) ? PROD_SEL : PROD_HDD;
        if (job_mode == MODE_ROWS) j.producer = PROD_SEL;
      end
      default: begin
        j.mask = nonzero_mask(int'(j.profile.check));
        j.ctx = ctx_t'(rand32());
        j.in_len = $countones(j.mask);
        j.has_rel = 1'b1;
        j.stream = STREAM_DEC;

        // A RESUME that never reaches the soft engine completes with an outcome beat alone
        j.outcome_only = chance(40);
        j.producer = j.outcome_only ? PROD_RES : PROD_SEL;
      end
    endcase
    if (j.in_len > 200) long_jobs++;
    if (j.in_len == N_MAX) full_jobs++;

    // Place the input and its read faults
    j.src = alloc(in_arena, j.in_len);
    in_arena = j.src + j.in_len;
    preload(j.src, j.in_len);
    j.rel = '0;
    if (j.has_rel) begin
      j.rel = alloc(in_arena, j.in_len);
      in_arena = j.rel + j.in_len;
      preload(j.rel, j.in_len);
    end
    if (chance(read_err_pct)) begin
      if (j.has_rel && chance(50)) add_err_in(1'b0, j.rel, j.in_len);
      else add_err_in(1'b0, j.src, j.in_len);
    end
    j.first_bad = j.in_len;
    for (int unsigned i = 0; i < j.in_len; i++) begin
      if (read_err_at(j.src + i) || (j.has_rel && read_err_at(j.rel + i))) begin
        j.first_bad = i;
        break;
      end
    end

    // Choose the output and its outcome
    j.outcome = '0;
    j.outcome.errors = 8'(rand32());
    j.outcome.erasures = 8'(rand32());
    j.outcome.soft_path = logic'(rand32() % 2);
    j.outcome.parked = logic'(rand32() % 2);
    j.outcome.gd = gd_t'(rand32());
    out_len = 0;
    if (chance(out_data_pct) || job_mode == MODE_ROWS) begin
      case (j.op)
        OP_ENCODE: out_len = int'(j.profile.n) - $countones(j.profile.punct);
        OP_RELEASE: out_len = $countones(j.mask);
        default: out_len = k;
      endcase
      case (rand32() % 3)
        0: j.outcome.result = RES_OK;
        1: j.outcome.result = RES_CORRECTED;
        default: j.outcome.result = RES_CORRECTED_SOFT;
      endcase
    end else begin
      case (rand32() % 4)
        0: j.outcome.result = RES_FAILED;
        1: j.outcome.result = RES_FAILED_PARKED;
        2: j.outcome.result = RES_DATA_READ_ERR;
        default: j.outcome.result = RES_CTX_EXPIRED;
      endcase
    end
    j.outcome.detail = 8'(rand32());
    for (int unsigned i = 0; i < out_len; i++) begin
      j.out_data.push_back(8'(rand32()));
    end
    j.abort = chance(abort_pct) && job_mode != MODE_ROWS;
    if (j.outcome_only) begin
      out_len = 0;
      j.out_data.delete();
      j.abort = chance(50);
      j.outcome = outcome_of(j.abort ? RES_ABORTED : RES_DATA_READ_ERR, 8'd0);
      j.abort_at = 0;
      if (j.abort) res_aborted++;
    end else if (j.abort) begin
      j.outcome.result = RES_ABORTED;
      j.abort_at = chance(50) ? 0 : rand32() % (out_len + 1);
      if (j.abort_at == 0 && out_len > 0) early_abort_jobs++;
      abort_jobs++;
    end

    // Place the output and its write faults
    j.dst = alloc(dst_arena, out_len);
    dst_arena = j.dst + out_len;
    if (out_len > 0 && chance(write_err_pct)) begin
      add_err_in(1'b1, j.dst, out_len);
    end
    j.write_err = 1'b0;
    for (int unsigned i = 0; i < out_len; i++) begin
      if (write_err_at(j.dst + i)) j.write_err = 1'b1;
    end
    if (j.write_err) write_err_jobs++;
    if (out_len > 0) u_mem.add_window(j.dst, j.dst + out_len);
    for (int unsigned i = 0; i < out_len; i++) begin
      if (j.abort || j.write_err) begin
        wild[j.dst+i] = 1'b1;
      end else begin
        expect_mem[j.dst+i] = j.out_data[i];
      end
    end
    j.outcome_sent = 1'b0;
    j.in_seen = 0;

    // Let the soft engine send whole or random word-store rows
    j.row_mode = ROW_SINGLE;
    if (j.producer == PROD_SEL) begin
      if (job_mode == MODE_ROWS) j.row_mode = ROW_FULL;
      else if (chance(wide_pct)) j.row_mode = chance(30) ? ROW_FULL : ROW_RANDOM;
      if (out_len == 0) sel_outcome_only++;
    end
    j.row_first = -1;
    j.row_last  = -1;
    j.rows_sent = 0;
    return j;
  endfunction

  // Choose the symbol count of the next data beat
  function automatic int unsigned row_count_of(job_c j, int unsigned index);
    int unsigned left;
    left = j.out_data.size() - index;
    if (left > OUT_SYMS) left = OUT_SYMS;
    case (j.row_mode)
      ROW_FULL: return left;
      ROW_RANDOM: return rand_range(1, left);
      default: return 1;
    endcase
  endfunction

  // Fill the lanes past the count with noise, which the packer must never write
  function automatic out_beat_t data_row_of(job_c j, int unsigned index);
    sym_t [OUT_SYMS-1:0] syms;
    int unsigned count;
    count = row_count_of(j, index);
    for (int unsigned i = 0; i < OUT_SYMS; i++) begin
      syms[i] = (i < count) ? sym_t'(j.out_data[index+i]) : sym_t'(rand32());
    end
    return out_data_row(j.tag, syms, out_count_t'(count));
  endfunction

  // Count data beats that spill into the next AXI beat or the next page
  function automatic void note_row(job_c j, int unsigned index, int unsigned count);
    addr_t first;
    addr_t last;
    row_counts[count]++;
    if (abort_tags[j.tag]) begin
      row_aborts++;
      return;
    end
    first = j.dst + addr_t'(index);
    last  = first + addr_t'(count - 1);
    if ((first >> 3) != (last >> 3)) row_spills++;
    if ((first >> 12) != (last >> 12)) row_page_crossings++;
    if (j.row_first < 0) j.row_first = cycle;
    j.row_last = cycle;
    j.rows_sent++;
  endfunction

  function automatic bit agent_reset();
    return !rst_n && !allow_in_reset;
  endfunction

  // Issue jobs
  always @(posedge clk) begin
    if (agent_reset()) begin
      job_valid <= 1'b0;
      job_cur = null;
    end else begin
      if (job_valid && job_ready) begin
        if (first_take_cycle < 0) first_take_cycle = cycle;
        tag_accepted[job_cur.tag] = 1'b1;
        stream_q[job_cur.stream].push_back(job_cur);
        prod_q[job_cur.producer].push_back(job_cur);
        job_cur = null;
      end
      if (job_cur == null) begin
        job_valid <= 1'b0;
        if (jobs_left > 0 && tag_used != '1 && (allow_in_reset || !chance(job_gap_pct))) begin
          tag_t tag;
          tag = tag_t'(rand32());
          while (tag_used[tag]) tag = tag + tag_t'(1);
          job_cur = make_job(tag);
          tag_used[tag] = 1'b1;
          open_jobs[tag] = job_cur;
          jobs_left--;
          job_valid <= 1'b1;
          job <= job_record(job_cur);
        end
      end
    end
  end

  // Check the input streams
  function automatic void check_in_beat(int s, in_beat_t beat);
    job_c j;
    in_sym_t data;
    int unsigned i;
    if (stream_q[s].size() == 0) begin
      fail($sformatf("beat on input stream %0d with no job", s));
      return;
    end
    j = stream_q[s][0];
    if (j.in_seen == 0) begin
      if (!beat.is_hdr || beat.last || beat_hdr(beat.payload) != hdr_of(j)) begin
        fail($sformatf("job %0d header mismatch: got %h", j.index, beat.payload));
      end
    end else begin
      i = j.in_seen - 1;
      data = beat_sym(beat.payload);
      if (beat.is_hdr) fail($sformatf("job %0d header where data %0d expected", j.index, i));
      if (beat.payload[JOB_HDR_W-1:$bits(in_sym_t)] != '0) begin
        fail($sformatf("job %0d data beat %0d has upper payload bits set", j.index, i));
      end
      if (data.sym != u_mem.peek(j.src + i)) begin
        fail($sformatf(
             "job %0d symbol %0d: got %02h, expected %02h",
             j.index,
             i,
             data.sym,
             u_mem.peek(
                 j.src + i
             )
             ));
      end
      if (data.rel != (j.has_rel ? rel_t'(u_mem.peek(j.rel + i)) : '0)) begin
        fail($sformatf("job %0d reliability %0d: got %0d", j.index, i, data.rel));
      end
      if (data.err != (i >= j.first_bad)) begin
        fail($sformatf(
             "job %0d symbol %0d: err %0d, first bad %0d", j.index, i, data.err, j.first_bad));
      end
      if (beat.last != (i == j.in_len - 1)) begin
        fail($sformatf("job %0d symbol %0d of %0d: last %0d", j.index, i, j.in_len, beat.last));
      end
      symbols_checked++;
      if (data.err) err_symbols++;
    end
    j.in_seen++;
    if (j.in_seen == j.in_len + 1) begin
      void'(stream_q[s].pop_front());
    end
  endfunction

  always @(posedge clk) begin
    if (agent_reset()) begin
      in_ready <= '0;
    end else begin
      for (int s = 0; s < STREAMS; s++) begin
        if (in_valid[s] && in_ready[s]) begin
          check_in_beat(s, in_beat[s]);
          if (s == STREAM_DEC && !in_beat[s].is_hdr) begin
            if (dec_data_beats == 0) dec_first_cycle = cycle;
            dec_last_cycle = cycle;
            dec_data_beats++;
          end
        end
      end
      for (int s = 0; s < STREAMS; s++) begin
        in_ready[s] <= !chance(stream_stall_pct);
      end
    end
  end

  // Time the rows of a whole-row job from its first data beat
  function automatic void note_outcome(job_c j);
    int unsigned full;
    if (job_mode != MODE_ROWS || j.rows_sent == 0) return;
    full = j.out_data.size() / OUT_SYMS;
    row_beats += j.rows_sent;
    row_full_beats += full;
    row_cycles += j.row_last - j.row_first + 1;
    row_job_cycles += cycle - j.row_first + 1;
    row_jobs++;
  endfunction

  // Produce data beats, then the outcome
  always @(posedge clk) begin
    if (agent_reset()) begin
      out_valid <= '0;
      for (int p = 0; p < PRODUCERS; p++) begin
        prod_index[p] = 0;
      end
    end else begin
      for (int p = 0; p < PRODUCERS; p++) begin
        if (out_valid[p] && out_ready[p]) begin
          if (out_beat[p].is_outcome) begin
            note_outcome(prod_q[p][0]);
            prod_q[p][0].outcome_sent = 1'b1;
            void'(prod_q[p].pop_front());
            prod_index[p] = 0;
          end else begin
            note_row(prod_q[p][0], prod_index[p], int'(out_beat[p].count));
            prod_index[p] += int'(out_beat[p].count);
          end
        end
        if (!out_valid[p] || out_ready[p]) begin
          if (prod_q[p].size() > 0 && !chance(out_gap_pct)) begin
            job_c j;
            j = prod_q[p][0];
            if (j.abort && prod_index[p] >= j.abort_at) begin
              abort_tags[j.tag] <= 1'b1;
            end
            out_valid[p] <= 1'b1;
            if (prod_index[p] < j.out_data.size() && j.row_mode != ROW_SINGLE) begin
              out_beat[p] <= data_row_of(j, prod_index[p]);
            end else if (prod_index[p] < j.out_data.size()) begin
              out_beat[p] <= out_data_beat(j.tag, j.out_data[prod_index[p]]);
            end else begin
              out_beat[p] <= out_outcome_beat(j.tag, j.outcome);
            end
          end else begin
            out_valid[p] <= 1'b0;
          end
        end
      end
    end
  end

  // Check completions
  function automatic void check_cpl(completion_t c);
    job_c j;
    outcome_t expected;
    int unsigned pending;
    if (!tag_used[c.tag] || open_jobs[c.tag] == null) begin
      fail($sformatf("completion for tag %0d with no open job", c.tag));
      return;
    end
    j = open_jobs[c.tag];
    if (!j.outcome_sent) fail($sformatf("job %0d completed before its outcome beat", j.index));
    expected = j.outcome;
    if (j.write_err && expected.result < RES_MALFORMED) begin
      expected = '0;
      expected.result = RES_DATA_WRITE_ERR;
    end
    if (c.outcome != expected) begin
      fail($sformatf("job %0d outcome %h, expected %h", j.index, c.outcome, expected));
    end
    pending = u_mem.unanswered_in(j.dst, j.dst + j.out_data.size());
    if (pending != 0) begin
      fail($sformatf("job %0d completed with %0d write bursts unanswered", j.index, pending));
    end
    if (j.abort && j.abort_at == 0 && j.out_data.size() != 0 &&
        u_mem.writes_in(j.dst, j.dst + j.out_data.size()) != 0) begin
      fail($sformatf("job %0d aborted before its data, yet data was written", j.index));
    end
    if (!j.abort && !j.write_err) begin
      foreach (j.out_data[i]) begin
        if (u_mem.peek(j.dst + i) != j.out_data[i]) begin
          fail($sformatf(
               "job %0d byte %0d at %08h: %02h, expected %02h",
               j.index,
               i,
               j.dst + i,
               u_mem.peek(
                   j.dst + i
               ),
               j.out_data[i]
               ));
          break;
        end
      end
      bytes_written += j.out_data.size();
    end
    abort_tags[c.tag] <= 1'b0;
    tag_used[c.tag] = 1'b0;
    tag_accepted[c.tag] = 1'b0;
    open_jobs[c.tag] = null;
    jobs_completed++;
    if (jobs_completed % 200 == 0) begin
      $display("  %0d jobs completed, %0d symbols checked (cycle %0d)", jobs_completed,
               symbols_checked, cycle);
    end
  endfunction

  always @(posedge clk) begin
    if (agent_reset()) begin
      cpl_ready <= 1'b0;
    end else begin
      if (cpl_valid && cpl_ready) check_cpl(cpl);
      cpl_ready <= !chance(cpl_stall_pct);
    end
  end

  // Read descriptors
  always @(posedge clk) begin
    if (agent_reset()) begin
      desc_rd_valid  <= 1'b0;
      desc_rsp_ready <= 1'b0;
    end else begin
      if (desc_rd_valid && desc_rd_ready) begin
        if (first_desc_cycle < 0) first_desc_cycle = cycle;
        for (int b = 0; b < 4; b++) begin
          desc_exp.push_back(
              '{queue_id: desc_rd.queue_id, data: u_mem.peek_word(desc_rd.addr + addr_t'(8 * b)),
              err: read_err_at(desc_rd.addr + addr_t'(8 * b)), last: b == 3});
        end
      end
      if (!desc_rd_valid || desc_rd_ready) begin
        if (desc_left > 0 && (allow_in_reset || !chance(desc_gap_pct))) begin
          addr_t addr;
          desc_arena += addr_t'(32 * rand_range(1, 4));
          addr = desc_arena;
          preload(addr, 32);
          if (chance(desc_err_pct)) begin
            if (chance(50)) u_mem.add_error(1'b0, addr, addr + 32, RESP_SLVERR);
            else u_mem.add_error(1'b0, addr + addr_t'(8 * (rand32() % 4)), addr + 32, RESP_SLVERR);
          end
          desc_left--;
          desc_rd_valid <= 1'b1;
          desc_rd <= '{queue_id: queue_t'(rand32()), addr: addr};
        end else begin
          desc_rd_valid <= 1'b0;
        end
      end
      if (desc_rsp_valid && desc_rsp_ready) begin
        if (desc_exp.size() == 0) begin
          fail("descriptor beat with no read outstanding");
        end else begin
          desc_beat_s e;
          e = desc_exp.pop_front();
          if (desc_rsp.queue_id != e.queue_id || desc_rsp.data != e.data ||
              desc_rsp.err != e.err || desc_rsp.last != e.last) begin
            fail($sformatf(
                 "descriptor beat q%0d %h err %0d last %0d, expected q%0d %h %0d %0d",
                 desc_rsp.queue_id,
                 desc_rsp.data,
                 desc_rsp.err,
                 desc_rsp.last,
                 e.queue_id,
                 e.data,
                 e.err,
                 e.last
                 ));
          end
          desc_beats_checked++;
          if (e.err) desc_err_beats++;
        end
      end
      desc_rsp_ready <= !chance(desc_rsp_stall_pct);
    end
  end

  // Write status records
  always @(posedge clk) begin
    if (agent_reset()) begin
      stat_wr_valid <= 1'b0;
    end else begin
      if (stat_wr_valid && stat_wr_ready) begin
        if (first_stat_cycle < 0) first_stat_cycle = cycle;
        stat_exp.push_back(stat_cur);
      end
      if (!stat_wr_valid || stat_wr_ready) begin
        if (stat_left > 0 && (allow_in_reset || !chance(stat_gap_pct))) begin
          stat_arena += addr_t'(16 * rand_range(1, 3));
          stat_cur.addr   = stat_arena;
          stat_cur.record = {rand32(), rand32(), rand32(), rand32()};
          if (chance(stat_err_pct)) begin
            u_mem.add_error(1'b1, stat_cur.addr + addr_t'(8 * (rand32() % 2)), stat_cur.addr + 16,
                            RESP_SLVERR);
          end
          stat_cur.err = write_err_at(stat_cur.addr) || write_err_at(stat_cur.addr + 8);
          u_mem.add_window(stat_cur.addr, stat_cur.addr + 16);
          for (int i = 0; i < 16; i++) begin
            if (stat_cur.err) wild[stat_cur.addr+i] = 1'b1;
            else expect_mem[stat_cur.addr+i] = stat_cur.record[i*8+:8];
          end
          stat_left--;
          stat_wr_valid <= 1'b1;
          stat_wr <= '{
              queue_id: queue_t'(rand32()),
              addr: stat_cur.addr,
              record: stat_cur.record
          };
        end else begin
          stat_wr_valid <= 1'b0;
        end
      end
      if (stat_rsp_valid) begin
        if (stat_exp.size() == 0) begin
          fail("status response with no write outstanding");
        end else begin
          stat_s e;
          e = stat_exp.pop_front();
          if (stat_rsp_err != e.err) begin
            fail($sformatf(
                 "status write at %08h: err %0d, expected %0d", e.addr, stat_rsp_err, e.err));
          end
          if (!e.err && {u_mem.peek_word(e.addr + 8), u_mem.peek_word(e.addr)} != e.record) begin
            fail($sformatf("status record at %08h not in memory at its response", e.addr));
          end
          stats_checked++;
          if (e.err) stat_err_count++;
        end
      end
    end
  end

  // Watch for jobs open on two or more producers at once
  always @(posedge clk) begin
    int producers;
    producers = 0;
    for (int p = 0; p < PRODUCERS; p++) begin
      if (prod_q[p].size() > 0) producers++;
    end
    if (producers >= 2) multi_open_cycles++;

    // Outcome-only beats taken while another producer has a job open
    if (rst_n && out_valid[PROD_RES] && out_ready[PROD_RES]) begin
      if (!out_beat[PROD_RES].is_outcome) fail("data beat on the outcome-only port");
      res_outcomes++;
      if (prod_q[PROD_ENC].size() + prod_q[PROD_HDD].size() + prod_q[PROD_SEL].size() != 0) begin
        res_beside_others++;
      end
    end
  end

  // Count AXI traffic and check the rules the memory model leaves to this test
  always @(posedge clk) begin
    if (!rst_n) begin
      reads_open  = 0;
      aw_taken    = 0;
      wlast_taken = 0;
    end else begin
      if (!rready || !bready) fail("RREADY or BREADY low out of reset");
      if (arvalid && arready) begin
        if (araddr[2:0] != '0) fail($sformatf("read address %08h not beat aligned", araddr));
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
      end
      if (awvalid && awready) begin
        if (awaddr[2:0] != '0) fail($sformatf("write address %08h not beat aligned", awaddr));
        aw_taken++;
      end
      if (wvalid && wready) begin
        if (wlast_taken > aw_taken) fail("write data beyond WLAST before its address");
        if (wlast) wlast_taken++;
      end
      if (rvalid && rready) begin
        if (rresp == RESP_SLVERR) read_errors_sent++;
        if (rlast) begin
          reads_open--;
          axi_reads++;
        end
      end
      if (bvalid && bready) begin
        if (bresp == RESP_SLVERR) write_errors_sent++;
        axi_writes++;
      end
    end
  end

  // Vary the write response delay
  always @(negedge clk) begin
    u_mem.set_latency(READ_LATENCY, rand_range(2, 9), 0);
  end

  // Check busy while a job is open or a transaction outstanding
  always @(negedge clk) begin
    if (rst_n && !busy && (tag_accepted != '0 || u_mem.read_queue.size() != 0 ||
                           u_mem.write_queue.size() != 0 || u_mem.unanswered.size() != 0)) begin
      fail("busy low with a job open or a transaction outstanding");
    end
  end

  // Check that nothing is accepted or offered after the first reset edge
  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
    end else begin
      reset_cycles = 0;
    end
    if (reset_cycles > 1) begin
      if (awvalid || wvalid || arvalid || rready || bready) fail("AXI active in reset");
      if (desc_rd_ready || job_ready || stat_wr_ready || out_ready != '0) begin
        fail("a ready is high in reset");
      end
      if (in_valid != '0 || desc_rsp_valid || cpl_valid || stat_rsp_valid) begin
        fail("a valid is high in reset");
      end
    end
  end

  // Phase control
  function automatic bit traffic_done();
    if (jobs_left != 0 || job_cur != null || tag_used != '0) return 1'b0;
    for (int s = 0; s < STREAMS; s++) begin
      if (stream_q[s].size() != 0) return 1'b0;
    end
    for (int p = 0; p < PRODUCERS; p++) begin
      if (prod_q[p].size() != 0) return 1'b0;
    end
    if (desc_left != 0 || desc_rd_valid || desc_exp.size() != 0) return 1'b0;
    if (stat_left != 0 || stat_wr_valid || stat_exp.size() != 0) return 1'b0;
    return 1'b1;
  endfunction

  task automatic set_quiet();
    job_mode = MODE_MIXED;
    job_gap_pct = 0;
    stream_stall_pct = 0;
    out_gap_pct = 0;
    cpl_stall_pct = 0;
    desc_gap_pct = 0;
    desc_rsp_stall_pct = 0;
    stat_gap_pct = 0;
    out_data_pct = 0;
    abort_pct = 0;
    read_err_pct = 0;
    write_err_pct = 0;
    desc_err_pct = 0;
    stat_err_pct = 0;
    cross_pct = 0;
    long_pct = 0;
    wide_pct = 0;
    sel_pct = 50;
    u_mem.set_stalls(0, 0, 0);
    u_mem.set_gaps(0, 0);
  endtask

  task automatic set_backpressure(int unsigned pct);
    job_gap_pct = pct;
    stream_stall_pct = pct;
    out_gap_pct = pct;
    cpl_stall_pct = pct;
    desc_gap_pct = pct;
    desc_rsp_stall_pct = pct;
    stat_gap_pct = pct;
    u_mem.set_stalls(pct, pct, pct);
    u_mem.set_gaps(pct, pct);
  endtask

  // Start a phase from the quiet settings
  task automatic set_traffic(traffic_s mix);
    set_quiet();
    set_backpressure(mix.backpressure);
    cross_pct = mix.crossing;
    long_pct = mix.long_jobs;
    out_data_pct = mix.out_data;
    write_err_pct = mix.write_err;
    abort_pct = mix.abort;
    read_err_pct = mix.read_err;
    desc_err_pct = mix.desc_err;
    stat_err_pct = mix.stat_err;
    wide_pct = mix.wide;
    jobs_left = mix.jobs;
    desc_left = mix.descs;
    stat_left = mix.stats;
  endtask

  task automatic wait_done(string name);
    int unsigned waited;
    int unsigned idle;
    waited = 0;
    while (!traffic_done()) begin
      @(negedge clk);
      waited++;
      if (waited > PHASE_CYCLES_MAX) begin
        $display(
            "FAIL: %s hung: jobs left %0d, open tags %h, streams %0d/%0d, producers %0d/%0d/%0d/%0d, desc %0d, status %0d",
            name, jobs_left, tag_used, stream_q[0].size(), stream_q[1].size(),
            prod_q[0].size(), prod_q[1].size(), prod_q[2].size(), prod_q[3].size(), desc_exp.size(),
            stat_exp.size());
        $fatal(1, "FAIL: %s did not finish", name);
      end
    end
    idle = 0;
    while (busy) begin
      @(negedge clk);
      idle++;
      if (idle > IDLE_CYCLES_MAX) begin
        fail($sformatf("%s: busy still high %0d cycles after the last transfer", name, idle));
        break;
      end
    end
  endtask

  task automatic run_phase(string name);
    int unsigned jobs_before;
    int unsigned symbols_before;
    int unsigned errors_before;
    longint start;
    jobs_before = jobs_completed;
    symbols_before = symbols_checked;
    errors_before = errors + u_mem.violations;
    start = cycle;
    $display("Phase %s: %0d jobs, %0d descriptor reads, %0d status writes", name, jobs_left,
             desc_left, stat_left);
    wait_done(name);
    $display("  done in %0d cycles: %0d jobs, %0d symbols, %0d new failures", cycle - start,
             jobs_completed - jobs_before, symbols_checked - symbols_before,
             errors + u_mem.violations - errors_before);
  endtask

  // Check every written byte against the expected image
  task automatic check_memory();
    int unsigned checked;
    checked = 0;
    foreach (u_mem.memory[addr]) begin
      if (expect_mem.exists(addr)) begin
        if (u_mem.memory[addr] != expect_mem[addr]) begin
          fail($sformatf(
               "memory at %08h: %02h, expected %02h", addr, u_mem.memory[addr], expect_mem[addr]));
        end
        checked++;
      end else if (!wild.exists(addr) && !preloaded.exists(addr)) begin
        fail($sformatf("memory at %08h written outside every buffer", addr));
      end
    end
    foreach (expect_mem[addr]) begin
      if (!u_mem.memory.exists(addr)) begin
        fail($sformatf("memory at %08h never written", addr));
      end
    end
    $display("Memory image: %0d bytes checked", checked);
  endtask

  // Drop everything in flight at a reset
  task automatic clear_scoreboard();
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (open_jobs[t] != null) begin
        foreach (open_jobs[t].out_data[i]) begin
          expect_mem.delete(open_jobs[t].dst + i);
          wild[open_jobs[t].dst+i] = 1'b1;
        end
      end
      open_jobs[t] = null;
    end
    foreach (stat_exp[i]) begin
      for (int b = 0; b < 16; b++) begin
        expect_mem.delete(stat_exp[i].addr + b);
        wild[stat_exp[i].addr+b] = 1'b1;
      end
    end
    if (stat_wr_valid) begin
      for (int b = 0; b < 16; b++) begin
        expect_mem.delete(stat_cur.addr + b);
        wild[stat_cur.addr+b] = 1'b1;
      end
    end
    tag_used = '0;
    tag_accepted = '0;
    abort_tags = '0;
    job_cur = null;
    for (int s = 0; s < STREAMS; s++) begin
      stream_q[s].delete();
    end
    for (int p = 0; p < PRODUCERS; p++) begin
      prod_q[p].delete();
    end
    desc_exp.delete();
    stat_exp.delete();
  endtask

  initial begin
    real rate;
    if (!$value$plusargs("SEED=%d", seed)) seed = SEED_DEFAULT;
    $display("tb_dma: seed %0d, read latency %0d cycles", seed, READ_LATENCY);
    rng = seed * 32'h2545_F491 + 32'h9E37_79B9;
    first_take_cycle = 0;
    first_desc_cycle = 0;
    first_stat_cycle = 0;
    errors = 0;
    resets_done = 0;
    reset_cycles = 0;
    allow_in_reset = 1'b0;
    jobs_left = 0;
    desc_left = 0;
    stat_left = 0;
    jobs_made = 0;
    jobs_completed = 0;
    symbols_checked = 0;
    err_symbols = 0;
    bytes_written = 0;
    write_err_jobs = 0;
    abort_jobs = 0;
    early_abort_jobs = 0;
    page_crossings = 0;
    long_jobs = 0;
    full_jobs = 0;
    desc_beats_checked = 0;
    desc_err_beats = 0;
    stats_checked = 0;
    stat_err_count = 0;
    multi_open_cycles = 0;
    res_outcomes = 0;
    res_aborted = 0;
    res_beside_others = 0;
    dec_data_beats = 0;
    dec_first_cycle = 0;
    dec_last_cycle = 0;
    axi_reads = 0;
    axi_writes = 0;
    reads_open = 0;
    reads_open_max = 0;
    read_errors_sent = 0;
    write_errors_sent = 0;
    aw_taken = 0;
    wlast_taken = 0;
    foreach (row_counts[c]) row_counts[c] = 0;
    row_spills = 0;
    row_page_crossings = 0;
    row_aborts = 0;
    sel_outcome_only = 0;
    row_beats = 0;
    row_full_beats = 0;
    row_cycles = 0;
    row_job_cycles = 0;
    row_jobs = 0;
    tag_used = '0;
    tag_accepted = '0;
    abort_tags = '0;
    in_arena = IN_BASE;
    dst_arena = DST_BASE;
    stat_arena = STAT_BASE;
    desc_arena = DESC_BASE;
    cycle = 0;
    job_cur = null;
    for (int t = 0; t < NUM_TAGS; t++) open_jobs[t] = null;
    set_quiet();

    // Reset from a random state
    rst_n = 1'b0;
    @(negedge clk);
    u_mem.set_seed(seed);
    repeat (RESET_CYCLES_MIN + 1) @(negedge clk);
    resets_done++;
    rst_n = 1'b1;
    repeat (4) @(negedge clk);

    // Descriptor reads with and without errors
    set_traffic('{backpressure: 30, desc_err: 25, descs: 80, default: 0});
    run_phase("descriptor reads");

    // Input streams of every operation, aligned anywhere, crossing pages
    set_traffic('{backpressure: 20, crossing: 40, long_jobs: 30, jobs: 300, default: 0});
    run_phase("input streams");

    // Input read errors
    set_traffic('{backpressure: 20, crossing: 30, read_err: 60, jobs: 150, default: 0});
    run_phase("read errors");

    // Output writes on three producers, write errors, aborts, status records
    set_traffic('{backpressure: 25, crossing: 40, long_jobs: 40, out_data: 80, write_err: 15,
                  abort: 10, stat_err: 15, wide: 50, jobs: 300, stats: 120, default: 0});
    run_phase("writes");
    if (multi_open_cycles == 0) fail("never more than one producer had a job open");

    // Everything at once under heavy backpressure
    set_traffic('{backpressure: 50, crossing: 30, long_jobs: 30, out_data: 60, write_err: 10,
                  abort: 10, read_err: 15, desc_err: 10, stat_err: 10, wide: 50, jobs: 200,
                  descs: 60, stats: 60, default: 0});
    run_phase("mixed traffic");

    // Soft engine rows of 1 to 8 symbols, unaligned and across pages, with aborts
    set_traffic('{backpressure: 25, crossing: 60, long_jobs: 30, out_data: 85, write_err: 10,
                  abort: 20, wide: 100, jobs: 300, stats: 40, default: 0});
    sel_pct = 80;
    run_phase("rows");
    check_memory();

    // Throughput of back-to-back RS(255,223) decodes at the memory latency
    set_quiet();
    job_mode = MODE_THROUGHPUT;
    dec_data_beats = 0;
    jobs_left = THROUGHPUT_JOBS;
    run_phase("throughput");
    rate = real'(dec_data_beats) / real'(dec_last_cycle - dec_first_cycle + 1);
    $display("Throughput: %0d symbols in %0d cycles, %.3f symbols per cycle (minimum %.2f)",
             dec_data_beats, dec_last_cycle - dec_first_cycle + 1, rate, THROUGHPUT_MIN);
    if (dec_data_beats != THROUGHPUT_JOBS * 255) fail("throughput run lost symbols");
    if (rate < THROUGHPUT_MIN) fail("input stream below the required rate");

    // Whole rows at the soft engine port with no backpressure
    set_quiet();
    job_mode  = MODE_ROWS;
    jobs_left = ROW_JOBS;
    run_phase("row throughput");
    rate = real'(row_cycles) / real'(row_beats);
    $display(
        "Row throughput: %0d data beats (%0d of 8 symbols) in %0d cycles, %.3f cycles per beat (maximum %.2f), %.1f cycles per job to its outcome",
        row_beats, row_full_beats, row_cycles, rate, ROW_CYCLES_MAX,
        real'(row_job_cycles) / real'(row_jobs));
    if (row_jobs != ROW_JOBS) fail("row throughput run lost jobs");
    if (rate > ROW_CYCLES_MAX) fail("soft engine port below one beat per cycle");

    // Reset in mid-traffic, then traffic again from the first cycle
    set_traffic('{backpressure: 20, crossing: 30, out_data: 70, wide: 50, jobs: 400, descs: 100,
                  stats: 100, default: 0});
    $display("Phase reset: traffic, then reset in its middle");
    repeat (3000) @(negedge clk);
    if (!busy || tag_used == '0) fail("no traffic in flight when reset was applied");
    jobs_left = 0;
    desc_left = 0;
    stat_left = 0;
    rst_n = 1'b0;
    @(negedge clk);
    clear_scoreboard();
    repeat (RESET_CYCLES_MIN) @(negedge clk);
    resets_done++;
    jobs_left = 150;
    desc_left = 40;
    stat_left = 40;
    allow_in_reset = 1'b1;
    @(negedge clk);
    rst_n = 1'b1;
    allow_in_reset = 1'b0;
    release_cycle = cycle;
    first_take_cycle = -1;
    first_desc_cycle = -1;
    first_stat_cycle = -1;
    run_phase("after reset");
    if (first_take_cycle != release_cycle || first_desc_cycle != release_cycle ||
        first_stat_cycle != release_cycle) begin
      fail($sformatf(
           "first transfers after reset late: job %0d, descriptor %0d, status %0d",
           first_take_cycle - release_cycle,
           first_desc_cycle - release_cycle,
           first_stat_cycle - release_cycle
           ));
    end
    check_memory();

    // Report
    $display(
        "Summary: %0d jobs, %0d symbols (%0d flagged), %0d bytes written, %0d page crossings, %0d long jobs (%0d of 256 symbols), %0d resets",
        jobs_completed, symbols_checked, err_symbols, bytes_written, page_crossings, long_jobs,
        full_jobs, resets_done);
    $display(
        "Summary: %0d write-error jobs, %0d aborted jobs (%0d before their data), %0d descriptor beats (%0d errors), %0d status records (%0d errors)",
        write_err_jobs, abort_jobs, early_abort_jobs, desc_beats_checked, desc_err_beats,
        stats_checked, stat_err_count);
    $display(
        "Summary: %0d AXI reads, %0d AXI writes, at most %0d reads outstanding, %0d cycles with two or more producers busy",
        axi_reads, axi_writes, reads_open_max, multi_open_cycles);
    $display(
        "Summary: %0d outcome-only RESUME beats (%0d of them aborts), %0d taken while another producer had a job open",
        res_outcomes, res_aborted, res_beside_others);
    $display(
        "Summary: data beats by symbol count 1..8: %0d %0d %0d %0d %0d %0d %0d %0d, %0d across an AXI beat, %0d across a page, %0d dropped by an abort, %0d soft engine jobs without data",
        row_counts[1], row_counts[2], row_counts[3], row_counts[4], row_counts[5], row_counts[6],
        row_counts[7], row_counts[8], row_spills, row_page_crossings, row_aborts, sel_outcome_only);
    if (read_errors_sent == 0 || write_errors_sent == 0 || err_symbols == 0 ||
        desc_err_beats == 0 || stat_err_count == 0 || write_err_jobs == 0 || early_abort_jobs == 0 ||
        page_crossings == 0 || full_jobs == 0 || res_outcomes == 0 || res_aborted == 0 ||
        res_beside_others == 0 || row_spills == 0 || row_page_crossings == 0 || row_aborts == 0 ||
        sel_outcome_only == 0) begin
      fail("a fault case was never exercised");
    end
    for (int c = 1; c <= OUT_SYMS; c++) begin
      if (row_counts[c] == 0) fail($sformatf("no data beat of %0d symbols was sent", c));
    end
    errors += u_mem.violations;
    if (errors != 0) begin
      $fatal(1, "FAIL: %0d mismatches", errors);
    end
    $display("PASS: tb_dma");
    $finish;
  end

endmodule
