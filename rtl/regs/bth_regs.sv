// APB4 register file

module bth_regs
  import bth_pkg::*;
  import bth_regs_pkg::*;
(
    input  logic                           i_clk,
    input  logic                           i_rst_n,
    // APB4 completer
    input  logic                           i_psel,
    input  logic                           i_penable,
    input  logic                           i_pwrite,
    input  logic        [  APB_ADDR_W-1:0] i_paddr,
    input  logic        [  APB_DATA_W-1:0] i_pwdata,
    input  logic        [             3:0] i_pstrb,
    /* verilator lint_off UNUSEDSIGNAL */
    // Protection attributes do not restrict any register
    input  logic        [             2:0] i_pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic                           o_pready,
    output logic        [  APB_DATA_W-1:0] o_prdata,
    output logic                           o_pslverr,
    // Queues
    output queue_cfg_t  [  NUM_QUEUES-1:0] o_queue_cfg,
    output logic        [  NUM_QUEUES-1:0] o_queue_abort,
    output logic        [  NUM_QUEUES-1:0] o_cons_load,
    output ring_idx_t                      o_cons_load_value,
    input  queue_stat_t [  NUM_QUEUES-1:0] i_queue_stat,
    // Profiles
    output profile_t    [NUM_PROFILES-1:0] o_profile,
    output logic        [NUM_PROFILES-1:0] o_profile_valid,
    // Contexts
    output logic        [            31:0] o_ctx_timeout,
    output logic                           o_ctx_release_valid,
    output ctx_t                           o_ctx_release_ctx,
    input  ctx_state_e  [     NUM_CTX-1:0] i_ctx_state,
    input  queue_t      [     NUM_CTX-1:0] i_ctx_owner,
    // Events and interrupt
    input  logic        [  NUM_QUEUES-1:0] i_evt_done,
    input  logic        [  NUM_QUEUES-1:0] i_evt_abort_done,
    input  logic                           i_evt_status_err,
    input  queue_t                         i_evt_status_err_queue,
    input  addr_t                          i_evt_status_err_addr,
    input  logic                           i_evt_ctx_expired,
    output logic                           o_irq,
    // Q-Channel
    input  logic                           i_qreqn,
    output logic                           o_qacceptn,
    output logic                           o_qdeny,
    output logic                           o_qactive,
    input  logic                           i_core_busy,
    output logic                           o_core_clk_enable
);

  localparam int unsigned DESC_BASE_W = AXI_ADDR_W - DESC_BASE_LSB;
  localparam int unsigned STAT_BASE_W = AXI_ADDR_W - STAT_BASE_LSB;

  typedef logic [QCTRL_SIZE_LOG2_W-1:0] size_log2_t;
  typedef logic [IRQ_W-1:0] irq_t;

  // Decoded register
  typedef enum logic [4:0] {
    SEL_NONE,
    SEL_ID,
    SEL_VERSION,
    SEL_IRQ_STATUS,
    SEL_IRQ_ENABLE,
    SEL_CTX_TIMEOUT,
    SEL_CTX_RELEASE,
    SEL_CTX_STATE,
    SEL_CTX_OWNER,
    SEL_ERR_ADDR,
    SEL_ERR_INFO,
    SEL_QCH_STATUS,
    SEL_CONFIG,
    SEL_QCTRL,
    SEL_QSTATUS,
    SEL_DESC_BASE,
    SEL_STAT_BASE,
    SEL_PROD,
    SEL_CONS,
    SEL_PCODE,
    SEL_PPUNCT,
    SEL_PPOLICY,
    SEL_PSTATUS
  } reg_sel_e;

  // APB response
  logic pready_r;
  logic pslverr_r;
  reg_data_t prdata_r;

  // Global registers
  irq_t irq_status_r;
  irq_t irq_status_nxt;
  irq_t irq_enable_r;
  irq_t irq_enable_nxt;
  logic irq_r;
  logic [31:0] ctx_timeout_r;
  logic ctx_release_valid_r;
  ctx_t ctx_release_ctx_r;
  addr_t err_addr_r;
  queue_t err_queue_r;
  logic err_valid_r;
  logic err_valid_nxt;

  // Queue registers
  logic [NUM_QUEUES-1:0] enable_r;
  logic [NUM_QUEUES-1:0] enable_nxt;
  size_log2_t [NUM_QUEUES-1:0] size_log2_r;
  logic [NUM_QUEUES-1:0][DESC_BASE_W-1:0] desc_base_r;
  logic [NUM_QUEUES-1:0][STAT_BASE_W-1:0] stat_base_r;
  ring_idx_t [NUM_QUEUES-1:0] prod_r;
  logic [NUM_QUEUES-1:0] queue_abort_r;
  logic [NUM_QUEUES-1:0] cons_load_r;
  ring_idx_t cons_load_value_r;

  // Profile registers
  profile_t [NUM_PROFILES-1:0] profile_r;
  pcheck_e [NUM_PROFILES-1:0] pcheck_r;

  // Access decode
  logic access;
  logic aligned;
  reg_addr_t queue_offset;
  reg_addr_t profile_offset;
  queue_t queue_index;
  profile_idx_t profile_index;
  reg_sel_e reg_sel;
  logic read_only;
  logic queue_disabled;
  reg_data_t read_data;
  reg_data_t write_word;
  irq_t irq_set;
  irq_t irq_clear;
  logic write_error;
  logic write_ok;
  logic core_write;
  logic core_request;

  // Queue and profile write values
  size_log2_t size_log2_written;
  logic size_log2_legal;
  logic size_log2_changed;
  ring_idx_t ring_size_mask;
  ring_idx_t ring_written;
  profile_t profile_written;
  logic profile_write;

  // Start the access in its first PENABLE cycle, holding writes for the core while its clock is stopped
  assign core_write = i_pwrite &&
      (reg_sel == SEL_QCTRL || reg_sel == SEL_PROD || reg_sel == SEL_CONS ||
       reg_sel == SEL_CTX_RELEASE);
  assign access = i_psel && i_penable && !pready_r && !(core_write && !o_core_clk_enable);

  // Split the address into blocks
  assign aligned = (i_paddr[1:0] == 2'b00);
  assign queue_offset = i_paddr - QUEUE_BLOCK_BASE;
  assign profile_offset = i_paddr - PROFILE_BLOCK_BASE;
  assign queue_index = queue_offset[QUEUE_INDEX_LSB+:QUEUE_W];
  assign profile_index = profile_offset[PROFILE_INDEX_LSB+:PROFILE_W];

  // Decode the register
  always_comb begin
    reg_sel = SEL_NONE;
    if (aligned && i_paddr >= QUEUE_BLOCK_BASE && i_paddr < QUEUE_BLOCK_END) begin
      case (queue_offset & (QUEUE_BLOCK_STRIDE - 1))
        REG_QCTRL: reg_sel = SEL_QCTRL;
        REG_QSTATUS: reg_sel = SEL_QSTATUS;
        REG_DESC_BASE: reg_sel = SEL_DESC_BASE;
        REG_STAT_BASE: reg_sel = SEL_STAT_BASE;
        REG_PROD: reg_sel = SEL_PROD;
        REG_CONS: reg_sel = SEL_CONS;
        default: reg_sel = SEL_NONE;
      endcase
    end else if (aligned && i_paddr >= PROFILE_BLOCK_BASE && i_paddr < PROFILE_BLOCK_END) begin
      case (profile_offset & (PROFILE_BLOCK_STRIDE - 1))
        REG_PCODE: reg_sel = SEL_PCODE;
        REG_PPUNCT: reg_sel = SEL_PPUNCT;
        REG_PPOLICY: reg_sel = SEL_PPOLICY;
        REG_PSTATUS: reg_sel = SEL_PSTATUS;
        default: reg_sel = SEL_NONE;
      endcase
    end else if (aligned) begin
      case (i_paddr)
        REG_ID: reg_sel = SEL_ID;
        REG_VERSION: reg_sel = SEL_VERSION;
        REG_IRQ_STATUS: reg_sel = SEL_IRQ_STATUS;
        REG_IRQ_ENABLE: reg_sel = SEL_IRQ_ENABLE;
        REG_CTX_TIMEOUT: reg_sel = SEL_CTX_TIMEOUT;
        REG_CTX_RELEASE: reg_sel = SEL_CTX_RELEASE;
        REG_CTX_STATE: reg_sel = SEL_CTX_STATE;
        REG_CTX_OWNER: reg_sel = SEL_CTX_OWNER;
        REG_ERR_ADDR: reg_sel = SEL_ERR_ADDR;
        REG_ERR_INFO: reg_sel = SEL_ERR_INFO;
        REG_QCH_STATUS: reg_sel = SEL_QCH_STATUS;
        REG_CONFIG: reg_sel = SEL_CONFIG;
        default: reg_sel = SEL_NONE;
      endcase
    end
  end

  // Mark read-only registers
  always_comb begin
    case (reg_sel)
      SEL_ID, SEL_VERSION, SEL_CTX_STATE, SEL_CTX_OWNER, SEL_ERR_ADDR, SEL_ERR_INFO,
          SEL_QCH_STATUS, SEL_CONFIG, SEL_QSTATUS, SEL_PSTATUS:
      read_only = 1'b1;
      default: read_only = 1'b0;
    endcase
  end

  // Read the selected register
  always_comb begin
    read_data = '0;
    case (reg_sel)
      SEL_ID: read_data = ID_VALUE;
      SEL_VERSION: read_data = VERSION_VALUE;
      SEL_IRQ_STATUS: read_data[IRQ_W-1:0] = irq_status_r;
      SEL_IRQ_ENABLE: read_data[IRQ_W-1:0] = irq_enable_r;
      SEL_CTX_TIMEOUT: read_data = ctx_timeout_r;
      SEL_CTX_STATE: read_data = reg_data_t'(i_ctx_state);
      SEL_CTX_OWNER: read_data = reg_data_t'(i_ctx_owner);
      SEL_ERR_ADDR: read_data = err_addr_r;
      SEL_ERR_INFO: begin
        read_data[ERR_INFO_QUEUE_LSB+:QUEUE_W] = err_queue_r;
        read_data[ERR_INFO_VALID_BIT] = err_valid_r;
      end
      SEL_QCH_STATUS: begin
        read_data[QCH_STOPPED_BIT] = !o_core_clk_enable;
        read_data[QCH_QACTIVE_BIT] = o_qactive;
      end
      SEL_CONFIG: read_data[CONFIG_ENGINES_LSB+:CONFIG_ENGINES_W] = CONFIG_ENGINES_W'(SOFT_ENGINES);
      SEL_QCTRL: begin
        read_data[QCTRL_ENABLE_BIT] = enable_r[queue_index];
        read_data[QCTRL_SIZE_LOG2_LSB+:QCTRL_SIZE_LOG2_W] = size_log2_r[queue_index];
      end
      SEL_QSTATUS: begin
        read_data[QSTATUS_STATE_LSB+:QSTATUS_STATE_W] = i_queue_stat[queue_index].state;
        read_data[QSTATUS_DRAINED_BIT] = i_queue_stat[queue_index].drained;
        read_data[QSTATUS_DRAIN_COUNT_LSB+:QSTATUS_DRAIN_COUNT_W] =
            i_queue_stat[queue_index].drain_count;
      end
      SEL_DESC_BASE: read_data[DESC_BASE_LSB+:DESC_BASE_W] = desc_base_r[queue_index];
      SEL_STAT_BASE: read_data[STAT_BASE_LSB+:STAT_BASE_W] = stat_base_r[queue_index];
      SEL_PROD: read_data[RING_INDEX_LSB+:RING_IDX_W] = prod_r[queue_index];
      SEL_CONS: read_data[RING_INDEX_LSB+:RING_IDX_W] = i_queue_stat[queue_index].cons;
      SEL_PCODE: begin
        read_data[PCODE_N_LSB+:N_W] = profile_r[profile_index].n;
        read_data[PCODE_EXT_BIT] = profile_r[profile_index].ext;
        read_data[PCODE_CHECK_LSB+:CHK_W] = profile_r[profile_index].check;
        read_data[PCODE_FIRST_ROOT_LSB+:SYM_W] = profile_r[profile_index].first_root;
      end
      SEL_PPUNCT: read_data[CHK_MAX-1:0] = profile_r[profile_index].punct;
      SEL_PPOLICY: begin
        read_data[PPOLICY_POLICY_LSB+:PPOLICY_POLICY_W] = profile_r[profile_index].policy;
        read_data[PPOLICY_ERASE_THRESH_LSB+:REL_W] = profile_r[profile_index].erase_thresh;
        read_data[PPOLICY_ACCEPT_LSB+:GD_W] = profile_r[profile_index].accept;
      end
      SEL_PSTATUS: begin
        read_data[PSTATUS_VALID_BIT] = (pcheck_r[profile_index] == PCHK_OK);
        read_data[PSTATUS_FAIL_LSB+:PSTATUS_FAIL_W] = pcheck_r[profile_index];
      end
      default: read_data = '0;
    endcase
  end

  // Merge the written lanes into the current value
  assign write_word = strobe_merge(read_data, i_pwdata, i_pstrb);

  // Collect the W1C bits of the strobed lanes
  always_comb begin
    irq_clear = '0;
    for (int i = 0; i < IRQ_W; i++) begin
      irq_clear[i] = i_pwdata[i] && i_pstrb[i/8];
    end
  end

  // Check SIZE_LOG2 and ring index writes
  assign size_log2_written = write_word[QCTRL_SIZE_LOG2_LSB+:QCTRL_SIZE_LOG2_W];
  assign size_log2_legal = (size_log2_written >= size_log2_t'(RING_LOG2_MIN)) &&
      (size_log2_written <= size_log2_t'(RING_LOG2_MAX));
  assign size_log2_changed = (size_log2_written != size_log2_r[queue_index]);
  assign ring_size_mask = ring_mask(size_log2_r[queue_index]);
  assign ring_written = write_word[RING_INDEX_LSB+:RING_IDX_W] & ring_size_mask;
  assign queue_disabled = (i_queue_stat[queue_index].state == QSTATE_DISABLED);

  // Refuse writes that the map forbids
  always_comb begin
    write_error = 1'b0;
    if (reg_sel == SEL_NONE || read_only) begin
      write_error = 1'b1;
    end else if (reg_sel == SEL_QCTRL) begin
      write_error = !size_log2_legal || (size_log2_changed && !queue_disabled);
    end else if (reg_sel == SEL_DESC_BASE || reg_sel == SEL_STAT_BASE || reg_sel == SEL_CONS) begin
      write_error = !queue_disabled;
    end
  end

  assign write_ok = access && i_pwrite && !write_error;

  // Register the APB response
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r  <= 1'b0;
      pslverr_r <= 1'b0;
    end else begin
      pready_r  <= access;
      pslverr_r <= access && (i_pwrite ? write_error : (reg_sel == SEL_NONE));
    end
  end

  // Hold read data until the next read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      prdata_r <= '0;
    end else if (access && !i_pwrite) begin
      prdata_r <= read_data;
    end
  end

  // Update interrupt status, set wins over clear
  always_comb begin
    irq_set = '0;
    irq_set[IRQ_DONE_LSB+:NUM_QUEUES] = i_evt_done;
    irq_set[IRQ_ABORT_DONE_LSB+:NUM_QUEUES] = i_evt_abort_done;
    irq_set[IRQ_CTX_EXPIRED_BIT] = i_evt_ctx_expired;
    if (i_evt_status_err) begin
      irq_set[IRQ_QERR_LSB+int'(i_evt_status_err_queue)] = 1'b1;
    end

    irq_status_nxt = irq_status_r;
    irq_enable_nxt = irq_enable_r;
    err_valid_nxt  = err_valid_r;
    if (write_ok && reg_sel == SEL_IRQ_STATUS) begin
      irq_status_nxt = irq_status_nxt & ~irq_clear;
      if (irq_clear[IRQ_QERR_LSB+int'(err_queue_r)]) begin
        err_valid_nxt = 1'b0;
      end
    end
    if (write_ok && reg_sel == SEL_IRQ_ENABLE) begin
      irq_enable_nxt = write_word[IRQ_W-1:0];
    end
    irq_status_nxt = irq_status_nxt | irq_set;
    if (i_evt_status_err) begin
      err_valid_nxt = 1'b1;
    end
  end

  // Register interrupt state and the failed status write
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      irq_status_r <= '0;
      irq_enable_r <= '0;
      irq_r        <= 1'b0;
      err_valid_r  <= 1'b0;
      err_queue_r  <= '0;
      err_addr_r   <= '0;
    end else begin
      irq_status_r <= irq_status_nxt;
      irq_enable_r <= irq_enable_nxt;
      irq_r        <= |(irq_status_nxt & irq_enable_nxt);
      err_valid_r  <= err_valid_nxt;
      if (i_evt_status_err) begin
        err_queue_r <= i_evt_status_err_queue;
        err_addr_r  <= i_evt_status_err_addr;
      end
    end
  end

  // Update context timeout and release
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ctx_timeout_r       <= '0;
      ctx_release_valid_r <= 1'b0;
      ctx_release_ctx_r   <= '0;
    end else begin
      if (o_core_clk_enable) begin
        ctx_release_valid_r <= 1'b0;
      end
      if (write_ok && reg_sel == SEL_CTX_TIMEOUT) begin
        ctx_timeout_r <= write_word;
      end
      if (write_ok && reg_sel == SEL_CTX_RELEASE && i_pstrb[CTX_RELEASE_LSB/8]) begin
        ctx_release_valid_r <= 1'b1;
        ctx_release_ctx_r   <= write_word[CTX_RELEASE_LSB+:CTX_W];
      end
    end
  end

  // Clear ENABLE when an abort completes, ahead of a write in the same cycle
  always_comb begin
    enable_nxt = enable_r;
    for (int q = 0; q < NUM_QUEUES; q++) begin
      if (write_ok && reg_sel == SEL_QCTRL && queue_index == queue_t'(q)) begin
        enable_nxt[q] = write_word[QCTRL_ENABLE_BIT];
      end
      if (i_evt_abort_done[q]) begin
        enable_nxt[q] = 1'b0;
      end
    end
  end

  // Update queue registers and pulses
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      enable_r          <= '0;
      size_log2_r       <= {NUM_QUEUES{QCTRL_SIZE_LOG2_RESET}};
      desc_base_r       <= '0;
      stat_base_r       <= '0;
      prod_r            <= '0;
      queue_abort_r     <= '0;
      cons_load_r       <= '0;
      cons_load_value_r <= '0;
    end else begin
      enable_r <= enable_nxt;
      if (o_core_clk_enable) begin
        queue_abort_r <= '0;
        cons_load_r   <= '0;
      end
      for (int q = 0; q < NUM_QUEUES; q++) begin
        if (write_ok && queue_index == queue_t'(q)) begin
          case (reg_sel)
            SEL_QCTRL: begin
              queue_abort_r[q] <= write_word[QCTRL_ABORT_BIT];
              size_log2_r[q]   <= size_log2_written;
              prod_r[q]        <= prod_r[q] & ring_mask(size_log2_written);
            end
            SEL_DESC_BASE: desc_base_r[q] <= write_word[DESC_BASE_LSB+:DESC_BASE_W];
            SEL_STAT_BASE: stat_base_r[q] <= write_word[STAT_BASE_LSB+:STAT_BASE_W];
            SEL_PROD: prod_r[q] <= ring_written;
            SEL_CONS: begin
              cons_load_r[q]    <= 1'b1;
              cons_load_value_r <= ring_written;
            end
            default: ;
          endcase
        end
      end
    end
  end

  // Build the written profile
  always_comb begin
    profile_written = profile_r[profile_index];
    case (reg_sel)
      SEL_PCODE: begin
        profile_written.n          = write_word[PCODE_N_LSB+:N_W];
        profile_written.ext        = write_word[PCODE_EXT_BIT];
        profile_written.check      = write_word[PCODE_CHECK_LSB+:CHK_W];
        profile_written.first_root = write_word[PCODE_FIRST_ROOT_LSB+:SYM_W];
      end
      SEL_PPUNCT: profile_written.punct = write_word[CHK_MAX-1:0];
      SEL_PPOLICY: begin
        profile_written.policy = policy_e'(write_word[PPOLICY_POLICY_LSB+:PPOLICY_POLICY_W]);
        profile_written.erase_thresh = write_word[PPOLICY_ERASE_THRESH_LSB+:REL_W];
        profile_written.accept = write_word[PPOLICY_ACCEPT_LSB+:GD_W];
      end
      default: ;
    endcase
  end

  // Store the profile with its check result
  assign profile_write = write_ok &&
      (reg_sel == SEL_PCODE || reg_sel == SEL_PPUNCT || reg_sel == SEL_PPOLICY);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      profile_r <= {NUM_PROFILES{PROFILE_RESET}};
      pcheck_r  <= {NUM_PROFILES{PCHK_OK}};
    end else begin
      for (int p = 0; p < NUM_PROFILES; p++) begin
        if (profile_write && profile_index == profile_idx_t'(p)) begin
          profile_r[p] <= profile_written;
          pcheck_r[p]  <= profile_check(profile_written);
        end
      end
    end
  end

  // Count requests that the core has not taken yet as core work
  assign core_request = (|queue_abort_r) || (|cons_load_r) || ctx_release_valid_r;

  // Q-Channel
  bth_regs_qch u_qch (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_qreqn          (i_qreqn),
      .o_qacceptn       (o_qacceptn),
      .o_qdeny          (o_qdeny),
      .o_qactive        (o_qactive),
      .i_core_busy      (i_core_busy || core_request),
      .i_apb_active     (i_psel),
      .o_core_clk_enable(o_core_clk_enable)
  );

  // Gate the response and pulses with reset so that the first reset cycle presents nothing.
  assign o_pready = pready_r && i_rst_n;
  assign o_pslverr = pslverr_r;
  assign o_prdata = prdata_r;
  assign o_queue_abort = queue_abort_r & {NUM_QUEUES{i_rst_n}};
  assign o_cons_load = cons_load_r & {NUM_QUEUES{i_rst_n}};
  assign o_cons_load_value = cons_load_value_r;
  assign o_ctx_release_valid = ctx_release_valid_r && i_rst_n;
  assign o_ctx_release_ctx = ctx_release_ctx_r;
  assign o_ctx_timeout = ctx_timeout_r;
  assign o_irq = irq_r;

  // Drive queue configuration
  always_comb begin
    for (int q = 0; q < NUM_QUEUES; q++) begin
      o_queue_cfg[q].enable      = enable_r[q];
      o_queue_cfg[q].size_log2   = size_log2_r[q];
      o_queue_cfg[q].desc_base   = {desc_base_r[q], DESC_BASE_LSB'(0)};
      o_queue_cfg[q].status_base = {stat_base_r[q], STAT_BASE_LSB'(0)};
      o_queue_cfg[q].prod        = prod_r[q];
    end
  end

  // Drive profiles
  always_comb begin
    for (int p = 0; p < NUM_PROFILES; p++) begin
      o_profile[p]       = profile_r[p];
      o_profile_valid[p] = (pcheck_r[p] == PCHK_OK);
    end
  end

`ifndef SYNTHESIS
  // Keep the assertions laid out by hand because the formatter splits system function calls
  // verilog_format: off

  // Requester: PENABLE only inside a selected transfer
  property p_apb_enable_with_select;
    @(posedge i_clk) disable iff (!i_rst_n)
    i_penable |-> i_psel;
  endproperty
  a_apb_enable_with_select : assert property (p_apb_enable_with_select);

  // Requester: setup phase ahead of the access phase
  property p_apb_setup_first;
    @(posedge i_clk) disable iff (!i_rst_n)
    $rose(i_penable) |-> $past(i_psel && !i_penable);
  endproperty
  a_apb_setup_first : assert property (p_apb_setup_first);

  // Requester: access phase follows the setup phase
  property p_apb_access_follows;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && !i_penable) |=> (i_psel && i_penable);
  endproperty
  a_apb_access_follows : assert property (p_apb_access_follows);

  // Requester: transfer held stable until PREADY
  property p_apb_stable;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && !(i_penable && o_pready)) |=>
        (i_psel && $stable(i_paddr) && $stable(i_pwrite) && $stable(i_pwdata) &&
         $stable(i_pstrb));
  endproperty
  a_apb_stable : assert property (p_apb_stable);

  // Requester: PENABLE drops after completion
  property p_apb_enable_drops;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_penable && o_pready) |=> !i_penable;
  endproperty
  a_apb_enable_drops : assert property (p_apb_enable_drops);

  // Exactly one wait state
  property p_apb_one_wait;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_pready |-> (i_psel && i_penable && $past(i_psel && i_penable && !o_pready));
  endproperty
  a_apb_one_wait : assert property (p_apb_one_wait);

  property p_apb_wait_bounded;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_psel && i_penable && !o_pready && !(core_write && !o_core_clk_enable)) |=> o_pready;
  endproperty
  a_apb_wait_bounded : assert property (p_apb_wait_bounded);

  // PSLVERR only with PREADY
  property p_apb_error_with_ready;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_pslverr |-> o_pready;
  endproperty
  a_apb_error_with_ready : assert property (p_apb_error_with_ready);

  // Nothing presented in reset
  property p_reset_quiet;
    @(posedge i_clk)
    !i_rst_n |->
        (!o_pready && o_queue_abort == '0 && o_cons_load == '0 && !o_ctx_release_valid);
  endproperty
  a_reset_quiet : assert property (p_reset_quiet);

  // Interrupt follows status and enable
  property p_irq_consistent;
    @(posedge i_clk) disable iff (!i_rst_n)
    o_irq == |(irq_status_r & irq_enable_r);
  endproperty
  a_irq_consistent : assert property (p_irq_consistent);

  // One CONS load at a time
  property p_cons_load_single;
    @(posedge i_clk) disable iff (!i_rst_n)
    $onehot0(o_cons_load);
  endproperty
  a_cons_load_single : assert property (p_cons_load_single);

  // Pulses last one cycle
  property p_pulses_single_cycle;
    @(posedge i_clk) disable iff (!i_rst_n)
    (o_core_clk_enable && (o_queue_abort != '0 || o_cons_load != '0 || o_ctx_release_valid)) |=>
        (o_queue_abort == '0 && o_cons_load == '0 && !o_ctx_release_valid);
  endproperty
  a_pulses_single_cycle : assert property (p_pulses_single_cycle);

  // ENABLE falls after an abort completes
  property p_abort_done_disables;
    @(posedge i_clk) disable iff (!i_rst_n)
    (i_evt_abort_done != '0) |=> ((enable_r & $past(i_evt_abort_done)) == '0);
  endproperty
  a_abort_done_disables : assert property (p_abort_done_disables);

  // Ring sizes and indices stay in range
  for (genvar q = 0; q < NUM_QUEUES; q++) begin : g_queue_checks
    property p_ring_in_range;
      @(posedge i_clk) disable iff (!i_rst_n)
      size_log2_r[q] >= size_log2_t'(RING_LOG2_MIN) &&
          size_log2_r[q] <= size_log2_t'(RING_LOG2_MAX) &&
          (prod_r[q] & ~ring_mask(size_log2_r[q])) == '0;
    endproperty
    a_ring_in_range : assert property (p_ring_in_range);
  end

  // Profile valid follows the profile check
  for (genvar p = 0; p < NUM_PROFILES; p++) begin : g_profile_checks
    property p_profile_valid;
      @(posedge i_clk) disable iff (!i_rst_n)
      o_profile_valid[p] == (profile_check(profile_r[p]) == PCHK_OK);
    endproperty
    a_profile_valid : assert property (p_profile_valid);
  end

  // verilog_format: on
`endif

  // Stop the build when CONFIG cannot hold the engine count
  if (SOFT_ENGINES >= (1 << CONFIG_ENGINES_W)) begin : g_config_check
    $error("bth_regs: CONFIG holds at most %0d soft engines", (1 << CONFIG_ENGINES_W) - 1);
  end

endmodule
