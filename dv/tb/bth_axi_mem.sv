// AXI4 subordinate memory model

module bth_axi_mem #(
    parameter int unsigned ADDR_W = 32,
    parameter int unsigned DATA_W = 64,
    parameter int unsigned ID_W = 4,
    parameter int unsigned READ_LATENCY = 40,
    parameter int unsigned WRITE_LATENCY = 4,
    parameter int unsigned READS_MAX = 8,
    parameter int unsigned WRITES_MAX = 16,
    parameter int unsigned BURST_MAX = 16,
    parameter bit CHECK_ATTRIBUTES = 1'b1,
    parameter int unsigned SEED = 1
) (
    input  logic                clk,
    input  logic                rst_n,
    input  logic                awvalid,
    output logic                awready,
    input  logic [    ID_W-1:0] awid,
    input  logic [  ADDR_W-1:0] awaddr,
    input  logic [         7:0] awlen,
    input  logic [         2:0] awsize,
    input  logic [         1:0] awburst,
    input  logic                awlock,
    input  logic [         3:0] awcache,
    input  logic [         2:0] awprot,
    input  logic [         3:0] awqos,
    input  logic                wvalid,
    output logic                wready,
    input  logic [  DATA_W-1:0] wdata,
    input  logic [DATA_W/8-1:0] wstrb,
    input  logic                wlast,
    output logic                bvalid,
    input  logic                bready,
    output logic [    ID_W-1:0] bid,
    output logic [         1:0] bresp,
    input  logic                arvalid,
    output logic                arready,
    input  logic [    ID_W-1:0] arid,
    input  logic [  ADDR_W-1:0] araddr,
    input  logic [         7:0] arlen,
    input  logic [         2:0] arsize,
    input  logic [         1:0] arburst,
    input  logic                arlock,
    input  logic [         3:0] arcache,
    input  logic [         2:0] arprot,
    input  logic [         3:0] arqos,
    output logic                rvalid,
    input  logic                rready,
    output logic [    ID_W-1:0] rid,
    output logic [  DATA_W-1:0] rdata,
    output logic [         1:0] rresp,
    output logic                rlast
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BEAT_SIZE = $clog2(BEAT_BYTES);
  localparam int unsigned PAGE_BYTES = 4096;
  localparam int unsigned VIOLATIONS_SHOWN = 20;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  typedef logic [ADDR_W-1:0] address_t;

  typedef struct {
    logic [ID_W-1:0] id;
    address_t        addr;
    int unsigned     beats;
    longint unsigned due;
    bit              status;
  } burst_t;

  typedef struct {
    logic [DATA_W-1:0]     data;
    logic [BEAT_BYTES-1:0] strb;
    logic                  last;
  } write_beat_t;

  typedef struct {
    logic [ID_W-1:0] id;
    logic [1:0]      resp;
    longint unsigned due;
    bit              timed;
  } write_resp_t;

  typedef struct {
    address_t   lo;
    address_t   hi;
    logic [1:0] resp;
  } range_t;

  typedef struct {
    address_t    lo;
    address_t    hi;
    int unsigned cycles;
  } slow_write_t;

  // Storage and bookkeeping
  logic [7:0] memory[address_t];
  int unsigned write_order[address_t];
  int unsigned read_order[address_t];
  int unsigned read_hits[address_t];
  int unsigned write_count;
  int unsigned read_count;
  int unsigned write_mark;
  int unsigned read_mark;
  int unsigned violations;
  longint unsigned cycle;

  // Run-time settings
  int unsigned read_latency;
  int unsigned write_latency;
  int unsigned latency_jitter;
  longint unsigned last_read_due;
  int unsigned aw_stall_pct;
  int unsigned w_stall_pct;
  int unsigned ar_stall_pct;
  int unsigned r_gap_pct;
  int unsigned b_gap_pct;
  logic [31:0] rng_state;
  range_t read_errors[$];
  range_t write_errors[$];
  range_t windows[$];
  range_t read_windows[$];
  range_t descriptor_rings[$];
  range_t status_rings[$];
  slow_write_t slow_writes[$];
  longint unsigned last_handshake;
  address_t rbeat_addr;

  // Throughput window
  address_t perf_read_lo;
  address_t perf_read_hi;
  address_t perf_write_lo;
  address_t perf_write_hi;
  longint unsigned perf_first_read;
  longint unsigned perf_last_write;
  bit perf_seen_read;

  // Channel state
  burst_t read_queue[$];
  burst_t write_queue[$];
  write_beat_t beat_queue[$];
  write_resp_t resp_queue[$];
  range_t unanswered[$];
  int unsigned read_beat;
  int unsigned write_beat;
  logic [7:0] staged_data[$];
  address_t staged_addr[$];
  int unsigned reads_outstanding;
  int unsigned writes_outstanding;
  logic wlast_error;
  logic wstrb_error;
  bit bresp_timed;

  function automatic logic [31:0] next_random();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  function automatic int unsigned jitter_draw();
    if (latency_jitter == 0) begin
      return 0;
    end
    return next_random() % (latency_jitter + 1);
  endfunction

  function automatic bit chance(int unsigned percent);
    if (percent == 0) begin
      return 1'b0;
    end
    return (next_random() % 100) < percent;
  endfunction

  // Count a rule violation; the testbench reports the total in its verdict
  function automatic void violation(string rule);
    violations++;
    if (violations <= VIOLATIONS_SHOWN) begin
      $display("[%0d] ERROR bth_axi_mem: %s", cycle, rule);
    end
  endfunction

  // Backdoor access
  function automatic void poke(address_t addr, logic [7:0] value);
    memory[addr] = value;
  endfunction

  function automatic logic [7:0] peek(address_t addr);
    if (memory.exists(addr)) begin
      return memory[addr];
    end
    return 8'(addr[7:0] ^ 8'h5A);
  endfunction

  function automatic logic [63:0] peek_word(address_t addr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) begin
      value[8*i+:8] = peek(addr + address_t'(i));
    end
    return value;
  endfunction

  function automatic address_t beat_of(address_t addr);
    return addr & ~address_t'(BEAT_BYTES - 1);
  endfunction

  // Order of the last committed write to a beat, 0 when none since the mark
  function automatic int unsigned written_order(address_t addr);
    address_t beat = beat_of(addr);
    if (write_order.exists(beat) && write_order[beat] > write_mark) begin
      return write_order[beat];
    end
    return 0;
  endfunction

  function automatic int unsigned writes_in(address_t lo, address_t hi);
    int unsigned count = 0;
    for (address_t beat = beat_of(lo); beat < hi; beat += address_t'(BEAT_BYTES)) begin
      if (written_order(beat) != 0) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic int unsigned reads_in(address_t lo, address_t hi);
    int unsigned count = 0;
    for (address_t beat = beat_of(lo); beat < hi; beat += address_t'(BEAT_BYTES)) begin
      if (read_order.exists(beat) && read_order[beat] > read_mark) begin
        count++;
      end
    end
    return count;
  endfunction

  // Write bursts between their last data beat and their response
  function automatic int unsigned unanswered_in(address_t lo, address_t hi);
    int unsigned count = 0;
    foreach (unanswered[i]) begin
      if (lo < unanswered[i].hi && unanswered[i].lo < hi) begin
        count++;
      end
    end
    return count;
  endfunction

  function automatic void mark();
    write_mark = write_count;
    read_mark  = read_count;
  endfunction

  // Number of reads of one beat since the mark
  function automatic int unsigned read_times(address_t addr);
    address_t beat = beat_of(addr);
    if (read_hits.exists(beat) && read_order[beat] > read_mark) begin
      return read_hits[beat];
    end
    return 0;
  endfunction

  // Settings
  function automatic void set_latency(int unsigned read_cycles, int unsigned write_cycles,
                                      int unsigned jitter);
    read_latency   = read_cycles;
    write_latency  = write_cycles;
    latency_jitter = jitter;
  endfunction

  function automatic void set_stalls(int unsigned aw_pct, int unsigned w_pct, int unsigned ar_pct);
    aw_stall_pct = aw_pct;
    w_stall_pct  = w_pct;
    ar_stall_pct = ar_pct;
  endfunction

  function automatic void set_gaps(int unsigned r_pct, int unsigned b_pct);
    r_gap_pct = r_pct;
    b_gap_pct = b_pct;
  endfunction

  function automatic void set_seed(logic [31:0] seed);
    rng_state = (seed == 0) ? 32'h1 : seed;
  endfunction

  function automatic void add_error(bit is_write, address_t lo, address_t hi, logic [1:0] resp);
    range_t entry;
    entry.lo   = lo;
    entry.hi   = hi;
    entry.resp = resp;
    if (is_write) begin
      write_errors.push_back(entry);
    end else begin
      read_errors.push_back(entry);
    end
  endfunction

  function automatic void clear_errors();
    read_errors.delete();
    write_errors.delete();
  endfunction

  // One later write burst that overlaps the range gets its own response latency
  function automatic void add_slow_write(address_t lo, address_t hi, int unsigned cycles);
    slow_write_t entry;
    entry.lo     = lo;
    entry.hi     = hi;
    entry.cycles = cycles;
    slow_writes.push_back(entry);
  endfunction

  // Take the latency of a burst, using up the slow entry that it meets
  function automatic int unsigned latency_of_write(address_t lo, address_t hi);
    foreach (slow_writes[i]) begin
      if (lo < slow_writes[i].hi && slow_writes[i].lo < hi) begin
        int unsigned cycles = slow_writes[i].cycles;
        slow_writes.delete(i);
        return cycles;
      end
    end
    return write_latency;
  endfunction

  function automatic void add_window(address_t lo, address_t hi);
    range_t entry;
    entry.lo   = lo;
    entry.hi   = hi;
    entry.resp = RESP_OKAY;
    windows.push_back(entry);
  endfunction

  function automatic void clear_windows();
    windows.delete();
    read_windows.delete();
    descriptor_rings.delete();
    status_rings.delete();
  endfunction

  // Descriptor and status rings, whose bursts have a fixed shape
  function automatic void add_ring(bit is_status, address_t lo, address_t hi);
    range_t entry;
    entry.lo   = lo;
    entry.hi   = hi;
    entry.resp = RESP_OKAY;
    if (is_status) begin
      status_rings.push_back(entry);
    end else begin
      descriptor_rings.push_back(entry);
    end
  endfunction

  function automatic bit in_ring(bit is_status, address_t addr);
    if (is_status) begin
      foreach (status_rings[i]) begin
        if (addr >= status_rings[i].lo && addr < status_rings[i].hi) return 1'b1;
      end
    end else begin
      foreach (descriptor_rings[i]) begin
        if (addr >= descriptor_rings[i].lo && addr < descriptor_rings[i].hi) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void add_read_window(address_t lo, address_t hi);
    range_t entry;
    entry.lo   = lo;
    entry.hi   = hi;
    entry.resp = RESP_OKAY;
    read_windows.push_back(entry);
  endfunction

  function automatic bit in_read_window(address_t beat);
    if (read_windows.size() == 0) begin
      return 1'b1;
    end
    foreach (read_windows[i]) begin
      if (beat < read_windows[i].hi && read_windows[i].lo < beat + address_t'(BEAT_BYTES)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void set_perf_window(address_t read_lo, address_t read_hi, address_t write_lo,
                                          address_t write_hi);
    perf_read_lo    = read_lo;
    perf_read_hi    = read_hi;
    perf_write_lo   = write_lo;
    perf_write_hi   = write_hi;
    perf_seen_read  = 1'b0;
    perf_first_read = 0;
    perf_last_write = 0;
  endfunction

  function automatic logic [1:0] error_for(bit is_write, address_t lo, address_t hi);
    if (is_write) begin
      foreach (write_errors[i]) begin
        if (lo < write_errors[i].hi && write_errors[i].lo < hi) return write_errors[i].resp;
      end
    end else begin
      foreach (read_errors[i]) begin
        if (lo < read_errors[i].hi && read_errors[i].lo < hi) return read_errors[i].resp;
      end
    end
    return RESP_OKAY;
  endfunction

  function automatic bit in_window(address_t addr);
    if (windows.size() == 0) begin
      return 1'b1;
    end
    foreach (windows[i]) begin
      if (addr >= windows[i].lo && addr < windows[i].hi) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit crosses_page(address_t addr, logic [7:0] len);
    longint unsigned first = longint'(beat_of(addr));
    longint unsigned last = first + (longint'(len) + 1) * BEAT_BYTES - 1;
    return (first / longint'(PAGE_BYTES)) != (last / longint'(PAGE_BYTES));
  endfunction

  // Take defaults from parameters and plusargs
  initial begin
    int unsigned value;
    violations      = 0;
    write_count     = 0;
    read_count      = 0;
    write_mark      = 0;
    read_mark       = 0;
    cycle           = 0;
    last_handshake  = 0;
    perf_read_lo    = '0;
    perf_read_hi    = '0;
    perf_write_lo   = '0;
    perf_write_hi   = '0;
    perf_first_read = 0;
    perf_last_write = 0;
    perf_seen_read  = 1'b0;
    read_beat       = 0;
    write_beat      = 0;
    wlast_error     = 1'b0;
    wstrb_error     = 1'b0;
    read_latency    = READ_LATENCY;
    write_latency   = WRITE_LATENCY;
    latency_jitter  = 0;
    last_read_due   = 0;
    aw_stall_pct    = 0;
    w_stall_pct     = 0;
    ar_stall_pct    = 0;
    r_gap_pct       = 0;
    b_gap_pct       = 0;
    rng_state       = SEED;
    if ($value$plusargs("MEM_LATENCY=%d", value)) read_latency = value;
    if ($value$plusargs("MEM_STALL=%d", value)) begin
      aw_stall_pct = value;
      w_stall_pct  = value;
      ar_stall_pct = value;
    end
    if ($value$plusargs("MEM_GAP=%d", value)) begin
      r_gap_pct = value;
      b_gap_pct = value;
    end
    if ($value$plusargs("MEM_SEED=%d", value)) set_seed(value);
  end

  // Finish one write burst: decide the response, then commit
  function automatic void finish_write(logic [ID_W-1:0] id);
    write_resp_t response;
    address_t lo = '1;
    address_t hi = '0;
    foreach (staged_addr[i]) begin
      if (staged_addr[i] < lo) lo = staged_addr[i];
      if (staged_addr[i] >= hi) hi = staged_addr[i] + 1;
    end
    response.id   = id;
    response.resp = (staged_addr.size() == 0) ? RESP_OKAY : error_for(1'b1, lo, hi);
    response.due  = cycle + longint'(write_latency);
    if (staged_addr.size() != 0) response.due = cycle + longint'(latency_of_write(lo, hi));
    write_count++;
    foreach (staged_addr[i]) begin
      write_order[beat_of(staged_addr[i])] = write_count;
      if (!in_window(staged_addr[i])) begin
        violation($sformatf("write to %08h outside every allowed buffer", staged_addr[i]));
      end
      if (response.resp == RESP_OKAY) begin
        memory[staged_addr[i]] = staged_data[i];
      end
    end
    response.timed = staged_addr.size() != 0 && lo < perf_write_hi && perf_write_lo < hi;
    unanswered.push_back('{lo: lo, hi: hi, resp: response.resp});
    staged_addr.delete();
    staged_data.delete();
    resp_queue.push_back(response);
  endfunction

  // Match write data to its address, W may lead AW
  function automatic void drain_writes();
    while (write_queue.size() != 0 && beat_queue.size() != 0) begin
      burst_t      burst = write_queue[0];
      write_beat_t beat = beat_queue.pop_front();
      address_t    base = beat_of(burst.addr) + address_t'(write_beat * BEAT_BYTES);
      bit          final_beat = (write_beat + 1 == burst.beats);
      if (beat.last != final_beat) begin
        wlast_error = 1'b1;
      end
      if (burst.status && beat.strb != '1) begin
        violation($sformatf("status record beat at %08h without every strobe set", base));
      end
      for (int i = 0; i < BEAT_BYTES; i++) begin
        if (beat.strb[i]) begin
          if (write_beat == 0 && address_t'(i) < (burst.addr & address_t'(BEAT_BYTES - 1))) begin
            wstrb_error = 1'b1;
          end
          staged_addr.push_back(base + address_t'(i));
          staged_data.push_back(beat.data[8*i+:8]);
        end
      end
      if (final_beat) begin
        finish_write(burst.id);
        void'(write_queue.pop_front());
        write_beat = 0;
      end else begin
        write_beat++;
      end
    end
  endfunction

  // The queues and counters are model state that the same edge reads back, so they
  // take blocking assignments and only the port outputs are registered
  /* verilator lint_off BLKSEQ */
  always @(posedge clk) begin
    if (!rst_n) begin
      read_queue.delete();
      write_queue.delete();
      beat_queue.delete();
      resp_queue.delete();
      unanswered.delete();
      staged_addr.delete();
      staged_data.delete();
      read_beat  = 0;
      write_beat = 0;
      reads_outstanding <= 0;
      writes_outstanding <= 0;
      bresp_timed <= 1'b0;
      last_read_due = 0;
      awready <= 1'b0;
      wready <= 1'b0;
      arready <= 1'b0;
      bvalid <= 1'b0;
      bid <= '0;
      bresp <= '0;
      rvalid <= 1'b0;
      rid <= '0;
      rdata <= '0;
      rresp <= '0;
      rlast <= 1'b0;
      wlast_error = 1'b0;
      wstrb_error = 1'b0;
    end else begin
      bit read_free;
      bit resp_free;
      cycle++;
      wlast_error = 1'b0;
      wstrb_error = 1'b0;

      // Accept addresses and data
      if (arvalid && arready) begin
        automatic burst_t burst;
        automatic int unsigned delay;
        burst.id    = arid;
        burst.addr  = araddr;
        burst.beats = int'(arlen) + 1;
        delay       = read_latency + jitter_draw();
        burst.due   = cycle + longint'(delay);
        burst.status = 1'b0;
        if (burst.due < last_read_due) burst.due = last_read_due;
        if (in_ring(1'b0, araddr) && (araddr[4:0] != '0 || arlen != 8'd3)) begin
          violation($sformatf("descriptor read at %08h with ARLEN %0d, not 4 beats at an entry", araddr,
                              arlen));
        end
        last_read_due = burst.due;
        read_queue.push_back(burst);
        for (int i = 0; i < burst.beats; i++) begin
          automatic address_t beat = beat_of(araddr) + address_t'(i * BEAT_BYTES);
          automatic bit seen = read_order.exists(beat) && read_order[beat] > read_mark;
          read_count++;
          read_order[beat] = read_count;
          read_hits[beat]  = seen ? read_hits[beat] + 1 : 1;
          if (!in_read_window(beat)) begin
            violation($sformatf("read of %08h outside every buffer of a posted job", beat));
          end
        end
        if (!perf_seen_read && araddr < perf_read_hi && perf_read_lo <= araddr) begin
          perf_seen_read  = 1'b1;
          perf_first_read = cycle;
        end
      end
      if (awvalid && awready) begin
        automatic burst_t burst;
        burst.id    = awid;
        burst.addr  = awaddr;
        burst.beats = int'(awlen) + 1;
        burst.due   = cycle;
        burst.status = in_ring(1'b1, awaddr);
        if (burst.status && (awaddr[3:0] != '0 || awlen != 8'd1)) begin
          violation($sformatf("status write at %08h with AWLEN %0d, not 2 beats at a record", awaddr, awlen));
        end
        write_queue.push_back(burst);
      end
      if (wvalid && wready) begin
        automatic write_beat_t beat;
        beat.data = wdata;
        beat.strb = wstrb;
        beat.last = wlast;
        beat_queue.push_back(beat);
      end
      drain_writes();

      // Read data, in order, after the latency
      read_free = !rvalid;
      if (rvalid && rready) begin
        read_free = 1'b1;
        if (rlast) begin
          void'(read_queue.pop_front());
          read_beat = 0;
        end else begin
          read_beat++;
        end
      end
      if (read_free) begin
        rvalid <= 1'b0;
        if (read_queue.size() != 0 && cycle + 1 >= read_queue[0].due && !chance(r_gap_pct)) begin
          automatic
          address_t
          base = beat_of(
              read_queue[0].addr
          ) + address_t'(read_beat * BEAT_BYTES);
          for (int i = 0; i < BEAT_BYTES; i++) begin
            rdata[8*i+:8] <= peek(base + address_t'(i));
          end
          rvalid <= 1'b1;
          rbeat_addr <= base;
          rid    <= read_queue[0].id;
          rresp  <= error_for(1'b0, base, base + address_t'(BEAT_BYTES));
          rlast  <= (read_beat + 1 == read_queue[0].beats);
        end
      end
      reads_outstanding <= read_queue.size();
      if ((arvalid && arready) || (awvalid && awready) || (wvalid && wready) || (rvalid && rready)
          || (bvalid && bready)) begin
        last_handshake = cycle;
      end

      // Write responses
      if (bvalid && bready && bresp_timed) begin
        perf_last_write = cycle;
      end
      if (bvalid && bready) begin
        void'(unanswered.pop_front());
      end
      resp_free = !bvalid || bready;
      if (resp_free) begin
        bvalid <= 1'b0;
        if (resp_queue.size() != 0 && cycle >= resp_queue[0].due && !chance(b_gap_pct)) begin
          automatic write_resp_t response = resp_queue.pop_front();
          bvalid <= 1'b1;
          bid    <= response.id;
          bresp  <= response.resp;
          bresp_timed <= response.timed;
        end
      end

      // Count write bursts from address to response
      writes_outstanding <= writes_outstanding + ((awvalid && awready) ? 1 : 0) - ((bvalid && bready) ? 1 : 0);

      // Ready for the next cycle
      awready <= !chance(aw_stall_pct);
      wready <= !chance(w_stall_pct);
      arready <= !chance(ar_stall_pct);
    end
  end
  /* verilator lint_on BLKSEQ */

`ifndef SYNTHESIS
  // Edges seen in and out of reset
  int unsigned reset_edges;
  int unsigned run_edges;
  initial begin
    reset_edges = 0;
    run_edges   = 0;
  end
  always @(posedge clk) begin
    reset_edges <= rst_n ? 0 : reset_edges + 1;
    run_edges   <= rst_n ? run_edges + 1 : 0;
  end

  // Manager holds valid and payload until ready
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awlock, awcache, awprot, awqos}
  ))
  else violation("a_aw_hold");
  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else violation("a_w_hold");
  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arlock, arcache, arprot, arqos}
  ))
  else violation("a_ar_hold");

  // Burst shape
  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    awvalid |-> int'(awlen) < BURST_MAX && awsize == 3'(BEAT_SIZE) && awburst == BURST_INCR)
  else violation("a_aw_shape");
  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
    arvalid |-> int'(arlen) < BURST_MAX && arsize == 3'(BEAT_SIZE) && arburst == BURST_INCR)
  else violation("a_ar_shape");
  a_aw_page :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid |-> !crosses_page(awaddr, awlen))
  else violation("a_aw_page");
  a_ar_page :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid |-> !crosses_page(araddr, arlen))
  else violation("a_ar_page");
  // Beats of a burst follow each other, waiting only on WREADY
  a_w_burst :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && wready && !wlast |=> wvalid)
  else violation("a_w_burst");
  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n) !wlast_error)
  else violation("a_wlast");
  a_wstrb :
  assert property (@(posedge clk) disable iff (!rst_n) !wstrb_error)
  else violation("a_wstrb");

  // Fixed attributes
  a_aw_attr :
  assert property (@(posedge clk) disable iff (!rst_n || !CHECK_ATTRIBUTES)
    awvalid |-> awid == '0 && !awlock && awcache == 4'b0011 && awprot == '0 && awqos == '0)
  else violation("a_aw_attr");
  a_ar_attr :
  assert property (@(posedge clk) disable iff (!rst_n || !CHECK_ATTRIBUTES)
    arvalid |-> arid == '0 && !arlock && arcache == 4'b0011 && arprot == '0 && arqos == '0)
  else violation("a_ar_attr");

  // Response channels never stall, reads stay within the limit
  a_ready :
  assert property (@(posedge clk) rst_n && run_edges != 0 |-> rready && bready)
  else violation("a_ready");
  a_reads_max :
  assert property (@(posedge clk) disable iff (!rst_n) reads_outstanding <= READS_MAX)
  else violation("a_reads_max");
  a_writes_max :
  assert property (@(posedge clk) disable iff (!rst_n) writes_outstanding <= WRITES_MAX)
  else violation("a_writes_max");

  // Manager is quiet from the second edge of reset
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n && reset_edges != 0 |-> !awvalid && !wvalid && !arvalid)
  else violation("a_reset_quiet");
`endif

endmodule
