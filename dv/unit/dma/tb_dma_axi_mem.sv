// AXI4 memory model for the DMA testbench

module tb_dma_axi_mem
  import bth_pkg::*;
#(
    parameter int unsigned READ_LATENCY = 40
) (
    input logic clk,
    input logic rst_n,

    input  logic                  i_awvalid,
    output logic                  o_awready,
    input  logic [  AXI_ID_W-1:0] i_awid,
    input  logic [AXI_ADDR_W-1:0] i_awaddr,
    input  logic [ AXI_LEN_W-1:0] i_awlen,
    input  logic [           2:0] i_awsize,
    input  logic [           1:0] i_awburst,
    input  logic                  i_awlock,
    input  logic [           3:0] i_awcache,
    input  logic [           2:0] i_awprot,
    input  logic [           3:0] i_awqos,

    input  logic                  i_wvalid,
    output logic                  o_wready,
    input  logic [AXI_DATA_W-1:0] i_wdata,
    input  logic [AXI_STRB_W-1:0] i_wstrb,
    input  logic                  i_wlast,

    output logic                o_bvalid,
    input  logic                i_bready,
    output logic [AXI_ID_W-1:0] o_bid,
    output logic [         1:0] o_bresp,

    input  logic                  i_arvalid,
    output logic                  o_arready,
    input  logic [  AXI_ID_W-1:0] i_arid,
    input  logic [AXI_ADDR_W-1:0] i_araddr,
    input  logic [ AXI_LEN_W-1:0] i_arlen,
    input  logic [           2:0] i_arsize,
    input  logic [           1:0] i_arburst,
    input  logic                  i_arlock,
    input  logic [           3:0] i_arcache,
    input  logic [           2:0] i_arprot,
    input  logic [           3:0] i_arqos,

    output logic                  o_rvalid,
    input  logic                  i_rready,
    output logic [  AXI_ID_W-1:0] o_rid,
    output logic [AXI_DATA_W-1:0] o_rdata,
    output logic [           1:0] o_rresp,
    output logic                  o_rlast
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;
  localparam int unsigned PAGE_BYTES = 4096;

  typedef struct {
    int unsigned addr;
    int unsigned len;
    longint      ready_at;
  } burst_s;

  typedef struct {
    logic [AXI_DATA_W-1:0] data;
    logic [AXI_STRB_W-1:0] strb;
    logic                  last;
  } wbeat_s;

  class write_rec;
    int unsigned bytes    [$];
    logic        err;
    longint      ready_at;
  endclass

  // Contents. Unwritten bytes read as a hash of their address.
  byte unsigned mem[int unsigned];
  int unsigned pending[int unsigned];
  bit allowed[int unsigned];
  bit touched[int unsigned];

  // Error ranges, half open, in beats
  int unsigned read_err_lo[$];
  int unsigned read_err_hi[$];
  int unsigned write_err_lo[$];
  int unsigned write_err_hi[$];

  // Backpressure, in percent of cycles
  int unsigned ar_stall_pct;
  int unsigned aw_stall_pct;
  int unsigned w_stall_pct;
  int unsigned r_gap_pct;
  int unsigned b_gap_pct;

  // Statistics and faults
  int unsigned errors;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned reads_open;
  int unsigned reads_open_max;
  int unsigned read_errors_sent;
  int unsigned write_errors_sent;

  burst_s read_q[$];
  int unsigned read_beat;
  burst_s aw_q[$];
  wbeat_s w_q[$];
  write_rec b_q[$];
  logic w_in_burst;
  longint cycle;
  int unsigned reset_cycles;
  int unsigned rng;

  // Previous cycle, for the stability checks
  logic prev_arvalid;
  logic prev_arready;
  logic [AXI_ADDR_W-1:0] prev_araddr;
  logic [AXI_LEN_W-1:0] prev_arlen;
  logic prev_awvalid;
  logic prev_awready;
  logic [AXI_ADDR_W-1:0] prev_awaddr;
  logic [AXI_LEN_W-1:0] prev_awlen;
  logic prev_wvalid;
  logic prev_wready;
  logic [AXI_DATA_W-1:0] prev_wdata;
  logic [AXI_STRB_W-1:0] prev_wstrb;
  logic prev_wlast;

  initial begin
    rng = 32'h1234_5677;
    ar_stall_pct = 0;
    aw_stall_pct = 0;
    w_stall_pct = 0;
    r_gap_pct = 0;
    b_gap_pct = 0;
    errors = 0;
    reads_done = 0;
    writes_done = 0;
    reads_open = 0;
    reads_open_max = 0;
    read_errors_sent = 0;
    write_errors_sent = 0;
    cycle = 0;
    reset_cycles = 0;
  end

  function automatic void set_seed(int unsigned seed);
    rng = seed * 32'h9E37_79B9 + 32'h1234_5677;
  endfunction

  function automatic int unsigned rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic bit chance(int unsigned pct);
    return (rand32() % 100) < pct;
  endfunction

  function automatic void fail(string message);
    $display("FAIL: axi memory: %s (cycle %0d)", message, cycle);
    errors++;
  endfunction

  // Initial contents of a byte
  function automatic byte unsigned fill(int unsigned addr);
    int unsigned x;
    x = addr * 32'h9E37_79B1;
    x ^= x >> 15;
    x *= 32'h85EB_CA77;
    x ^= x >> 13;
    return x[7:0];
  endfunction

  function automatic byte unsigned peek(int unsigned addr);
    return mem.exists(addr) ? mem[addr] : fill(addr);
  endfunction

  function automatic bit in_ranges(int unsigned addr, const ref int unsigned lo[$],
                                   const ref int unsigned hi[$]);
    int unsigned beat;
    beat = addr & ~32'h7;
    foreach (lo[i]) begin
      if (beat + 8 > lo[i] && beat < hi[i]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic bit read_err_at(int unsigned addr);
    return in_ranges(addr, read_err_lo, read_err_hi);
  endfunction

  function automatic bit write_err_at(int unsigned addr);
    return in_ranges(addr, write_err_lo, write_err_hi);
  endfunction

  function automatic void add_read_err(int unsigned lo, int unsigned hi);
    read_err_lo.push_back(lo);
    read_err_hi.push_back(hi);
  endfunction

  function automatic void add_write_err(int unsigned lo, int unsigned hi);
    write_err_lo.push_back(lo);
    write_err_hi.push_back(hi);
  endfunction

  function automatic void allow(int unsigned addr, int unsigned len);
    for (int unsigned i = 0; i < len; i++) begin
      allowed[addr+i] = 1'b1;
    end
  endfunction

  function automatic int unsigned pending_in(int unsigned addr, int unsigned len);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < len; i++) begin
      if (pending.exists(addr + i)) begin
        count += pending[addr+i];
      end
    end
    return count;
  endfunction

  function automatic int unsigned touched_in(int unsigned addr, int unsigned len);
    int unsigned count;
    count = 0;
    for (int unsigned i = 0; i < len; i++) begin
      if (touched.exists(addr + i)) count++;
    end
    return count;
  endfunction

  function automatic void check_burst(string channel, logic [AXI_ID_W-1:0] id,
                                      logic [AXI_ADDR_W-1:0] addr, logic [AXI_LEN_W-1:0] len,
                                      logic [2:0] size, logic [1:0] burst, logic lock,
                                      logic [3:0] cache, logic [2:0] prot, logic [3:0] qos);
    if (id != 0) fail($sformatf("%s ID %0d, not 0", channel, id));
    if (size != 3) fail($sformatf("%s size %0d, not 3", channel, size));
    if (burst != 1) fail($sformatf("%s burst type %0d, not INCR", channel, burst));
    if (lock || prot != 0 || qos != 0) fail($sformatf("%s lock, prot or qos set", channel));
    if (cache != 4'b0011) fail($sformatf("%s cache %b, not 0011", channel, cache));
    if (32'(len) >= AXI_BURST_MAX) fail($sformatf("%s burst of %0d beats", channel, len + 1));
    if ((addr & 7) != 0) fail($sformatf("%s address %08h not beat aligned", channel, addr));
    if ((addr % PAGE_BYTES) + (32'(len) + 1) * 8 > PAGE_BYTES) begin
      fail($sformatf("%s burst at %08h of %0d beats crosses 4 KB", channel, addr, 32'(len) + 1));
    end
  endfunction

  // Apply a write burst once its address and every data beat are in
  function automatic void apply_write();
    burst_s aw;
    write_rec rec;
    int unsigned delay;
    aw = aw_q.pop_front();
    rec = new();
    rec.err = 1'b0;
    for (int unsigned beat = 0; beat <= aw.len; beat++) begin
      if (write_err_at(aw.addr + beat * 8)) begin
        rec.err = 1'b1;
      end
    end
    for (int unsigned beat = 0; beat <= aw.len; beat++) begin
      wbeat_s w;
      w = w_q.pop_front();
      if (w.last != (beat == aw.len)) begin
        fail($sformatf(
             "WLAST %0d on beat %0d of a %0d-beat burst at %08h", w.last, beat, aw.len + 1, aw.addr
             ));
      end
      for (int unsigned lane = 0; lane < 8; lane++) begin
        if (w.strb[lane]) begin
          int unsigned byte_addr;
          byte_addr = aw.addr + beat * 8 + lane;
          if (!allowed.exists(byte_addr)) begin
            fail($sformatf("write outside every buffer at %08h", byte_addr));
          end
          if (!rec.err) begin
            mem[byte_addr] = w.data[lane*8+:8];
          end
          touched[byte_addr] = 1'b1;
          pending[byte_addr] = pending.exists(byte_addr) ? pending[byte_addr] + 1 : 1;
          rec.bytes.push_back(byte_addr);
        end
      end
    end
    delay = 2 + rand32() % 8;
    rec.ready_at = cycle + longint'(delay);
    b_q.push_back(rec);
    writes_done++;
  endfunction

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      if (reset_cycles > 0) begin
        if (i_arvalid || i_awvalid || i_wvalid) fail("valid high in reset");
        if (i_rready || i_bready) fail("RREADY or BREADY high in reset");
      end
      reset_cycles++;
      read_q.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      pending.delete();
      read_beat  = 0;
      reads_open = 0;
      w_in_burst = 1'b0;
      o_awready <= 1'b0;
      o_wready <= 1'b0;
      o_bvalid <= 1'b0;
      o_arready <= 1'b0;
      o_rvalid <= 1'b0;
      o_bid <= '0;
      o_bresp <= '0;
      o_rid <= '0;
      o_rdata <= '0;
      o_rresp <= '0;
      o_rlast <= 1'b0;
      prev_arvalid = 1'b0;
      prev_awvalid = 1'b0;
      prev_wvalid  = 1'b0;
    end else begin
      reset_cycles = 0;
      if (!i_rready || !i_bready) fail("RREADY or BREADY low out of reset");

      // Check stable payloads while waiting
      if (prev_arvalid && !prev_arready &&
          (!i_arvalid || i_araddr != prev_araddr || i_arlen != prev_arlen)) begin
        fail("read address dropped or changed before ARREADY");
      end
      if (prev_awvalid && !prev_awready &&
          (!i_awvalid || i_awaddr != prev_awaddr || i_awlen != prev_awlen)) begin
        fail("write address dropped or changed before AWREADY");
      end
      if (prev_wvalid && !prev_wready && (!i_wvalid || i_wdata != prev_wdata ||
                                          i_wstrb != prev_wstrb || i_wlast != prev_wlast)) begin
        fail("write data dropped or changed before WREADY");
      end
      if (w_in_burst && !i_wvalid) begin
        fail("gap inside a write burst");
      end

      // Take read addresses
      if (i_arvalid && o_arready) begin
        check_burst("AR", i_arid, i_araddr, i_arlen, i_arsize, i_arburst, i_arlock, i_arcache,
                    i_arprot, i_arqos);
        read_q.push_back('{addr: i_araddr, len: 32'(i_arlen),
                         ready_at: cycle + longint'(READ_LATENCY) - 1});
        reads_open++;
        if (reads_open > reads_open_max) reads_open_max = reads_open;
        if (reads_open > AXI_READS_MAX) fail($sformatf("%0d reads outstanding", reads_open));
      end

      // Take write addresses and data
      if (i_awvalid && o_awready) begin
        check_burst("AW", i_awid, i_awaddr, i_awlen, i_awsize, i_awburst, i_awlock, i_awcache,
                    i_awprot, i_awqos);
        aw_q.push_back('{addr: i_awaddr, len: 32'(i_awlen), ready_at: 0});
      end
      if (i_wvalid && o_wready) begin
        w_q.push_back('{data: i_wdata, strb: i_wstrb, last: i_wlast});
        w_in_burst = !i_wlast;
      end
      while (aw_q.size() > 0 && w_q.size() > aw_q[0].len) begin
        apply_write();
      end
      if (aw_q.size() == 0) begin
        foreach (w_q[i]) begin
          if (w_q[i].last && i + 1 < w_q.size()) fail("write data beyond WLAST");
        end
      end

      // Retire read beats and write responses
      if (o_rvalid && i_rready) begin
        read_beat++;
        if (o_rlast) begin
          void'(read_q.pop_front());
          read_beat = 0;
          reads_open--;
          reads_done++;
        end
      end
      if (o_bvalid && i_bready) begin
        write_rec rec;
        rec = b_q.pop_front();
        foreach (rec.bytes[i]) begin
          pending[rec.bytes[i]]--;
          if (pending[rec.bytes[i]] == 0) pending.delete(rec.bytes[i]);
        end
      end

      // Drive the next read beat
      if (!o_rvalid || i_rready) begin
        if (read_q.size() > 0 && read_q[0].ready_at <= cycle && !chance(r_gap_pct)) begin
          int unsigned addr;
          logic [AXI_DATA_W-1:0] data;
          addr = read_q[0].addr + read_beat * 8;
          for (int unsigned lane = 0; lane < 8; lane++) begin
            data[lane*8+:8] = peek(addr + lane);
          end
          o_rvalid <= 1'b1;
          o_rdata  <= data;
          o_rresp  <= read_err_at(addr) ? RESP_SLVERR : RESP_OKAY;
          o_rlast  <= read_beat == read_q[0].len;
          if (read_err_at(addr)) read_errors_sent++;
        end else begin
          o_rvalid <= 1'b0;
        end
      end

      // Drive the next write response
      if (!o_bvalid || i_bready) begin
        if (b_q.size() > 0 && b_q[0].ready_at <= cycle && !chance(b_gap_pct)) begin
          o_bvalid <= 1'b1;
          o_bresp  <= b_q[0].err ? RESP_SLVERR : RESP_OKAY;
          if (b_q[0].err) write_errors_sent++;
        end else begin
          o_bvalid <= 1'b0;
        end
      end

      o_arready <= !chance(ar_stall_pct);
      o_awready <= !chance(aw_stall_pct);
      o_wready  <= !chance(w_stall_pct);

      prev_arvalid = i_arvalid;
      prev_arready = o_arready;
      prev_araddr  = i_araddr;
      prev_arlen   = i_arlen;
      prev_awvalid = i_awvalid;
      prev_awready = o_awready;
      prev_awaddr  = i_awaddr;
      prev_awlen   = i_awlen;
      prev_wvalid  = i_wvalid;
      prev_wready  = o_wready;
      prev_wdata   = i_wdata;
      prev_wstrb   = i_wstrb;
      prev_wlast   = i_wlast;
    end
  end

endmodule
