// Loopback check of the AXI memory model and the APB BFM

module tb_bfm_selftest;

  localparam realtime CLOCK_HALF = 7.8125ns;
  localparam int unsigned LATENCY = 40;
  localparam int unsigned REGS = 4;

  logic                   clk;
  logic                   rst_n;
  longint unsigned        cycle;
  int unsigned            errors;

  // AXI manager side
  logic                   awvalid;
  logic                   awready;
  logic            [31:0] awaddr;
  logic            [ 7:0] awlen;
  logic                   wvalid;
  logic                   wready;
  logic            [63:0] wdata;
  logic            [ 7:0] wstrb;
  logic                   wlast;
  logic                   bvalid;
  logic                   bready;
  logic            [ 3:0] bid;
  logic            [ 1:0] bresp;
  logic                   arvalid;
  logic                   arready;
  logic            [31:0] araddr;
  logic            [ 7:0] arlen;
  logic                   rvalid;
  logic                   rready;
  logic            [ 3:0] rid;
  logic            [63:0] rdata;
  logic            [ 1:0] rresp;
  logic                   rlast;

  // APB
  logic                   psel;
  logic                   penable;
  logic                   pwrite;
  logic            [11:0] paddr;
  logic            [31:0] pwdata;
  logic            [ 3:0] pstrb;
  logic            [ 2:0] pprot;
  logic                   pready;
  logic            [31:0] prdata;
  logic                   pslverr;

  // Handshakes sampled at the clock edge
  logic                   aw_taken;
  logic                   w_taken;
  logic                   ar_taken;
  int unsigned            b_count;
  longint unsigned        b_cycle;
  logic            [ 1:0] b_resp_seen;
  longint unsigned        ar_cycles       [$];

  // Read data and the cycle each burst's first beat arrived
  logic            [63:0] beats           [$];
  logic            [ 1:0] beat_resps      [$];
  longint unsigned        first_beat_cycle[$];
  bit                     in_burst;

  initial begin
    clk = 1'b0;
    forever #(CLOCK_HALF) clk = ~clk;
  end

  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  function automatic void check(bit condition, string message);
    if (!condition) begin
      errors++;
      $display("[%0d] ERROR %s", cycle, message);
    end
  endfunction

  bth_axi_mem #(
      .READ_LATENCY(LATENCY),
      .SEED        (7)
  ) u_mem (
      .clk    (clk),
      .rst_n  (rst_n),
      .awvalid(awvalid),
      .awready(awready),
      .awid   (4'd0),
      .awaddr (awaddr),
      .awlen  (awlen),
      .awsize (3'd3),
      .awburst(2'b01),
      .awlock (1'b0),
      .awcache(4'b0011),
      .awprot (3'd0),
      .awqos  (4'd0),
      .wvalid (wvalid),
      .wready (wready),
      .wdata  (wdata),
      .wstrb  (wstrb),
      .wlast  (wlast),
      .bvalid (bvalid),
      .bready (bready),
      .bid    (bid),
      .bresp  (bresp),
      .arvalid(arvalid),
      .arready(arready),
      .arid   (4'd0),
      .araddr (araddr),
      .arlen  (arlen),
      .arsize (3'd3),
      .arburst(2'b01),
      .arlock (1'b0),
      .arcache(4'b0011),
      .arprot (3'd0),
      .arqos  (4'd0),
      .rvalid (rvalid),
      .rready (rready),
      .rid    (rid),
      .rdata  (rdata),
      .rresp  (rresp),
      .rlast  (rlast)
  );

  bth_apb_bfm u_apb (.*);

  // Small APB completer: four registers, up to two wait states, PSLVERR above them.
  // It ignores PPROT and the byte offset, as the register block does.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [2:0] prot_ignored;
  logic [1:0] offset_ignored;
  /* verilator lint_on UNUSEDSIGNAL */
  assign prot_ignored   = pprot;
  assign offset_ignored = paddr[1:0];
  logic [31:0] regs[REGS];
  logic [1:0] wait_left;
  logic [1:0] wait_next;

  assign pready  = rst_n && psel && penable && wait_left == 0;
  assign pslverr = pready && int'(paddr[11:2]) >= REGS;
  assign prdata  = (pready && !pwrite && !pslverr) ? regs[paddr[3:2]] : '0;

  always @(posedge clk) begin
    if (!rst_n) begin
      wait_left <= 2'd0;
      wait_next <= 2'd0;
      foreach (regs[i]) regs[i] <= '0;
    end else begin
      if (psel && !penable) begin
        wait_left <= wait_next;
        wait_next <= (wait_next == 2'd2) ? 2'd0 : wait_next + 2'd1;
      end else if (psel && penable && wait_left != 0) begin
        wait_left <= wait_left - 2'd1;
      end
      if (pready && pwrite && !pslverr) begin
        for (int lane = 0; lane < 4; lane++) begin
          if (pstrb[lane]) regs[paddr[3:2]][8*lane+:8] <= pwdata[8*lane+:8];
        end
      end
    end
  end

  // Collect read beats, noting when each burst's first beat arrives
  always @(posedge clk) begin
    if (rst_n && rvalid && rready) begin
      beats.push_back(rdata);
      beat_resps.push_back(rresp);
      if (!in_burst) first_beat_cycle.push_back(cycle);
      in_burst <= !rlast;
      check(rid == '0, "RID echoes ARID");
    end
  end

  assign rready = rst_n;
  assign bready = rst_n;

  task automatic write_burst(logic [31:0] addr, logic [7:0] len, logic [63:0] data[],
                             logic [7:0] strb[], output logic [1:0] resp);
    int unsigned responses = b_count;
    awvalid = 1'b1;
    awaddr  = addr;
    awlen   = len;
    do @(negedge clk); while (!aw_taken);
    awvalid = 1'b0;
    for (int i = 0; i <= int'(len); i++) begin
      wvalid = 1'b1;
      wdata  = data[i];
      wstrb  = strb[i];
      wlast  = (i == int'(len));
      do @(negedge clk); while (!w_taken);
    end
    wvalid = 1'b0;
    wlast  = 1'b0;
    while (b_count == responses) @(negedge clk);
    resp = b_resp_seen;
  endtask

  task automatic read_address(logic [31:0] addr, logic [7:0] len);
    arvalid = 1'b1;
    araddr  = addr;
    arlen   = len;
    do @(negedge clk); while (!ar_taken);
    arvalid = 1'b0;
  endtask

  always @(posedge clk) begin
    aw_taken <= awvalid && awready;
    w_taken  <= wvalid && wready;
    ar_taken <= arvalid && arready;
    if (arvalid && arready) ar_cycles.push_back(cycle);
    if (bvalid && bready) begin
      b_count     <= b_count + 1;
      b_cycle     <= cycle;
      b_resp_seen <= bresp;
      check(bid == '0, "BID echoes AWID");
    end
  end

  initial begin
    logic        [63:0] data   [];
    logic        [ 7:0] strb   [];
    logic        [ 1:0] resp;
    logic        [31:0] value;
    logic               error;
    bit                 done;
    int unsigned        waited;

    errors = 0;
    rst_n = 1'b0;
    awvalid = 1'b0;
    wvalid = 1'b0;
    arvalid = 1'b0;
    wlast = 1'b0;
    b_count = 0;
    in_burst = 1'b0;
    repeat (10) @(negedge clk);
    rst_n = 1'b1;

    // APB writes with strobes, reads, wait states and PSLVERR
    $display("[%0d] selftest: APB BFM against a small completer", cycle);
    u_apb.write(12'h004, 32'hA1B2C3D4, 4'hF, error, done, waited);
    check(done && !error, "APB write to a register");
    u_apb.write(12'h004, 32'h55667788, 4'h5, error, done, waited);
    u_apb.read(12'h004, value, error, done, waited);
    check(done && !error && value == 32'hA166C388, $sformatf(
          "APB strobed write read back %08h", value));
    check(waited <= 2, "APB wait states counted");
    u_apb.write(12'h040, 32'h1, 4'hF, error, done, waited);
    check(done && error, "APB PSLVERR on an unmapped address");
    u_apb.read(12'h040, value, error, done, waited);
    check(done && error && value == 0, "APB read error returns 0");

    // Unaligned write burst and read back
    u_mem.set_perf_window(32'h0000_1000, 32'h0000_1100, 32'h0000_2000, 32'h0000_2100);
    $display("[%0d] selftest: AXI write and read back, unaligned", cycle);
    data = new[3];
    strb = new[3];
    data[0] = 64'h0706050403020100;
    data[1] = 64'h0F0E0D0C0B0A0908;
    data[2] = 64'h1716151413121110;
    strb[0] = 8'hF8;
    strb[1] = 8'hFF;
    strb[2] = 8'h0F;
    write_burst(32'h0000_1003, 8'd2, data, strb, resp);
    check(resp == 2'b00, "write burst OKAY");
    check(u_mem.peek(32'h1003) == 8'h03 && u_mem.peek(32'h1013) == 8'h13, "bytes landed");
    check(u_mem.peek(32'h1014) == (8'h14 ^ 8'h5A), "bytes beyond the strobes untouched");
    check(u_mem.violations == 0, "no violation on a legal burst");

    // Latency and in-order responses for several outstanding reads
    $display("[%0d] selftest: outstanding reads, latency and backpressure", cycle);
    u_mem.set_stalls(30, 30, 30);
    u_mem.set_gaps(30, 30);
    read_address(32'h0000_1000, 8'd2);
    read_address(32'h0000_1008, 8'd0);
    read_address(32'h0000_1010, 8'd1);
    repeat (LATENCY * 4) @(negedge clk);
    check(beats.size() == 6, $sformatf("six read beats, got %0d", beats.size()));
    if (beats.size() == 6) begin
      check(beats[0][31:24] == 8'h03 && beats[1] == 64'h0F0E0D0C0B0A0908, "first burst data");
      check(beats[3] == 64'h0F0E0D0C0B0A0908, "second burst data in order");
      check(beats[5][7:0] == (8'h18 ^ 8'h5A), "unwritten bytes read as the fill pattern");
    end
    check(first_beat_cycle.size() == 3 && ar_cycles.size() == 3, "three bursts");
    foreach (first_beat_cycle[i]) begin
      check(first_beat_cycle[i] - ar_cycles[i] >= longint'(LATENCY), $sformatf(
            "burst %0d came after %0d cycles", i, first_beat_cycle[i] - ar_cycles[i]));
    end

    // Error ranges for reads and writes
    $display("[%0d] selftest: error responses by address range", cycle);
    u_mem.add_error(1'b0, 32'h0000_1008, 32'h0000_1010, 2'b10);
    u_mem.add_error(1'b1, 32'h0000_2000, 32'h0000_2001, 2'b11);
    beats.delete();
    beat_resps.delete();
    read_address(32'h0000_1000, 8'd2);
    repeat (LATENCY * 3) @(negedge clk);
    check(
        beat_resps.size() == 3 && beat_resps[0] == 2'b00 && beat_resps[1] == 2'b10 && beat_resps[2] == 2'b00,
        "SLVERR on the faulty beat only");
    data = new[1];
    strb = new[1];
    data[0] = 64'hFFFF_FFFF_FFFF_FFFF;
    strb[0] = 8'h01;
    write_burst(32'h0000_2000, 8'd0, data, strb, resp);
    check(resp == 2'b11, "DECERR on a faulty write");
    check(u_mem.peek(32'h2000) == 8'h5A, "a failed write leaves memory unchanged");
    check(
        u_mem.perf_seen_read && u_mem.perf_last_write - u_mem.perf_first_read == b_cycle - ar_cycles[0],
        "throughput window runs from the first read address to the last write response");
    check(u_mem.last_handshake != 0, "handshakes seen");
    u_mem.clear_errors();

    // Buffer windows count stray writes
    $display("[%0d] selftest: write outside the allowed buffers", cycle);
    u_mem.add_window(32'h0000_3000, 32'h0000_3008);
    write_burst(32'h0000_3008, 8'd0, data, strb, resp);
    check(u_mem.violations == 1, "stray write counted");
    u_mem.clear_windows();

    if (errors != 0) begin
      $display("FAIL tb_bfm_selftest (%0d errors)", errors);
      $fatal(1, "selftest failed");
    end
    $display("PASS tb_bfm_selftest");
    $finish;
  end

endmodule
