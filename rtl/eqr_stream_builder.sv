// Record builder

module eqr_stream_builder
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input armed_shot_t                 seq_stream_armed_i,
    input result_t     [MAX_TONES-1:0] disc_stream_result_s12_i,
    input null_evt_t                   acq_stream_null_i,

    output logic              builder_fifo_valid_o,
    output logic [AXIS_W-1:0] builder_fifo_beat_o,
    output logic              stream_seq_shot_done_o
);

  localparam int DECISION_W = 9;
  localparam logic [MAX_TONES-1:0] TONES_BUILT = MAX_TONES'((1 << NUM_TONES) - 1);

  typedef struct packed {
    logic [SHOT_W-1:0]    shot;
    logic [MAX_TONES-1:0] tones;
  } shot_entry_t;

  typedef struct packed {
    logic [SHOT_W-1:0]    shot;
    logic [MAX_TONES-1:0] tones;
    null_cause_t          cause;
  } null_entry_t;

  typedef struct packed {
    logic [SHOT_W-1:0] shot;
    state_e            state;
    logic [1:0]        confidence;
    flags_t            flags;
    logic [KIDX_W-1:0] index;
    cplx_out_t         iq;
  } tone_entry_t;

  // Record beat 0 as seen on the stream
  typedef struct packed {
    logic [15:0]           zero;
    logic [DECISION_W-1:0] decision;
    flags_t                flags;
    logic [1:0]            confidence;
    state_e                state;
    logic [SHOT_W-1:0]     shot;
    logic                  spare;
    logic [TONE_W-1:0]     tone;
    beat_e                 beat_type;
  } record_header_t;

  typedef enum logic {
    PHASE_HEADER = 1'b0,
    PHASE_IQ     = 1'b1
  } phase_e;

  logic                           shot_head_valid;
  shot_entry_t                    shot_head;
  logic                           shot_pop;

  logic                           null_head_valid;
  logic                           null_pop;

  logic           [MAX_TONES-1:0] tone_head_valid;
  tone_entry_t    [MAX_TONES-1:0] tone_head;
  logic           [MAX_TONES-1:0] tone_pop;

  // verilator lint_off UNUSEDSIGNAL
  // Queue full flags, the tone mask of a null window and the shot id of a result
  // are read only by the bound checker.
  logic                           shot_queue_full;
  logic                           null_queue_full;
  logic           [MAX_TONES-1:0] tone_queue_full;
  null_entry_t                    null_head;
  tone_entry_t                    selected_result;
  // verilator lint_on UNUSEDSIGNAL

  // verilator lint_off UNUSEDSIGNAL
  // The capture bit of the armed tag belongs to the capture engine.
  win_tag_t                       armed_tag;
  // verilator lint_on UNUSEDSIGNAL

  phase_e                         phase_q;
  logic           [MAX_TONES-1:0] tones_done_q;
  logic           [MAX_TONES-1:0] tones_left;
  logic           [MAX_TONES-1:0] tone_onehot;
  logic           [   TONE_W-1:0] tone_select;
  logic                           last_tone;
  logic                           null_match;
  logic                           source_ready;
  logic                           take_record;
  logic                           take_result;
  record_header_t                 header;
  cplx_out_t                      iq_next;

  cplx_out_t                      iq_q;
  logic                           iq_shot_end_q;
  logic                           beat_valid_q;
  logic           [   AXIS_W-1:0] beat_q;
  logic                           beat_shot_end_q;
  logic                           shot_done_q;

  assign armed_tag = seq_stream_armed_i.tag;

  // Shot order from the sequencer
  eqr_stream_queue #(
      .DEPTH(SHOT_CREDITS),
      .WIDTH($bits(shot_entry_t))
  ) u_shot_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .push_i      (seq_stream_armed_i.valid),
      .push_data_i ({armed_tag.shot, armed_tag.tones}),
      .pop_i       (shot_pop),
      .head_valid_o(shot_head_valid),
      .head_data_o (shot_head),
      .full_o      (shot_queue_full)
  );

  // Null windows, in arm order
  eqr_stream_queue #(
      .DEPTH(SHOT_CREDITS),
      .WIDTH($bits(null_entry_t))
  ) u_null_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_i(acq_stream_null_i.valid),
      .push_data_i({
        acq_stream_null_i.tag.shot, acq_stream_null_i.tag.tones, acq_stream_null_i.cause
      }),
      .pop_i(null_pop),
      .head_valid_o(null_head_valid),
      .head_data_o(null_head),
      .full_o(null_queue_full)
  );

  // Results per tone, in shot order
  for (genvar t = 0; t < MAX_TONES; t++) begin : gen_tone
    if (t < NUM_TONES) begin : gen_built
      result_t result;

      assign result = disc_stream_result_s12_i[t];

      eqr_stream_queue #(
          .DEPTH(RESULT_QUEUE_DEPTH),
          .WIDTH($bits(tone_entry_t))
      ) u_result_queue (
          .clk(clk),
          .rst_n(rst_n),
          .push_i(result.valid),
          .push_data_i({
            result.shot, result.state, result.confidence, result.flags, result.index, result.iq
          }),
          .pop_i(tone_pop[t]),
          .head_valid_o(tone_head_valid[t]),
          .head_data_o(tone_head[t]),
          .full_o(tone_queue_full[t])
      );
    end else begin : gen_absent
      // verilator lint_off UNUSEDSIGNAL
      // Tones above the build size have no results and are never selected.
      logic unused_tone;
      assign unused_tone        = ^{disc_stream_result_s12_i[t], tone_pop[t]};
      // verilator lint_on UNUSEDSIGNAL

      assign tone_head_valid[t] = 1'b0;
      assign tone_head[t]       = '0;
      assign tone_queue_full[t] = 1'b0;
    end
  end

  // Pick the lowest tone still to build
  assign tones_left  = shot_head.tones & TONES_BUILT & ~tones_done_q;
  assign tone_onehot = tones_left & (~tones_left + 1'b1);
  assign last_tone   = ((tones_left & ~tone_onehot) == '0);

  always_comb begin
    tone_select = '0;
    for (int t = MAX_TONES - 1; t >= 0; t--) begin
      if (tones_left[t]) begin
        tone_select = t[TONE_W-1:0];
      end
    end
  end

  // Choose the record source. A null window may arrive ahead of the results of
  // earlier shots, so it is used only once its own shot is at the head.
  assign null_match = null_head_valid && (null_head.shot == shot_head.shot);
  assign selected_result = tone_head[tone_select];
  assign source_ready = null_match || tone_head_valid[tone_select];
  assign take_record = shot_head_valid && (tones_left != '0) && (phase_q == PHASE_HEADER) && source_ready;
  assign take_result = take_record && !null_match;

  assign shot_pop = take_record && last_tone;
  assign null_pop = shot_pop && null_match;
  assign tone_pop = take_result ? tone_onehot : '0;

  // Assemble the header beat
  always_comb begin
    header           = '0;
    header.beat_type = BEAT_RECORD;
    header.tone      = tone_select;
    header.shot      = shot_head.shot;
    if (null_match) begin
      header.state           = STATE_NONE;
      header.flags.collision = null_head.cause.collision;
      header.flags.aborted   = null_head.cause.aborted;
      header.flags.timebase  = null_head.cause.timebase;
      iq_next                = '0;
    end else begin
      header.state      = selected_result.state;
      header.confidence = selected_result.confidence;
      header.flags      = selected_result.flags;
      header.decision   = {{(DECISION_W - KIDX_W) {1'b0}}, selected_result.index};
      iq_next           = selected_result.iq;
    end
  end

  // Step the beat phase
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase_q <= PHASE_HEADER;
    end else if (take_record) begin
      phase_q <= PHASE_IQ;
    end else if (phase_q == PHASE_IQ) begin
      phase_q <= PHASE_HEADER;
    end
  end

  // Track tones built for the head shot
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tones_done_q <= '0;
    end else if (shot_pop) begin
      tones_done_q <= '0;
    end else if (take_record) begin
      tones_done_q <= tones_done_q | tone_onehot;
    end
  end

  // Hold the IQ beat
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iq_q          <= '0;
      iq_shot_end_q <= 1'b0;
    end else if (take_record) begin
      iq_q          <= iq_next;
      iq_shot_end_q <= last_tone;
    end
  end

  // Register the beat for the record FIFO
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_valid_q    <= 1'b0;
      beat_q          <= '0;
      beat_shot_end_q <= 1'b0;
    end else begin
      beat_valid_q <= take_record || (phase_q == PHASE_IQ);
      if (take_record) begin
        beat_q          <= header;
        beat_shot_end_q <= 1'b0;
      end else if (phase_q == PHASE_IQ) begin
        beat_q          <= {iq_q.im, iq_q.re};
        beat_shot_end_q <= iq_shot_end_q;
      end
    end
  end

  // Report the shot once its last beat is written
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shot_done_q <= 1'b0;
    end else begin
      shot_done_q <= beat_valid_q && beat_shot_end_q;
    end
  end

  assign builder_fifo_valid_o   = beat_valid_q;
  assign builder_fifo_beat_o    = beat_q;
  assign stream_seq_shot_done_o = shot_done_q;

endmodule
