// Soft pass link monitor

module tb_gmd_link_mon
  import bth_pkg::*;
  import bth_gmd_pkg::*;
(
    input logic         i_clk,
    input logic         i_rst_n,
    input logic         o_hdr_valid,
    input logic         i_hdr_ready,
    input gmd_hdr_t     o_hdr,
    input logic         o_tail_valid,
    input logic         i_tail_ready,
    input gmd_tail_cp_t o_tail,
    input logic         o_body_valid,
    input logic         i_body_ready,
    input gmd_body_cp_t o_body,
    input logic         o_end_valid,
    input logic         i_end_ready,
    input gmd_end_t     o_end
);

  localparam int PASS_FIRST = 0;
  localparam int PASS_RESUME = 1;
  localparam int MESSAGES_PER_PASS = 8;
  localparam int TAIL_VALUES = 4;
  localparam int BODY_VALUES = 3;
  localparam int LANE_BITS = LANES * SYM_W;
  localparam int REL_BITS = LANES * REL_W;

  typedef struct {
    string              label;
    int                 kind;
    bit                 required;
    bit                 used;
    profile_t           profile;
    int                 queue;
    int                 op;
    int                 park;
    int                 ctx;
    int                 held;
    int                 m_max;
    int                 rel_sum;
    int                 base_cps;
    logic [LANE_BITS-1:0] synd;
    logic [REL_BITS-1:0]  tail_rel;
    logic [LANE_BITS-1:0] tail;
    int                 checkpoints;
    int                 steps;
    int                 rows;
    checkpoint_t        cps[$];
    lane_vec_t          tail_values[$];
    int                 body_row[$];
    int                 body_m[$];
    logic [LANES-1:0]   body_roots[$];
    lane_vec_t          body_values[$];
  } link_pass_t;

  // A pass on the link, from its header to its end beat
  typedef struct {
    int index;
    int queue;
    int tails;
    int bodies;
    int extras;
    int messages;
  } open_pass_t;

  link_pass_t expected[$];
  open_pass_t open[$];
  int unsigned passes_here;

  // The end beat on offer has been counted for its pass
  bit end_counted;

  // Beats taken before the header of their pass, because each channel has its own ready
  gmd_tail_cp_t early_tails[$];
  gmd_body_cp_t early_bodies[$];
  gmd_end_t     early_ends[$];
  string      link_path;

  // Body beats of a pass, none for the checkpoints a RESUME's context already scored
  function automatic int body_count(link_pass_t p);
    return p.rows * (p.checkpoints - p.base_cps);
  endfunction

  // Read the passes the model expects
  function automatic bit read_lanes(int fd, output logic [LANE_BITS-1:0] value);
    return $fscanf(fd, "%h", value) == 1;
  endfunction

  function automatic void load(string path);
    int    fd;
    int    count;
    string token;
    fd = $fopen(path, "r");
    if (fd == 0) begin
      tb_top.fail($sformatf("link: cannot open %s", path));
      return;
    end
    if ($fscanf(fd, "%s %d", token, count) != 2 || token != "passes") begin
      tb_top.fail($sformatf("link: %s does not start with a pass count", path));
      $fclose(fd);
      return;
    end
    for (int index = 0; index < count; index++) begin
      link_pass_t p;
      int         fields[8];
      logic [31:0] punct;
      if ($fscanf(fd, "%s %s %d %d", token, p.label, p.kind, fields[0]) != 4 || token != "pass") begin
        tb_top.fail($sformatf("link: pass %0d of %s is malformed", index, path));
        break;
      end
      p.required = fields[0] != 0;
      p.used = 1'b0;
      void'($fscanf(fd, "%s %d %d %d %d %h %d %d %d", token, fields[0], fields[1], fields[2],
                    fields[3], punct, fields[4], fields[5], fields[6]));
      p.profile.n = len_t'(fields[0]);
      p.profile.ext = fields[1][0];
      p.profile.check = chk_t'(fields[2]);
      p.profile.first_root = sym_t'(fields[3]);
      p.profile.punct = punct;
      p.profile.policy = policy_e'(fields[4]);
      p.profile.erase_thresh = rel_t'(fields[5]);
      p.profile.accept = gd_t'(fields[6]);
      void'($fscanf(fd, "%s %d %d %d %d", token, p.queue, p.op, p.park, p.ctx));
      if (p.kind == PASS_FIRST) begin
        void'($fscanf(fd, "%s %d %d %d %d %h %h %h", token, p.held, p.m_max, p.rel_sum, p.base_cps,
                      p.synd, p.tail_rel, p.tail));
        void'($fscanf(fd, "%s %d %d %d", token, p.checkpoints, p.steps, p.rows));
        for (int c = 0; c < p.checkpoints; c++) begin
          checkpoint_t cp;
          lane_vec_t   value;
          void'($fscanf(fd, "%s %d %d %d %d", token, fields[0], fields[1], fields[2], fields[3]));
          cp.m = attempt_t'(fields[0]);
          cp.steps = step_count_t'(fields[1]);
          cp.low = reg_set_e'(fields[2]);
          cp.order = order_t'(fields[3]);
          p.cps.push_back(cp);
          for (int v = 0; v < TAIL_VALUES; v++) begin
            if (!read_lanes(fd, value)) tb_top.fail($sformatf("link: short tail values in %s", p.label));
            p.tail_values.push_back(value);
          end
        end
        for (int b = 0; b < body_count(p); b++) begin
          lane_vec_t   value;
          logic [31:0] roots;
          void'($fscanf(fd, "%s %d %d %h", token, fields[0], fields[1], roots));
          p.body_row.push_back(fields[0]);
          p.body_m.push_back(fields[1]);
          p.body_roots.push_back(roots);
          for (int v = 0; v < BODY_VALUES; v++) begin
            if (!read_lanes(fd, value)) tb_top.fail($sformatf("link: short body values in %s", p.label));
            p.body_values.push_back(value);
          end
        end
        if (token != "bv" && body_count(p) != 0) begin
          tb_top.fail($sformatf("link: body beats of %s are malformed", p.label));
        end
      end
      expected.push_back(p);
    end
    $fclose(fd);
    $display("[%0d] link: %0d soft passes expected on the bth_gmd link", tb_top.cycle, expected.size());
  endfunction

  initial begin
    string dir;
    end_counted = 1'b0;
    tb_top.link_monitors++;
    if (!$value$plusargs("SCENARIO=%s", dir)) begin
      tb_top.fail("link: no +SCENARIO given, so the soft passes cannot be checked");
    end else begin
      link_path = {dir, "/gmd_link.txt"};
      load(link_path);
    end
  end

  // Compare the lanes below a count
  function automatic bit lanes_equal(logic [LANE_BITS-1:0] a, logic [LANE_BITS-1:0] b, int count,
                                     int width);
    for (int lane = 0; lane < count; lane++) begin
      for (int bit_index = 0; bit_index < width; bit_index++) begin
        if (a[lane*width+bit_index] !== b[lane*width+bit_index]) return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // Report a mismatch of an open pass, the ones past the limit only as a count at its end
  function automatic void report(int slot, string message);
    open[slot].messages++;
    if (open[slot].messages <= MESSAGES_PER_PASS) tb_top.fail({"link: ", message});
  endfunction

  function automatic int find_pass(gmd_hdr_t hdr);
    int check = int'(hdr.hdr.profile.check);
    foreach (expected[i]) begin
      if (expected[i].used) continue;
      // A RESUME whose combined word the model knows is matched like a first pass
      if (hdr.hdr.op == OP_RESUME && expected[i].kind == PASS_RESUME) begin
        if (expected[i].queue == int'(hdr.hdr.queue_id) && expected[i].ctx == int'(hdr.hdr.ctx)) begin
          return i;
        end
      end else if (expected[i].kind == PASS_FIRST && int'(expected[i].profile.check) == check &&
                   lanes_equal(LANE_BITS'(hdr.synd), expected[i].synd, check, SYM_W) &&
                   lanes_equal(LANE_BITS'(hdr.tail), expected[i].tail, check, POS_W)) begin
        return i;
      end
    end
    return -1;
  endfunction

  function automatic void take_header();
    gmd_hdr_t hdr = o_hdr;
    open_pass_t pass;
    int         slot;
    int         check = int'(hdr.hdr.profile.check);
    pass.index = find_pass(hdr);
    pass.queue = int'(hdr.hdr.queue_id);
    pass.tails = 0;
    pass.bodies = 0;
    pass.extras = 0;
    pass.messages = 0;
    if (pass.index < 0) begin
      tb_top.fail($sformatf(
                  "link: soft pass that the model does not expect, queue %0d op %0d check %0d synd %064h tail %064h",
                  hdr.hdr.queue_id, hdr.hdr.op, check, hdr.synd, hdr.tail));
      open.push_back(pass);
      return;
    end
    open.push_back(pass);
    slot = open.size() - 1;
    expected[pass.index].used = 1'b1;
    passes_here++;
    tb_top.link_passes_seen++;
    if (expected[pass.index].required) tb_top.link_required_seen++;
    begin
      link_pass_t p = expected[pass.index];
      if (hdr.hdr.profile != p.profile) begin
        report(slot, $sformatf("word %s header profile copy %h, expected %h", p.label,
                               hdr.hdr.profile, p.profile));
      end
      if (int'(hdr.hdr.queue_id) != p.queue || int'(hdr.hdr.op) != p.op ||
          (p.kind == PASS_FIRST && int'(hdr.hdr.park) != p.park) ||
          ((p.park != 0 || p.op == int'(OP_RESUME)) && int'(hdr.hdr.ctx) != p.ctx)) begin
        report(slot, $sformatf("word %s header queue %0d op %0d park %0d ctx %0d, expected %0d %0d %0d %0d",
                               p.label, hdr.hdr.queue_id, hdr.hdr.op, hdr.hdr.park,
                               hdr.hdr.ctx, p.queue, p.op, p.park, p.ctx));
      end
      if (p.kind == PASS_FIRST) begin
        if (int'(hdr.held) != p.held || int'(hdr.m_max) != p.m_max ||
            int'(hdr.rel_sum) != p.rel_sum) begin
          report(slot, $sformatf("word %s header held %0d m_max %0d rel_sum %0d, expected %0d %0d %0d",
                                 p.label, hdr.held, hdr.m_max, hdr.rel_sum, p.held, p.m_max,
                                 p.rel_sum));
        end
        if (int'(hdr.base_cps) != p.base_cps) begin
          report(slot, $sformatf("word %s header base_cps %0d, expected %0d", p.label, hdr.base_cps,
                                 p.base_cps));
        end
        if (!lanes_equal(LANE_BITS'(hdr.tail_rel), LANE_BITS'(p.tail_rel), check, REL_W)) begin
          report(slot, $sformatf("word %s header tail_rel %032h, expected %032h", p.label,
                                 hdr.tail_rel, p.tail_rel));
        end
      end
    end
  endfunction

  // First open pass that still owes a beat of the kind
  function automatic int owner(bit body);
    foreach (open[i]) begin
      int index = open[i].index;
      if (index < 0 || expected[index].kind != PASS_FIRST) return i;
      if (!body && open[i].tails < expected[index].checkpoints) return i;
      if (body && open[i].bodies < body_count(expected[index])) return i;
    end
    return -1;
  endfunction

  // A body beat of a checkpoint that the RESUME's context already scored
  function automatic bit below_base(int slot, gmd_body_cp_t beat);
    int index = open[slot].index;
    return index >= 0 && expected[index].kind == PASS_FIRST &&
        int'(beat.cp.m) < 2 * expected[index].base_cps;
  endfunction

  // The last open pass, when it owes no body beat and no later pass has sent a tail beat, takes
  // a beat below its base as an extra. A beat that may open the next pass is left for that pass.
  function automatic int extra_owner(gmd_body_cp_t beat);
    int slot = open.size() - 1;
    if (slot < 0 || early_tails.size() != 0 || !below_base(slot, beat)) return -1;
    return slot;
  endfunction

  function automatic void take_tail(gmd_tail_cp_t beat);
    int         slot = owner(1'b0);
    link_pass_t p;
    int         c;
    if (slot < 0) begin
      early_tails.push_back(beat);
      return;
    end
    if (open[slot].index < 0 || expected[open[slot].index].kind != PASS_FIRST) begin
      open[slot].tails++;
      return;
    end
    p = expected[open[slot].index];
    c = open[slot].tails++;
    if (beat.cp != p.cps[c]) begin
      report(slot, $sformatf(
             "word %s checkpoint %0d is m %0d steps %0d low %0d order %0d, expected %0d %0d %0d %0d",
             p.label, c, beat.cp.m, beat.cp.steps, beat.cp.low, beat.cp.order, p.cps[c].m,
             p.cps[c].steps, p.cps[c].low, p.cps[c].order));
    end
    for (int v = 0; v < TAIL_VALUES; v++) begin
      lane_vec_t got;
      lane_vec_t want = p.tail_values[c*TAIL_VALUES+v];
      case (v)
        0: got = beat.lambda;
        1: got = beat.dlambda;
        2: got = beat.delta;
        default: got = beat.ddelta;
      endcase
      for (int lane = 0; lane < LANES; lane++) begin
        if (got[lane] !== want[lane]) begin
          report(slot, $sformatf("word %s checkpoint m %0d tail lane %0d %s expected %02h observed %02h",
                                       p.label, p.cps[c].m, lane, tail_name(v), want[lane], got[lane]));
          break;
        end
      end
    end
  endfunction

  function automatic string tail_name(int v);
    case (v)
      0: return "lambda";
      1: return "dlambda";
      2: return "delta";
      default: return "ddelta";
    endcase
  endfunction

  function automatic string body_name(int v);
    case (v)
      0: return "lambda";
      1: return "dlambda";
      default: return "k";
    endcase
  endfunction

  function automatic void take_body(gmd_body_cp_t beat);
    int         slot = owner(1'b1);
    link_pass_t p;
    int         b;
    if (slot < 0) slot = extra_owner(beat);
    if (slot < 0) begin
      early_bodies.push_back(beat);
      return;
    end
    if (open[slot].index < 0 || expected[open[slot].index].kind != PASS_FIRST) begin
      open[slot].bodies++;
      return;
    end
    p = expected[open[slot].index];

    // Report a beat of an old checkpoint and keep the count of the ones the pass owes
    if (below_base(slot, beat)) begin
      open[slot].extras++;
      report(slot, $sformatf("word %s extra body beat row %0d m %0d, below base_cps %0d", p.label,
                             beat.row, beat.cp.m, p.base_cps));
      return;
    end
    b = open[slot].bodies++;
    if (int'(beat.row) != p.body_row[b] || int'(beat.cp.m) != p.body_m[b] ||
        beat.cp != p.cps[p.base_cps+b%(p.checkpoints-p.base_cps)]) begin
      report(slot, $sformatf("word %s body beat %0d is row %0d m %0d, expected row %0d m %0d",
                                   p.label, b, beat.row, beat.cp.m, p.body_row[b], p.body_m[b]));
    end
    if (beat.roots !== p.body_roots[b]) begin
      report(slot, $sformatf("word %s row %0d m %0d roots expected %08h observed %08h", p.label,
                                   p.body_row[b], p.body_m[b], p.body_roots[b], beat.roots));
    end
    for (int v = 0; v < BODY_VALUES; v++) begin
      lane_vec_t got;
      lane_vec_t want = p.body_values[b*BODY_VALUES+v];
      case (v)
        0: got = beat.lambda;
        1: got = beat.dlambda;
        default: got = beat.k;
      endcase
      for (int lane = 0; lane < LANES; lane++) begin
        if (got[lane] !== want[lane]) begin
          report(slot, $sformatf("word %s row %0d m %0d lane %0d %s expected %02h observed %02h",
                                       p.label, p.body_row[b], p.body_m[b], lane, body_name(v),
                                       want[lane], got[lane]));
          break;
        end
      end
    end
  endfunction

  // Count the end beat on offer once, for the oldest open pass. A pass that the model does not
  // expect is open as well, so the queue is taken from its header.
  function automatic void count_end();
    if (end_counted || open.size() == 0) return;
    tb_top.link_end_offers[open[0].queue]++;
    end_counted = 1'b1;
  endfunction

  // An end beat taken before its header is counted here, when the header has come
  function automatic void take_end(gmd_end_t last);
    open_pass_t pass;
    link_pass_t p;
    if (open.size() == 0) begin
      early_ends.push_back(last);
      end_counted = 1'b0;
      return;
    end
    count_end();
    end_counted = 1'b0;
    pass = open[0];
    if (pass.index < 0 || expected[pass.index].kind != PASS_FIRST) begin
      void'(open.pop_front());
      return;
    end
    p = expected[pass.index];
    if (last.aborted) begin
      $display("[%0d] link: word %s aborted after %0d tail and %0d body beats", tb_top.cycle,
               p.label, pass.tails, pass.bodies);
    end else if (pass.tails != p.checkpoints || pass.bodies != body_count(p) || pass.extras != 0 ||
                 int'(last.steps) != p.steps || int'(last.checkpoints) != p.checkpoints) begin
      report(0, $sformatf(
             "word %s ended with %0d tail, %0d body and %0d extra body beats, steps %0d checkpoints %0d, expected %0d %0d 0 %0d %0d",
             p.label, pass.tails, pass.bodies, pass.extras, last.steps, last.checkpoints,
             p.checkpoints, body_count(p), p.steps, p.checkpoints));
    end
    if (open[0].messages > MESSAGES_PER_PASS) begin
      tb_top.fail($sformatf("link: word %s has %0d more mismatches", p.label,
                            open[0].messages - MESSAGES_PER_PASS));
    end
    void'(open.pop_front());
  endfunction

  // Hand the early beats to the pass whose header has now come
  function automatic void take_early();
    gmd_tail_cp_t tails[$] = early_tails;
    gmd_body_cp_t bodies[$] = early_bodies;
    gmd_end_t     ends[$] = early_ends;
    early_tails.delete();
    early_bodies.delete();
    early_ends.delete();
    foreach (tails[i]) take_tail(tails[i]);
    foreach (bodies[i]) take_body(bodies[i]);
    foreach (ends[i]) take_end(ends[i]);
  endfunction

  // Drop the passes in flight
  function automatic void drop();
    open.delete();
    early_tails.delete();
    early_bodies.delete();
    early_ends.delete();
    end_counted = 1'b0;
  endfunction

  // Check every beat as it is taken, a reset drops the passes in flight
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      drop();
    end else begin
      if (o_hdr_valid && i_hdr_ready) begin
        take_header();
        take_early();
      end
      if (o_tail_valid && i_tail_ready) take_tail(o_tail);
      if (o_body_valid && i_body_ready) take_body(o_body);
      if (o_end_valid) count_end();
      if (o_end_valid && i_end_ready) take_end(o_end);
    end
  end

  // Publish what is still open or unclaimed, which must be nothing once the scenario has drained.
  // Sample on the free-running clock, because the soft clock stops right after a pass that
  // bth_sel drops and would leave the count of the edge before it. Every engine has its own
  // monitor, so each one adds only the change of its own counts to the totals.
  int unsigned published_open;
  int unsigned published_unclaimed;

  always @(posedge tb_top.clk) begin
    automatic int unsigned unclaimed = early_tails.size() + early_bodies.size() + early_ends.size();
    tb_top.link_left_open = tb_top.link_left_open - published_open + open.size();
    tb_top.link_left_unclaimed = tb_top.link_left_unclaimed - published_unclaimed + unclaimed;
    published_open <= open.size();
    published_unclaimed <= unclaimed;
  end

  // Show how the passes spread over the engines
  final $display("link: %0d soft passes matched on %m", passes_here);

endmodule

bind bth_gmd tb_gmd_link_mon u_link_mon (
    .i_clk       (i_clk),
    .i_rst_n     (i_rst_n),
    .o_hdr_valid (o_hdr_valid),
    .i_hdr_ready (i_hdr_ready),
    .o_hdr       (o_hdr),
    .o_tail_valid(o_tail_valid),
    .i_tail_ready(i_tail_ready),
    .o_tail      (o_tail),
    .o_body_valid(o_body_valid),
    .i_body_ready(i_body_ready),
    .o_body      (o_body),
    .o_end_valid (o_end_valid),
    .i_end_ready (i_end_ready),
    .o_end       (o_end)
);
