// Record and capture stream

module eqr_stream
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Shots, results and null windows
    input  armed_shot_t                 seq_stream_armed_i,
    input  result_t     [MAX_TONES-1:0] disc_stream_result_s12_i,
    input  null_evt_t                   acq_stream_null_i,
    output logic                        stream_seq_record_done_o,
    output logic                        stream_seq_shot_done_o,
    output err_inc_t                    stream_err_o,

    // Capture tap from the front
    input cap_tap_t acq_stream_tap_s4_i,

    // AXI4-Stream master
    output logic              m_axis_tvalid,
    input  logic              m_axis_tready,
    output logic [AXIS_W-1:0] m_axis_tdata,
    output logic              m_axis_tlast
);

  typedef enum logic {
    SOURCE_RECORD  = 1'b0,
    SOURCE_CAPTURE = 1'b1
  } source_e;

  logic                 builder_fifo_valid;
  logic    [AXIS_W-1:0] builder_fifo_beat;

  logic                 fifo_arb_valid;
  logic    [AXIS_W-1:0] fifo_arb_beat;
  logic                 fifo_arb_last;
  logic                 arb_fifo_ready;

  logic                 capture_arb_valid;
  logic    [AXIS_W-1:0] capture_arb_beat;
  logic                 capture_arb_last;
  logic                 capture_arb_end;
  logic                 arb_capture_ready;
  logic                 arb_capture_done;
  logic                 capture_drop;

  logic                 in_packet_q;
  source_e              packet_source_q;
  source_e              grant;
  logic                 grant_valid;
  logic    [AXIS_W-1:0] grant_beat;
  logic                 grant_last;
  logic                 axis_load;
  logic                 axis_record_q;
  logic                 axis_capture_end_q;
  logic                 record_done_q;

  // Build records in shot and tone order
  eqr_stream_builder u_builder (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_stream_armed_i      (seq_stream_armed_i),
      .disc_stream_result_s12_i(disc_stream_result_s12_i),
      .acq_stream_null_i       (acq_stream_null_i),
      .builder_fifo_valid_o    (builder_fifo_valid),
      .builder_fifo_beat_o     (builder_fifo_beat),
      .stream_seq_shot_done_o  (stream_seq_shot_done_o)
  );

  // Buffer record beats
  eqr_stream_fifo u_record_fifo (
      .clk                 (clk),
      .rst_n               (rst_n),
      .builder_fifo_valid_i(builder_fifo_valid),
      .builder_fifo_beat_i (builder_fifo_beat),
      .fifo_arb_valid_o    (fifo_arb_valid),
      .fifo_arb_beat_o     (fifo_arb_beat),
      .fifo_arb_last_o     (fifo_arb_last),
      .arb_fifo_ready_i    (arb_fifo_ready)
  );

  // Capture raw windows
  eqr_stream_capture u_capture (
      .clk                (clk),
      .rst_n              (rst_n),
      .acq_stream_tap_s4_i(acq_stream_tap_s4_i),
      .capture_arb_valid_o(capture_arb_valid),
      .capture_arb_beat_o (capture_arb_beat),
      .capture_arb_last_o (capture_arb_last),
      .capture_arb_end_o  (capture_arb_end),
      .arb_capture_ready_i(arb_capture_ready),
      .arb_capture_done_i (arb_capture_done),
      .capture_drop_o     (capture_drop)
  );

  // Switch sources only between packets, records first
  always_comb begin
    if (in_packet_q) begin
      grant = packet_source_q;
    end else if (fifo_arb_valid || !capture_arb_valid) begin
      grant = SOURCE_RECORD;
    end else begin
      grant = SOURCE_CAPTURE;
    end
  end

  always_comb begin
    if (grant == SOURCE_CAPTURE) begin
      grant_valid = capture_arb_valid;
      grant_beat  = capture_arb_beat;
      grant_last  = capture_arb_last;
    end else begin
      grant_valid = fifo_arb_valid;
      grant_beat  = fifo_arb_beat;
      grant_last  = fifo_arb_last;
    end
  end

  assign axis_load = grant_valid && (!m_axis_tvalid || m_axis_tready);
  assign arb_fifo_ready = axis_load && (grant == SOURCE_RECORD);
  assign arb_capture_ready = axis_load && (grant == SOURCE_CAPTURE);

  // Hold the packet owner
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet_q     <= 1'b0;
      packet_source_q <= SOURCE_RECORD;
    end else if (axis_load) begin
      in_packet_q     <= !grant_last;
      packet_source_q <= grant;
    end
  end

  // Output register
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axis_tvalid <= 1'b0;
      m_axis_tdata <= '0;
      m_axis_tlast <= 1'b0;
      axis_record_q <= 1'b0;
      axis_capture_end_q <= 1'b0;
    end else if (axis_load) begin
      m_axis_tvalid <= 1'b1;
      m_axis_tdata <= grant_beat;
      m_axis_tlast <= grant_last;
      axis_record_q <= (grant == SOURCE_RECORD);
      axis_capture_end_q <= (grant == SOURCE_CAPTURE) && capture_arb_end;
    end else if (m_axis_tready) begin
      m_axis_tvalid <= 1'b0;
    end
  end

  // Return one record credit per accepted record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      record_done_q <= 1'b0;
    end else begin
      record_done_q <= m_axis_tvalid && m_axis_tready && m_axis_tlast && axis_record_q;
    end
  end

  assign stream_seq_record_done_o = record_done_q;

  // Free the capture buffer when its last beat is accepted
  assign arb_capture_done = m_axis_tvalid && m_axis_tready && axis_capture_end_q;

  // Report dropped captures
  always_comb begin
    stream_err_o = '0;
    stream_err_o.capture_drop = ERR_INC_W'(capture_drop);
  end

endmodule
