// bth_regs unit testbench

module tb_regs;

  import bth_pkg::*;
  import bth_regs_pkg::*;

  import "DPI-C" function int bth_header_lookup(
    input  string  name,
    output longint value
  );
  import "DPI-C" function int bth_header_unchecked();

  localparam int unsigned RANDOM_OPS = 4000;
  localparam int unsigned QCH_TIMEOUT = 8;

  // Clock and reset
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // APB
  logic psel = 1'b0;
  logic penable = 1'b0;
  logic pwrite = 1'b0;
  logic [11:0] paddr = '0;
  logic [31:0] pwdata = '0;
  logic [3:0] pstrb = '0;
  logic [2:0] pprot = '0;
  logic pready;
  logic [31:0] prdata;
  logic pslverr;

  // Unit side
  queue_cfg_t [NUM_QUEUES-1:0] queue_cfg;
  logic [NUM_QUEUES-1:0] queue_abort;
  logic [NUM_QUEUES-1:0] cons_load;
  ring_idx_t cons_load_value;
  queue_stat_t [NUM_QUEUES-1:0] queue_stat = '0;
  profile_t [NUM_PROFILES-1:0] profile;
  logic [NUM_PROFILES-1:0] profile_valid;
  logic [31:0] ctx_timeout;
  logic ctx_release_valid;
  ctx_t ctx_release_ctx;
  ctx_state_e [NUM_CTX-1:0] ctx_state = '0;
  queue_t [NUM_CTX-1:0] ctx_owner = '0;
  logic [NUM_QUEUES-1:0] evt_done = '0;
  logic [NUM_QUEUES-1:0] evt_abort_done = '0;
  logic evt_status_err = 1'b0;
  queue_t evt_status_err_queue = '0;
  addr_t evt_status_err_addr = '0;
  logic evt_ctx_expired = 1'b0;
  logic irq;
  logic qreqn = 1'b1;
  logic qacceptn;
  logic qdeny;
  logic qactive;
  logic core_busy = 1'b0;
  logic core_clk_enable;

  bth_regs u_dut (
      .i_clk                 (clk),
      .i_rst_n               (rst_n),
      `include "bth_apb_ports.svh"
      .o_queue_cfg           (queue_cfg),
      .o_queue_abort         (queue_abort),
      .o_cons_load           (cons_load),
      .o_cons_load_value     (cons_load_value),
      .i_queue_stat          (queue_stat),
      .o_profile             (profile),
      .o_profile_valid       (profile_valid),
      .o_ctx_timeout         (ctx_timeout),
      .o_ctx_release_valid   (ctx_release_valid),
      .o_ctx_release_ctx     (ctx_release_ctx),
      .i_ctx_state           (ctx_state),
      .i_ctx_owner           (ctx_owner),
      .i_evt_done            (evt_done),
      .i_evt_abort_done      (evt_abort_done),
      .i_evt_status_err      (evt_status_err),
      .i_evt_status_err_queue(evt_status_err_queue),
      .i_evt_status_err_addr (evt_status_err_addr),
      .i_evt_ctx_expired     (evt_ctx_expired),
      .o_irq                 (irq),
      .i_qreqn               (qreqn),
      .o_qacceptn            (qacceptn),
      .o_qdeny               (qdeny),
      .o_qactive             (qactive),
      .i_core_busy           (core_busy),
      .o_core_clk_enable     (core_clk_enable)
  );

  // Test bookkeeping
  int errors = 0;
  int checks = 0;
  int cycle = 0;
  int last_access_end = -1;

  task automatic fail(input string message);
    errors++;
    $display("[tb_regs] ERROR at cycle %0d: %s", cycle, message);
    if (errors >= 20) begin
      $display("[tb_regs] FAIL: too many errors");
      $fatal(1);
    end
  endtask

  task automatic check_equal(input string what, input longint actual, input longint expected);
    checks++;
    if (actual !== expected) begin
      fail($sformatf("%s: got 0x%0h, expected 0x%0h", what, actual, expected));
    end
  endtask

  // Advance to the next falling edge, where the testbench drives and samples
  task automatic tick(input int count = 1);
    repeat (count) begin
      @(negedge clk);
      cycle++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference model of the register map, written from the register table
  // ---------------------------------------------------------------------------

  logic [12:0] m_irq_status;
  logic [12:0] m_irq_enable;
  logic [31:0] m_ctx_timeout;
  logic [31:0] m_err_addr;
  logic [1:0] m_err_queue;
  logic m_err_valid;
  logic m_enable[4];
  logic [3:0] m_size[4];
  logic [31:0] m_desc_base[4];
  logic [31:0] m_stat_base[4];
  logic [11:0] m_prod[4];
  logic [8:0] m_n[8];
  logic m_ext[8];
  logic [5:0] m_check[8];
  logic [7:0] m_root[8];
  logic [31:0] m_punct[8];
  logic [1:0] m_policy[8];
  logic [3:0] m_thresh[8];
  logic [12:0] m_accept[8];

  // Expected and observed pulse counts
  int m_abort_count[4] = '{default: 0};
  int m_cons_count[4] = '{default: 0};
  logic [11:0] m_cons_value = '0;
  int m_release_count = 0;
  logic [3:0] m_release_ctx = '0;
  int seen_abort_count[4];
  int seen_cons_count[4];
  logic [11:0] seen_cons_value;
  int seen_release_count;
  logic [3:0] seen_release_ctx;

  task automatic model_reset();
    m_irq_status = '0;
    m_irq_enable = '0;
    m_ctx_timeout = '0;
    m_err_addr = '0;
    m_err_queue = '0;
    m_err_valid = 1'b0;
    for (int q = 0; q < 4; q++) begin
      m_enable[q] = 1'b0;
      m_size[q] = 4'd2;
      m_desc_base[q] = '0;
      m_stat_base[q] = '0;
      m_prod[q] = '0;
    end
    for (int p = 0; p < 8; p++) begin
      m_n[p] = 9'd255;
      m_ext[p] = 1'b0;
      m_check[p] = 6'd32;
      m_root[p] = '0;
      m_punct[p] = '0;
      m_policy[p] = 2'd1;
      m_thresh[p] = '0;
      m_accept[p] = '0;
    end
  endtask

  // First failing profile check, 0 when the profile is valid
  function automatic int model_profile_check(int p);
    int n = int'(m_n[p]);
    int check = int'(m_check[p]);
    logic [63:0] punct_above = {32'b0, m_punct[p]} >> check;
    if (n < 16 || n > 256) return 1;
    if (m_ext[p] && n != 256) return 2;
    if (!m_ext[p] && n == 256) return 2;
    if (check < 2 || check > 32) return 3;
    if (n - check < 1) return 4;
    if (punct_above != 0) return 5;
    if (m_policy[p] == 2'd3) return 6;
    return 0;
  endfunction

  function automatic logic [11:0] model_ring_mask(int q);
    return 12'((1 << m_size[q]) - 1);
  endfunction

  function automatic logic [31:0] lane_merge(logic [31:0] old_value, logic [31:0] data,
                                             logic [3:0] strb);
    logic [31:0] merged = old_value;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) merged[lane*8+:8] = data[lane*8+:8];
    end
    return merged;
  endfunction

  // Expected read value and error of one address
  task automatic model_read(input logic [11:0] addr, output logic [31:0] value, output logic err);
    int q;
    int p;
    int offset;
    value = '0;
    err   = 1'b0;
    if (addr[1:0] != 2'b00) begin
      err = 1'b1;
    end else if (addr >= 12'h100 && addr < 12'h180) begin
      q = (int'(addr) - 'h100) / 'h20;
      offset = (int'(addr) - 'h100) % 'h20;
      case (offset)
        'h00: value = {20'b0, m_size[q], 7'b0, m_enable[q]};
        'h04:
        value = {queue_stat[q].drain_count, 13'b0, queue_stat[q].drained, 2'(queue_stat[q].state)};
        'h08: value = m_desc_base[q];
        'h0C: value = m_stat_base[q];
        'h10: value = {20'b0, m_prod[q]};
        'h14: value = {20'b0, queue_stat[q].cons};
        default: err = 1'b1;
      endcase
    end else if (addr >= 12'h200 && addr < 12'h280) begin
      p = (int'(addr) - 'h200) / 'h10;
      offset = (int'(addr) - 'h200) % 'h10;
      case (offset)
        'h0: value = {m_root[p], 2'b0, m_check[p], 6'b0, m_ext[p], m_n[p]};
        'h4: value = m_punct[p];
        'h8: value = {3'b0, m_accept[p], 8'b0, m_thresh[p], 2'b0, m_policy[p]};
        default: value = {24'b0, 4'(model_profile_check(p)), 3'b0, model_profile_check(p) == 0};
      endcase
    end else begin
      case (addr)
        12'h000: value = 32'h4254_4831;
        12'h004: value = 32'h0001_0000;
        12'h008: value = {19'b0, m_irq_status};
        12'h00C: value = {19'b0, m_irq_enable};
        12'h010: value = m_ctx_timeout;
        12'h014: value = '0;
        12'h018: for (int c = 0; c < 16; c++) value[2*c+:2] = 2'(ctx_state[c]);
        12'h01C: for (int c = 0; c < 16; c++) value[2*c+:2] = ctx_owner[c];
        12'h020: value = m_err_addr;
        12'h024: value = {m_err_valid, 29'b0, m_err_queue};
        // QACTIVE reads 1 because the read itself is an APB access in progress
        12'h028: value = 32'h0000_0002;
        12'h02C: value = 32'(SOFT_ENGINES);
        default: err = 1'b1;
      endcase
    end
  endtask

  // Apply a write to the model and return the expected PSLVERR
  task automatic model_write(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb, output logic err);
    logic [31:0] current;
    logic [31:0] merged;
    logic read_err;
    int q;
    int p;
    int offset;
    logic disabled;
    model_read(addr, current, read_err);
    merged = lane_merge(current, data, strb);
    err = read_err;
    if (read_err) return;
    if (addr >= 12'h100 && addr < 12'h180) begin
      q = (int'(addr) - 'h100) / 'h20;
      offset = (int'(addr) - 'h100) % 'h20;
      disabled = (queue_stat[q].state == QSTATE_DISABLED);
      case (offset)
        'h00: begin
          if (merged[11:8] < 4'd2 || merged[11:8] > 4'd12) err = 1'b1;
          if (merged[11:8] != m_size[q] && !disabled) err = 1'b1;
          if (!err) begin
            m_enable[q] = merged[0];
            if (merged[1]) m_abort_count[q]++;
            m_size[q] = merged[11:8];
            m_prod[q] = m_prod[q] & model_ring_mask(q);
          end
        end
        'h04: err = 1'b1;
        'h08: begin
          if (!disabled) err = 1'b1;
          else m_desc_base[q] = merged & 32'hFFFF_FFE0;
        end
        'h0C: begin
          if (!disabled) err = 1'b1;
          else m_stat_base[q] = merged & 32'hFFFF_FFF0;
        end
        'h10: m_prod[q] = merged[11:0] & model_ring_mask(q);
        default: begin
          if (!disabled) begin
            err = 1'b1;
          end else begin
            m_cons_count[q]++;
            m_cons_value = merged[11:0] & model_ring_mask(q);
          end
        end
      endcase
    end else if (addr >= 12'h200 && addr < 12'h280) begin
      p = (int'(addr) - 'h200) / 'h10;
      offset = (int'(addr) - 'h200) % 'h10;
      case (offset)
        'h0: begin
          m_n[p] = merged[8:0];
          m_ext[p] = merged[9];
          m_check[p] = merged[21:16];
          m_root[p] = merged[31:24];
        end
        'h4: m_punct[p] = merged;
        'h8: begin
          m_policy[p] = merged[1:0];
          m_thresh[p] = merged[7:4];
          m_accept[p] = merged[28:16];
        end
        default: err = 1'b1;
      endcase
    end else begin
      case (addr)
        12'h008: begin
          for (int i = 0; i < 13; i++) begin
            if (data[i] && strb[i/8]) m_irq_status[i] = 1'b0;
          end
          if (data[4+m_err_queue] && strb[0]) m_err_valid = 1'b0;
        end
        12'h00C: m_irq_enable = merged[12:0];
        12'h010: m_ctx_timeout = merged;
        12'h014: begin
          if (strb[0]) begin
            m_release_count++;
            m_release_ctx = data[3:0];
          end
        end
        default: err = 1'b1;
      endcase
    end
  endtask

  // Apply one cycle of events to the model
  task automatic model_events(input logic [3:0] done, input logic [3:0] abort_done,
                              input logic status_err, input logic [1:0] err_queue,
                              input logic [31:0] err_addr, input logic ctx_expired);
    m_irq_status[3:0] |= done;
    m_irq_status[11:8] |= abort_done;
    m_irq_status[12] |= ctx_expired;
    for (int q = 0; q < 4; q++) begin
      if (abort_done[q]) m_enable[q] = 1'b0;
    end
    if (status_err) begin
      m_irq_status[4+err_queue] = 1'b1;
      m_err_addr = err_addr;
      m_err_queue = err_queue;
      m_err_valid = 1'b1;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------

  logic reset_seen_edge;
  logic qreqn_seen_low;

  // Sample on the rising edge, as the units behind bth_regs do
  initial begin
    seen_abort_count = '{default: 0};
    seen_cons_count = '{default: 0};
    seen_cons_value = '0;
    seen_release_count = 0;
    seen_release_ctx = '0;
    reset_seen_edge = 1'b0;
    qreqn_seen_low = 1'b0;
    forever begin
      @(posedge clk);
      monitor_cycle();
    end
  end

  task automatic monitor_cycle();
    // Count pulses
    for (int q = 0; q < 4; q++) begin
      if (queue_abort[q]) seen_abort_count[q]++;
      if (cons_load[q]) begin
        seen_cons_count[q]++;
        seen_cons_value = cons_load_value;
      end
    end
    if (ctx_release_valid) begin
      seen_release_count++;
      seen_release_ctx = ctx_release_ctx;
    end

    // Check that nothing is presented in reset
    if (!rst_n) begin
      if (pready) fail("PREADY high in reset");
      if (queue_abort != '0 || cons_load != '0 || ctx_release_valid) fail("pulse in reset");
      if (reset_seen_edge && (qdeny || !qacceptn)) fail("Q-Channel not in run state in reset");
      reset_seen_edge = 1'b1;
    end else begin
      reset_seen_edge = 1'b0;
    end

    // Check the Q-Channel output rules
    if (rst_n && !core_clk_enable && qacceptn) fail("core clock stopped with QACCEPTn high");
    if (rst_n && !qacceptn && qdeny) fail("QACCEPTn low with QDENY high");
    if (!qreqn) qreqn_seen_low = 1'b1;
  endtask

  // ---------------------------------------------------------------------------
  // APB requester
  // ---------------------------------------------------------------------------

  int wait_states;

  // Drive the setup phase of a transfer
  task automatic apb_setup(input logic write, input logic [11:0] addr, input logic [31:0] data,
                           input logic [3:0] strb);
    psel = 1'b1;
    penable = 1'b0;
    pwrite = write;
    paddr = addr;
    pwdata = data;
    pstrb = strb;
  endtask

  // End a transfer driven by hand
  task automatic apb_release();
    psel = 1'b0;
    penable = 1'b0;
    last_access_end = cycle;
  endtask

  // One transfer; starts in the same cycle when the previous one has just ended
  task automatic apb_transfer(input logic write, input logic [11:0] addr, input logic [31:0] data,
                              input logic [3:0] strb, output logic [31:0] rdata, output logic err);
    if (last_access_end != cycle) tick();
    apb_setup(write, addr, data, write ? strb : 4'b0000);
    pprot = 3'($urandom);
    tick();
    penable = 1'b1;
    wait_states = 0;
    while (!pready) begin
      wait_states++;
      if (wait_states > 4) begin
        fail($sformatf("no PREADY for address 0x%03h", addr));
        break;
      end
      tick();
    end
    rdata = prdata;
    err   = pslverr;
    tick();
    apb_release();
    pwdata = 32'($urandom);
  endtask

  task automatic check_pulses();
    for (int q = 0; q < 4; q++) begin
      check_equal($sformatf("abort pulses q%0d", q), seen_abort_count[q], m_abort_count[q]);
      check_equal($sformatf("cons load pulses q%0d", q), seen_cons_count[q], m_cons_count[q]);
    end
    check_equal("cons load value", seen_cons_value, m_cons_value);
    check_equal("release pulses", seen_release_count, m_release_count);
    check_equal("release context", seen_release_ctx, m_release_ctx);
  endtask

  // Compare every configuration output with the model
  task automatic check_outputs();
    for (int q = 0; q < 4; q++) begin
      check_equal($sformatf("q%0d enable", q), queue_cfg[q].enable, m_enable[q]);
      check_equal($sformatf("q%0d size", q), queue_cfg[q].size_log2, m_size[q]);
      check_equal($sformatf("q%0d desc base", q), queue_cfg[q].desc_base, m_desc_base[q]);
      check_equal($sformatf("q%0d status base", q), queue_cfg[q].status_base, m_stat_base[q]);
      check_equal($sformatf("q%0d prod", q), queue_cfg[q].prod, m_prod[q]);
    end
    for (int p = 0; p < 8; p++) begin
      check_equal($sformatf("p%0d n", p), profile[p].n, m_n[p]);
      check_equal($sformatf("p%0d ext", p), profile[p].ext, m_ext[p]);
      check_equal($sformatf("p%0d check", p), profile[p].check, m_check[p]);
      check_equal($sformatf("p%0d first root", p), profile[p].first_root, m_root[p]);
      check_equal($sformatf("p%0d punct", p), profile[p].punct, m_punct[p]);
      check_equal($sformatf("p%0d policy", p), 2'(profile[p].policy), m_policy[p]);
      check_equal($sformatf("p%0d erase thresh", p), profile[p].erase_thresh, m_thresh[p]);
      check_equal($sformatf("p%0d accept", p), profile[p].accept, m_accept[p]);
      check_equal($sformatf("p%0d valid", p), profile_valid[p], model_profile_check(p) == 0);
    end
    check_equal("ctx timeout", ctx_timeout, m_ctx_timeout);
    check_equal("irq", irq, |(m_irq_status & m_irq_enable));
    check_pulses();
  endtask

  // Read and compare with the model
  task automatic read_check(input logic [11:0] addr);
    logic [31:0] rdata;
    logic err;
    logic [31:0] expected;
    logic expected_err;
    model_read(addr, expected, expected_err);
    apb_transfer(1'b0, addr, '0, '0, rdata, err);
    check_equal($sformatf("PSLVERR of read 0x%03h", addr), err, expected_err);
    if (!expected_err) check_equal($sformatf("read 0x%03h", addr), rdata, expected);
    if (wait_states != 1) fail($sformatf("%0d wait states on read 0x%03h", wait_states, addr));
  endtask

  // Write, compare the response with the model, then compare the outputs
  task automatic write_check(input logic [11:0] addr, input logic [31:0] data,
                             input logic [3:0] strb);
    logic [31:0] rdata;
    logic err;
    logic expected_err;
    model_write(addr, data, strb, expected_err);
    apb_transfer(1'b1, addr, data, strb, rdata, err);
    check_equal($sformatf("PSLVERR of write 0x%03h", addr), err, expected_err);
    if (wait_states != 1) fail($sformatf("%0d wait states on write 0x%03h", wait_states, addr));
    check_outputs();
  endtask

  task automatic write_expect_error(input logic [11:0] addr, input logic [31:0] data,
                                    input logic [3:0] strb);
    logic [31:0] rdata;
    logic err;
    logic expected_err;
    model_write(addr, data, strb, expected_err);
    if (!expected_err) fail($sformatf("model accepts write 0x%03h, test expects an error", addr));
    apb_transfer(1'b1, addr, data, strb, rdata, err);
    check_equal($sformatf("PSLVERR of refused write 0x%03h", addr), err, 1'b1);
    check_outputs();
  endtask

  // Pulse events for one cycle
  task automatic pulse_events(input logic [3:0] done, input logic [3:0] abort_done,
                              input logic status_err, input logic [1:0] err_queue,
                              input logic [31:0] err_addr, input logic ctx_expired);
    tick();
    evt_done = done;
    evt_abort_done = abort_done;
    evt_status_err = status_err;
    evt_status_err_queue = err_queue;
    evt_status_err_addr = err_addr;
    evt_ctx_expired = ctx_expired;
    model_events(done, abort_done, status_err, err_queue, err_addr, ctx_expired);
    tick();
    evt_done = '0;
    evt_abort_done = '0;
    evt_status_err = 1'b0;
    evt_ctx_expired = 1'b0;
    tick();
  endtask

  // Every mapped register
  logic [11:0] mapped[$];

  task automatic build_map();
    for (int a = 'h000; a <= 'h02C; a += 4) mapped.push_back(12'(a));
    for (int q = 0; q < 4; q++) begin
      for (int r = 0; r <= 'h14; r += 4) mapped.push_back(12'('h100 + 'h20 * q + r));
    end
    for (int p = 0; p < 8; p++) begin
      for (int r = 0; r <= 'hC; r += 4) mapped.push_back(12'('h200 + 'h10 * p + r));
    end
  endtask

  task automatic read_all();
    foreach (mapped[i]) read_check(mapped[i]);
  endtask

  task automatic set_queue_state(input int q, input qstate_e state);
    tick();
    queue_stat[q].state = state;
  endtask

  task automatic randomize_inputs();
    for (int q = 0; q < 4; q++) begin
      queue_stat[q].cons = 12'($urandom);
      queue_stat[q].drained = 1'($urandom);
      queue_stat[q].drain_count = 16'($urandom);
    end
    for (int c = 0; c < 16; c++) begin
      ctx_state[c] = ctx_state_e'($urandom_range(0, 2));
      ctx_owner[c] = 2'($urandom);
    end
  endtask

  task automatic apply_reset(input int cycles);
    tick();
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    tick(cycles);
    rst_n = 1'b1;
    model_reset();
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------

  task automatic test_reset_values();
    $display("[tb_regs] reset values of %0d registers", mapped.size());
    randomize_inputs();
    read_all();
    check_outputs();
  endtask

  task automatic test_read_write();
    logic [11:0] rw_regs[$];
    $display("[tb_regs] write and read back every RW register with all PSTRB patterns");
    rw_regs.push_back(12'h00C);
    rw_regs.push_back(12'h010);
    for (int q = 0; q < 4; q++) begin
      rw_regs.push_back(12'('h100 + 'h20 * q));
      rw_regs.push_back(12'('h108 + 'h20 * q));
      rw_regs.push_back(12'('h10C + 'h20 * q));
      rw_regs.push_back(12'('h110 + 'h20 * q));
      rw_regs.push_back(12'('h114 + 'h20 * q));
    end
    for (int p = 0; p < 8; p++) begin
      rw_regs.push_back(12'('h200 + 'h10 * p));
      rw_regs.push_back(12'('h204 + 'h10 * p));
      rw_regs.push_back(12'('h208 + 'h10 * p));
    end
    foreach (rw_regs[i]) begin
      for (int strb = 0; strb < 16; strb++) begin
        write_check(rw_regs[i], $urandom, 4'(strb));
        read_check(rw_regs[i]);
      end
      write_check(rw_regs[i], 32'hFFFF_FFFF, 4'hF);
      read_check(rw_regs[i]);
      write_check(rw_regs[i], 32'h0000_0000, 4'hF);
      read_check(rw_regs[i]);
    end
  endtask

  // Engine count of the build, with every other bit zero, unchanged by any write
  task automatic test_config();
    logic [31:0] rdata;
    logic err;
    $display("[tb_regs] CONFIG of a build with %0d soft engines", SOFT_ENGINES);
    for (int strobe = 0; strobe < 16; strobe++) begin
      apb_transfer(1'b1, 12'h02C, $urandom, 4'(strobe), rdata, err);
      check_equal($sformatf("PSLVERR of a CONFIG write with strobes %h", strobe), err, 1);
      apb_transfer(1'b0, 12'h02C, '0, '0, rdata, err);
      check_equal("PSLVERR of a CONFIG read", err, 0);
      check_equal("CONFIG engines", rdata[3:0], SOFT_ENGINES);
      check_equal("CONFIG reserved bits", rdata[31:4], 0);
    end
  endtask

  task automatic test_slverr();
    logic [11:0] unmapped[$] = '{
        12'h001,
        12'h002,
        12'h003,
        12'h02D,
        12'h030,
        12'h034,
        12'h0FC,
        12'h118,
        12'h11C,
        12'h178,
        12'h17C,
        12'h180,
        12'h1FC,
        12'h205,
        12'h280,
        12'h300,
        12'h800,
        12'hFFC
    };
    logic [11:0] read_only[$] = '{
        12'h000,
        12'h004,
        12'h018,
        12'h01C,
        12'h020,
        12'h024,
        12'h028,
        12'h02C,
        12'h104,
        12'h164,
        12'h20C,
        12'h27C
    };
    qstate_e busy_states[3] = '{QSTATE_RUNNING, QSTATE_ABORTING, QSTATE_ERROR};
    $display("[tb_regs] PSLVERR on unmapped, read-only and locked registers");
    foreach (unmapped[i]) begin
      read_check(unmapped[i]);
      write_expect_error(unmapped[i], $urandom, 4'hF);
    end
    foreach (read_only[i]) begin
      write_expect_error(read_only[i], $urandom, 4'hF);
      write_expect_error(read_only[i], $urandom, 4'h0);
      read_check(read_only[i]);
    end

    // Locked writes in every state but DISABLED
    for (int q = 0; q < 4; q++) begin
      write_check(12'('h100 + 'h20 * q), 32'h0000_0501, 4'hF);
      write_check(12'('h108 + 'h20 * q), 32'h1234_5660, 4'hF);
      write_check(12'('h10C + 'h20 * q), 32'h89AB_CDE0, 4'hF);
      foreach (busy_states[s]) begin
        set_queue_state(q, busy_states[s]);
        write_expect_error(12'('h100 + 'h20 * q), 32'h0000_0601, 4'hF);
        write_expect_error(12'('h100 + 'h20 * q), 32'h0000_0600, 4'h2);
        write_expect_error(12'('h108 + 'h20 * q), $urandom, 4'hF);
        write_expect_error(12'('h108 + 'h20 * q), $urandom, 4'h0);
        write_expect_error(12'('h10C + 'h20 * q), $urandom, 4'hF);
        write_expect_error(12'('h114 + 'h20 * q), $urandom, 4'hF);

        // Keeping SIZE_LOG2 is allowed, so ENABLE and ABORT stay usable
        write_check(12'('h100 + 'h20 * q), 32'h0000_0500, 4'hF);
        write_check(12'('h100 + 'h20 * q), 32'h0000_0503, 4'hF);
        write_check(12'('h110 + 'h20 * q), $urandom, 4'hF);
        read_check(12'('h100 + 'h20 * q));
        read_check(12'('h108 + 'h20 * q));
        read_check(12'('h10C + 'h20 * q));
      end
      set_queue_state(q, QSTATE_DISABLED);

      // SIZE_LOG2 outside 2..12
      write_expect_error(12'('h100 + 'h20 * q), 32'h0000_0100, 4'hF);
      write_expect_error(12'('h100 + 'h20 * q), 32'h0000_0D00, 4'hF);
      write_expect_error(12'('h100 + 'h20 * q), 32'h0000_0F00, 4'h2);
      write_check(12'('h100 + 'h20 * q), 32'h0000_0C00, 4'hF);
      write_check(12'('h100 + 'h20 * q), 32'h0000_0200, 4'hF);
      read_check(12'('h100 + 'h20 * q));
    end
  endtask

  typedef struct {
    logic [8:0] n;
    logic ext;
    logic [5:0] check;
    logic [31:0] punct;
    logic [1:0] policy;
    int expected;
  } profile_case_t;

  task automatic test_profile_checks();
    profile_case_t cases[$] = '{
        '{9'd255, 1'b0, 6'd32, 32'h0, 2'd1, 0},
        '{9'd16, 1'b0, 6'd15, 32'h7FFF, 2'd0, 0},
        '{9'd256, 1'b1, 6'd32, 32'hFFFF_FFFF, 2'd2, 0},
        '{9'd17, 1'b0, 6'd2, 32'h3, 2'd1, 0},
        '{9'd15, 1'b0, 6'd4, 32'h0, 2'd1, 1},
        '{9'd0, 1'b0, 6'd4, 32'h0, 2'd1, 1},
        '{9'd257, 1'b1, 6'd4, 32'h0, 2'd1, 1},
        '{9'd511, 1'b0, 6'd4, 32'h0, 2'd3, 1},
        '{9'd256, 1'b0, 6'd4, 32'h0, 2'd1, 2},
        '{9'd255, 1'b1, 6'd4, 32'h0, 2'd1, 2},
        '{9'd16, 1'b1, 6'd40, 32'h0, 2'd3, 2},
        '{9'd100, 1'b0, 6'd1, 32'h0, 2'd1, 3},
        '{9'd100, 1'b0, 6'd0, 32'h0, 2'd1, 3},
        '{9'd100, 1'b0, 6'd33, 32'h0, 2'd1, 3},
        '{9'd100, 1'b0, 6'd63, 32'h1, 2'd3, 3},
        '{9'd16, 1'b0, 6'd16, 32'h0, 2'd1, 4},
        '{9'd20, 1'b0, 6'd32, 32'h0, 2'd1, 4},
        '{9'd31, 1'b0, 6'd32, 32'hFFFF_FFFF, 2'd3, 4},
        '{9'd100, 1'b0, 6'd2, 32'h4, 2'd1, 5},
        '{9'd100, 1'b0, 6'd8, 32'h100, 2'd1, 5},
        '{9'd100, 1'b0, 6'd31, 32'h8000_0000, 2'd3, 5},
        '{9'd100, 1'b0, 6'd32, 32'h0, 2'd3, 6},
        '{9'd256, 1'b1, 6'd2, 32'h2, 2'd3, 6}
    };
    int p;
    logic [31:0] rdata;
    logic err;
    $display("[tb_regs] profile checks on %0d directed and 300 random profiles", cases.size());
    foreach (cases[i]) begin
      p = i % 8;
      write_check(12'('h200 + 'h10 * p), {
                  8'h5A, 2'b0, cases[i].check, 6'b0, cases[i].ext, cases[i].n}, 4'hF);
      write_check(12'('h204 + 'h10 * p), cases[i].punct, 4'hF);
      write_check(12'('h208 + 'h10 * p), {3'b0, 13'h1FFF, 8'b0, 4'h7, 2'b0, cases[i].policy}, 4'hF);
      check_equal($sformatf("model check code of case %0d", i), model_profile_check(p),
                  cases[i].expected);
      apb_transfer(1'b0, 12'('h20C + 'h10 * p), '0, '0, rdata, err);
      check_equal($sformatf("PSTATUS of case %0d", i), rdata, {
                  24'b0, 4'(cases[i].expected), 3'b0, cases[i].expected == 0});
      check_equal($sformatf("valid of case %0d", i), profile_valid[p], cases[i].expected == 0);
    end

    // Random profiles near the limits
    for (int i = 0; i < 300; i++) begin
      p = $urandom_range(0, 7);
      write_check(12'('h200 + 'h10 * p), {
                  8'($urandom),
                  2'b0,
                  6'($urandom_range(0, 34)),
                  6'b0,
                  1'($urandom),
                  9'($urandom_range(0, 300))
                  }, 4'hF);
      write_check(12'('h204 + 'h10 * p), $urandom >> $urandom_range(0, 31), 4'hF);
      write_check(12'('h208 + 'h10 * p), $urandom, 4'($urandom));
      read_check(12'('h20C + 'h10 * p));
    end
  endtask

  task automatic test_irq();
    logic [31:0] rdata;
    logic err;
    logic [3:0] event_done;
    $display("[tb_regs] interrupt status, enable, W1C and set over clear");
    write_check(12'h00C, 32'h0000_1FFF, 4'hF);
    pulse_events(4'b0101, 4'b0000, 1'b0, 2'd0, '0, 1'b0);
    check_outputs();
    read_check(12'h008);
    pulse_events(4'b0000, 4'b1000, 1'b1, 2'd2, 32'hDEAD_BEE0, 1'b1);
    check_outputs();
    read_check(12'h008);
    read_check(12'h020);
    read_check(12'h024);

    // Clear by lane, then clear the recorded QERR
    write_check(12'h008, 32'h0000_1FFF, 4'h2);
    read_check(12'h008);
    write_check(12'h008, 32'h0000_0001, 4'h1);
    read_check(12'h008);
    write_check(12'h008, 32'h0000_0010, 4'h1);
    read_check(12'h024);
    write_check(12'h008, 32'h0000_0040, 4'h1);
    read_check(12'h024);
    read_check(12'h020);
    write_check(12'h008, 32'hFFFF_FFFF, 4'hF);
    read_check(12'h008);

    // Mask the interrupt source by source
    for (int bit_index = 0; bit_index < 13; bit_index++) begin
      write_check(12'h00C, 32'(1) << bit_index, 4'hF);
      event_done = '0;
      if (bit_index < 4) event_done[bit_index] = 1'b1;
      pulse_events(event_done, bit_index >= 8 && bit_index < 12 ? 4'(1 << (bit_index - 8)) : 4'b0,
                   bit_index >= 4 && bit_index < 8, 2'(bit_index - 4), 32'($urandom),
                   bit_index == 12);
      check_outputs();
      if (!irq) fail($sformatf("irq low with source %0d enabled", bit_index));
      write_check(12'h00C, ~(32'(1) << bit_index), 4'hF);
      if (irq) fail($sformatf("irq high with source %0d masked", bit_index));
      write_check(12'h008, 32'h0000_1FFF, 4'hF);
      read_check(12'h008);
    end

    // Set over clear in either access cycle, and a new error over the valid clear
    for (int access_cycle = 0; access_cycle < 2; access_cycle++) begin
      pulse_events(4'b0010, 4'b0000, 1'b1, 2'd1, 32'h0000_1000, 1'b0);
      tick();
      apb_setup(1'b1, 12'h008, 32'h0000_0022, 4'hF);
      tick();
      penable = 1'b1;
      if (access_cycle == 0) begin
        evt_done = 4'b0010;
        evt_status_err = 1'b1;
        evt_status_err_queue = 2'd1;
        evt_status_err_addr = 32'h0000_2000;
      end
      tick();
      evt_done = '0;
      evt_status_err = 1'b0;
      if (access_cycle == 1) begin
        evt_done = 4'b0010;
        evt_status_err = 1'b1;
        evt_status_err_queue = 2'd1;
        evt_status_err_addr = 32'h0000_2000;
      end
      if (!pready) fail("set-over-clear write not ready after one wait state");
      err = pslverr;
      tick();
      evt_done = '0;
      evt_status_err = 1'b0;
      apb_release();
      check_equal("PSLVERR of set-over-clear write", err, 1'b0);
      m_irq_status[1] = 1'b1;
      m_irq_status[5] = 1'b1;
      m_err_addr = 32'h0000_2000;
      m_err_valid = 1'b1;
      apb_transfer(1'b0, 12'h008, '0, '0, rdata, err);
      check_equal($sformatf("IRQ_STATUS after collision in access cycle %0d", access_cycle),
                  rdata & 32'h22, 32'h22);
      read_check(12'h024);
      read_check(12'h020);
      write_check(12'h008, 32'h0000_1FFF, 4'hF);
    end
    write_check(12'h00C, 32'h0000_0000, 4'hF);
  endtask

  task automatic test_queue_control();
    $display("[tb_regs] ENABLE, ABORT, abort completion and CONS load");
    for (int q = 0; q < 4; q++) begin
      write_check(12'('h100 + 'h20 * q), 32'h0000_0401, 4'hF);
      read_check(12'('h100 + 'h20 * q));
      set_queue_state(q, QSTATE_RUNNING);
      write_check(12'('h110 + 'h20 * q), 32'h0000_0FFF, 4'hF);
      read_check(12'('h110 + 'h20 * q));
      write_check(12'('h100 + 'h20 * q), 32'h0000_0403, 4'hF);
      read_check(12'('h100 + 'h20 * q));
      set_queue_state(q, QSTATE_ABORTING);
      pulse_events('0, 4'(1 << q), 1'b0, '0, '0, 1'b0);
      set_queue_state(q, QSTATE_DISABLED);
      check_outputs();
      read_check(12'('h100 + 'h20 * q));
      read_check(12'h008);

      // CONS load of a disabled queue, value masked to the ring
      queue_stat[q].cons = 12'h00A;
      write_check(12'('h114 + 'h20 * q), 32'h0000_0FF3, 4'hF);
      write_check(12'('h114 + 'h20 * q), 32'h0000_0FF5, 4'h2);
      write_check(12'('h114 + 'h20 * q), 32'h0000_0007, 4'h1);
      write_check(12'h008, 32'h0000_1FFF, 4'hF);
    end

    // ENABLE write in the same cycle as the abort completion
    tick();
    apb_setup(1'b1, 12'h120, 32'h0000_0401, 4'hF);
    tick();
    penable = 1'b1;
    evt_abort_done = 4'b0010;
    tick();
    evt_abort_done = '0;
    tick();
    apb_release();
    m_irq_status[9] = 1'b1;
    m_enable[1] = 1'b0;
    m_size[1] = 4'd4;
    check_outputs();
    read_check(12'h120);
    write_check(12'h008, 32'h0000_1FFF, 4'hF);
  endtask

  task automatic test_contexts();
    $display("[tb_regs] context timeout, release, state and owner");
    write_check(12'h010, 32'hCAFE_F00D, 4'hF);
    read_check(12'h010);
    for (int c = 0; c < 16; c++) begin
      write_check(12'h014, 32'(c), 4'hF);
      read_check(12'h014);
    end
    write_check(12'h014, 32'h0000_0009, 4'hE);
    for (int i = 0; i < 8; i++) begin
      randomize_inputs();
      read_check(12'h018);
      read_check(12'h01C);
    end
  endtask

  task automatic test_qchannel();
    int waited;
    int enable_cycle;
    logic [31:0] rdata;
    logic err;
    $display("[tb_regs] Q-Channel accept, deny and QACTIVE");
    for (int round = 0; round < 6; round++) begin
      core_busy = (round % 2 == 1);
      qreqn_seen_low = 1'b0;
      tick($urandom_range(1, 5));
      repeat ($urandom_range(0, 9)) #1;
      qreqn  = 1'b0;
      waited = 0;
      while (qacceptn && !qdeny) begin
        tick();
        waited++;
        if (waited > QCH_TIMEOUT) begin
          fail("no answer to QREQn");
          break;
        end
      end
      if (!qreqn_seen_low) fail("answer before QREQn fell");
      if (waited < 2) fail($sformatf("answer %0d edge after QREQn, no synchronizer", waited));
      if (core_busy) begin
        if (!qdeny) fail("busy core not denied");
        if (!qacceptn) fail("QACCEPTn fell");
        if (!core_clk_enable) fail("core clock stopped while denied");
      end else begin
        if (qacceptn) fail("idle core not accepted");
        if (qdeny) fail("QDENY with the accept");
        if (core_clk_enable) fail("core clock running after the accept");
      end
      tick($urandom_range(0, 4));
      if (core_busy && !qdeny) fail("QDENY fell while QREQn was low");
      if (!core_busy && (qacceptn || core_clk_enable)) fail("left STOPPED while QREQn was low");
      if (!core_busy) begin
        apb_transfer(1'b0, 12'h028, '0, '0, rdata, err);
        check_equal("QCH_STATUS while stopped", rdata, 32'h0000_0003);
        last_access_end = cycle;
      end
      repeat ($urandom_range(0, 9)) #1;
      qreqn  = 1'b1;
      waited = 0;
      enable_cycle = -1;
      while (qdeny || !qacceptn) begin
        if (core_clk_enable && enable_cycle < 0) enable_cycle = waited;
        tick();
        waited++;
        if (waited > QCH_TIMEOUT) begin
          fail("no answer to QREQn rising");
          break;
        end
      end
      if (waited < 2) fail($sformatf("answer %0d edge after QREQn rose, no synchronizer", waited));
      if (!core_busy && (enable_cycle < 0 || enable_cycle >= waited)) fail("clock not running before QACCEPTn rose");
      core_busy = 1'b0;
    end

    // Hold a CTX_RELEASE write while stopped until the controller wakes the core
    tick(2);
    qreqn = 1'b0;
    tick(8);
    if (qacceptn || core_clk_enable) fail("idle core not stopped before the held write");
    apb_setup(1'b1, 12'h014, 32'h0000_0005, 4'hF);
    tick();
    penable = 1'b1;
    repeat (6) begin
      tick();
      if (pready) fail("held write completed while stopped");
      if (ctx_release_valid) fail("release pulse while stopped");
    end
    check_equal("QACTIVE with a held write", qactive, 1'b1);
    qreqn = 1'b1;
    waited = 0;
    while (!pready) begin
      tick();
      waited++;
      if (waited > 12) begin
        fail("held write not served after the wake");
        break;
      end
    end
    if (!qacceptn || !core_clk_enable) fail("held write served before the exit");
    tick();
    apb_release();
    m_release_count++;
    m_release_ctx = 4'd5;
    tick(2);
    check_pulses();

    // QACTIVE from core activity and APB accesses
    tick(4);
    check_equal("QACTIVE idle", qactive, 1'b0);
    core_busy = 1'b1;
    tick(2);
    check_equal("QACTIVE with core busy", qactive, 1'b1);
    core_busy = 1'b0;
    tick(2);
    check_equal("QACTIVE after core idle", qactive, 1'b0);
    tick();
    psel   = 1'b1;
    pwrite = 1'b0;
    paddr  = 12'h028;
    tick();
    check_equal("QACTIVE in APB setup", qactive, 1'b1);
    penable = 1'b1;
    tick(2);
    apb_release();
    read_check(12'h028);
    tick(3);
    check_equal("QACTIVE after APB idle", qactive, 1'b0);
  endtask

  task automatic test_reset_in_access();
    logic [31:0] rdata;
    logic err;
    $display("[tb_regs] reset in mid access, then an access in the first cycle after reset");
    for (int phase = 0; phase < 3; phase++) begin
      write_check(12'h010, 32'h1111_1111, 4'hF);
      write_check(12'h10C, 32'h2222_2220, 4'hF);

      // Start a write and assert reset in the setup, first or second access cycle
      tick();
      apb_setup(1'b1, 12'h010, 32'h3333_3333, 4'hF);
      if (phase == 0) rst_n = 1'b0;
      tick();
      penable = 1'b1;
      if (phase == 1) rst_n = 1'b0;
      tick();
      if (phase == 2) rst_n = 1'b0;
      tick();
      psel = 1'b0;
      penable = 1'b0;
      tick(RESET_CYCLES_MIN);
      if (pready) fail("PREADY high in reset");

      // Release reset with the setup phase already driven
      rst_n = 1'b1;
      model_reset();
      apb_setup(1'b1, 12'h10C, 32'h4444_4440, 4'hF);
      model_write(12'h10C, 32'h4444_4440, 4'hF, err);
      tick();
      penable = 1'b1;
      tick();
      if (!pready) fail("first access after reset not ready after one wait state");
      err = pslverr;
      tick();
      apb_release();
      check_equal("PSLVERR of first access after reset", err, 1'b0);
      check_outputs();
      read_check(12'h010);
      read_check(12'h10C);
      apb_transfer(1'b0, 12'h000, '0, '0, rdata, err);
      check_equal("ID after reset", rdata, 32'h4254_4831);
    end
    read_all();
  endtask

  task automatic test_random();
    logic [11:0] addr;
    int choice;
    int q;
    $display("[tb_regs] %0d random accesses and events", RANDOM_OPS);
    for (int i = 0; i < RANDOM_OPS; i++) begin
      choice = $urandom_range(0, 99);
      if (choice < 80) begin
        if ($urandom_range(0, 9) == 0) begin
          addr = 12'($urandom);
        end else begin
          addr = mapped[$urandom_range(0, mapped.size()-1)];
        end
        if (choice < 45) begin
          write_check(addr, $urandom, 4'($urandom));
        end else begin
          read_check(addr);
        end
      end else if (choice < 88) begin
        q = $urandom_range(0, 3);
        set_queue_state(q, qstate_e'($urandom_range(0, 3)));
        queue_stat[q].cons = 12'($urandom);
      end else if (choice < 96) begin
        pulse_events(4'($urandom), ($urandom_range(0, 3) == 0) ? 4'($urandom) : 4'b0, 1'($urandom),
                     2'($urandom), $urandom, 1'($urandom));
        check_outputs();
      end else begin
        randomize_inputs();
      end
    end
  endtask

  // Compare one header constant with the package
  task automatic header_check(input string name, input longint expected);
    longint value;
    checks++;
    if (bth_header_lookup(name, value) == 0) begin
      fail($sformatf("header lacks %s", name));
    end else if (value != expected) begin
      fail($sformatf("header %s = 0x%0h, package gives 0x%0h", name, value, expected));
    end
  endtask

  task automatic header_field(input string name, input int lsb, input int width);
    header_check({name, "_SHIFT"}, lsb);
    header_check({name, "_MASK"}, ((longint'(1) << width) - 1) << lsb);
  endtask

  // Field of a record word as a shift and mask
  task automatic header_record_field(input string name, input logic [63:0] mask);
    int lsb = 0;
    while (!mask[lsb]) lsb++;
    header_check({name, "_SHIFT"}, lsb);
    header_check({name, "_MASK"}, mask);
  endtask

  task automatic test_header();
    desc_word0_t desc;
    status_word0_t status0;
    status_word1_t status1;
    int ctx_samples[4] = '{0, 1, 7, 15};
    int missed;
    $display("[tb_regs] C header constants against bth_regs_pkg and bth_pkg");

    // Resources and limits
    header_check("BTH_NUM_QUEUES", NUM_QUEUES);
    header_check("BTH_NUM_PROFILES", NUM_PROFILES);
    header_check("BTH_NUM_CTX", NUM_CTX);
    header_check("BTH_N_MIN", N_MIN);
    header_check("BTH_N_MAX", N_MAX);
    header_check("BTH_CHECK_MIN", CHK_MIN);
    header_check("BTH_CHECK_MAX", CHK_MAX);
    header_check("BTH_RING_LOG2_MIN", RING_LOG2_MIN);
    header_check("BTH_RING_LOG2_MAX", RING_LOG2_MAX);
    header_check("BTH_ACCEPT_ALWAYS", GD_ALWAYS);
    header_check("BTH_DESC_BYTES", DESC_BYTES);
    header_check("BTH_STATUS_BYTES", STATUS_BYTES);

    // Register offsets
    header_check("BTH_REG_ID", REG_ID);
    header_check("BTH_REG_VERSION", REG_VERSION);
    header_check("BTH_REG_IRQ_STATUS", REG_IRQ_STATUS);
    header_check("BTH_REG_IRQ_ENABLE", REG_IRQ_ENABLE);
    header_check("BTH_REG_CTX_TIMEOUT", REG_CTX_TIMEOUT);
    header_check("BTH_REG_CTX_RELEASE", REG_CTX_RELEASE);
    header_check("BTH_REG_CTX_STATE", REG_CTX_STATE);
    header_check("BTH_REG_CTX_OWNER", REG_CTX_OWNER);
    header_check("BTH_REG_ERR_ADDR", REG_ERR_ADDR);
    header_check("BTH_REG_ERR_INFO", REG_ERR_INFO);
    header_check("BTH_REG_QCH_STATUS", REG_QCH_STATUS);
    header_check("BTH_REG_CONFIG", REG_CONFIG);
    header_check("BTH_QUEUE_BLOCK_BASE", QUEUE_BLOCK_BASE);
    header_check("BTH_QUEUE_BLOCK_STRIDE", QUEUE_BLOCK_STRIDE);
    header_check("BTH_PROFILE_BLOCK_BASE", PROFILE_BLOCK_BASE);
    header_check("BTH_PROFILE_BLOCK_STRIDE", PROFILE_BLOCK_STRIDE);
    for (int q = 0; q < NUM_QUEUES; q++) begin
      longint base = QUEUE_BLOCK_BASE + q * QUEUE_BLOCK_STRIDE;
      header_check($sformatf("BTH_REG_QCTRL(%0d)", q), base + REG_QCTRL);
      header_check($sformatf("BTH_REG_QSTATUS(%0d)", q), base + REG_QSTATUS);
      header_check($sformatf("BTH_REG_DESC_BASE(%0d)", q), base + REG_DESC_BASE);
      header_check($sformatf("BTH_REG_STAT_BASE(%0d)", q), base + REG_STAT_BASE);
      header_check($sformatf("BTH_REG_PROD(%0d)", q), base + REG_PROD);
      header_check($sformatf("BTH_REG_CONS(%0d)", q), base + REG_CONS);
      header_check($sformatf("BTH_IRQ_DONE(%0d)", q), longint'(1) << (IRQ_DONE_LSB + q));
      header_check($sformatf("BTH_IRQ_QERR(%0d)", q), longint'(1) << (IRQ_QERR_LSB + q));
      header_check($sformatf("BTH_IRQ_ABORT_DONE(%0d)", q),
                   longint'(1) << (IRQ_ABORT_DONE_LSB + q));
    end
    for (int p = 0; p < NUM_PROFILES; p++) begin
      longint base = PROFILE_BLOCK_BASE + p * PROFILE_BLOCK_STRIDE;
      header_check($sformatf("BTH_REG_PCODE(%0d)", p), base + REG_PCODE);
      header_check($sformatf("BTH_REG_PPUNCT(%0d)", p), base + REG_PPUNCT);
      header_check($sformatf("BTH_REG_PPOLICY(%0d)", p), base + REG_PPOLICY);
      header_check($sformatf("BTH_REG_PSTATUS(%0d)", p), base + REG_PSTATUS);
    end

    // Register values and fields
    header_check("BTH_ID_VALUE", ID_VALUE);
    header_check("BTH_VERSION_VALUE", VERSION_VALUE);
    header_field("BTH_IRQ_DONE", IRQ_DONE_LSB, NUM_QUEUES);
    header_field("BTH_IRQ_QERR", IRQ_QERR_LSB, NUM_QUEUES);
    header_field("BTH_IRQ_ABORT_DONE", IRQ_ABORT_DONE_LSB, NUM_QUEUES);
    header_field("BTH_IRQ_CTX_EXPIRED", IRQ_CTX_EXPIRED_BIT, 1);
    header_field("BTH_CTX_RELEASE_CTX", CTX_RELEASE_LSB, CTX_W);
    foreach (ctx_samples[i]) begin
      int c = ctx_samples[i];
      header_check($sformatf("BTH_CTX_STATE_SHIFT(%0d)", c), $bits(ctx_state_e) * c);
      header_check($sformatf("BTH_CTX_STATE_MASK(%0d)", c), ((longint'(1) << $bits(ctx_state_e
                   )) - 1) << ($bits(ctx_state_e) * c));
      header_check($sformatf("BTH_CTX_OWNER_SHIFT(%0d)", c), $bits(queue_t) * c);
      header_check($sformatf("BTH_CTX_OWNER_MASK(%0d)", c), ((longint'(1) << $bits(queue_t
                   )) - 1) << ($bits(queue_t) * c));
    end
    header_field("BTH_ERR_INFO_QUEUE", ERR_INFO_QUEUE_LSB, QUEUE_W);
    header_field("BTH_ERR_INFO_VALID", ERR_INFO_VALID_BIT, 1);
    header_field("BTH_QCH_STATUS_STOPPED", QCH_STOPPED_BIT, 1);
    header_field("BTH_QCH_STATUS_QACTIVE", QCH_QACTIVE_BIT, 1);
    header_field("BTH_CONFIG_ENGINES", CONFIG_ENGINES_LSB, CONFIG_ENGINES_W);
    header_field("BTH_QCTRL_ENABLE", QCTRL_ENABLE_BIT, 1);
    header_field("BTH_QCTRL_ABORT", QCTRL_ABORT_BIT, 1);
    header_field("BTH_QCTRL_SIZE_LOG2", QCTRL_SIZE_LOG2_LSB, QCTRL_SIZE_LOG2_W);
    header_check("BTH_QCTRL_SIZE_LOG2_RESET", QCTRL_SIZE_LOG2_RESET);
    header_field("BTH_QSTATUS_STATE", QSTATUS_STATE_LSB, QSTATUS_STATE_W);
    header_field("BTH_QSTATUS_DRAINED", QSTATUS_DRAINED_BIT, 1);
    header_field("BTH_QSTATUS_DRAIN_COUNT", QSTATUS_DRAIN_COUNT_LSB, QSTATUS_DRAIN_COUNT_W);
    header_field("BTH_DESC_BASE", DESC_BASE_LSB, AXI_ADDR_W - DESC_BASE_LSB);
    header_field("BTH_STAT_BASE", STAT_BASE_LSB, AXI_ADDR_W - STAT_BASE_LSB);
    header_field("BTH_RING_INDEX", RING_INDEX_LSB, RING_IDX_W);
    header_field("BTH_PCODE_N", PCODE_N_LSB, N_W);
    header_field("BTH_PCODE_EXT", PCODE_EXT_BIT, 1);
    header_field("BTH_PCODE_CHECK", PCODE_CHECK_LSB, CHK_W);
    header_field("BTH_PCODE_FIRST_ROOT", PCODE_FIRST_ROOT_LSB, SYM_W);
    header_field("BTH_PPOLICY_POLICY", PPOLICY_POLICY_LSB, PPOLICY_POLICY_W);
    header_field("BTH_PPOLICY_ERASE_THRESH", PPOLICY_ERASE_THRESH_LSB, REL_W);
    header_field("BTH_PPOLICY_ACCEPT", PPOLICY_ACCEPT_LSB, GD_W);
    header_field("BTH_PSTATUS_VALID", PSTATUS_VALID_BIT, 1);
    header_field("BTH_PSTATUS_FAIL", PSTATUS_FAIL_LSB, PSTATUS_FAIL_W);

    // Codes
    header_check("BTH_PCHK_OK", PCHK_OK);
    header_check("BTH_PCHK_N", PCHK_N);
    header_check("BTH_PCHK_EXT", PCHK_EXT);
    header_check("BTH_PCHK_CHECK", PCHK_CHECK);
    header_check("BTH_PCHK_K", PCHK_K);
    header_check("BTH_PCHK_PUNCT", PCHK_PUNCT);
    header_check("BTH_PCHK_POLICY", PCHK_POLICY);
    header_check("BTH_POLICY_HARD_ONLY", POLICY_HARD_ONLY);
    header_check("BTH_POLICY_SOFT_ON_FAIL", POLICY_SOFT_ON_FAIL);
    header_check("BTH_POLICY_SOFT_ALWAYS", POLICY_SOFT_ALWAYS);
    header_check("BTH_QSTATE_DISABLED", QSTATE_DISABLED);
    header_check("BTH_QSTATE_RUNNING", QSTATE_RUNNING);
    header_check("BTH_QSTATE_ABORTING", QSTATE_ABORTING);
    header_check("BTH_QSTATE_ERROR", QSTATE_ERROR);
    header_check("BTH_CTX_FREE", CTX_FREE);
    header_check("BTH_CTX_BUSY", CTX_BUSY);
    header_check("BTH_CTX_PARKED", CTX_PARKED);
    header_check("BTH_OP_ENCODE", OP_ENCODE);
    header_check("BTH_OP_RELEASE", OP_RELEASE);
    header_check("BTH_OP_DECODE", OP_DECODE);
    header_check("BTH_OP_RESUME", OP_RESUME);
    header_check("BTH_RES_OK", RES_OK);
    header_check("BTH_RES_CORRECTED", RES_CORRECTED);
    header_check("BTH_RES_CORRECTED_SOFT", RES_CORRECTED_SOFT);
    header_check("BTH_RES_FAILED", RES_FAILED);
    header_check("BTH_RES_FAILED_PARKED", RES_FAILED_PARKED);
    header_check("BTH_RES_MALFORMED", RES_MALFORMED);
    header_check("BTH_RES_DESC_READ_ERR", RES_DESC_READ_ERR);
    header_check("BTH_RES_DATA_READ_ERR", RES_DATA_READ_ERR);
    header_check("BTH_RES_DATA_WRITE_ERR", RES_DATA_WRITE_ERR);
    header_check("BTH_RES_ABORTED", RES_ABORTED);
    header_check("BTH_RES_CTX_NOT_FREE", RES_CTX_NOT_FREE);
    header_check("BTH_RES_CTX_EXPIRED", RES_CTX_EXPIRED);
    header_check("BTH_MAL_NONE", MAL_NONE);
    header_check("BTH_MAL_OPCODE", MAL_OPCODE);
    header_check("BTH_MAL_RESERVED", MAL_RESERVED);
    header_check("BTH_MAL_PROFILE", MAL_PROFILE);
    header_check("BTH_MAL_ADDRESS", MAL_ADDRESS);
    header_check("BTH_MAL_MASK_EMPTY", MAL_MASK_EMPTY);
    header_check("BTH_MAL_MASK_NOT_HELD", MAL_MASK_NOT_HELD);
    header_check("BTH_MAL_RESUME_MASK", MAL_RESUME_MASK);

    // Descriptor word 0 from the package record
    desc = '0;
    desc.op = '1;
    header_record_field("BTH_DESC_OP", 64'(desc));
    desc = '0;
    desc.profile = '1;
    header_record_field("BTH_DESC_PROFILE", 64'(desc));
    desc = '0;
    desc.park = '1;
    header_record_field("BTH_DESC_PARK", 64'(desc));
    desc = '0;
    desc.ctx = '1;
    header_record_field("BTH_DESC_CONTEXT", 64'(desc));
    desc = '0;
    desc.reserved = '1;
    header_record_field("BTH_DESC_RESERVED", 64'(desc));
    desc = '0;
    desc.user_tag = '1;
    header_record_field("BTH_DESC_USER_TAG", 64'(desc));
    desc = '0;
    desc.mask = '1;
    header_record_field("BTH_DESC_MASK", 64'(desc));

    // Status record words from the package records
    status0 = '0;
    status0.result = '1;
    header_record_field("BTH_STATUS_RESULT", 64'(status0));
    status0 = '0;
    status0.detail = '1;
    header_record_field("BTH_STATUS_DETAIL", 64'(status0));
    status0 = '0;
    status0.user_tag = '1;
    header_record_field("BTH_STATUS_USER_TAG", 64'(status0));
    status0 = '0;
    status0.errors = '1;
    header_record_field("BTH_STATUS_ERRORS", 64'(status0));
    status0 = '0;
    status0.erasures = '1;
    header_record_field("BTH_STATUS_ERASURES", 64'(status0));
    status0 = '0;
    status0.ctx = '1;
    header_record_field("BTH_STATUS_CONTEXT", 64'(status0));
    status0 = '0;
    status0.soft_path = '1;
    header_record_field("BTH_STATUS_SOFT", 64'(status0));
    status0 = '0;
    status0.parked = '1;
    header_record_field("BTH_STATUS_PARKED", 64'(status0));
    status1 = '0;
    status1.gd = '1;
    header_record_field("BTH_STATUS_GD", 64'(status1));
    status1 = '0;
    status1.desc_index = '1;
    header_record_field("BTH_STATUS_DESC_INDEX", 64'(status1));

    missed = bth_header_unchecked();
    if (missed != 0) fail($sformatf("%0d header constants not compared", missed));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) begin
      void'($urandom(seed));
      $display("[tb_regs] start, seed %0d", seed);
    end else begin
      $display("[tb_regs] start, simulator seed");
    end
    build_map();

    // Try an access while reset is held
    rst_n  = 1'b0;
    apb_setup(1'b1, 12'h010, 32'hFFFF_FFFF, 4'hF);
    tick();
    penable = 1'b1;
    tick(4);
    apply_reset(RESET_CYCLES_MIN);

    test_header();
    test_reset_values();
    test_read_write();
    test_slverr();
    test_config();
    test_profile_checks();
    test_irq();
    test_queue_control();
    test_contexts();
    test_qchannel();
    test_reset_in_access();
    test_random();

    // Reset under random state, then compare every register again
    $display("[tb_regs] reset after random traffic");
    apply_reset(RESET_CYCLES_MIN);
    randomize_inputs();
    for (int q = 0; q < 4; q++) queue_stat[q].state = QSTATE_DISABLED;
    read_all();
    check_outputs();

    tick(4);
    if (errors != 0) begin
      $display("[tb_regs] FAIL: %0d errors in %0d checks", errors, checks);
      $fatal(1);
    end
    $display("[tb_regs] PASS: %0d checks", checks);
    $finish;
  end

  // Stop a hung run
  initial begin
    #50ms;
    $display("[tb_regs] FAIL: timeout");
    $fatal(1);
  end

endmodule
