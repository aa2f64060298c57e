// Record builder proof harness

module eqr_stream_builder_formal
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input armed_shot_t                 seq_stream_armed_i,
    input result_t     [MAX_TONES-1:0] disc_stream_result_s12_i,
    input null_evt_t                   acq_stream_null_i
);

  localparam int SLOT_W = $clog2(SHOT_CREDITS);
  localparam int AGE_W = 6;
  localparam logic [AGE_W-1:0] RESULT_SPACING = AGE_W'(MIN_LENGTH);
  localparam logic [MAX_TONES-1:0] TONES_BUILT = MAX_TONES'((1 << NUM_TONES) - 1);
  localparam int STALL_W = 3;
  localparam logic [STALL_W-1:0] STALL_LIMIT = 3'd2;

  // Start the shot ids one below the wrap. A fixed first id keeps the bounded run within its time
  // limit, and the second shot still crosses from all ones to zero.
  localparam logic [SHOT_W-1:0] FIRST_SHOT = '1;

  logic              fifo_valid;
  logic [AXIS_W-1:0] fifo_beat;
  logic              shot_done;

  eqr_stream_builder u_builder (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .seq_stream_armed_i      (seq_stream_armed_i),
      .disc_stream_result_s12_i(disc_stream_result_s12_i),
      .acq_stream_null_i       (acq_stream_null_i),
      .builder_fifo_valid_o    (fifo_valid),
      .builder_fifo_beat_o     (fifo_beat),
      .stream_seq_shot_done_o  (shot_done)
  );

  // IQ that marks a result as its own shot and tone
  function automatic logic [OUT_W-1:0] result_mark(input logic [SHOT_W-1:0] shot,
                                                   input logic [TONE_W-1:0] tone);
    return {1'b1, 12'd0, tone, shot};
  endfunction

  // Lowest set bit of a tone mask
  function automatic logic [TONE_W-1:0] lowest_tone(input logic [MAX_TONES-1:0] tones);
    logic [TONE_W-1:0] index;
    index = '0;
    for (int t = MAX_TONES - 1; t >= 0; t--) begin
      if (tones[t]) begin
        index = TONE_W'(t);
      end
    end
    return index;
  endfunction

  // Start in reset
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // Shot bookkeeping, indexed by the low shot id bits
  logic [SHOT_W-1:0] arm_next_q;
  logic              arm_started_q;
  logic [SHOT_W-1:0] resolve_q;
  logic [SHOT_W-1:0] last_null_q;
  logic              null_seen_q;
  logic [SLOT_W:0]   outstanding_q;

  logic        [SHOT_CREDITS-1:0][MAX_TONES-1:0] slot_tones_q;
  logic        [SHOT_CREDITS-1:0][MAX_TONES-1:0] slot_delivered_q;
  logic        [SHOT_CREDITS-1:0]                slot_null_q;
  null_cause_t [SHOT_CREDITS-1:0]                slot_cause_q;

  logic [MAX_TONES-1:0][AGE_W-1:0] age_last_q;
  logic [MAX_TONES-1:0][AGE_W-1:0] age_prev_q;

  // Classify this cycle's events
  logic [SHOT_W-1:0] armed_span;
  logic [SHOT_W-1:0] null_offset;
  logic [SHOT_W-1:0] last_null_offset;
  logic [SLOT_W-1:0] null_slot;
  logic [SLOT_W-1:0] resolve_slot;
  logic              resolve_armed;
  logic [MAX_TONES-1:0] result_valid;
  logic [MAX_TONES-1:0] delivered_next;
  logic              resolve_done;

  assign armed_span = arm_next_q - resolve_q;
  assign null_offset = acq_stream_null_i.tag.shot - resolve_q;
  assign last_null_offset = last_null_q - resolve_q;
  assign null_slot = acq_stream_null_i.tag.shot[SLOT_W-1:0];
  assign resolve_slot = resolve_q[SLOT_W-1:0];
  assign resolve_armed = arm_started_q && (armed_span != '0);

  always_comb begin
    for (int t = 0; t < MAX_TONES; t++) begin
      result_valid[t] = disc_stream_result_s12_i[t].valid;
    end
  end

  assign delivered_next = slot_delivered_q[resolve_slot] | result_valid;
  assign resolve_done = resolve_armed && (slot_null_q[resolve_slot]
      || (delivered_next == slot_tones_q[resolve_slot]));

  // Shots arm with the next id, within the shot credits
  always_comb begin
    if (rst_n && seq_stream_armed_i.valid) begin
      assume (seq_stream_armed_i.tag.tones != '0);
      assume ((seq_stream_armed_i.tag.tones & ~TONES_BUILT) == '0);
      assume (32'(outstanding_q) < SHOT_CREDITS);
      assume (!arm_started_q || (seq_stream_armed_i.tag.shot == arm_next_q));
      assume (arm_started_q || (seq_stream_armed_i.tag.shot == FIRST_SHOT));
    end
  end

  // Null windows retire armed shots that have no results, in arm order
  always_comb begin
    if (rst_n && acq_stream_null_i.valid) begin
      assume (arm_started_q && (null_offset < armed_span));
      assume (!slot_null_q[null_slot] && (slot_delivered_q[null_slot] == '0));
      assume (!(null_offset == '0 && result_valid != '0));
      assume (!null_seen_q || (last_null_offset >= armed_span) || (null_offset > last_null_offset));
      assume (acq_stream_null_i.tag.tones == slot_tones_q[null_slot]);
      assume (acq_stream_null_i.cause != '0);
    end
  end

  // Results come for the oldest unresolved shot, at most two per tone in any window length
  always_comb begin
    for (int t = 0; t < MAX_TONES; t++) begin
      if (rst_n && result_valid[t]) begin
        assume (t < NUM_TONES);
        assume (resolve_armed && !slot_null_q[resolve_slot]);
        assume (slot_tones_q[resolve_slot][t] && !slot_delivered_q[resolve_slot][t]);
        assume (disc_stream_result_s12_i[t].shot == resolve_q);
        assume (disc_stream_result_s12_i[t].iq.re == result_mark(resolve_q, TONE_W'(t)));
        assume (age_prev_q[t] >= RESULT_SPACING);
      end
    end
  end

  // Update the bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_next_q       <= '0;
      arm_started_q    <= 1'b0;
      resolve_q        <= '0;
      last_null_q      <= '0;
      null_seen_q      <= 1'b0;
      outstanding_q    <= '0;
      slot_tones_q     <= '0;
      slot_delivered_q <= '0;
      slot_null_q      <= '0;
      slot_cause_q     <= '0;
      age_last_q       <= '1;
      age_prev_q       <= '1;
    end else begin
      outstanding_q <= outstanding_q + (SLOT_W + 1)'(seq_stream_armed_i.valid)
          - (SLOT_W + 1)'(shot_done);

      if (seq_stream_armed_i.valid) begin
        arm_next_q    <= seq_stream_armed_i.tag.shot + 1'b1;
        arm_started_q <= 1'b1;
        if (!arm_started_q) begin
          resolve_q <= seq_stream_armed_i.tag.shot;
        end
        slot_tones_q[seq_stream_armed_i.tag.shot[SLOT_W-1:0]]     <= seq_stream_armed_i.tag.tones;
        slot_delivered_q[seq_stream_armed_i.tag.shot[SLOT_W-1:0]] <= '0;
        slot_null_q[seq_stream_armed_i.tag.shot[SLOT_W-1:0]]      <= 1'b0;
      end

      if (acq_stream_null_i.valid) begin
        slot_null_q[null_slot]  <= 1'b1;
        slot_cause_q[null_slot] <= acq_stream_null_i.cause;
        last_null_q             <= acq_stream_null_i.tag.shot;
        null_seen_q             <= 1'b1;
      end

      if (resolve_armed) begin
        slot_delivered_q[resolve_slot] <= delivered_next;
      end
      if (resolve_done) begin
        resolve_q <= resolve_q + 1'b1;
      end

      for (int t = 0; t < MAX_TONES; t++) begin
        if (result_valid[t]) begin
          age_last_q[t] <= '0;
          age_prev_q[t] <= (age_last_q[t] == '1) ? '1 : age_last_q[t] + 1'b1;
        end else begin
          age_last_q[t] <= (age_last_q[t] == '1) ? '1 : age_last_q[t] + 1'b1;
          age_prev_q[t] <= (age_prev_q[t] == '1) ? '1 : age_prev_q[t] + 1'b1;
        end
      end
    end
  end

  // Expected record order at the builder output
  logic [SHOT_W-1:0]    out_shot_q;
  logic [MAX_TONES-1:0] out_done_q;
  logic                 out_iq_q;
  logic [TONE_W-1:0]    out_tone_q;
  logic                 shot_end_q;
  logic [STALL_W-1:0]   stall_q;

  logic [SLOT_W-1:0]    out_slot;
  logic [MAX_TONES-1:0] out_left;
  logic [TONE_W-1:0]    out_tone;
  logic                 out_null;
  logic                 out_armed;
  logic                 out_ready;
  logic                 out_last;
  logic [SHOT_W-1:0]    out_offset;
  logic [OUT_W-1:0]     expect_re;
  logic [OUT_W-1:0]     expect_im;
  logic [FLAGS_W-1:0]   null_flags;

  assign out_slot = out_shot_q[SLOT_W-1:0];
  assign out_left = slot_tones_q[out_slot] & ~out_done_q;
  assign out_tone = lowest_tone(out_left);
  assign out_null = slot_null_q[out_slot];
  assign out_offset = out_shot_q - resolve_q;
  assign out_armed = arm_started_q && (outstanding_q != '0) && (out_shot_q != arm_next_q);
  assign out_ready = out_armed && (out_null || (out_offset >= armed_span)
      || ((out_offset == '0) && slot_delivered_q[out_slot][out_tone]));
  assign out_last = (out_left & ~(MAX_TONES'(1) << out_tone_q)) == '0;

  always_comb begin
    null_flags           = '0;
    null_flags[2]        = slot_cause_q[out_slot].timebase;
    null_flags[6]        = slot_cause_q[out_slot].collision;
    null_flags[7]        = slot_cause_q[out_slot].aborted;
    expect_re            = out_null ? '0 : result_mark(out_shot_q, out_tone_q);
    expect_im            = '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_shot_q <= '0;
      out_done_q <= '0;
      out_iq_q   <= 1'b0;
      out_tone_q <= '0;
      shot_end_q <= 1'b0;
      stall_q    <= '0;
    end else begin
      if (seq_stream_armed_i.valid && !arm_started_q) begin
        out_shot_q <= seq_stream_armed_i.tag.shot;
      end
      shot_end_q <= 1'b0;
      if (fifo_valid && !out_iq_q) begin
        out_iq_q   <= 1'b1;
        out_tone_q <= out_tone;
      end else if (fifo_valid) begin
        out_iq_q <= 1'b0;
        if (out_last) begin
          out_shot_q <= out_shot_q + 1'b1;
          out_done_q <= '0;
          shot_end_q <= 1'b1;
        end else begin
          out_done_q <= out_done_q | (MAX_TONES'(1) << out_tone_q);
        end
      end
      stall_q <= (out_ready && !fifo_valid) ? stall_q + 1'b1 : '0;
    end
  end

  // Check every beat against the expected record
  always_comb begin
    if (rst_n && fifo_valid && !out_iq_q) begin
      header_for_ready_shot : assert (out_ready);
      header_in_shot_and_tone_order : assert ((fifo_beat[3:0] == BEAT_RECORD)
          && (fifo_beat[6:4] == out_tone) && (fifo_beat[23:8] == out_shot_q));
      null_header_fields : assert (!out_null
          || ((fifo_beat[25:24] == STATE_NONE) && (fifo_beat[38:28] == null_flags)));
    end
    if (rst_n && fifo_valid && out_iq_q) begin
      iq_beat_from_own_result : assert ((fifo_beat[31:0] == expect_re)
          && (!out_null || (fifo_beat[63:32] == expect_im)));
    end
    if (rst_n) begin
      shot_done_after_last_beat : assert (shot_done == shot_end_q);
      records_within_bound : assert (stall_q <= STALL_LIMIT);
    end
  end

  // Reach the end of a shot of every built tone
  logic [SLOT_W-1:0] done_slot;

  assign done_slot = out_slot - 1'b1;

  always_comb begin
    if (rst_n) begin
      whole_shot_done : cover (shot_done && (slot_tones_q[done_slot] == TONES_BUILT));
    end
  end

endmodule
