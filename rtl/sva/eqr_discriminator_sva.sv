// Discriminator checker

module eqr_discriminator_sva
  import eqr_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input cfg_disc_t  [MAX_TONES-1:0] cfg_disc_i,
    input integ_res_t [MAX_TONES-1:0] integ_disc_res_s8_i,
    input result_t    [MAX_TONES-1:0] disc_result_s12_o,
    input logic                       disc_busy_o,
    input err_inc_t                   disc_err_o
);

  localparam int LATENCY = STAGE_RESULT - STAGE_INTEG;
  localparam longint IQ_LIMIT = 1 << 17;
  localparam int MARGIN_LIMIT = 1 << (S_W - 1);

  // Start the flag low, not random. With rst_n held low from time zero no reset edge
  // arrives, and every register keeps its random initial value until the first clock edge.
  /* verilator lint_off PROCASSINIT */
  logic checks_on_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic [MAX_TONES-1:0] input_valid;
  logic [MAX_TONES-1:0] outlier_valid;
  logic [MAX_TONES-1:0] guard_valid;
  logic [MAX_TONES-1:0] full_valid;
  logic [MAX_TONES-1:0] all_guarded;

  // Start checking the cycle after reset. Using rst_n directly in disable iff
  // makes Verilator report it as both a synchronous and an asynchronous net.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checks_on_q <= 1'b0;
    end else begin
      checks_on_q <= 1'b1;
    end
  end

  always_comb begin
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      input_valid[tone]   = integ_disc_res_s8_i[tone].valid;
      outlier_valid[tone] = disc_result_s12_o[tone].valid && disc_result_s12_o[tone].flags.outlier;
      guard_valid[tone]   = disc_result_s12_o[tone].valid && disc_result_s12_o[tone].flags.guard;
      full_valid[tone]    = disc_result_s12_o[tone].valid && !disc_result_s12_o[tone].flags.early;
      all_guarded[tone]   = int'(cfg_disc_i[tone].guard) + DISC_ROUNDING_ALLOWANCE > MARGIN_LIMIT;
    end
  end

  a_busy :
  assert property (@(posedge clk) disable iff (!checks_on_q) (|input_valid) |=> disc_busy_o);

  // The lanes keep a copy of the calibration one cycle behind, so it may only change while they
  // are idle and no result is arriving
  a_calibration_held :
  assert property (@(posedge clk) disable iff (!checks_on_q) $changed(
      cfg_disc_i
  ) |-> !$past(
      |input_valid
  ) && !$past(
      disc_busy_o
  ));

  a_error_counts :
  assert property (@(posedge clk) disable iff (!checks_on_q) (int'(disc_err_o.outlier) == $countones(
      outlier_valid
  )) && (int'(disc_err_o.guard) == $countones(
      guard_valid
  )));

  a_error_others_zero :
  assert property (@(posedge clk) disable iff (!checks_on_q)
    {disc_err_o.capture_drop, disc_err_o.queue_overflow, disc_err_o.lost_frames, disc_err_o.crc,
     disc_err_o.aborted, disc_err_o.order, disc_err_o.late, disc_err_o.collision,
     disc_err_o.timebase, disc_err_o.gap, disc_err_o.overrange} == '0);

  for (genvar tone = 0; tone < MAX_TONES; tone++) begin : g_tone
    if (tone >= NUM_TONES) begin : g_absent
      a_no_result :
      assert property (@(posedge clk) disable iff (!checks_on_q) !disc_result_s12_o[tone].valid);
    end else begin : g_present
      // Fixed latency, one result per input
      a_result_follows :
      assert property (@(posedge clk) disable iff (!checks_on_q)
        integ_disc_res_s8_i[tone].valid |-> ##LATENCY disc_result_s12_o[tone].valid);

      a_result_has_input :
      assert property (@(posedge clk) disable iff (!checks_on_q) disc_result_s12_o[tone].valid |-> $past(
          integ_disc_res_s8_i[tone].valid, LATENCY
      ));

      a_result_identity :
      assert property (@(posedge clk) disable iff (!checks_on_q)
        disc_result_s12_o[tone].valid |->
          (disc_result_s12_o[tone].shot == $past(
          integ_disc_res_s8_i[tone].shot, LATENCY
      )) && (disc_result_s12_o[tone].index == $past(
          integ_disc_res_s8_i[tone].index, LATENCY
      )) && (disc_result_s12_o[tone].flags.early == $past(
          integ_disc_res_s8_i[tone].early, LATENCY
      )));

      // Early results skip the tests
      a_early_result :
      assert property (@(posedge clk) disable iff (!checks_on_q)
        disc_result_s12_o[tone].valid && disc_result_s12_o[tone].flags.early |->
          (disc_result_s12_o[tone].confidence == 2'd3) && !disc_result_s12_o[tone].flags.guard
          && !disc_result_s12_o[tone].flags.outlier && !disc_result_s12_o[tone].flags.saturated
          && (disc_result_s12_o[tone].state inside {STATE_0, STATE_1}));

      // Rounded IQ never needs the output clip
      a_iq_in_range :
      assert property (@(posedge clk) disable iff (!checks_on_q)
        disc_result_s12_o[tone].valid |->
          (longint'(disc_result_s12_o[tone].iq.re) < IQ_LIMIT)
          && (longint'(disc_result_s12_o[tone].iq.re) > -IQ_LIMIT)
          && (longint'(disc_result_s12_o[tone].iq.im) < IQ_LIMIT)
          && (longint'(disc_result_s12_o[tone].iq.im) > -IQ_LIMIT));

      a_none_is_guarded :
      assert property (@(posedge clk) disable iff (!checks_on_q)
        disc_result_s12_o[tone].valid && (disc_result_s12_o[tone].state == STATE_NONE) |->
          disc_result_s12_o[tone].flags.guard);

      a_guard_confidence :
      assert property (@(posedge clk) disable iff (!checks_on_q)
        full_valid[tone] |->
          (disc_result_s12_o[tone].flags.guard == (disc_result_s12_o[tone].confidence == 2'd0)));

      // No margin reaches a guard level above the largest distance magnitude
      a_guard_past_margins :
      assert property (@(posedge clk) disable iff (!checks_on_q)
        full_valid[tone] && all_guarded[tone] |-> disc_result_s12_o[tone].flags.guard);

      a_own_flags_only :
      assert property (@(posedge clk) disable iff (!checks_on_q)
        disc_result_s12_o[tone].valid |->
          !(disc_result_s12_o[tone].flags.collision || disc_result_s12_o[tone].flags.aborted
            || disc_result_s12_o[tone].flags.lost || disc_result_s12_o[tone].flags.link_crc));
    end
  end

endmodule

bind eqr_discriminator eqr_discriminator_sva u_discriminator_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .cfg_disc_i         (cfg_disc_i),
    .integ_disc_res_s8_i(integ_disc_res_s8_i),
    .disc_result_s12_o  (disc_result_s12_o),
    .disc_busy_o        (disc_busy_o),
    .disc_err_o         (disc_err_o)
);
