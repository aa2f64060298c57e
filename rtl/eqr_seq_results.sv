// Result slots and WAIT check

module eqr_seq_results
  import eqr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot preparation by MEASURE
    input logic                 core_results_prepare_i,
    // Mask bits of absent tones are not read.
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [MAX_TONES-1:0] core_results_tones_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [   SHOT_W-1:0] core_results_shot_i,

    // Results and null windows
    // Every null cause gives state NONE and flagged, and only the state, flags and shot of a
    // result are kept.
    /* verilator lint_off UNUSEDSIGNAL */
    input result_t   [MAX_TONES-1:0] disc_seq_result_s12_i,
    input null_evt_t                 acq_seq_null_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // WAIT on tones
    input  logic   [   SHOT_W-1:0] core_results_wait_shot_i,
    output logic   [MAX_TONES-1:0] results_core_ready_o,
    output logic   [MAX_TONES-1:0] results_core_flagged_o,
    output state_e [MAX_TONES-1:0] results_core_state_o
);

  localparam int SLOT_W = $clog2(SLOTS);

  logic [SLOT_W-1:0] wait_slot;

  assign wait_slot = core_results_wait_shot_i[SLOT_W-1:0];

  for (genvar tone = 0; tone < MAX_TONES; tone++) begin : g_tone
    if (tone < NUM_TONES) begin : g_used
      logic    [SLOTS-1:0][SHOT_W-1:0] slot_shot_q;
      logic    [SLOTS-1:0]             slot_valid_q;
      state_e  [SLOTS-1:0]             slot_state_q;
      logic    [SLOTS-1:0]             slot_flagged_q;

      /* verilator lint_off UNUSEDSIGNAL */
      result_t                         result;
      /* verilator lint_on UNUSEDSIGNAL */
      logic                            result_flagged;
      logic                            null_tone;
      logic                            match;
      logic                            result_now;
      logic                            null_now;
      logic                            tone_ready;
      logic                            tone_flagged;
      state_e                          tone_state;

      assign result = disc_seq_result_s12_i[tone];
      assign result_flagged = |(result.flags & ERROR_FLAGS);
      assign null_tone = acq_seq_null_i.valid && acq_seq_null_i.tag.tones[tone];

      // Write the slots
      for (genvar slot = 0; slot < SLOTS; slot++) begin : g_slot
        logic prepare_hit;
        logic result_hit;
        logic null_hit;

        assign prepare_hit = core_results_prepare_i
            && (core_results_shot_i[SLOT_W-1:0] == SLOT_W'(slot));
        assign result_hit = result.valid && (result.shot[SLOT_W-1:0] == SLOT_W'(slot))
            && (result.shot == slot_shot_q[slot]);
        assign null_hit = null_tone && (acq_seq_null_i.tag.shot[SLOT_W-1:0] == SLOT_W'(slot))
            && (acq_seq_null_i.tag.shot == slot_shot_q[slot]);

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            slot_shot_q[slot]    <= '0;
            slot_valid_q[slot]   <= 1'b0;
            slot_state_q[slot]   <= STATE_NONE;
            slot_flagged_q[slot] <= 1'b0;
          end else if (prepare_hit) begin
            // A tone the shot does not measure is settled at once as NONE and flagged, so that a
            // WAIT on it cannot match a result left from a shot 65,536 ids earlier.
            slot_shot_q[slot]    <= core_results_shot_i;
            slot_valid_q[slot]   <= !core_results_tones_i[tone];
            slot_state_q[slot]   <= STATE_NONE;
            slot_flagged_q[slot] <= 1'b1;
          end else if (result_hit) begin
            slot_valid_q[slot]   <= 1'b1;
            slot_state_q[slot]   <= result.state;
            slot_flagged_q[slot] <= result_flagged;
          end else if (null_hit) begin
            slot_valid_q[slot]   <= 1'b1;
            slot_state_q[slot]   <= STATE_NONE;
            slot_flagged_q[slot] <= 1'b1;
          end
        end
      end

      // Check the slot of the awaited shot, with this cycle's results bypassed
      assign match = slot_shot_q[wait_slot] == core_results_wait_shot_i;
      assign result_now = result.valid && (result.shot == core_results_wait_shot_i);
      assign null_now = null_tone && (acq_seq_null_i.tag.shot == core_results_wait_shot_i);

      always_comb begin
        tone_ready = !match || slot_valid_q[wait_slot] || result_now || null_now;
        if (!match) begin
          tone_state   = STATE_NONE;
          tone_flagged = 1'b1;
        end else if (slot_valid_q[wait_slot]) begin
          tone_state   = state_e'(slot_state_q[wait_slot]);
          tone_flagged = slot_flagged_q[wait_slot];
        end else if (result_now) begin
          tone_state   = result.state;
          tone_flagged = result_flagged;
        end else begin
          tone_state   = STATE_NONE;
          tone_flagged = 1'b1;
        end
      end

      // Drive each output bit by one continuous assignment in both branches, because Icarus
      // rejects a packed output that is partly driven from a process.
      assign results_core_ready_o[tone]   = tone_ready;
      assign results_core_flagged_o[tone] = tone_flagged;
      assign results_core_state_o[tone]   = tone_state;
    end else begin : g_absent
      assign results_core_ready_o[tone]   = 1'b0;
      assign results_core_flagged_o[tone] = 1'b0;
      assign results_core_state_o[tone]   = STATE_NONE;
    end
  end

endmodule
