// DMA round-robin arbiter

module bth_dma_arb #(
    parameter  int unsigned WIDTH   = 4,
    localparam int unsigned INDEX_W = $clog2(WIDTH)
) (
    input  logic               i_clk,
    input  logic               i_rst_n,
    input  logic [  WIDTH-1:0] i_request,
    input  logic               i_accept,
    output logic               o_grant_valid,
    output logic [INDEX_W-1:0] o_grant_index
);

  logic [INDEX_W-1:0] last_r;
  logic [  WIDTH-1:0] above_last;
  logic [  WIDTH-1:0] first_above;
  logic [  WIDTH-1:0] first_any;
  logic [  WIDTH-1:0] grant;

  // Requesters whose index has bit b set
  function automatic logic [WIDTH-1:0] index_bit_mask(int b);
    logic [WIDTH-1:0] mask;
    for (int i = 0; i < WIDTH; i++) begin
      mask[i] = ((i >> b) & 1) == 1;
    end
    return mask;
  endfunction

  // Favour requests after the last winner
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      above_last[i] = i_request[i] && (i > int'(last_r));
    end
  end

  // Isolate the lowest request. A reduction per bit keeps this shallow at 16 requesters.
  always_comb begin
    for (int i = 0; i < WIDTH; i++) begin
      first_above[i] = above_last[i] && !(|(above_last & WIDTH'((64'd1 << i) - 64'd1)));
      first_any[i]   = i_request[i] && !(|(i_request & WIDTH'((64'd1 << i) - 64'd1)));
    end
  end

  assign grant = (|above_last) ? first_above : first_any;
  assign o_grant_valid = |i_request;

  // Encode the one-hot grant
  always_comb begin
    for (int b = 0; b < INDEX_W; b++) begin
      o_grant_index[b] = |(grant & index_bit_mask(b));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_r <= INDEX_W'(WIDTH - 1);
    end else if (i_accept && o_grant_valid) begin
      last_r <= o_grant_index;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (WIDTH >= 2 && WIDTH <= 64)
    else $fatal(1, "bth_dma_arb: WIDTH must be 2 to 64");
  end

  property p_grant_requested;
    @(posedge i_clk) disable iff (!i_rst_n) o_grant_valid |-> i_request[o_grant_index];
  endproperty
  a_grant_requested :
  assert property (p_grant_requested);

  property p_grant_one_hot;
    @(posedge i_clk) disable iff (!i_rst_n) o_grant_valid |-> $onehot(
        grant
    );
  endproperty
  a_grant_one_hot :
  assert property (p_grant_one_hot);

  property p_accept_with_grant;
    @(posedge i_clk) disable iff (!i_rst_n) i_accept |-> o_grant_valid;
  endproperty
  a_accept_with_grant :
  assert property (p_accept_with_grant);
`endif

endmodule
