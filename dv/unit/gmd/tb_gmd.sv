// Soft engine unit testbench

module tb_gmd;
  import bth_pkg::*;
  import bth_gmd_pkg::*;

  localparam int RESET_CYCLES = int'(RESET_CYCLES_MIN) + 2;
  localparam int WATCHDOG_CYCLES = 20000;
  localparam int TAIL_VALUES = 4 * LANES;
  localparam int BODY_VALUES = 3 * LANES;
  localparam int TAIL_BUDGET = 70;
  localparam int BODY_BUDGET = 8 * 32 + 16;

  // One pass and everything the model expects of it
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
    int tag;
    int queue;
    int slot;
    int policy;
    int thresh;
    int accept;
    int park;
    int ctx;
    int op;
    int base_cps;
    int budget;
    int abort_after;
    byte unsigned tail[LANES];
    byte unsigned tau[LANES];
    byte unsigned sigma[LANES];
    byte unsigned deriv[LANES];
    byte unsigned poly[LANES+1];
    int unsigned script[$];
    int cp_m[$];
    int cp_steps[$];
    int cp_low[$];
    int cp_order[$];
    byte unsigned tail_values[$];
    int body_row[$];
    int body_m[$];
    int unsigned body_roots[$];
    byte unsigned body_values[$];
    int cand_m[$];
    int cand_valid[$];
    int cand_errors[$];
    int cand_erased[$];
    int fix_position[$];
    byte unsigned fix_value[$];
  } gmd_pass;

  // Ports
  logic clk;
  logic rst_n;
  logic rec_valid;
  logic rec_ready;
  tail_rec_t rec;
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
  logic [NUM_TAGS-1:0] abort_tags;
  logic busy;

  bth_gmd u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_rec_valid       (rec_valid),
      .o_rec_ready       (rec_ready),
      .i_rec             (rec),
      .o_hdr_valid       (hdr_valid),
      .i_hdr_ready       (hdr_ready),
      .o_hdr             (hdr),
      .o_tail_valid      (tail_valid),
      .i_tail_ready      (tail_ready),
      .o_tail            (tail_beat),
      .o_body_valid      (body_valid),
      .i_body_ready      (body_ready),
      .o_body            (body_beat),
      .o_end_valid       (end_valid),
      .i_end_ready       (end_ready),
      .o_end             (end_beat),
      .o_start_row       (start_row),
      .i_abort_tags      (abort_tags),
      .o_busy            (busy)
  );

  // Run state
  string vec_dir;
  string set_name;
  gmd_pass current;
  bit have_current;
  int cycle;
  int mismatches;
  int mismatches_max = 10;
  int passes_checked;
  int beats_checked;
  int candidates_checked;
  int valid_candidates;
  int ready_pct;
  int other_abort_pct;

  // Progress of the current pass, kept by the monitors
  bit accepted;
  bit in_pass;
  int accept_cycle;
  int tail_done_cycle;
  int body_done_cycle;
  int hdr_seen;
  int tail_seen;
  int body_seen;
  bit end_seen;
  gmd_end_t end_taken;
  byte unsigned seen_tail[$];
  byte unsigned seen_body[$];
  int unsigned seen_roots[$];

  // Worst case cycle counts
  int tail_cycles_max;
  int body_cycles_max;
  int pass_cycles_max;
  int kept_cycles_max;
  int resume_cycles_max;

  `include "set_check.svh"

  // Field arithmetic, built here from the polynomial alone
  byte unsigned gf_exp[512];
  int gf_log[256];

  function automatic void build_field();
    int value;
    value = 1;
    for (int power = 0; power < 255; power++) begin
      gf_exp[power] = byte'(value);
      gf_log[value] = power;
      value = value << 1;
      if ((value & 'h100) != 0) begin
        value = value ^ int'(FIELD_POLY);
      end
    end
    for (int power = 255; power < 512; power++) begin
      gf_exp[power] = gf_exp[power-255];
    end
  endfunction

  function automatic byte unsigned gmul(byte unsigned a, byte unsigned b);
    if (a == 0 || b == 0) begin
      return 0;
    end
    return gf_exp[gf_log[a]+gf_log[b]];
  endfunction

  function automatic byte unsigned gdiv(byte unsigned a, byte unsigned b);
    if (b == 0) begin
      fail("division by zero in a value formula");
      return 0;
    end
    if (a == 0) begin
      return 0;
    end
    return gf_exp[gf_log[a]+255-gf_log[b]];
  endfunction

  function automatic byte unsigned alpha_neg(int power);
    return gf_exp[(255-(power%255))%255];
  endfunction

  // Location and value scale of a position
  function automatic byte unsigned location_of(gmd_pass p, int position);
    int cyclic;
    cyclic = (p.ext != 0) ? 255 : p.n;
    if (p.ext != 0 && position == 255) begin
      return 0;
    end
    return alpha_neg(cyclic - 1 - position);
  endfunction

  function automatic byte unsigned scale_of(gmd_pass p, int position);
    int cyclic;
    cyclic = (p.ext != 0) ? 255 : p.n;
    if (p.ext != 0 && position == 255) begin
      return 1;
    end
    return alpha_neg(((cyclic - 1 - position) * (p.first_root + p.check - 1)) % 255);
  endfunction

  // Read one vector file
  `include "vector_file.svh"

  task automatic load_set(string name, ref gmd_pass passes[$]);
    int fd;
    int pass_count;
    int count;
    int unsigned value;
    byte unsigned row[$];
    passes.delete();
    fd = open_vector_file(vec_dir, name);
    expect_token(fd, "passes");
    void'($fscanf(fd, "%d", pass_count));
    for (int index = 0; index < pass_count; index++) begin
      gmd_pass p;
      p.script.delete();
      p.cp_m.delete();
      p.cp_steps.delete();
      p.cp_low.delete();
      p.cp_order.delete();
      p.tail_values.delete();
      p.body_row.delete();
      p.body_m.delete();
      p.body_roots.delete();
      p.body_values.delete();
      p.cand_m.delete();
      p.cand_valid.delete();
      p.cand_errors.delete();
      p.cand_erased.delete();
      p.fix_position.delete();
      p.fix_value.delete();
      expect_token(fd, "pass");
      void'($fscanf(fd, "%s", p.name));
      expect_token(fd, "code");
      if ($fscanf(
              fd,
              "%d %d %d %d %h %d %d %d %d %d",
              p.n,
              p.ext,
              p.check,
              p.first_root,
              p.punct,
              p.held,
              p.m_max,
              p.steps,
              p.checkpoints,
              p.rows
          ) != 10) begin
        $fatal(1, "FAIL: bad code line in %s", p.name);
      end
      expect_token(fd, "job");
      if ($fscanf(
              fd,
              "%d %d %d %d %d %d %d %d %d %d %d %d",
              p.tag,
              p.queue,
              p.slot,
              p.policy,
              p.thresh,
              p.accept,
              p.park,
              p.ctx,
              p.op,
              p.base_cps,
              p.budget,
              p.abort_after
          ) != 12) begin
        $fatal(1, "FAIL: bad job line in %s", p.name);
      end
      expect_token(fd, "tail");
      row.delete();
      read_bytes(fd, row, LANES, "tail");
      foreach (p.tail[i]) p.tail[i] = row[i];
      expect_token(fd, "tau");
      row.delete();
      read_bytes(fd, row, LANES, "tau");
      foreach (p.tau[i]) p.tau[i] = row[i];
      expect_token(fd, "sigma");
      row.delete();
      read_bytes(fd, row, LANES, "sigma");
      foreach (p.sigma[i]) p.sigma[i] = row[i];
      expect_token(fd, "deriv");
      row.delete();
      read_bytes(fd, row, LANES, "deriv");
      foreach (p.deriv[i]) p.deriv[i] = row[i];
      expect_token(fd, "poly");
      row.delete();
      read_bytes(fd, row, LANES + 1, "poly");
      foreach (p.poly[i]) p.poly[i] = row[i];
      expect_token(fd, "script");
      void'($fscanf(fd, "%d", count));
      if (count != p.steps) begin
        $fatal(1, "FAIL: script length of %s", p.name);
      end
      for (int i = 0; i < count; i++) begin
        void'($fscanf(fd, "%h", value));
        p.script.push_back(value);
      end
      for (int c = 0; c < p.checkpoints; c++) begin
        int fields[4];
        expect_token(fd, "cp");
        void'($fscanf(fd, "%d %d %d %d", fields[0], fields[1], fields[2], fields[3]));
        p.cp_m.push_back(fields[0]);
        p.cp_steps.push_back(fields[1]);
        p.cp_low.push_back(fields[2]);
        p.cp_order.push_back(fields[3]);
      end
      for (int c = 0; c < p.checkpoints; c++) begin
        int m;
        expect_token(fd, "tv");
        void'($fscanf(fd, "%d", m));
        if (m != p.cp_m[c]) begin
          $fatal(1, "FAIL: tail values of %s out of order", p.name);
        end
        read_bytes(fd, p.tail_values, TAIL_VALUES, "tail value");
      end
      if (p.base_cps < 0 || p.base_cps > p.checkpoints) begin
        $fatal(1, "FAIL: bad base checkpoint count in %s", p.name);
      end
      for (int b = 0; b < body_beats(p); b++) begin
        int body_row;
        int m;
        expect_token(fd, "bv");
        void'($fscanf(fd, "%d %d %h", body_row, m, value));
        p.body_row.push_back(body_row);
        p.body_m.push_back(m);
        p.body_roots.push_back(value);
        read_bytes(fd, p.body_values, BODY_VALUES, "body value");
      end
      for (int c = 0; c < p.checkpoints; c++) begin
        int fields[2];
        expect_token(fd, "cand");
        void'($fscanf(fd, "%d %d", fields[0], fields[1]));
        p.cand_m.push_back(fields[0]);
        p.cand_valid.push_back(fields[1]);
        for (int group = 0; group < 2; group++) begin
          void'($fscanf(fd, "%d", count));
          if (group == 0) begin
            p.cand_errors.push_back(count);
          end else begin
            p.cand_erased.push_back(count);
          end
          for (int i = 0; i < count; i++) begin
            int position;
            void'($fscanf(fd, "%d %h", position, value));
            p.fix_position.push_back(position);
            p.fix_value.push_back(byte'(value));
          end
        end
      end
      passes.push_back(p);
    end
    $fclose(fd);
    $display("tb_gmd: [%s] loaded %0d passes", name, passes.size());
  endtask

  // Body beats of a pass, one per row and checkpoint from the base count on
  function automatic int row_beats(gmd_pass p);
    return p.checkpoints - p.base_cps;
  endfunction

  function automatic int body_beats(gmd_pass p);
    return p.rows * row_beats(p);
  endfunction

  // Record of a pass as bth_newt hands it over
  function automatic tail_rec_t record_of(gmd_pass p);
    tail_rec_t r;
    r = '0;
    r.hdr.tag = tag_t'(p.tag);
    r.hdr.queue_id = queue_t'(p.queue);
    r.hdr.op = (p.op != 0) ? OP_RESUME : OP_DECODE;
    r.hdr.profile.n = len_t'(p.n);
    r.hdr.profile.ext = p.ext[0];
    r.hdr.profile.check = chk_t'(p.check);
    r.hdr.profile.first_root = sym_t'(p.first_root);
    r.hdr.profile.punct = p.punct;
    r.hdr.profile.policy = policy_e'(p.policy);
    r.hdr.profile.erase_thresh = rel_t'(p.thresh);
    r.hdr.profile.accept = gd_t'(p.accept);
    r.hdr.park = p.park[0];
    r.hdr.ctx = ctx_t'(p.ctx);
    r.slot = ws_slot_t'(p.slot);
    r.held = chk_t'(p.held);
    // The syndromes and reliabilities only pass through, so any fixed pattern of the pass will do
    r.rel_sum = rel_sum_t'(p.n * 13 + p.check);
    for (int j = 0; j < LANES; j++) begin
      r.synd[j] = sym_t'(p.tau[j] ^ p.sigma[j] ^ 8'(j));
      r.tail_rel[j] = rel_t'(int'(p.tail[j]) + j);
      r.tail[j] = p.tail[j];
      r.tau[j] = p.tau[j];
      r.sigma[j] = p.sigma[j];
      r.tail_deriv[j] = p.deriv[j];
    end
    for (int j = 0; j <= LANES; j++) begin
      r.tail_poly[j] = p.poly[j];
    end
    return r;
  endfunction

  // Drive the readies and the other tags' aborts at the falling edge
  bit hold_ready;

  always @(negedge clk) begin
    if (hold_ready) begin
      hdr_ready  <= 1'b1;
      tail_ready <= 1'b1;
      body_ready <= 1'b1;
    end else begin
      hdr_ready  <= chance(ready_pct);
      tail_ready <= chance(ready_pct);
      body_ready <= chance(ready_pct);
    end
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // Check each beat as it is taken
  always @(posedge clk) begin
    if (rst_n && have_current) begin
      if (rec_valid && rec_ready) begin
        accepted = 1'b1;
        accept_cycle = cycle;
      end
      if (in_pass && u_dut.tail_done) begin
        tail_done_cycle = cycle;
      end
      if (in_pass && u_dut.body_done) begin
        body_done_cycle = cycle;
      end
      if (hdr_valid && hdr_ready) begin
        check_hdr();
      end
      if (tail_valid && tail_ready) begin
        check_tail();
      end
      if (body_valid && body_ready) begin
        check_body();
      end
      if (end_valid && end_ready) begin
        end_seen  = 1'b1;
        end_taken = end_beat;
      end
    end
  end

  function automatic void check_hdr();
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the header view of the record is compared here
    tail_rec_t r;
    /* verilator lint_on UNUSEDSIGNAL */
    r = record_of(current);
    beats_checked++;
    if (hdr_seen != 0) begin
      fail($sformatf("%s: second pass header", current.name));
    end
    hdr_seen++;
    if (hdr.hdr != r.hdr || hdr.slot != r.slot || hdr.held != r.held || hdr.tail != r.tail ||
        hdr.synd != r.synd || hdr.rel_sum != r.rel_sum || hdr.tail_rel != r.tail_rel ||
        hdr.m_max != attempt_t'(current.m_max) || hdr.base_cps != cp_count_t'(current.base_cps)) begin
      fail($sformatf(
           "%s: pass header differs, m_max %0d base %0d expected %0d %0d",
           current.name,
           hdr.m_max,
           hdr.base_cps,
           current.m_max,
           current.base_cps
           ));
    end
  endfunction

  function automatic void check_tail();
    int c;
    c = tail_seen;
    beats_checked++;
    if (c >= current.checkpoints) begin
      fail($sformatf("%s: extra tail beat", current.name));
      return;
    end
    tail_seen++;
    if (tail_beat.cp.m != attempt_t'(current.cp_m[c]) ||
        tail_beat.cp.steps != step_count_t'(current.cp_steps[c]) ||
        tail_beat.cp.low != reg_set_e'(current.cp_low[c]) ||
        tail_beat.cp.order != order_t'(current.cp_order[c])) begin
      fail($sformatf(
           "%s: checkpoint %0d is m %0d steps %0d low %0d order %0d, expected %0d %0d %0d %0d",
           current.name,
           c,
           tail_beat.cp.m,
           tail_beat.cp.steps,
           tail_beat.cp.low,
           tail_beat.cp.order,
           current.cp_m[c],
           current.cp_steps[c],
           current.cp_low[c],
           current.cp_order[c]
           ));
    end
    for (int j = 0; j < LANES; j++) begin
      byte unsigned got[4];
      got[0] = tail_beat.lambda[j];
      got[1] = tail_beat.dlambda[j];
      got[2] = tail_beat.delta[j];
      got[3] = tail_beat.ddelta[j];
      for (int v = 0; v < 4; v++) begin
        byte unsigned want;
        want = current.tail_values[c*TAIL_VALUES+v*LANES+j];
        seen_tail.push_back(got[v]);
        if (got[v] != want) begin
          fail($sformatf(
               "%s: m %0d tail lane %0d value %0d is %02x, expected %02x",
               current.name,
               current.cp_m[c],
               j,
               v,
               got[v],
               want
               ));
        end
      end
    end
  endfunction

  function automatic void check_body();
    int b;
    int c;
    b = body_seen;
    beats_checked++;
    if (b >= body_beats(current)) begin
      fail($sformatf("%s: extra body beat", current.name));
      return;
    end
    body_seen++;
    c = current.base_cps + b % row_beats(current);
    if (body_beat.row != body_row_t'(current.body_row[b]) ||
        body_beat.cp.m != attempt_t'(current.body_m[b]) ||
        body_beat.cp.steps != step_count_t'(current.cp_steps[c]) ||
        body_beat.cp.low != reg_set_e'(current.cp_low[c]) ||
        body_beat.cp.order != order_t'(current.cp_order[c])) begin
      fail($sformatf(
           "%s: body beat %0d is row %0d m %0d, expected %0d %0d",
           current.name,
           b,
           body_beat.row,
           body_beat.cp.m,
           current.body_row[b],
           current.body_m[b]
           ));
    end
    if (body_beat.roots != current.body_roots[b]) begin
      fail($sformatf(
           "%s: row %0d m %0d roots %08x, expected %08x",
           current.name,
           current.body_row[b],
           current.body_m[b],
           body_beat.roots,
           current.body_roots[b]
           ));
    end
    seen_roots.push_back(body_beat.roots);
    for (int i = 0; i < LANES; i++) begin
      byte unsigned got[3];
      got[0] = body_beat.lambda[i];
      got[1] = body_beat.dlambda[i];
      got[2] = body_beat.k[i];
      for (int v = 0; v < 3; v++) begin
        byte unsigned want;
        want = current.body_values[b*BODY_VALUES+v*LANES+i];
        seen_body.push_back(got[v]);
        if (got[v] != want) begin
          fail($sformatf(
               "%s: row %0d m %0d lane %0d value %0d is %02x, expected %02x",
               current.name,
               current.body_row[b],
               current.body_m[b],
               i,
               v,
               got[v],
               want
               ));
        end
      end
    end
  endfunction

  // Emitted value of a tail lane at checkpoint c
  function automatic byte unsigned tail_value(int c, int value, int lane);
    return seen_tail[c*TAIL_VALUES+lane*4+value];
  endfunction

  // Emitted value of a position in the body at checkpoint c
  function automatic byte unsigned body_value(gmd_pass p, int c, int value, int position);
    int beat;
    beat = (position / LANES) * row_beats(p) + c - p.base_cps;
    return seen_body[beat*BODY_VALUES+(position%LANES)*3+value];
  endfunction

  function automatic byte unsigned tail_product(gmd_pass p, byte unsigned point);
    byte unsigned value;
    value = 0;
    for (int i = p.check; i >= 0; i--) begin
      value = gmul(value, point) ^ p.poly[i];
    end
    return value;
  endfunction

  // Rebuild every candidate from the emitted values and compare with the model
  function automatic void check_candidates(gmd_pass p);
    int fix;
    fix = 0;
    for (int c = 0; c < p.checkpoints; c++) begin
      int m;
      bit valid;
      int tail_lanes[$];
      int head_positions[$];
      int positions[$];
      byte unsigned values[$];
      int erased_positions[$];
      byte unsigned erased_values[$];
      m = p.cp_m[c];
      valid = 1'b0;

      // The body rows of a resume report only the new attempts
      if (c < p.base_cps) begin
        fix += p.cand_errors[c] + p.cand_erased[c];
        continue;
      end
      candidates_checked++;

      // Tail and body agree on the tail positions
      for (int j = 0; j < p.check; j++) begin
        if (body_value(
                p, c, 0, int'(p.tail[j])
            ) != tail_value(
                c, 0, j
            ) || body_value(
                p, c, 1, int'(p.tail[j])
            ) != tail_value(
                c, 1, j
            )) begin
          fail($sformatf("%s: m %0d body and tail differ at tail lane %0d", p.name, m, j));
        end
      end

      // Count the roots of an even order
      if (p.cp_order[c] % 2 == 0) begin
        for (int j = 0; j < m; j++) begin
          if (tail_value(c, 0, j) == 0) begin
            tail_lanes.push_back(j);
          end
        end
        for (int r = 0; r < p.rows; r++) begin
          for (int i = 0; i < LANES; i++) begin
            if (seen_roots[r*row_beats(p)+c-p.base_cps][i]) begin
              head_positions.push_back(r * LANES + i);
            end
          end
        end
        valid = tail_lanes.size() + head_positions.size() == p.cp_order[c] / 2;
      end

      // Values of a valid candidate, which has simple roots and no root at an erased lane
      if (valid) begin
        foreach (tail_lanes[k]) begin
          int j;
          j = tail_lanes[k];
          positions.push_back(int'(p.tail[j]));
          values.push_back(gdiv(
                           gmul(
                               tail_value(c, 3, j), scale_of(p, int'(p.tail[j]))
                           ),
                           gmul(
                               p.deriv[j], tail_value(c, 1, j))
                           ));
        end
        foreach (head_positions[k]) begin
          int t;
          t = head_positions[k];
          positions.push_back(t);
          values.push_back(gdiv(
                           gmul(
                               body_value(p, c, 2, t), scale_of(p, t)
                           ),
                           gmul(
                               tail_product(p, location_of(p, t)), body_value(p, c, 1, t))
                           ));
        end
        for (int j = m; j < p.check; j++) begin
          erased_positions.push_back(int'(p.tail[j]));
          erased_values.push_back(gdiv(
                                  gmul(
                                      tail_value(c, 2, j), scale_of(p, int'(p.tail[j]))
                                  ),
                                  gmul(
                                      p.deriv[j], tail_value(c, 0, j))
                                  ));
        end
      end

      // Compare with the model's candidate, positions in increasing order
      if (p.cand_m[c] != m || (p.cand_valid[c] != 0) != valid) begin
        fail($sformatf(
             "%s: candidate m %0d valid %0d, model m %0d valid %0d",
             p.name,
             m,
             valid,
             p.cand_m[c],
             p.cand_valid[c]
             ));
      end
      if (valid) begin
        valid_candidates++;
        sort_pairs(positions, values);
        sort_pairs(erased_positions, erased_values);
        if (positions.size() != p.cand_errors[c]) begin
          fail($sformatf(
               "%s: m %0d has %0d errors, model %0d", p.name, m, positions.size(), p.cand_errors[c]
               ));
        end else begin
          foreach (positions[i]) begin
            if (positions[i] != p.fix_position[fix+i] || values[i] != p.fix_value[fix+i]) begin
              fail($sformatf(
                   "%s: m %0d error at %0d value %02x, model %0d %02x",
                   p.name,
                   m,
                   positions[i],
                   values[i],
                   p.fix_position[fix+i],
                   p.fix_value[fix+i]
                   ));
            end
          end
        end
        fix += p.cand_errors[c];
        if (erased_positions.size() != p.cand_erased[c]) begin
          fail($sformatf(
               "%s: m %0d has %0d erasures, model %0d",
               p.name,
               m,
               erased_positions.size(),
               p.cand_erased[c]
               ));
        end else begin
          foreach (erased_positions[i]) begin
            if (erased_positions[i] != p.fix_position[fix+i] ||
                erased_values[i] != p.fix_value[fix+i]) begin
              fail($sformatf(
                   "%s: m %0d erasure at %0d value %02x, model %0d %02x",
                   p.name,
                   m,
                   erased_positions[i],
                   erased_values[i],
                   p.fix_position[fix+i],
                   p.fix_value[fix+i]
                   ));
            end
          end
        end
        fix += p.cand_erased[c];
      end else begin
        fix += p.cand_errors[c] + p.cand_erased[c];
      end
    end
  endfunction

  function automatic void sort_pairs(ref int positions[$], ref byte unsigned values[$]);
    for (int i = 1; i < positions.size(); i++) begin
      for (int j = i; j > 0 && positions[j-1] > positions[j]; j--) begin
        int position;
        byte unsigned value;
        position = positions[j];
        positions[j] = positions[j-1];
        positions[j-1] = position;
        value = values[j];
        values[j] = values[j-1];
        values[j-1] = value;
      end
    end
  endfunction

  // Compare the stored step script, which no port reads out
  task automatic check_script(gmd_pass p);
    for (int index = 0; index < p.steps; index++) begin
      if (32'(u_dut.u_script.script_r[index]) != p.script[index]) begin
        fail($sformatf(
             "%s: script step %0d is %08x, expected %08x",
             p.name,
             index,
             32'(u_dut.u_script.script_r[index]),
             p.script[index]
             ));
      end
    end
  endtask

  task automatic check_start(gmd_pass p);
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the starting-row view of the record is compared here
    tail_rec_t r;
    /* verilator lint_on UNUSEDSIGNAL */
    r = record_of(p);
    if (start_row.check != r.hdr.profile.check || start_row.tau != r.tau ||
        start_row.sigma != r.sigma || start_row.deriv != r.tail_deriv ||
        start_row.poly != r.tail_poly) begin
      fail($sformatf("%s: saved starting row differs from the record", p.name));
    end
  endtask

  // Clear the progress of the monitors for a new pass
  function automatic void begin_pass(gmd_pass p);
    current = p;
    have_current = 1'b1;
    accepted = 1'b0;
    in_pass = 1'b0;
    hdr_seen = 0;
    tail_seen = 0;
    body_seen = 0;
    end_seen = 1'b0;
    tail_done_cycle = -1;
    body_done_cycle = -1;
    seen_tail.delete();
    seen_body.delete();
    seen_roots.delete();
  endfunction

  // Run one pass after gap idle cycles, with an abort of its tag after abort_after cycles when
  // that is not negative
  task automatic run_pass(gmd_pass p, int gap, int abort_after, bit measure);
    int waited;
    int body_rows_seen;
    int per_row;
    bit aborted;
    begin_pass(p);
    per_row = (row_beats(p) > 0) ? row_beats(p) : 1;
    abort_tags = '0;
    for (int t = 0; t < NUM_TAGS; t++) begin
      if (t != p.tag && chance(other_abort_pct)) begin
        abort_tags[t] = 1'b1;
      end
    end

    // Offer the record
    repeat (gap) @(negedge clk);
    rec = record_of(p);
    rec_valid = 1'b1;
    waited = 0;
    while (!accepted) begin
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [%s] %s not accepted", set_name, p.name);
      end
    end
    rec_valid = 1'b0;
    rec = '0;
    in_pass = 1'b1;

    // Wait for the end, aborting on the way when asked
    waited = 0;
    aborted = 1'b0;
    body_rows_seen = -1;
    while (!end_valid) begin
      if (abort_after >= 0 && waited == abort_after) begin
        abort_tags[p.tag] = 1'b1;
        aborted = 1'b1;
        body_rows_seen = body_seen / per_row;
      end
      @(negedge clk);
      waited++;
      if (waited > WATCHDOG_CYCLES) begin
        $fatal(1, "FAIL: [%s] %s has no end after %0d cycles", set_name, p.name, waited);
      end
    end

    // Every beat of the pass comes before the end
    if (hdr_seen != 1 || tail_seen != p.checkpoints) begin
      fail($sformatf(
           "%s: %0d headers and %0d tail beats before the end, expected 1 and %0d",
           p.name,
           hdr_seen,
           tail_seen,
           p.checkpoints
           ));
    end
    if (!aborted && body_seen != body_beats(p)) begin
      fail($sformatf("%s: %0d body beats, expected %0d", p.name, body_seen, body_beats(p)));
    end
    if (aborted && ((body_seen % per_row) != 0 || body_seen / per_row > body_rows_seen + 2)) begin
      fail($sformatf(
           "%s: aborted with %0d body beats after %0d rows", p.name, body_seen, body_rows_seen));
    end
    check_start(p);
    check_script(p);
    if (!aborted) begin
      check_candidates(p);
    end

    // Take the end beat
    repeat ($urandom % 3) @(negedge clk);
    end_ready = 1'b1;
    @(negedge clk);
    end_ready = 1'b0;
    if (!end_seen) begin
      fail($sformatf("%s: end beat not taken", p.name));
    end else if (end_taken.aborted != (body_seen != body_beats(p)) ||
                 end_taken.steps != step_count_t'(p.steps) ||
                 end_taken.checkpoints != cp_count_t'(p.checkpoints)) begin
      fail($sformatf(
           "%s: end beat aborted %0d steps %0d checkpoints %0d, expected %0d %0d %0d",
           p.name,
           end_taken.aborted,
           end_taken.steps,
           end_taken.checkpoints,
           body_seen != body_beats(p),
           p.steps,
           p.checkpoints
           ));
    end
    if (abort_after >= 0) begin
      $display("tb_gmd: [%s] %s ended after %0d of %0d rows, %0d rows sent when the tag aborted",
               set_name, p.name, body_seen / per_row, p.rows, body_rows_seen);
    end
    @(negedge clk);
    if (busy) begin
      fail($sformatf("%s: busy after the end beat", p.name));
    end
    abort_tags = '0;
    in_pass = 1'b0;

    // Report the cycle counts of the worst-case words
    if (measure) begin
      int tail_cycles;
      int body_cycles;
      int pass_cycles;
      tail_cycles = tail_done_cycle - accept_cycle;
      body_cycles = body_done_cycle - tail_done_cycle;
      pass_cycles = body_done_cycle - accept_cycle;
      $display("tb_gmd: [%s] %s steps %0d, tail row %0d cycles, body rows %0d cycles, pass %0d",
               set_name, p.name, p.steps, tail_cycles, body_cycles, pass_cycles);
      if (tail_cycles > tail_cycles_max) tail_cycles_max = tail_cycles;
      if (body_cycles > body_cycles_max) body_cycles_max = body_cycles;
      if (p.park != 0 && pass_cycles > kept_cycles_max) kept_cycles_max = pass_cycles;
      if (p.park == 0 && pass_cycles > pass_cycles_max) pass_cycles_max = pass_cycles;
      if (p.n == 255 && p.check == 32 &&
          (tail_cycles > TAIL_BUDGET || body_cycles > BODY_BUDGET)) begin
        fail($sformatf(
             "%s: %0d tail and %0d body cycles exceed %0d and %0d",
             p.name,
             tail_cycles,
             body_cycles,
             TAIL_BUDGET,
             BODY_BUDGET
             ));
      end
    end

    // Report the continuation of an RS(255,223) resume from the end of its tail row
    if (p.op != 0 && p.n == 255 && p.check == 32 && !aborted) begin
      report_resume(p);
    end
    passes_checked++;
  endtask

  function automatic void report_resume(gmd_pass p);
    int cycles;
    if (body_beats(p) == 0) begin
      $display("tb_gmd: [%s] %s resumes with no new attempt, no body row run", set_name, p.name);
      if (body_done_cycle >= 0) begin
        fail($sformatf("%s: body rows ran without a new attempt", p.name));
      end
      return;
    end
    cycles = body_done_cycle - tail_done_cycle;
    $display("tb_gmd: [%s] %s resumes at step %0d of %0d, checkpoint %0d of %0d, body rows done %0d cycles after the tail row",
             set_name, p.name, p.cp_steps[p.base_cps-1], p.steps, p.base_cps, p.checkpoints,
             cycles);
    if (cycles > resume_cycles_max && p.budget > 0) begin
      resume_cycles_max = cycles;
    end
    if (p.budget > 0 && cycles > p.budget) begin
      fail($sformatf("%s: body rows done %0d cycles after the tail row, budget %0d", p.name,
                     cycles, p.budget));
    end
  endfunction

  task automatic apply_reset();
    rst_n = 1'b0;
    rec_valid = 1'b0;
    end_ready = 1'b0;
    repeat (RESET_CYCLES) begin
      @(negedge clk);
      if (hdr_valid || tail_valid || body_valid || end_valid || rec_ready) begin
        fail("a valid or ready is high in reset");
      end
    end
    rst_n = 1'b1;
  endtask

  task automatic run_set(string name, int ready, int abort_pct, bit measure);
    gmd_pass passes[$];
    int start_beats;
    set_name = name;
    load_set(name, passes);
    start_beats = beats_checked;
    other_abort_pct = abort_pct;
    foreach (passes[i]) begin
      // Take every beat at once in a pass with a cycle budget
      hold_ready = (ready >= 100) || (passes[i].budget > 0);
      ready_pct = (ready > 0) ? ready : 30 + int'($urandom % 71);
      run_pass(passes[i], int'($urandom % 3), passes[i].abort_after, measure);
      if (i % 40 == 39) begin
        $display("tb_gmd: [%s] %0d of %0d passes checked", name, i + 1, passes.size());
      end
    end
    $display("tb_gmd: [%s] %0d passes, %0d beats checked", name, passes.size(),
             beats_checked - start_beats);
  endtask

  // Reset in the middle of passes, each followed at once by a checked pass
  task automatic run_resets();
    gmd_pass passes[$];
    set_name = "reset";
    load_set("special", passes);
    hold_ready = 1'b0;
    ready_pct = 70;
    other_abort_pct = 0;
    for (int trial = 0; trial < 6; trial++) begin
      gmd_pass p;
      int delay;
      p = passes[$urandom%passes.size()];
      begin_pass(p);
      rec = record_of(p);
      rec_valid = 1'b1;
      while (!accepted) @(negedge clk);
      rec_valid = 1'b0;
      delay = 1 + int'($urandom % (p.steps + 40));
      repeat (delay) @(negedge clk);
      $display("tb_gmd: [reset] %s reset after %0d cycles", p.name, delay);
      apply_reset();
      run_pass(passes[$urandom%passes.size()], 0, -1, 1'b0);
    end
  endtask

  // Abort the pass's tag in the tail row and at random rows, other tags aborting around it
  task automatic run_aborts();
    gmd_pass passes[$];
    set_name = "abort";
    load_set("worst", passes);
    hold_ready = 1'b0;
    ready_pct = 80;
    other_abort_pct = 20;
    for (int trial = 0; trial < 8; trial++) begin
      int after;
      after = (trial < 2) ? 5 + int'($urandom % 50) : 60 + int'($urandom % 280);
      $display("tb_gmd: [abort] %s tag aborted after %0d cycles", passes[trial].name, after);
      run_pass(passes[trial], int'($urandom % 3), after, 1'b0);
    end
  endtask

  initial begin
    vec_dir = vector_folder();
    build_field();
    cycle = 0;
    mismatches = 0;
    passes_checked = 0;
    beats_checked = 0;
    candidates_checked = 0;
    valid_candidates = 0;
    tail_cycles_max = 0;
    body_cycles_max = 0;
    pass_cycles_max = 0;
    kept_cycles_max = 0;
    resume_cycles_max = 0;
    have_current = 1'b0;
    abort_tags = '0;
    rec = '0;
    hold_ready = 1'b1;
    ready_pct = 100;
    set_name = "setup";
    apply_reset();

    run_set("worst", 100, 0, 1'b1);
    run_set("special", 60, 10, 1'b0);
    run_set("random", 0, 10, 1'b0);
    run_set("resume", 0, 10, 1'b0);
    run_resets();
    run_aborts();

    $display("tb_gmd: %0d passes, %0d beats, %0d candidates (%0d valid) checked", passes_checked,
             beats_checked, candidates_checked, valid_candidates);
    $display("tb_gmd: worst RS(255,223) tail row %0d cycles, body rows %0d cycles, pass %0d cycles",
             tail_cycles_max, body_cycles_max, pass_cycles_max);
    $display("tb_gmd: worst RS(255,223) pass holding a context %0d cycles", kept_cycles_max);
    $display("tb_gmd: worst RS(255,223) resume of 8 extra steps, body rows done %0d cycles after the tail row",
             resume_cycles_max);
    if (mismatches != 0 || passes_checked == 0 || valid_candidates == 0) begin
      $fatal(1, "FAIL: %0d mismatches", mismatches);
    end
    $display("PASS: tb_gmd");
    $finish;
  end

endmodule
