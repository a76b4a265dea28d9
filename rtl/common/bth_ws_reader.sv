// Word store row reader

module bth_ws_reader
  import bth_pkg::*;
#(
    parameter int unsigned ROW_DEPTH = 4,
    parameter logic        KEEP_REL  = 1'b1,
    parameter logic        BUFFERED  = 1'b1
) (
    input  logic         i_clk,
    input  logic         i_rst_n,
    input  logic         i_start_valid,
    output logic         o_start_ready,
    input  ws_slot_t     i_slot,
    input  ws_row_t      i_last,
    input  logic         i_stop,
    output logic         o_rd_valid,
    input  logic         i_rd_ready,
    output ws_rd_req_t   o_rd,
    input  logic         i_rd_rsp_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    // Reliabilities are dropped when KEEP_REL is clear
    input  ws_row_data_t i_rd_rsp_data,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic         o_row_valid,
    input  logic         i_row_pop,
    output ws_row_data_t o_row,
    output logic         o_idle
);

  localparam int unsigned CREDIT_W = $clog2(ROW_DEPTH + 1);
  localparam int unsigned ROW_W = KEEP_REL ? $bits(ws_row_data_t) : WS_ROW_SYMS * SYM_W;
  localparam int unsigned FLIGHT_W = BUFFERED ? CREDIT_W : WS_ROW_W + 1;

  logic                      busy_r;
  ws_slot_t                  slot_r;
  ws_row_t                   row_r;
  ws_row_t                   last_r;
  logic                      rd_valid_r;
  ws_rd_req_t                rd_req_r;
  logic       [CREDIT_W-1:0] credits;
  logic                      room;
  logic                      start;
  logic                      issue;
  logic                      push_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  // Only the buffer checks read the row count
  logic       [CREDIT_W-1:0] row_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic       [   ROW_W-1:0] row_in;
  logic       [   ROW_W-1:0] row_out;

  assign o_start_ready = !busy_r;
  assign start = i_start_valid && o_start_ready;

  // Issue one request a cycle while buffer space is reserved
  assign issue = busy_r && !i_stop && (!rd_valid_r || i_rd_ready) && room;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      rd_valid_r <= 1'b0;
    end else begin
      if (start) begin
        busy_r <= 1'b1;
      end else if (i_stop || (issue && (row_r == last_r))) begin
        busy_r <= 1'b0;
      end
      if (issue) begin
        rd_valid_r <= 1'b1;
      end else if (i_rd_ready) begin
        rd_valid_r <= 1'b0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (start) begin
      slot_r <= i_slot;
      row_r  <= '0;
      last_r <= i_last;
    end else if (issue) begin
      row_r <= row_r + ws_row_t'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      rd_req_r <= '{slot: slot_r, row: row_r};
    end
  end

  assign o_rd_valid = i_rst_n && rd_valid_r;
  assign o_rd = rd_req_r;

  // Keep the reliabilities only where they are read
  if (KEEP_REL) begin : g_rel
    assign row_in = i_rd_rsp_data;
    assign o_row  = row_out;
  end else begin : g_sym
    assign row_in = i_rd_rsp_data.sym;
    assign o_row  = '{rel: '0, sym: row_out};
  end

  if (BUFFERED) begin : g_buffer
    logic [CREDIT_W-1:0] credits_r;
    logic                pop;

    // Count requests until their rows leave the buffer
    assign pop = o_row_valid && i_row_pop;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        credits_r <= '0;
      end else if (issue && !pop) begin
        credits_r <= credits_r + CREDIT_W'(1);
      end else if (pop && !issue) begin
        credits_r <= credits_r - CREDIT_W'(1);
      end
    end

    assign credits = credits_r;
    assign room = credits_r < CREDIT_W'(ROW_DEPTH);

    bth_fifo #(
        .WIDTH(ROW_W),
        .DEPTH(ROW_DEPTH)
    ) u_row_fifo (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(i_rd_rsp_valid),
        .o_push_ready(push_ready),
        .i_push_data (row_in),
        .o_pop_valid (o_row_valid),
        .i_pop_ready (i_row_pop),
        .o_pop_data  (row_out),
        .o_count     (row_count)
    );
  end else begin : g_direct
    // Hand each row on as it returns. Nothing limits the requests and o_idle leaves out the
    // rows in flight, because the consumer must take every row in the cycle it returns.
    assign credits = '0;
    assign room = 1'b1;
    assign push_ready = 1'b1;
    assign row_count = '0;
    assign o_row_valid = i_rd_rsp_valid;
    assign row_out = row_in;
  end

  assign o_idle = !busy_r && !rd_valid_r && (credits == '0);

`ifndef SYNTHESIS
  logic [FLIGHT_W-1:0] in_flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      in_flight_r <= '0;
    end else if (issue && !i_rd_rsp_valid) begin
      in_flight_r <= in_flight_r + FLIGHT_W'(1);
    end else if (i_rd_rsp_valid && !issue) begin
      in_flight_r <= in_flight_r - FLIGHT_W'(1);
    end
  end

  property p_rd_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (o_rd_valid && !i_rd_ready) |=> (o_rd_valid && $stable(
        o_rd
    ));
  endproperty
  a_rd_stable :
  assert property (p_rd_stable);

  property p_response_expected;
    @(posedge i_clk) disable iff (!i_rst_n) i_rd_rsp_valid |-> ((in_flight_r != '0) && push_ready);
  endproperty
  a_response_expected :
  assert property (p_response_expected);

  if (BUFFERED) begin : g_buffer_checks
    property p_credits_bounded;
      @(posedge i_clk) disable iff (!i_rst_n) credits <= CREDIT_W'(ROW_DEPTH);
    endproperty
    a_credits_bounded :
    assert property (p_credits_bounded);

    property p_credits_cover_rows;
      @(posedge i_clk) disable iff (!i_rst_n) (32'(in_flight_r) + 32'(row_count)) <= 32'(credits);
    endproperty
    a_credits_cover_rows :
    assert property (p_credits_cover_rows);
  end else begin : g_direct_checks
    property p_row_taken;
      @(posedge i_clk) disable iff (!i_rst_n) o_row_valid |-> i_row_pop;
    endproperty
    a_row_taken :
    assert property (p_row_taken);
  end
`endif

endmodule
