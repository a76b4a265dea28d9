// Reference rules for descriptors and status records

package tb_cmdq_ref_pkg;

  import bth_pkg::profile_t;
  import bth_pkg::tag_t;
  import bth_pkg::outcome_t;

  // Malformed reasons
  localparam logic [7:0] REF_MAL_NONE = 8'h00;
  localparam logic [7:0] REF_MAL_OPCODE = 8'h01;
  localparam logic [7:0] REF_MAL_RESERVED = 8'h02;
  localparam logic [7:0] REF_MAL_PROFILE = 8'h03;
  localparam logic [7:0] REF_MAL_ADDRESS = 8'h04;
  localparam logic [7:0] REF_MAL_MASK_EMPTY = 8'h05;
  localparam logic [7:0] REF_MAL_MASK_NOT_HELD = 8'h06;
  localparam logic [7:0] REF_MAL_RESUME_MASK = 8'h07;

  // Result codes
  localparam logic [7:0] REF_OK = 8'h00;
  localparam logic [7:0] REF_CORRECTED = 8'h01;
  localparam logic [7:0] REF_CORRECTED_SOFT = 8'h02;
  localparam logic [7:0] REF_FAILED = 8'h03;
  localparam logic [7:0] REF_FAILED_PARKED = 8'h04;
  localparam logic [7:0] REF_MALFORMED = 8'h10;
  localparam logic [7:0] REF_DESC_READ_ERR = 8'h11;
  localparam logic [7:0] REF_DATA_READ_ERR = 8'h12;
  localparam logic [7:0] REF_DATA_WRITE_ERR = 8'h13;
  localparam logic [7:0] REF_ABORTED = 8'h14;
  localparam logic [7:0] REF_CTX_NOT_FREE = 8'h15;
  localparam logic [7:0] REF_CTX_EXPIRED = 8'h16;

  // Opcodes
  localparam logic [3:0] REF_ENCODE = 4'd1;
  localparam logic [3:0] REF_RELEASE = 4'd2;
  localparam logic [3:0] REF_DECODE = 4'd3;
  localparam logic [3:0] REF_RESUME = 4'd4;

  // Whether a descriptor asks bth_ctx for a context
  function automatic bit ref_needs_claim(logic [3:0] op, bit park);
    return ((op == REF_DECODE) && park) || (op == REF_RESUME);
  endfunction

  // First failing descriptor check, in the documented order
  // Whole words and profiles are passed, so USER_TAG, the profile index, the low address words
  // and most profile fields go unused here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [7:0] ref_fault(logic [63:0] word0, logic [63:0] src, logic [63:0] rel,
                                           logic [63:0] dst, profile_t profile, bit profile_valid);
    logic [3:0] op;
    bit park;
    logic [3:0] ctx;
    logic [31:0] mask;
    logic [31:0] allowed;

    op   = word0[3:0];
    park = word0[7];
    ctx  = word0[11:8];
    mask = word0[63:32];

    if (op == 4'd0 || op > 4'd4) begin
      return REF_MAL_OPCODE;
    end

    if (word0[15:12] != 4'd0) begin
      return REF_MAL_RESERVED;
    end
    if (park && op != REF_DECODE) begin
      return REF_MAL_RESERVED;
    end
    if (ctx != 4'd0 && !(op == REF_RESUME || (op == REF_DECODE && park))) begin
      return REF_MAL_RESERVED;
    end
    if (mask != 32'd0 && (op == REF_ENCODE || op == REF_DECODE)) begin
      return REF_MAL_RESERVED;
    end
    if (rel != 64'd0 && (op == REF_ENCODE || op == REF_RELEASE)) begin
      return REF_MAL_RESERVED;
    end

    if (!profile_valid) begin
      return REF_MAL_PROFILE;
    end

    if (src[63:32] != 32'd0 || rel[63:32] != 32'd0 || dst[63:32] != 32'd0) begin
      return REF_MAL_ADDRESS;
    end

    if ((op == REF_RELEASE || op == REF_RESUME) && mask == 32'd0) begin
      return REF_MAL_MASK_EMPTY;
    end

    if (op == REF_RELEASE) begin
      allowed = 32'd0;
      for (int i = 0; i < 32; i++) begin
        if (i < int'(profile.check) && profile.punct[i]) begin
          allowed[i] = 1'b1;
        end
      end
      if ((mask & ~allowed) != 32'd0) begin
        return REF_MAL_MASK_NOT_HELD;
      end
    end

    return REF_MAL_NONE;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // One fetch of one descriptor, from its read to its status record or drain
  // Members used through a handle are reported as undriven and unused by this Verilator release.
  // The class belongs to this package and has no file of its own.
  /* verilator lint_off UNUSEDSIGNAL */
  /* verilator lint_off DECLFILENAME */
  class fetch_rec;
    int unsigned queue_id;
    int unsigned index;
    logic [63:0] word[4];
    bit read_err;
    profile_t profile_copy;
    logic [7:0] fault;
    bit issued;
    bit skipped;
    bit claimed;
    bit claim_ok;
    bit claim_failed;
    logic [7:0] claim_result;
    profile_t claim_profile;
    logic [31:0] claim_held;
    tag_t tag;
    bit completed;
    outcome_t outcome;
    bit answered;
    bit answered_ok;
    bit answered_late;
  endclass
  /* verilator lint_on DECLFILENAME */
  /* verilator lint_on UNUSEDSIGNAL */

  // Profile copy of a granted RESUME: the context's copy, holding back only what the job leaves
  function automatic profile_t ref_resume_profile(profile_t context_profile, logic [31:0] held,
                                                  logic [31:0] mask);
    profile_t profile;
    profile = context_profile;
    profile.punct = held & ~mask;
    return profile;
  endfunction

  // Status record as two little-endian words
  function automatic logic [127:0] ref_record(logic [7:0] result, logic [7:0] detail,
                                              logic [15:0] user_tag, logic [7:0] errors,
                                              logic [7:0] erasures, logic [3:0] ctx, bit soft_path,
                                              bit parked, logic [15:0] gd, logic [15:0] index);
    logic [63:0] word0;
    logic [63:0] word1;

    word0 = 64'd0;
    word0[7:0] = result;
    word0[15:8] = detail;
    word0[31:16] = user_tag;
    word0[39:32] = errors;
    word0[47:40] = erasures;
    word0[51:48] = ctx;
    word0[52] = soft_path;
    word0[53] = parked;
    word1 = 64'd0;
    word1[15:0] = gd;
    word1[31:16] = index;
    return {word1, word0};
  endfunction

endpackage
