// DMA input stream unpacker

module bth_dma_unpack
  import bth_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // Job headers in issue order
    input  logic     i_hdr_valid,
    output logic     o_hdr_ready,
    input  job_hdr_t i_hdr,
    input  len_t     i_hdr_len,

    // Symbol and reliability bytes
    input  logic i_src_valid,
    input  sym_t i_src_data,
    input  logic i_src_err,
    output logic o_src_pop,
    input  logic i_rel_valid,
    input  rel_t i_rel_data,
    input  logic i_rel_err,
    output logic o_rel_pop,

    // Input streams per operation
    output logic     o_enc_valid,
    input  logic     i_enc_ready,
    output in_beat_t o_enc,
    output logic     o_dec_valid,
    input  logic     i_dec_ready,
    output in_beat_t o_dec,

    output logic o_busy
);

  // Output streams
  localparam logic STREAM_ENC = 1'b0;
  localparam logic STREAM_DEC = 1'b1;

  logic     hdr_sent_r;
  len_t     left_r;
  logic     err_r;
  logic     stream;
  logic     has_rel;
  logic     out_valid_r;
  logic     out_stream_r;
  in_beat_t out_beat_r;
  logic     out_ready;
  logic     load;
  logic     send_hdr;
  logic     send_data;
  logic     last;
  in_sym_t  data;

  // Pick the stream of the current job, the decode stream for DECODE and RESUME
  assign has_rel = (i_hdr.op == OP_DECODE) || (i_hdr.op == OP_RESUME);
  assign stream = has_rel ? STREAM_DEC : STREAM_ENC;
  assign out_ready = (out_stream_r == STREAM_DEC) ? i_dec_ready : i_enc_ready;

  // Send the header, then one beat per symbol
  assign load = !out_valid_r || out_ready;
  assign send_hdr = load && i_hdr_valid && !hdr_sent_r;
  assign send_data = load && i_hdr_valid && hdr_sent_r && i_src_valid && (!has_rel || i_rel_valid);
  assign last = left_r == len_t'(1);

  assign o_src_pop = send_data;
  assign o_rel_pop = send_data && has_rel;
  assign o_hdr_ready = send_data && last;

  // Flag every symbol from the first failed read on
  assign data.sym = i_src_data;
  assign data.rel = has_rel ? i_rel_data : '0;
  assign data.err = err_r || i_src_err || (has_rel && i_rel_err);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      hdr_sent_r <= 1'b0;
      left_r     <= '0;
      err_r      <= 1'b0;
    end else if (send_hdr) begin
      hdr_sent_r <= 1'b1;
      left_r     <= i_hdr_len;
      err_r      <= 1'b0;
    end else if (send_data) begin
      hdr_sent_r <= !last;
      left_r     <= left_r - len_t'(1);
      err_r      <= data.err;
    end
  end

  // Hold the outgoing beat until its stream takes it
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r  <= 1'b0;
      out_stream_r <= STREAM_ENC;
      out_beat_r   <= '0;
    end else if (load) begin
      out_valid_r <= send_hdr || send_data;
      if (send_hdr || send_data) begin
        out_stream_r <= stream;
        out_beat_r   <= send_hdr ? in_hdr_beat(i_hdr) : in_data_beat(data, last);
      end
    end
  end

  assign o_enc_valid = out_valid_r && (out_stream_r == STREAM_ENC);
  assign o_dec_valid = out_valid_r && (out_stream_r == STREAM_DEC);
  assign o_enc = out_beat_r;
  assign o_dec = out_beat_r;

  assign o_busy = out_valid_r || i_hdr_valid;

`ifndef SYNTHESIS
  property p_out_stable;
    @(posedge i_clk) disable iff (!i_rst_n) (out_valid_r && !out_ready) |=> (out_valid_r && $stable(
        out_beat_r
    ) && $stable(
        out_stream_r
    ));
  endproperty
  a_out_stable :
  assert property (p_out_stable);

  property p_len_nonzero;
    @(posedge i_clk) disable iff (!i_rst_n) send_hdr |-> (i_hdr_len != '0);
  endproperty
  a_len_nonzero :
  assert property (p_len_nonzero);

  property p_pop_with_data;
    @(posedge i_clk) disable iff (!i_rst_n)
    send_data |-> (i_src_valid && (!has_rel || i_rel_valid));
  endproperty
  a_pop_with_data :
  assert property (p_pop_with_data);
`endif

endmodule
