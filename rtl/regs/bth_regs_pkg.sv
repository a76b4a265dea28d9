// Register map of bth_regs

package bth_regs_pkg;

  import bth_pkg::*;

  typedef logic [APB_ADDR_W-1:0] reg_addr_t;
  typedef logic [APB_DATA_W-1:0] reg_data_t;

  // Identification values
  localparam reg_data_t ID_VALUE = 32'h4254_4831;
  localparam reg_data_t VERSION_VALUE = 32'h0001_0000;

  // Global registers
  localparam reg_addr_t REG_ID = 12'h000;
  localparam reg_addr_t REG_VERSION = 12'h004;
  localparam reg_addr_t REG_IRQ_STATUS = 12'h008;
  localparam reg_addr_t REG_IRQ_ENABLE = 12'h00C;
  localparam reg_addr_t REG_CTX_TIMEOUT = 12'h010;
  localparam reg_addr_t REG_CTX_RELEASE = 12'h014;
  localparam reg_addr_t REG_CTX_STATE = 12'h018;
  localparam reg_addr_t REG_CTX_OWNER = 12'h01C;
  localparam reg_addr_t REG_ERR_ADDR = 12'h020;
  localparam reg_addr_t REG_ERR_INFO = 12'h024;
  localparam reg_addr_t REG_QCH_STATUS = 12'h028;
  localparam reg_addr_t REG_CONFIG = 12'h02C;

  // Queue blocks, offsets inside a block
  localparam reg_addr_t QUEUE_BLOCK_BASE = 12'h100;
  localparam reg_addr_t QUEUE_BLOCK_STRIDE = 12'h020;
  localparam reg_addr_t QUEUE_BLOCK_END = QUEUE_BLOCK_BASE + reg_addr_t'(NUM_QUEUES) * QUEUE_BLOCK_STRIDE;
  localparam int unsigned QUEUE_INDEX_LSB = $clog2(QUEUE_BLOCK_STRIDE);
  localparam reg_addr_t REG_QCTRL = 12'h000;
  localparam reg_addr_t REG_QSTATUS = 12'h004;
  localparam reg_addr_t REG_DESC_BASE = 12'h008;
  localparam reg_addr_t REG_STAT_BASE = 12'h00C;
  localparam reg_addr_t REG_PROD = 12'h010;
  localparam reg_addr_t REG_CONS = 12'h014;

  // Profile blocks, offsets inside a block
  localparam reg_addr_t PROFILE_BLOCK_BASE = 12'h200;
  localparam reg_addr_t PROFILE_BLOCK_STRIDE = 12'h010;
  localparam reg_addr_t PROFILE_BLOCK_END =
      PROFILE_BLOCK_BASE + reg_addr_t'(NUM_PROFILES) * PROFILE_BLOCK_STRIDE;
  localparam int unsigned PROFILE_INDEX_LSB = $clog2(PROFILE_BLOCK_STRIDE);
  localparam reg_addr_t REG_PCODE = 12'h000;
  localparam reg_addr_t REG_PPUNCT = 12'h004;
  localparam reg_addr_t REG_PPOLICY = 12'h008;
  localparam reg_addr_t REG_PSTATUS = 12'h00C;

  // IRQ_STATUS and IRQ_ENABLE
  localparam int unsigned IRQ_DONE_LSB = 0;
  localparam int unsigned IRQ_QERR_LSB = 4;
  localparam int unsigned IRQ_ABORT_DONE_LSB = 8;
  localparam int unsigned IRQ_CTX_EXPIRED_BIT = 12;
  localparam int unsigned IRQ_W = 13;

  // CTX_RELEASE
  localparam int unsigned CTX_RELEASE_LSB = 0;

  // ERR_INFO
  localparam int unsigned ERR_INFO_QUEUE_LSB = 0;
  localparam int unsigned ERR_INFO_VALID_BIT = 31;

  // QCH_STATUS
  localparam int unsigned QCH_STOPPED_BIT = 0;
  localparam int unsigned QCH_QACTIVE_BIT = 1;

  // CONFIG
  localparam int unsigned CONFIG_ENGINES_LSB = 0;
  localparam int unsigned CONFIG_ENGINES_W = 4;

  // QCTRL
  localparam int unsigned QCTRL_ENABLE_BIT = 0;
  localparam int unsigned QCTRL_ABORT_BIT = 1;
  localparam int unsigned QCTRL_SIZE_LOG2_LSB = 8;
  localparam int unsigned QCTRL_SIZE_LOG2_W = 4;
  localparam logic [QCTRL_SIZE_LOG2_W-1:0] QCTRL_SIZE_LOG2_RESET = 4'd2;

  // QSTATUS
  localparam int unsigned QSTATUS_STATE_LSB = 0;
  localparam int unsigned QSTATUS_STATE_W = 2;
  localparam int unsigned QSTATUS_DRAINED_BIT = 2;
  localparam int unsigned QSTATUS_DRAIN_COUNT_LSB = 16;
  localparam int unsigned QSTATUS_DRAIN_COUNT_W = 16;

  // DESC_BASE, STAT_BASE, PROD and CONS
  localparam int unsigned DESC_BASE_LSB = $clog2(DESC_BYTES);
  localparam int unsigned STAT_BASE_LSB = $clog2(STATUS_BYTES);
  localparam int unsigned RING_INDEX_LSB = 0;

  // PCODE
  localparam int unsigned PCODE_N_LSB = 0;
  localparam int unsigned PCODE_EXT_BIT = 9;
  localparam int unsigned PCODE_CHECK_LSB = 16;
  localparam int unsigned PCODE_FIRST_ROOT_LSB = 24;

  // PPOLICY
  localparam int unsigned PPOLICY_POLICY_LSB = 0;
  localparam int unsigned PPOLICY_POLICY_W = 2;
  localparam int unsigned PPOLICY_ERASE_THRESH_LSB = 4;
  localparam int unsigned PPOLICY_ACCEPT_LSB = 16;
  localparam logic [PPOLICY_POLICY_W-1:0] POLICY_INVALID = 2'd3;

  // PSTATUS
  localparam int unsigned PSTATUS_VALID_BIT = 0;
  localparam int unsigned PSTATUS_FAIL_LSB = 4;
  localparam int unsigned PSTATUS_FAIL_W = 4;

  // First failing profile check
  typedef enum logic [PSTATUS_FAIL_W-1:0] {
    PCHK_OK     = 4'd0,
    PCHK_N      = 4'd1,
    PCHK_EXT    = 4'd2,
    PCHK_CHECK  = 4'd3,
    PCHK_K      = 4'd4,
    PCHK_PUNCT  = 4'd5,
    PCHK_POLICY = 4'd6
  } pcheck_e;

  // Check a profile, first failure wins
  /* verilator lint_off UNUSEDSIGNAL */
  // The checks read only the fields that they constrain
  function automatic pcheck_e profile_check(profile_t profile);
    logic punct_high;
    pcheck_e result;

    // Find puncture bits at or above CHECK
    punct_high = 1'b0;
    for (int i = 0; i < CHK_MAX; i++) begin
      if (profile.punct[i] && (chk_t'(i) >= profile.check)) begin
        punct_high = 1'b1;
      end
    end

    // Apply the checks in order
    if (profile.n < len_t'(N_MIN) || profile.n > len_t'(N_MAX)) begin
      result = PCHK_N;
    end else if (profile.ext != (profile.n == len_t'(N_MAX))) begin
      result = PCHK_EXT;
    end else if (profile.check < chk_t'(CHK_MIN) || profile.check > chk_t'(CHK_MAX)) begin
      result = PCHK_CHECK;
    end else if (len_t'(profile.check) >= profile.n) begin
      result = PCHK_K;
    end else if (punct_high) begin
      result = PCHK_PUNCT;
    end else if (profile.policy == policy_e'(POLICY_INVALID)) begin
      result = PCHK_POLICY;
    end else begin
      result = PCHK_OK;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Merge write data into the byte lanes named by PSTRB
  function automatic reg_data_t strobe_merge(reg_data_t old_value, reg_data_t write_data,
                                             logic [APB_DATA_W/8-1:0] strobe);
    reg_data_t merged;
    for (int lane = 0; lane < APB_DATA_W / 8; lane++) begin
      merged[lane*8+:8] = strobe[lane] ? write_data[lane*8+:8] : old_value[lane*8+:8];
    end
    return merged;
  endfunction

  // Ring index mask for 2^size_log2 entries
  function automatic ring_idx_t ring_mask(logic [QCTRL_SIZE_LOG2_W-1:0] size_log2);
    ring_idx_t mask;
    for (int i = 0; i < RING_IDX_W; i++) begin
      mask[i] = (i < int'(size_log2));
    end
    return mask;
  endfunction

endpackage
