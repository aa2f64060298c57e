// Record builder proof harness

module eqr_stream_builder_formal
  import eqr_pkg::*;
#(
    parameter int CHECK_GROUP = 0
) (
    input logic clk,
    input logic rst_n,

    input armed_shot_t                 seq_stream_armed_i,
    input result_t     [MAX_TONES-1:0] disc_stream_result_s12_i,
    input null_evt_t                   acq_stream_null_i
);

  localparam int SLOT_W = $clog2(SHOT_CREDITS);
  localparam logic [MAX_TONES-1:0] TONES_BUILT = MAX_TONES'((1 << NUM_TONES) - 1);
  localparam int STALL_W = 3;
  localparam logic [STALL_W-1:0] STALL_LIMIT = 3'd2;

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

  // Lowest set bit of a shot mask
  function automatic logic [SLOT_W-1:0] lowest_slot(input logic [SHOT_CREDITS-1:0] shots);
    logic [SLOT_W-1:0] index;
    index = '0;
    for (int i = SHOT_CREDITS - 1; i >= 0; i--) begin
      if (shots[i]) begin
        index = SLOT_W'(i);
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

  // Shot bookkeeping, indexed by the low shot id bits. Shots are counted from the next shot
  // due at the output, which keeps every comparison within the shot credits.
  logic        [      SHOT_W-1:0]                out_shot_q;
  logic                                          out_advance;
  logic                                          arm_started_q;
  logic        [        SLOT_W:0]                arm_count_q;
  logic        [        SLOT_W:0]                resolve_count_q;
  logic        [        SLOT_W:0]                last_null_count_q;
  logic                                          null_live_q;
  logic        [        SLOT_W:0]                outstanding_q;

  logic        [SHOT_CREDITS-1:0][MAX_TONES-1:0] slot_tones_q;
  logic        [SHOT_CREDITS-1:0][MAX_TONES-1:0] slot_delivered_q;
  logic        [SHOT_CREDITS-1:0]                slot_null_q;
  null_cause_t [SHOT_CREDITS-1:0]                slot_cause_q;

  // Classify this cycle's events
  logic        [      SHOT_W-1:0]                arm_next;
  logic        [      SHOT_W-1:0]                resolve_shot;
  logic        [        SLOT_W:0]                null_count_offset;
  logic        [      SLOT_W-1:0]                null_slot;
  logic        [      SLOT_W-1:0]                resolve_slot;
  logic                                          resolve_armed;
  logic        [   MAX_TONES-1:0]                result_valid;
  logic        [   MAX_TONES-1:0]                delivered_next;
  logic                                          resolve_done;

  assign arm_next = out_shot_q + SHOT_W'(arm_count_q);
  assign resolve_shot = out_shot_q + SHOT_W'(resolve_count_q);
  assign null_count_offset = (SLOT_W + 1)'(acq_stream_null_i.tag.shot - out_shot_q);
  assign null_slot = acq_stream_null_i.tag.shot[SLOT_W-1:0];
  assign resolve_slot = resolve_shot[SLOT_W-1:0];
  assign resolve_armed = arm_started_q && (resolve_count_q < arm_count_q);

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
      assume (!arm_started_q || (seq_stream_armed_i.tag.shot == arm_next));
    end
  end

  // Null windows retire armed shots that have no results, in arm order
  always_comb begin
    if (rst_n && acq_stream_null_i.valid) begin
      assume (arm_started_q
          && (acq_stream_null_i.tag.shot == out_shot_q + SHOT_W'(null_count_offset))
          && (null_count_offset >= resolve_count_q) && (null_count_offset < arm_count_q));
      assume (!slot_null_q[null_slot] && (slot_delivered_q[null_slot] == '0));
      assume (!((null_count_offset == resolve_count_q) && (result_valid != '0)));
      assume (!null_live_q || (null_count_offset > last_null_count_q));
      assume (acq_stream_null_i.tag.tones == slot_tones_q[null_slot]);
      assume (acq_stream_null_i.cause != '0);
    end
  end

  // Results come for the oldest unresolved shot, at most one per tone and shot
  always_comb begin
    for (int t = 0; t < MAX_TONES; t++) begin
      if (rst_n && result_valid[t]) begin
        assume (t < NUM_TONES);
        assume (resolve_armed && !slot_null_q[resolve_slot]);
        assume (slot_tones_q[resolve_slot][t] && !slot_delivered_q[resolve_slot][t]);
        assume (disc_stream_result_s12_i[t].shot == resolve_shot);
        assume (disc_stream_result_s12_i[t].iq.re == result_mark(resolve_shot, TONE_W'(t)));
      end
    end
  end

  // Update the bookkeeping
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arm_started_q     <= 1'b0;
      arm_count_q       <= '0;
      resolve_count_q   <= '0;
      last_null_count_q <= '0;
      null_live_q       <= 1'b0;
      outstanding_q     <= '0;
      slot_tones_q      <= '0;
      slot_delivered_q  <= '0;
      slot_null_q       <= '0;
      slot_cause_q      <= '0;
    end else begin
      outstanding_q <= outstanding_q + (SLOT_W + 1)'(seq_stream_armed_i.valid)
          - (SLOT_W + 1)'(shot_done);
      arm_count_q <= arm_count_q + (SLOT_W + 1)'(seq_stream_armed_i.valid)
          - (SLOT_W + 1)'(out_advance);
      resolve_count_q <= resolve_count_q + (SLOT_W + 1)'(resolve_done) - (SLOT_W + 1)'(out_advance);

      if (seq_stream_armed_i.valid) begin
        arm_started_q                                             <= 1'b1;
        slot_tones_q[seq_stream_armed_i.tag.shot[SLOT_W-1:0]]     <= seq_stream_armed_i.tag.tones;
        slot_delivered_q[seq_stream_armed_i.tag.shot[SLOT_W-1:0]] <= '0;
        slot_null_q[seq_stream_armed_i.tag.shot[SLOT_W-1:0]]      <= 1'b0;
      end

      if (acq_stream_null_i.valid) begin
        slot_null_q[null_slot]  <= 1'b1;
        slot_cause_q[null_slot] <= acq_stream_null_i.cause;
        last_null_count_q       <= null_count_offset - (SLOT_W + 1)'(out_advance);
        null_live_q             <= 1'b1;
      end else begin
        last_null_count_q <= last_null_count_q - (SLOT_W + 1)'(out_advance);
        if (resolve_done && (resolve_count_q == last_null_count_q)) begin
          null_live_q <= 1'b0;
        end
      end

      if (resolve_armed) begin
        slot_delivered_q[resolve_slot] <= delivered_next;
      end
    end
  end

  // Expected record order at the builder output
  logic [MAX_TONES-1:0] out_done_q;
  logic                 out_iq_q;
  logic [   TONE_W-1:0] out_tone_q;
  logic                 shot_end_q;
  logic [  STALL_W-1:0] stall_q;

  logic [   SLOT_W-1:0] out_slot;
  logic [MAX_TONES-1:0] out_left;
  logic [   TONE_W-1:0] out_tone;
  logic                 out_null;
  logic                 out_armed;
  logic                 out_ready;
  logic                 out_last;
  logic [    OUT_W-1:0] expect_re;
  logic [    OUT_W-1:0] expect_im;
  logic [  FLAGS_W-1:0] null_flags;

  assign out_slot = out_shot_q[SLOT_W-1:0];
  assign out_left = slot_tones_q[out_slot] & ~out_done_q;
  assign out_tone = lowest_tone(out_left);
  assign out_null = slot_null_q[out_slot];
  assign out_armed = arm_started_q && (outstanding_q != '0) && (arm_count_q != '0);
  assign out_ready = out_armed && (out_null || (resolve_count_q != '0)
      || slot_delivered_q[out_slot][out_tone]);
  assign out_last = (out_left & ~(MAX_TONES'(1) << out_tone_q)) == '0;
  assign out_advance = fifo_valid && out_iq_q && out_last;

  always_comb begin
    null_flags    = '0;
    null_flags[2] = slot_cause_q[out_slot].timebase;
    null_flags[6] = slot_cause_q[out_slot].collision;
    null_flags[7] = slot_cause_q[out_slot].aborted;
    expect_re     = out_null ? '0 : result_mark(out_shot_q, out_tone_q);
    expect_im     = '0;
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

  // Check groups. Group 0 checks everything. Any other group is checked alone, with the others
  // assumed as they held one cycle earlier. That is all an induction step needs, and it keeps each
  // solver call small.
  localparam int GROUP_RECORDS = 1;
  localparam int GROUP_ORDER = 2;
  localparam int GROUP_SHOTS = 3;
  localparam int GROUP_NULLS = 4;
  localparam int GROUP_RESULTS = 5;
  localparam int GROUPS = 5;

  logic [GROUPS:1] group_ok;
  logic [GROUPS:1] group_held_q;
  logic [GROUPS:1] group_checked;

  always_comb begin
    for (int group = 1; group <= GROUPS; group++) begin
      group_checked[group] = (CHECK_GROUP == 0) || (CHECK_GROUP == group);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_held_q <= '1;
    end else begin
      group_held_q <= group_ok;
    end
  end

  always_comb begin
    for (int group = 1; group <= GROUPS; group++) begin
      if (!group_checked[group]) begin
        assume (group_held_q[group]);
      end
    end
  end

  // Check every beat against the expected record
  logic header_ready;
  logic header_order;
  logic header_null;
  logic iq_own;
  logic done_match;
  logic stall_bound;

  assign header_ready = !(fifo_valid && !out_iq_q) || out_ready;
  assign header_order = !(fifo_valid && !out_iq_q) || ((fifo_beat[3:0] == BEAT_RECORD)
      && (fifo_beat[6:4] == out_tone) && (fifo_beat[23:8] == out_shot_q));
  assign header_null = !(fifo_valid && !out_iq_q) || !out_null
      || ((fifo_beat[25:24] == STATE_NONE) && (fifo_beat[38:28] == null_flags));
  assign iq_own = !(fifo_valid && out_iq_q) || ((fifo_beat[31:0] == expect_re)
      && (!out_null || (fifo_beat[63:32] == expect_im)));
  assign done_match = shot_done == shot_end_q;
  assign stall_bound = stall_q <= STALL_LIMIT;
  assign group_ok[GROUP_RECORDS] = !rst_n
      || (header_ready && header_order && header_null && iq_own && done_match && stall_bound);

  always_comb begin
    if (rst_n && group_checked[GROUP_RECORDS]) begin
      header_for_ready_shot : assert (header_ready);
      header_in_shot_and_tone_order : assert (header_order);
      null_header_fields : assert (header_null);
      iq_beat_from_own_result : assert (iq_own);
      shot_done_after_last_beat : assert (done_match);
      records_within_bound : assert (stall_bound);
    end
  end

  // Tie the builder state to the reference, so that induction closes
  localparam int SHOT_COUNT_W = $clog2(SHOT_CREDITS + 1);
  localparam int RESULT_PTR_W = $clog2(RESULT_QUEUE_DEPTH);
  localparam int RESULT_COUNT_W = $clog2(RESULT_QUEUE_DEPTH + 1);

  typedef struct packed {
    logic [SHOT_W-1:0]    shot;
    logic [MAX_TONES-1:0] tones;
  } queued_shot_t;

  typedef struct packed {
    logic [SHOT_W-1:0]    shot;
    logic [MAX_TONES-1:0] tones;
    null_cause_t          cause;
  } queued_null_t;

  typedef struct packed {
    logic [SHOT_W-1:0] shot;
    state_e            state;
    logic [1:0]        confidence;
    flags_t            flags;
    logic [KIDX_W-1:0] index;
    cplx_out_t         iq;
  } queued_result_t;

  // Position of the builder, one record ahead of the output while a record is in flight
  logic                 flight;
  logic                 flight_header;
  logic [   TONE_W-1:0] flight_tone;
  logic                 flight_last;
  logic [   SHOT_W-1:0] build_shot;
  logic [MAX_TONES-1:0] build_done;
  logic                 build_offset;
  logic [   SLOT_W-1:0] build_slot;
  logic [     SLOT_W:0] build_count;

  assign flight = u_builder.beat_valid_q;
  assign flight_header = u_builder.phase_q;
  assign flight_tone = flight_header ? out_tone : out_tone_q;
  assign flight_last = (out_left & ~(MAX_TONES'(1) << flight_tone)) == '0;
  assign build_offset = flight && flight_last;
  assign build_shot = out_shot_q + SHOT_W'(build_offset);
  assign build_slot = build_shot[SLOT_W-1:0];
  assign build_count = arm_count_q - (SLOT_W + 1)'(build_offset);

  always_comb begin
    if (!flight) begin
      build_done = out_done_q;
    end else if (flight_last) begin
      build_done = '0;
    end else begin
      build_done = out_done_q | (MAX_TONES'(1) << flight_tone);
    end
  end

  // Reference state of the armed shots
  logic slots_consistent;
  logic nulls_ordered;

  always_comb begin
    logic [SHOT_W-1:0] shot;
    logic [SLOT_W-1:0] slot;
    slots_consistent = 1'b1;
    nulls_ordered    = 1'b1;
    for (int i = 0; i < SHOT_CREDITS; i++) begin
      shot = out_shot_q + SHOT_W'(i);
      slot = shot[SLOT_W-1:0];
      if ((SLOT_W + 1)'(i) < arm_count_q) begin
        if ((slot_tones_q[slot] == '0) || ((slot_tones_q[slot] & ~TONES_BUILT) != '0)
            || ((slot_delivered_q[slot] & ~slot_tones_q[slot]) != '0)
            || (slot_null_q[slot] && (slot_delivered_q[slot] != '0))) begin
          slots_consistent = 1'b0;
        end
        if (((SLOT_W + 1)'(i) < resolve_count_q) && !slot_null_q[slot]
            && (slot_delivered_q[slot] != slot_tones_q[slot])) begin
          slots_consistent = 1'b0;
        end
        if (((SLOT_W + 1)'(i) == resolve_count_q)
            && (slot_delivered_q[slot] == slot_tones_q[slot])) begin
          slots_consistent = 1'b0;
        end
        if (((SLOT_W + 1)'(i) > resolve_count_q) && (slot_delivered_q[slot] != '0)) begin
          slots_consistent = 1'b0;
        end
        if (((SLOT_W + 1)'(i) >= resolve_count_q) && slot_null_q[slot]
            && !(null_live_q && ((SLOT_W + 1)'(i) <= last_null_count_q))) begin
          nulls_ordered = 1'b0;
        end
        if (null_live_q && ((SLOT_W + 1)'(i) == last_null_count_q) && !slot_null_q[slot]) begin
          nulls_ordered = 1'b0;
        end
      end
    end
  end

  // Shot queue holds the shots from the builder position on
  logic [SHOT_COUNT_W-1:0] shot_count;
  logic                    shot_entries_match;

  assign shot_count = u_builder.u_shot_queue.count_q;

  always_comb begin
    logic         [SHOT_W-1:0] shot;
    logic         [SLOT_W-1:0] index;
    queued_shot_t              entry;
    shot_entries_match = 1'b1;
    for (int i = 0; i < SHOT_CREDITS; i++) begin
      shot  = build_shot + SHOT_W'(i);
      index = SLOT_W'(u_builder.u_shot_queue.read_ptr_q + SLOT_W'(i));
      entry = u_builder.u_shot_queue.entry_q[index];
      if ((i < 32'(shot_count))
          && ((entry.shot != shot) || (entry.tones != slot_tones_q[shot[SLOT_W-1:0]]))) begin
        shot_entries_match = 1'b0;
      end
    end
  end

  // Null queue holds the null windows from the builder position on, in shot order. The expected
  // entries are taken from a mask of shots by clearing its lowest bit once per entry.
  logic [SHOT_COUNT_W-1:0] null_count;
  logic                    null_entries_match;

  assign null_count = u_builder.u_null_queue.count_q;

  always_comb begin
    logic         [SHOT_CREDITS-1:0] pending;
    logic         [      SLOT_W-1:0] index;
    logic         [      SLOT_W-1:0] offset;
    logic         [      SHOT_W-1:0] shot;
    logic         [      SLOT_W-1:0] offset_slot;
    queued_null_t                    entry;
    for (int i = 0; i < SHOT_CREDITS; i++) begin
      pending[i] = ((SLOT_W + 1)'(i) < build_count) && slot_null_q[SLOT_W'(build_slot+SLOT_W'(i))];
    end
    null_entries_match = 1'b1;
    for (int j = 0; j < SHOT_CREDITS; j++) begin
      index = SLOT_W'(u_builder.u_null_queue.read_ptr_q + SLOT_W'(j));
      entry = u_builder.u_null_queue.entry_q[index];
      offset = lowest_slot(pending);
      shot = build_shot + SHOT_W'(offset);
      offset_slot = shot[SLOT_W-1:0];
      if ((pending != '0) != (j < 32'(null_count))) begin
        null_entries_match = 1'b0;
      end
      if ((pending != '0) && ((entry.shot != shot) || (entry.tones != slot_tones_q[offset_slot])
          || (entry.cause != slot_cause_q[offset_slot]))) begin
        null_entries_match = 1'b0;
      end
      pending = pending & (pending - 1'b1);
    end
  end

  logic reference_held;
  logic slots_held;
  logic order_held;
  logic flight_held;
  logic stall_held;
  logic [OUT_W-1:0] flight_re;
  logic shot_queue_held;
  logic null_queue_held;

  assign flight_re = out_null ? '0 : result_mark(out_shot_q, out_tone);
  assign reference_held = (outstanding_q == arm_count_q + (SLOT_W + 1)'(shot_end_q))
      && (32'(arm_count_q) <= SHOT_CREDITS) && (resolve_count_q <= arm_count_q)
      && (arm_started_q || ((arm_count_q == '0) && (resolve_count_q == '0) && !null_live_q
      && (outstanding_q == '0) && !flight && !shot_end_q && (stall_q == '0)
      && (u_builder.tones_done_q == '0)));
  assign slots_held = slots_consistent && nulls_ordered && (!null_live_q
      || ((last_null_count_q >= resolve_count_q) && (last_null_count_q < arm_count_q)));
  assign order_held = (flight == (flight_header || out_iq_q)) && !(flight_header && out_iq_q)
      && (!flight || (arm_count_q != '0)) && ((SLOT_W + 1)'(build_offset) <= resolve_count_q)
      && ((arm_count_q == '0) ? (out_done_q == '0) : (out_left != '0))
      && ((out_done_q & ~slot_tones_q[out_slot]) == '0)
      && (u_builder.tones_done_q == build_done)
      && ((build_count == '0) ? (build_done == '0)
      : (((build_done & ~slot_tones_q[build_slot]) == '0)
      && (slot_null_q[build_slot] || ((build_done & ~slot_delivered_q[build_slot]) == '0))));
  assign flight_held = (!out_iq_q
      || ((out_tone_q == out_tone) && (u_builder.beat_shot_end_q == out_last)))
      && (!flight_header || ((u_builder.iq_shot_end_q == flight_last)
      && (u_builder.iq_q.re == flight_re) && (!out_null || (u_builder.iq_q.im == '0))));
  assign stall_held = (stall_q == '0) || ((stall_q == 3'd1) && flight_header);
  assign shot_queue_held = (shot_count == SHOT_COUNT_W'(build_count))
      && (SLOT_W'(u_builder.u_shot_queue.write_ptr_q - u_builder.u_shot_queue.read_ptr_q)
      == SLOT_W'(shot_count)) && shot_entries_match;
  assign null_queue_held = (32'(null_count) <= SHOT_CREDITS)
      && (SLOT_W'(u_builder.u_null_queue.write_ptr_q - u_builder.u_null_queue.read_ptr_q)
      == SLOT_W'(null_count)) && null_entries_match;

  assign group_ok[GROUP_ORDER] = !rst_n
      || (reference_held && slots_held && order_held && flight_held && stall_held);
  assign group_ok[GROUP_SHOTS] = !rst_n || shot_queue_held;
  assign group_ok[GROUP_NULLS] = !rst_n || null_queue_held;

  always_comb begin
    if (rst_n && group_checked[GROUP_ORDER]) begin
      helper_reference : assert (reference_held);
      helper_slots : assert (slots_held);
      helper_order : assert (order_held);
      helper_flight : assert (flight_held);
      helper_stall : assert (stall_held);
    end
    if (rst_n && group_checked[GROUP_SHOTS]) begin
      helper_shot_queue : assert (shot_queue_held);
    end
    if (rst_n && group_checked[GROUP_NULLS]) begin
      helper_null_queue : assert (null_queue_held);
    end
  end

  // Result queue of each tone holds its delivered results from the builder position on. Its
  // occupancy is bounded by the armed shots of the tone not yet built past it, which the shot
  // credits hold to SHOT_CREDITS, the queue depth.
  logic [NUM_TONES-1:0] result_queue_held;
  logic [NUM_TONES-1:0] result_count_held;
  logic [NUM_TONES-1:0] result_no_overflow;

  for (genvar t = 0; t < NUM_TONES; t++) begin : gen_result_check
    logic [RESULT_COUNT_W-1:0] result_count;
    logic [  SHOT_COUNT_W-1:0] tone_shots;
    logic                      result_entries_match;

    assign result_count = u_builder.gen_tone[t].gen_built.u_result_queue.count_q;

    // Count the armed shots that still owe a record of this tone
    always_comb begin
      tone_shots = '0;
      for (int i = 0; i < SHOT_CREDITS; i++) begin
        if (((SLOT_W + 1)'(i) < build_count) && slot_tones_q[SLOT_W'(build_slot + SLOT_W'(i))][t]
            && ((i != 0) || !build_done[t])) begin
          tone_shots = tone_shots + 1'b1;
        end
      end
    end

    always_comb begin
      logic           [SHOT_CREDITS-1:0] pending;
      logic           [RESULT_PTR_W-1:0] index;
      logic           [      SLOT_W-1:0] offset;
      logic           [      SHOT_W-1:0] shot;
      logic           [       OUT_W-1:0] mark;
      queued_result_t                    entry;
      for (int i = 0; i < SHOT_CREDITS; i++) begin
        pending[i] = ((SLOT_W + 1)'(i) < build_count)
            && slot_delivered_q[SLOT_W'(build_slot + SLOT_W'(i))][t]
            && ((i != 0) || !build_done[t]);
      end
      result_entries_match = 1'b1;
      for (int j = 0; j < RESULT_QUEUE_DEPTH; j++) begin
        index = RESULT_PTR_W'(u_builder.gen_tone[t].gen_built.u_result_queue.read_ptr_q
            + RESULT_PTR_W'(j));
        entry = u_builder.gen_tone[t].gen_built.u_result_queue.entry_q[index];
        offset = lowest_slot(pending);
        shot = build_shot + SHOT_W'(offset);
        if ((pending != '0) != (j < 32'(result_count))) begin
          result_entries_match = 1'b0;
        end
        mark = result_mark(shot, TONE_W'(t));
        if ((pending != '0) && ((entry.shot != shot) || (entry.iq.re != mark))) begin
          result_entries_match = 1'b0;
        end
        pending = pending & (pending - 1'b1);
      end
      if (pending != '0) begin
        result_entries_match = 1'b0;
      end
    end

    assign result_queue_held[t] = (RESULT_PTR_W'(
        u_builder.gen_tone[t].gen_built.u_result_queue.write_ptr_q
        - u_builder.gen_tone[t].gen_built.u_result_queue.read_ptr_q) == RESULT_PTR_W'(result_count))
        && result_entries_match;
    assign result_count_held[t] = 32'(result_count) <= 32'(tone_shots);
    assign result_no_overflow[t] = !(result_valid[t] && u_builder.tone_queue_full[t]);

    always_comb begin
      if (rst_n && group_checked[GROUP_RESULTS]) begin
        helper_result_queue : assert (result_queue_held[t]);
        helper_result_count : assert (result_count_held[t]);
        tone_queue_no_overflow : assert (result_no_overflow[t]);
      end
      if (rst_n) begin
        result_queue_over_half : cover (32'(result_count) > RESULT_QUEUE_DEPTH / 2);
      end
    end
  end

  assign group_ok[GROUP_RESULTS] = !rst_n
      || ((&result_queue_held) && (&result_count_held) && (&result_no_overflow));

  // Reach the end of a shot of every built tone
  logic [SLOT_W-1:0] done_slot;

  assign done_slot = out_slot - 1'b1;

  always_comb begin
    if (rst_n) begin
      whole_shot_done : cover (shot_done && (slot_tones_q[done_slot] == TONES_BUILT));
      shot_queue_full_after_wrap :
      cover ((shot_count == SHOT_COUNT_W'(SHOT_CREDITS))
          && (u_builder.u_shot_queue.read_ptr_q != '0));
    end
  end

endmodule
