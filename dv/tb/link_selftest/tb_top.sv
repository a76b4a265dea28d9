// Link monitor self-test on bth_gmd alone

module tb_top;
  import bth_pkg::*;
  import bth_gmd_pkg::*;

  localparam int RESET_CYCLES = int'(RESET_CYCLES_MIN) + 2;
  localparam int WAIT_LIMIT = 20000;

  logic            clk;
  logic            rst_n;
  longint unsigned cycle;

  // Counts the bound monitor updates
  int unsigned     error_count = 0;
  int unsigned     link_monitors = 0;
  int unsigned     link_passes_seen = 0;
  int unsigned     link_required_seen = 0;

  logic            rec_valid;
  logic            rec_ready;
  tail_rec_t       rec;
  logic            hdr_valid;
  logic            hdr_ready;
  gmd_hdr_t        hdr;
  logic            tail_valid;
  logic            tail_ready;
  gmd_tail_cp_t    tail_beat;
  logic            body_valid;
  logic            body_ready;
  gmd_body_cp_t    body_beat;
  logic            end_valid;
  logic            end_ready;
  gmd_end_t        end_beat;
  gmd_start_t      start_row;
  logic            busy;

  function automatic void fail(string message);
    error_count++;
    $display("[%0d] ERROR %s", cycle, message);
  endfunction

  initial clk = 1'b0;
  always #5 clk = ~clk;

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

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
      .i_abort_tags      ('0),
      .o_busy            (busy)
  );

  // Count the records and end beats taken
  int unsigned recs_taken;
  int unsigned ends_taken;
  always @(posedge clk) begin
    if (!rst_n) begin
      recs_taken <= 0;
      ends_taken <= 0;
    end else begin
      if (rec_valid && rec_ready) recs_taken <= recs_taken + 1;
      if (end_valid && end_ready) ends_taken <= ends_taken + 1;
    end
  end

  // Stall every channel at random so that beats come ahead of their header
  always @(negedge clk) begin
    hdr_ready  <= ($urandom % 4) != 0;
    tail_ready <= ($urandom % 4) != 0;
    body_ready <= ($urandom % 4) != 0;
    end_ready  <= ($urandom % 3) != 0;
  end

  // Read the starting rows of the expected passes
  task automatic load(string path, ref tail_rec_t records[$]);
    int fd;
    int count;
    fd = $fopen(path, "r");
    if (fd == 0 || $fscanf(fd, "%d", count) != 1) begin
      $display("FAIL link_selftest");
      $fatal(1, "cannot read %s", path);
    end
    for (int index = 0; index < count; index++) begin
      tail_rec_t                          r;
      int                                 fields[13];
      logic      [          31:0]         punct;
      logic      [LANES*SYM_W-1:0]        synd;
      logic      [LANES*SYM_W-1:0]        tail;
      logic      [LANES*SYM_W-1:0]        tau;
      logic      [LANES*SYM_W-1:0]        sigma;
      logic      [LANES*SYM_W-1:0]        deriv;
      logic      [LANES*REL_W-1:0]        tail_rel;
      logic      [(LANES+1)*SYM_W-1:0]    poly;
      r = '0;
      void'($fscanf(fd, "%d %d %d %d %h %d %d %d %d %d %d %d %d %d %h %h %h %h %h %h %h", fields[0],
                    fields[1], fields[2], fields[3], punct, fields[4], fields[5], fields[6], fields[7],
                    fields[12], fields[8], fields[9], fields[10], fields[11], synd, tail_rel, tail,
                    tau, sigma, deriv, poly));
      r.hdr.tag = tag_t'(index);
      r.hdr.queue_id = queue_t'(fields[7]);
      r.hdr.op = op_e'(fields[12]);
      r.hdr.profile.n = len_t'(fields[0]);
      r.hdr.profile.ext = fields[1][0];
      r.hdr.profile.check = chk_t'(fields[2]);
      r.hdr.profile.first_root = sym_t'(fields[3]);
      r.hdr.profile.punct = punct;
      r.hdr.profile.policy = policy_e'(fields[4]);
      r.hdr.profile.erase_thresh = rel_t'(fields[5]);
      r.hdr.profile.accept = gd_t'(fields[6]);
      r.hdr.park = fields[8][0];
      r.hdr.ctx = ctx_t'(fields[9]);
      r.held = chk_t'(fields[10]);
      r.rel_sum = rel_sum_t'(fields[11]);
      r.synd = synd;
      r.tail_rel = tail_rel;
      r.tail = tail;
      r.tau = tau;
      r.sigma = sigma;
      r.tail_deriv = deriv;
      r.tail_poly = poly;
      records.push_back(r);
    end
    $fclose(fd);
  endtask

  // Offer one record and wait for the end of its pass
  task automatic run_pass(tail_rec_t r);
    int          waited = 0;
    int unsigned recs = recs_taken;
    int unsigned ends = ends_taken;
    rec = r;
    rec_valid = 1'b1;
    while (recs_taken == recs) @(negedge clk);
    rec_valid = 1'b0;
    while (ends_taken == ends) begin
      @(negedge clk);
      waited++;
      if (waited > WAIT_LIMIT) begin
        $display("FAIL link_selftest");
        $fatal(1, "no end beat after %0d cycles", waited);
      end
    end
    @(negedge clk);
  endtask

  initial begin
    string     dir;
    tail_rec_t records[$];
    tail_rec_t stray;
    int unsigned clean_errors;
    bit        passed;
    if (!$value$plusargs("SCENARIO=%s", dir)) begin
      $display("FAIL link_selftest");
      $fatal(1, "no +SCENARIO given");
    end
    load({dir, "/gmd_records.txt"}, records);
    rst_n = 1'b0;
    rec_valid = 1'b0;
    rec = '0;
    repeat (RESET_CYCLES) @(negedge clk);
    rst_n = 1'b1;

    // Run every expected pass, each must match without a mismatch
    foreach (records[i]) begin
      run_pass(records[i]);
      if (i % 8 == 7) $display("[%0d] %0d of %0d passes run", cycle, i + 1, records.size());
    end
    clean_errors = error_count;

    // Run a pass whose first syndrome the model does not know, the monitor must flag it
    stray = records[0];
    stray.synd[0] = ~stray.synd[0];
    run_pass(stray);
    repeat (20) @(negedge clk);

    $display("[%0d] %0d passes matched, %0d errors on them, %0d errors on the stray pass", cycle,
             link_passes_seen, clean_errors, error_count - clean_errors);
    passed = link_monitors == 1 && records.size() != 0 && link_passes_seen == records.size() &&
        clean_errors == 0 && error_count - clean_errors == 1;
    if (passed) begin
      $display("PASS link_selftest");
      $finish;
    end else begin
      $display("FAIL link_selftest");
      $fatal(1, "link monitor self-test failed");
    end
  end

endmodule
