// Stream checker

module eqr_stream_sva
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input armed_shot_t armed,
    input logic        null_valid,

    // verilator lint_off UNUSEDSIGNAL
    // Only the valid bits of the tones that are built are checked.
    input result_t [MAX_TONES-1:0] result,
    input logic    [MAX_TONES-1:0] tone_queue_full,
    // verilator lint_on UNUSEDSIGNAL

    input logic shot_queue_full,
    input logic null_queue_full,

    input logic                 take_record,
    input logic                 take_result,
    input logic                 null_match,
    input logic [   SHOT_W-1:0] shot_head_shot,
    input logic [   SHOT_W-1:0] result_head_shot,
    input logic [MAX_TONES-1:0] shot_head_tones,
    input logic [MAX_TONES-1:0] null_head_tones,

    input logic                               fifo_write,
    input logic [$clog2(RECFIFO_DEPTH+1)-1:0] fifo_ram_count,
    input logic                               fifo_arriving,
    input logic                               fifo_buffer0_valid,
    input logic                               fifo_buffer1_valid,
    input logic                               fifo_buffer_pop,

    input logic              m_axis_tvalid,
    input logic              m_axis_tready,
    input logic [AXIS_W-1:0] m_axis_tdata,
    input logic              m_axis_tlast,
    input logic              axis_record,
    input logic              record_done,
    input logic              shot_done
);

  localparam logic [MAX_TONES-1:0] TONES_BUILT = MAX_TONES'((1 << NUM_TONES) - 1);
  localparam int OUTSTANDING_W = $clog2(SHOT_CREDITS + 2);
  localparam logic [OUTSTANDING_W-1:0] OUTSTANDING_MAX = SHOT_CREDITS[OUTSTANDING_W-1:0];
  localparam int FIFO_COUNT_W = $clog2(RECFIFO_DEPTH + 1);
  localparam logic [FIFO_COUNT_W-1:0] FIFO_FULL = RECFIFO_DEPTH[FIFO_COUNT_W-1:0];

  logic                     checking_q;
  logic                     record_accept;
  logic                     second_beat_q;
  logic [OUTSTANDING_W-1:0] outstanding_q;

  // Check from the first cycle after reset; rst_n is used only as an asynchronous reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  assign record_accept = m_axis_tvalid && m_axis_tready && axis_record;

  // Track the beat position within a record
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_beat_q <= 1'b0;
    end else if (record_accept) begin
      second_beat_q <= !second_beat_q;
    end
  end

  // Count shots armed and not yet done
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_q + OUTSTANDING_W'(armed.valid) - OUTSTANDING_W'(shot_done);
    end
  end

  // Inputs from the sequencer
  armed_tones_valid :
  assert property (@(posedge clk) disable iff (!checking_q)
    armed.valid |-> (armed.tag.tones != '0) && ((armed.tag.tones & ~TONES_BUILT) == '0));

  shots_within_credits :
  assert property (@(posedge clk) disable iff (!checking_q) outstanding_q <= OUTSTANDING_MAX);

  shot_done_after_arm :
  assert property (@(posedge clk) disable iff (!checking_q) shot_done |-> (outstanding_q != '0));

  // Queues never overflow
  shot_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!checking_q) armed.valid |-> !shot_queue_full);

  null_queue_no_overflow :
  assert property (@(posedge clk) disable iff (!checking_q) null_valid |-> !null_queue_full);

  for (genvar t = 0; t < NUM_TONES; t++) begin : gen_tone
    tone_queue_no_overflow :
    assert property (@(posedge clk) disable iff (!checking_q) result[t].valid |-> !tone_queue_full[t]);
  end

  // Records follow the shot order
  result_matches_shot :
  assert property (@(posedge clk) disable iff (!checking_q)
    take_result |-> (result_head_shot == shot_head_shot));

  null_matches_shot :
  assert property (@(posedge clk) disable iff (!checking_q)
    take_record && null_match |-> (null_head_tones == shot_head_tones));

  // Record FIFO and its prefetch buffer
  record_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!checking_q) fifo_write |-> (fifo_ram_count < FIFO_FULL));

  prefetch_no_overflow :
  assert property (@(posedge clk) disable iff (!checking_q)
    fifo_arriving && fifo_buffer0_valid && fifo_buffer1_valid |-> fifo_buffer_pop);

  // AXI4-Stream rules
  axis_hold_until_ready :
  assert property (@(posedge clk) disable iff (!checking_q)
    m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid && $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  record_two_beats :
  assert property (@(posedge clk) disable iff (!checking_q)
    record_accept |-> (m_axis_tlast == second_beat_q));

  record_header_type :
  assert property (@(posedge clk) disable iff (!checking_q)
    record_accept && !second_beat_q |-> (m_axis_tdata[3:0] == BEAT_RECORD));

  record_done_on_last :
  assert property (@(posedge clk) disable iff (!checking_q)
    record_accept && m_axis_tlast |=> record_done);

  record_done_only_on_last :
  assert property (@(posedge clk) disable iff (!checking_q)
    !(record_accept && m_axis_tlast) |=> !record_done);

  // Cases worth reaching
  null_record_built :
  cover property (@(posedge clk) disable iff (!checking_q) take_record && null_match);

  prefetch_buffer_full :
  cover property (@(posedge clk) disable iff (!checking_q) fifo_buffer0_valid && fifo_buffer1_valid);

  sink_stall_on_record :
  cover property (@(posedge clk) disable iff (!checking_q)
    m_axis_tvalid && !m_axis_tready ##1 m_axis_tvalid && m_axis_tready);

endmodule

bind eqr_stream eqr_stream_sva u_stream_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .armed             (seq_stream_armed_i),
    .null_valid        (acq_stream_null_i.valid),
    .result            (disc_stream_result_s12_i),
    .shot_queue_full   (u_builder.shot_queue_full),
    .null_queue_full   (u_builder.null_queue_full),
    .tone_queue_full   (u_builder.tone_queue_full),
    .take_record       (u_builder.take_record),
    .take_result       (u_builder.take_result),
    .null_match        (u_builder.null_match),
    .shot_head_shot    (u_builder.shot_head.shot),
    .result_head_shot  (u_builder.selected_result.shot),
    .shot_head_tones   (u_builder.shot_head.tones),
    .null_head_tones   (u_builder.null_head.tones),
    .fifo_write        (builder_fifo_valid),
    .fifo_ram_count    (u_record_fifo.ram_count),
    .fifo_arriving     (u_record_fifo.read_pending_q),
    .fifo_buffer0_valid(u_record_fifo.buffer_q[0].valid),
    .fifo_buffer1_valid(u_record_fifo.buffer_q[1].valid),
    .fifo_buffer_pop   (u_record_fifo.buffer_pop),
    .m_axis_tvalid     (m_axis_tvalid),
    .m_axis_tready     (m_axis_tready),
    .m_axis_tdata      (m_axis_tdata),
    .m_axis_tlast      (m_axis_tlast),
    .axis_record       (axis_record_q),
    .record_done       (stream_seq_record_done_o),
    .shot_done         (stream_seq_shot_done_o)
);
