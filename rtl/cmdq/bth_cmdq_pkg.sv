// Descriptor queue types

package bth_cmdq_pkg;

  import bth_pkg::desc_word0_t;
  import bth_pkg::addr_t;
  import bth_pkg::queue_t;
  import bth_pkg::ring_idx_t;
  import bth_pkg::RING_IDX_W;

  // Descriptor words in response order
  localparam int unsigned WORD_CONTROL = 0;
  localparam int unsigned WORD_SRC = 1;
  localparam int unsigned WORD_REL = 2;
  localparam int unsigned WORD_DST = 3;

  // Status writes in flight per queue, enough to cover the write response latency
  localparam int unsigned STATUS_WRITES_PER_QUEUE = 4;

  // Byte offsets of ring entries as shifts
  localparam int unsigned DESC_SHIFT = 5;
  localparam int unsigned STATUS_SHIFT = 4;

  // Prefetched descriptor, upper address words folded into flags
  typedef struct packed {
    logic        read_err;
    desc_word0_t word0;
    addr_t       src;
    addr_t       rel;
    addr_t       dst;
    logic        src_high;
    logic        rel_high;
    logic        dst_high;
  } pf_desc_t;

  // Status write awaiting its response
  typedef struct packed {
    logic   parked;
    queue_t queue_id;
  } open_wr_t;

  // Index mask of a ring with 2^size_log2 entries
  function automatic ring_idx_t ring_mask(logic [3:0] size_log2);
    ring_idx_t mask;
    for (int i = 0; i < RING_IDX_W; i++) begin
      mask[i] = (i < int'(size_log2));
    end
    return mask;
  endfunction

endpackage
