// Bethel-RS shared types

package bth_pkg;

  // Sizes of the build, smaller under BTH_REDUCED for unit layouts
`ifdef BTH_REDUCED
  localparam int unsigned CHK_MAX = 16;
  localparam int unsigned LANES = 16;
  localparam int unsigned STREAM_SLOTS = 4;
  localparam int unsigned AXI_BURST_MAX = 8;
`else
  localparam int unsigned CHK_MAX = 32;
  localparam int unsigned LANES = 32;
  localparam int unsigned STREAM_SLOTS = 8;
  localparam int unsigned AXI_BURST_MAX = 16;
`endif

  // Field and code limits
  localparam int unsigned SYM_W = 8;
  localparam int unsigned FIELD_POLY = 'h11D;
  localparam int unsigned FIELD_ORDER = (1 << SYM_W) - 1;
  localparam int unsigned REL_W = 4;
  localparam int unsigned REL_MAX = (1 << REL_W) - 1;
  localparam int unsigned N_MIN = 16;
  localparam int unsigned N_MAX = 256;
  localparam int unsigned N_W = 9;
  localparam int unsigned POS_W = 8;
  localparam int unsigned CHK_MIN = 2;
  localparam int unsigned CHK_W = $clog2(CHK_MAX + 1);
  localparam int unsigned CHK_IDX_W = $clog2(CHK_MAX);
  localparam int unsigned GD_W = 13;
  localparam int unsigned GD_ALWAYS = (1 << GD_W) - 1;

  // Job and queue resources
  localparam int unsigned NUM_QUEUES = 4;
  localparam int unsigned QUEUE_W = 2;
  localparam int unsigned NUM_TAGS = 16;
  localparam int unsigned TAG_W = 4;
  localparam int unsigned TAGS_PER_QUEUE_MAX = 13;
  localparam int unsigned PREFETCH_PER_QUEUE = 2;
  localparam int unsigned NUM_PROFILES = 8;
  localparam int unsigned PROFILE_W = 3;
  localparam int unsigned NUM_CTX = 16;
  localparam int unsigned CTX_W = 4;
  localparam int unsigned WS_SLOTS = STREAM_SLOTS + NUM_CTX;
  localparam int unsigned WS_SLOT_W = $clog2(WS_SLOTS);
  localparam int unsigned WS_ROW_SYMS = 8;
  localparam int unsigned WS_ROWS_PER_SLOT = N_MAX / WS_ROW_SYMS;
  localparam int unsigned WS_ROW_W = $clog2(WS_ROWS_PER_SLOT);
  localparam int unsigned WS_READERS = 1;
  localparam int unsigned RING_LOG2_MIN = 2;
  localparam int unsigned RING_LOG2_MAX = 12;
  localparam int unsigned RING_IDX_W = 12;

  // Bus widths
  localparam int unsigned APB_ADDR_W = 12;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned AXI_ADDR_W = 32;
  localparam int unsigned AXI_DATA_W = 64;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ID_W = 4;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_READS_MAX = 8;

  // Minimum reset length in clock cycles
  localparam int unsigned RESET_CYCLES_MIN = 8;

  // Soft engines of the build. Context c belongs to engine c mod SOFT_ENGINES.
`ifndef BTH_SOFT_ENGINES
`define BTH_SOFT_ENGINES 1
`endif
  localparam int unsigned SOFT_ENGINES = `BTH_SOFT_ENGINES;
  localparam int unsigned ENGINE_W = (SOFT_ENGINES > 1) ? $clog2(SOFT_ENGINES) : 1;
  localparam int unsigned PASS_COUNT_W = $clog2(WS_SLOTS + 1);

  typedef logic [SYM_W-1:0] sym_t;
  typedef logic [REL_W-1:0] rel_t;
  typedef logic [N_W-1:0] len_t;
  typedef logic [POS_W-1:0] pos_t;
  typedef logic [CHK_W-1:0] chk_t;
  typedef logic [CHK_MAX-1:0] chk_mask_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [QUEUE_W-1:0] queue_t;
  typedef logic [PROFILE_W-1:0] profile_idx_t;
  typedef logic [CTX_W-1:0] ctx_t;
  typedef logic [WS_SLOT_W-1:0] ws_slot_t;
  typedef logic [WS_ROW_W-1:0] ws_row_t;
  typedef logic [GD_W-1:0] gd_t;
  typedef logic [AXI_ADDR_W-1:0] addr_t;
  typedef logic [RING_IDX_W-1:0] ring_idx_t;
  typedef logic [ENGINE_W-1:0] engine_t;
  typedef logic [PASS_COUNT_W-1:0] pass_count_t;

  // Engine of a context, and of a word store slot. Stream slots are pinned to no engine.
  function automatic engine_t ctx_engine(ctx_t ctx);
    return engine_t'(32'(ctx) % SOFT_ENGINES);
  endfunction

  function automatic logic slot_pinned(ws_slot_t slot);
    return 32'(slot) >= STREAM_SLOTS;
  endfunction

  function automatic engine_t slot_engine(ws_slot_t slot);
    return slot_pinned(slot) ? engine_t'((32'(slot) - STREAM_SLOTS) % SOFT_ENGINES) : '0;
  endfunction

  // Descriptor opcodes
  typedef enum logic [3:0] {
    OP_ENCODE  = 4'h1,
    OP_RELEASE = 4'h2,
    OP_DECODE  = 4'h3,
    OP_RESUME  = 4'h4
  } op_e;

  // Soft-path policies
  typedef enum logic [1:0] {
    POLICY_HARD_ONLY    = 2'd0,
    POLICY_SOFT_ON_FAIL = 2'd1,
    POLICY_SOFT_ALWAYS  = 2'd2
  } policy_e;

  // Status record result codes
  typedef enum logic [7:0] {
    RES_OK             = 8'h00,
    RES_CORRECTED      = 8'h01,
    RES_CORRECTED_SOFT = 8'h02,
    RES_FAILED         = 8'h03,
    RES_FAILED_PARKED  = 8'h04,
    RES_MALFORMED      = 8'h10,
    RES_DESC_READ_ERR  = 8'h11,
    RES_DATA_READ_ERR  = 8'h12,
    RES_DATA_WRITE_ERR = 8'h13,
    RES_ABORTED        = 8'h14,
    RES_CTX_NOT_FREE   = 8'h15,
    RES_CTX_EXPIRED    = 8'h16
  } result_e;

  // Malformed descriptor reasons
  typedef enum logic [7:0] {
    MAL_NONE          = 8'h00,
    MAL_OPCODE        = 8'h01,
    MAL_RESERVED      = 8'h02,
    MAL_PROFILE       = 8'h03,
    MAL_ADDRESS       = 8'h04,
    MAL_MASK_EMPTY    = 8'h05,
    MAL_MASK_NOT_HELD = 8'h06,
    MAL_RESUME_MASK   = 8'h07
  } malformed_e;

  // Queue states
  typedef enum logic [1:0] {
    QSTATE_DISABLED = 2'd0,
    QSTATE_RUNNING  = 2'd1,
    QSTATE_ABORTING = 2'd2,
    QSTATE_ERROR    = 2'd3
  } qstate_e;

  // Context states
  typedef enum logic [1:0] {
    CTX_FREE   = 2'd0,
    CTX_BUSY   = 2'd1,
    CTX_PARKED = 2'd2
  } ctx_state_e;

  // Code profile as configured
  typedef struct packed {
    len_t      n;
    logic      ext;
    chk_t      check;
    sym_t      first_root;
    chk_mask_t punct;
    policy_e   policy;
    rel_t      erase_thresh;
    gd_t       accept;
  } profile_t;

  localparam profile_t PROFILE_RESET = '{
      n: len_t'(255),
      ext: 1'b0,
      check: chk_t'(CHK_MAX),
      first_root: '0,
      punct: '0,
      policy: POLICY_SOFT_ON_FAIL,
      erase_thresh: '0,
      accept: '0
  };

  // Descriptor in memory, four little-endian 64-bit words
  localparam int unsigned DESC_BYTES = 32;
  localparam int unsigned DESC_BEATS = DESC_BYTES / 8;
  localparam int unsigned DESC_MASK_W = 32;

  typedef logic [DESC_MASK_W-1:0] desc_mask_t;

  typedef struct packed {
    desc_mask_t   mask;
    logic [15:0]  user_tag;
    logic [3:0]   reserved;
    ctx_t         ctx;
    logic         park;
    profile_idx_t profile;
    logic [3:0]   op;
  } desc_word0_t;

  // Status record in memory, two little-endian 64-bit words
  localparam int unsigned STATUS_BYTES = 16;

  typedef struct packed {
    logic [9:0]  reserved;
    logic        parked;
    logic        soft_path;
    ctx_t        ctx;
    logic [7:0]  erasures;
    logic [7:0]  errors;
    logic [15:0] user_tag;
    logic [7:0]  detail;
    logic [7:0]  result;
  } status_word0_t;

  typedef struct packed {
    logic [31:0] reserved;
    logic [15:0] desc_index;
    logic [15:0] gd;
  } status_word1_t;

  // Job record issued by bth_cmdq
  typedef struct packed {
    tag_t      tag;
    queue_t    queue_id;
    op_e       op;
    profile_t  profile;
    logic      park;
    ctx_t      ctx;
    chk_mask_t mask;
    addr_t     src;
    addr_t     rel;
    addr_t     dst;
  } job_t;

  // Job header carried ahead of every stream's data
  typedef struct packed {
    tag_t      tag;
    queue_t    queue_id;
    op_e       op;
    profile_t  profile;
    logic      park;
    ctx_t      ctx;
    chk_mask_t mask;
  } job_hdr_t;

  localparam int unsigned JOB_HDR_W = $bits(job_hdr_t);

  // Input symbol with its reliability
  typedef struct packed {
    logic err;
    rel_t rel;
    sym_t sym;
  } in_sym_t;

  // Input stream beat: a header, then data beats, the last one flagged
  typedef struct packed {
    logic                 is_hdr;
    logic                 last;
    logic [JOB_HDR_W-1:0] payload;
  } in_beat_t;

  // Outcome of one job as reported by the unit that holds it last
  typedef struct packed {
    result_e    result;
    logic [7:0] detail;
    logic [7:0] errors;
    logic [7:0] erasures;
    logic       soft_path;
    logic       parked;
    gd_t        gd;
  } outcome_t;

  localparam int unsigned OUTCOME_W = $bits(outcome_t);

  // Output stream beat toward bth_dma: data beats of 1 to 8 symbols in output order, the first
  // in the low byte, then one outcome beat
  localparam int unsigned OUT_SYMS = AXI_DATA_W / SYM_W;
  localparam int unsigned OUT_SYM_COUNT_W = $clog2(OUT_SYMS + 1);
  localparam int unsigned OUT_PAYLOAD_W = (OUTCOME_W > AXI_DATA_W) ? OUTCOME_W : AXI_DATA_W;

  typedef logic [OUT_SYM_COUNT_W-1:0] out_count_t;

  typedef struct packed {
    tag_t                     tag;
    logic                     is_outcome;
    out_count_t               count;
    logic [OUT_PAYLOAD_W-1:0] payload;
  } out_beat_t;

  // Completion passed from bth_dma to bth_cmdq
  typedef struct packed {
    tag_t     tag;
    outcome_t outcome;
  } completion_t;

  // Status record write request from bth_cmdq
  typedef struct packed {
    queue_t       queue_id;
    addr_t        addr;
    logic [127:0] record;
  } status_wr_t;

  // Descriptor read request and response
  typedef struct packed {
    queue_t queue_id;
    addr_t  addr;
  } desc_rd_req_t;

  typedef struct packed {
    queue_t      queue_id;
    logic [63:0] data;
    logic        err;
    logic        last;
  } desc_rd_rsp_t;

  // Per-queue configuration from bth_regs
  typedef struct packed {
    logic       enable;
    logic [3:0] size_log2;
    addr_t      desc_base;
    addr_t      status_base;
    ring_idx_t  prod;
  } queue_cfg_t;

  // Per-queue state reported to bth_regs
  typedef struct packed {
    qstate_e     state;
    logic        drained;
    ring_idx_t   cons;
    logic [15:0] drain_count;
  } queue_stat_t;

  // Word store write of one symbol. A partial row keeps the lanes it does not write.
  typedef struct packed {
    ws_slot_t slot;
    pos_t     pos;
    logic     last;
    logic     row_last;
    logic     partial;
    rel_t     rel;
    sym_t     sym;
  } ws_wr_t;

  // Word store row read request and response
  typedef struct packed {
    ws_slot_t slot;
    ws_row_t  row;
  } ws_rd_req_t;

  typedef struct packed {
    rel_t [WS_ROW_SYMS-1:0] rel;
    sym_t [WS_ROW_SYMS-1:0] sym;
  } ws_row_data_t;

  // Syndrome record from bth_syn to bth_hdd
  typedef struct packed {
    job_hdr_t           hdr;
    ws_slot_t           slot;
    logic               in_err;
    logic               zero;
    logic               too_many;
    len_t               erasures;
    sym_t [CHK_MAX-1:0] synd;
    sym_t [CHK_MAX:0]   eras_loc;
    logic               ext_erased;
  } synd_rec_t;

  // Context claim at descriptor acceptance
  typedef enum logic {
    CLAIM_FREE   = 1'b0,
    CLAIM_RESUME = 1'b1
  } claim_kind_e;

  typedef struct packed {
    claim_kind_e kind;
    ctx_t        ctx;
    queue_t      queue_id;
    tag_t        tag;
    profile_t    profile;
    chk_mask_t   mask;
  } ctx_claim_t;

  typedef struct packed {
    logic      ok;
    result_e   result;
    profile_t  profile;
    chk_mask_t held;
  } ctx_claim_rsp_t;

  // Word handed from the hard path to the soft queue
  typedef struct packed {
    job_hdr_t           hdr;
    ws_slot_t           slot;
    sym_t [CHK_MAX-1:0] synd;
  } soft_req_t;

  // Sum of the received reliabilities of one word, at most 256 * 15
  localparam int unsigned REL_SUM_W = 12;

  typedef logic [REL_SUM_W-1:0] rel_sum_t;

  // Tail of the Newton order with the starting values of the soft pass
  typedef struct packed {
    job_hdr_t           hdr;
    ws_slot_t           slot;
    chk_t               held;
    sym_t [CHK_MAX-1:0] synd;
    rel_sum_t           rel_sum;
    rel_t [CHK_MAX-1:0] tail_rel;
    pos_t [CHK_MAX-1:0] tail;
    sym_t [CHK_MAX-1:0] tau;
    sym_t [CHK_MAX-1:0] sigma;
    sym_t [CHK_MAX-1:0] tail_deriv;
    sym_t [CHK_MAX:0]   tail_poly;
  } tail_rec_t;

  // Lanes of a RESUME toward bth_newt: the lane of the last pass that each lane takes its
  // starting values from, and the new symbols by lane
  typedef struct packed {
    logic [CHK_MAX-1:0][CHK_IDX_W-1:0] source;
    logic [CHK_MAX-1:0]                arrived;
    sym_t [CHK_MAX-1:0]                value;
  } resume_lanes_t;

  // Hard decision of a RESUME's combined word, from bth_ctx_resume to bth_hdd_resume
  typedef struct packed {
    job_hdr_t           hdr;
    ws_slot_t           slot;
    chk_mask_t          held;
    sym_t [CHK_MAX-1:0] synd;
  } resume_hard_t;

  // Verdict of a RESUME's hard decision, from bth_hdd to bth_sel in pass order
  typedef struct packed {
    tag_t tag;
    logic ok;
  } hard_verdict_t;

  // Header and data views of an input beat
  function automatic in_beat_t in_hdr_beat(job_hdr_t hdr);
    in_beat_t beat;
    beat.is_hdr = 1'b1;
    beat.last = 1'b0;
    beat.payload = hdr;
    return beat;
  endfunction

  function automatic in_beat_t in_data_beat(in_sym_t data, logic last);
    in_beat_t beat;
    beat.is_hdr = 1'b0;
    beat.last = last;
    beat.payload = JOB_HDR_W'(data);
    return beat;
  endfunction

  function automatic job_hdr_t beat_hdr(logic [JOB_HDR_W-1:0] payload);
    return job_hdr_t'(payload);
  endfunction

  /* verilator lint_off UNUSEDSIGNAL */
  // Upper payload bits of a data beat are zero by construction
  function automatic in_sym_t beat_sym(logic [JOB_HDR_W-1:0] payload);
    return in_sym_t'(payload[$bits(in_sym_t)-1:0]);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic out_beat_t out_data_beat(tag_t tag, sym_t sym);
    out_beat_t beat;
    beat.tag = tag;
    beat.is_outcome = 1'b0;
    beat.count = out_count_t'(1);
    beat.payload = OUT_PAYLOAD_W'(sym);
    return beat;
  endfunction

  function automatic out_beat_t out_data_row(tag_t tag, sym_t [OUT_SYMS-1:0] syms,
                                             out_count_t count);
    out_beat_t beat;
    beat.tag = tag;
    beat.is_outcome = 1'b0;
    beat.count = count;
    beat.payload = OUT_PAYLOAD_W'(syms);
    return beat;
  endfunction

  function automatic out_beat_t out_outcome_beat(tag_t tag, outcome_t outcome);
    out_beat_t beat;
    beat.tag = tag;
    beat.is_outcome = 1'b1;
    beat.count = '0;
    beat.payload = OUT_PAYLOAD_W'(outcome);
    return beat;
  endfunction

  function automatic outcome_t outcome_of(result_e result, logic [7:0] detail);
    outcome_t outcome;
    outcome = '0;
    outcome.result = result;
    outcome.detail = detail;
    return outcome;
  endfunction

  // Code length without the extension symbol
  function automatic len_t cyclic_len(len_t n, logic ext);
    return ext ? len_t'(FIELD_ORDER) : n;
  endfunction

  // Data symbol count
  function automatic len_t data_len(len_t n, chk_t check);
    return n - len_t'(check);
  endfunction

  // A pass keeps its state in its context when it is a RESUME or a DECODE that may park
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic holds_context(job_hdr_t hdr);
    return (hdr.op == OP_RESUME) || ((hdr.op == OP_DECODE) && hdr.park);
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Number of set bits in a check-symbol mask
  function automatic chk_t mask_count(chk_mask_t mask);
    chk_t count;
    count = '0;
    for (int i = 0; i < CHK_MAX; i++) begin
      count = count + chk_t'(mask[i]);
    end
    return count;
  endfunction

endpackage
