// Acquisition front checker

module eqr_acq_front_sva
  import eqr_pkg::*;
#(
    parameter int IQ_PARTS = 2,
    parameter int ENTRY_COPIES = 3
) (
    input logic clk,
    input logic rst_n,

    input logic                        live_s1,
    input logic                        adc_valid_s1,
    input logic                        tb_jump_s1,
    input logic                        acq_tb_jump,
    input err_inc_t                    acq_err,
    input logic                        acq_busy,
    input cs_lanes_t                   lanes_s4,
    input cs_lanes_t   [NUM_TONES-1:0] lanes_copy_s4,
    input prod_load_t  [NUM_TONES-1:0] load_copy_s4,
    input acq_ctrl_t                   ctrl_s4,
    input logic                        null_valid,
    input null_cause_t                 null_cause,
    input logic        [     TS_W-1:0] ts_s1,

    input cfg_front_t                        cfg_front,
    input logic       [LANES-1:0][ADC_W-1:0] adc_i_s1,
    input logic       [LANES-1:0][ADC_W-1:0] adc_q_s1,
    input logic       [LANES-1:0]            adc_ovr_s1,
    input cap_tap_t                          tap_s4,

    input logic            win_valid,
    input logic            win_ready,
    input logic            push,
    input logic            flush,
    input logic            arm_valid_a,
    input logic            arm_valid_b,
    input logic            arm_real_b,
    input logic            arm_collide_b,
    input logic [     2:0] queue_count,
    input logic            head_valid,
    input logic            head_null,
    input logic            head_collision,
    input logic            head_left,
    input logic            head_due,
    input logic [TS_W-1:0] head_first_cycle,
    input logic            open_q,
    input logic            open_last,
    input logic            open_new,
    input logic            open_second,
    input logic            retire,
    input logic            retire_second,
    input logic            second_valid,
    input logic            second_null,
    input logic            second_collision,
    input logic [TS_W-1:0] second_first_cycle,
    input logic [     7:0] jump_history,

    // Enable copies
    input logic                                      live_s2,
    input logic                                      live_s3,
    input logic                                      live_ctrl_s1,
    input logic [       LANES-1:0]                   live_lane_s1,
    input logic [       LANES-1:0]                   adc_valid_lane_s1,
    input logic [       LANES-1:0][    IQ_PARTS-1:0] live_lane_s2,
    input logic [       LANES-1:0]                   live_lane_s3,
    input logic                                      ready_time,
    input logic [ENTRY_COPIES-1:0]                   arm_load_a,
    input logic [  WINQ_DEPTH-1:0][ENTRY_COPIES-1:0] arm_write_b,
    input logic [             1:0]                   queue_tail,
    input logic [             1:0]                   queue_head,
    input logic [ENTRY_COPIES-1:0][  WINQ_DEPTH-1:0] head_select,
    input logic [ENTRY_COPIES-1:0][  WINQ_DEPTH-1:0] second_select
);

  localparam logic [2:0] DEPTH = 3'(unsigned'(WINQ_DEPTH));

  // Start both flags low, not random. With rst_n held low from time zero no reset edge
  // arrives, and every register keeps its random initial value until the first clock edge.
  /* verilator lint_off PROCASSINIT */
  logic       reset_seen_q = 1'b0;
  logic       checking_q = 1'b0;
  /* verilator lint_on PROCASSINIT */

  logic [7:0] pushed_q;
  logic [7:0] left_q;
  logic [2:0] outstanding;
  logic [2:0] armed_since_flush_q;
  logic       adc_valid_s2;
  logic       adc_valid_s3;
  logic       adc_valid_s4;

  // Expected corrected samples at stage 4
  localparam longint CS_PEAK = (longint'(1) << (CS_W - 1)) - 1;
  localparam int CORR_SHIFT = COEF_W - 2 - CS_FRAC;

  longint                            corr_expected_i       [LANES];
  longint                            corr_expected_q       [LANES];
  logic       [LANES-1:0]            corr_expected_clip;
  logic       [LANES-1:0]            corr_sample_match;
  logic                              corr_known_s2;
  logic                              corr_known_s3;
  logic                              corr_known_s4;
  logic       [LANES-1:0][ADC_W-1:0] raw_i_s2;
  logic       [LANES-1:0][ADC_W-1:0] raw_i_s3;
  logic       [LANES-1:0][ADC_W-1:0] raw_i_s4;
  logic       [LANES-1:0][ADC_W-1:0] raw_q_s2;
  logic       [LANES-1:0][ADC_W-1:0] raw_q_s3;
  logic       [LANES-1:0][ADC_W-1:0] raw_q_s4;
  cfg_front_t                        cfg_s2;
  cfg_front_t                        cfg_s3;
  cfg_front_t                        cfg_s4;

  // Expected tap lanes
  logic       [LANES-1:0]            tap_lo_lanes_expected;
  logic       [LANES-1:0]            tap_hi_lanes_expected;

  // Check from the first cycle after reset, because rst_n may only drive asynchronous resets
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking_q <= 1'b0;
    end else begin
      checking_q <= 1'b1;
    end
  end

  // Mark the first reset
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reset_seen_q <= 1'b1;
    end
  end

  // Count windows in and out
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pushed_q <= '0;
      left_q   <= '0;
    end else begin
      pushed_q <= pushed_q + 8'(push);
      left_q   <= left_q + 8'(open_new) + 8'(retire) + 8'(retire_second);
    end
  end

  assign outstanding = queue_count + 3'(arm_valid_a) + 3'(arm_valid_b);

  // Count windows armed after the last flush
  // A window armed in the flush cycle is discarded with the rest, so it is not counted. The count
  // stops at the queue depth, because every window still queued is then newer than the flush.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed_since_flush_q <= '0;
    end else if (flush) begin
      armed_since_flush_q <= '0;
    end else if (push && armed_since_flush_q != DEPTH) begin
      armed_since_flush_q <= armed_since_flush_q + 3'd1;
    end
  end

  // Delay the sample valid to stage 4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      adc_valid_s2 <= 1'b0;
      adc_valid_s3 <= 1'b0;
      adc_valid_s4 <= 1'b0;
    end else begin
      adc_valid_s2 <= adc_valid_s1;
      adc_valid_s3 <= adc_valid_s2;
      adc_valid_s4 <= adc_valid_s3;
    end
  end

  // Correct a raw sample
  function automatic longint corrected(
      input logic [ADC_W-1:0] raw_i, input logic [ADC_W-1:0] raw_q,
      input logic signed [ADC_W-1:0] dc_i, input logic signed [ADC_W-1:0] dc_q,
      input logic signed [COEF_W-1:0] m_i, input logic signed [COEF_W-1:0] m_q);
    longint xi;
    longint xq;
    xi = longint'($signed(raw_i)) - longint'(dc_i);
    xq = longint'($signed(raw_q)) - longint'(dc_q);
    return (longint'(m_i) * xi + longint'(m_q) * xq + (longint'(1) << (CORR_SHIFT - 1))) >>> CORR_SHIFT;
  endfunction

  function automatic longint saturated(input longint value);
    return (value > CS_PEAK) ? CS_PEAK : ((value < -CS_PEAK - 1) ? -CS_PEAK - 1 : value);
  endfunction

  // Delay raw samples and calibration to stage 4
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      corr_known_s2 <= 1'b0;
      corr_known_s3 <= 1'b0;
      corr_known_s4 <= 1'b0;
      raw_i_s2      <= '0;
      raw_i_s3      <= '0;
      raw_i_s4      <= '0;
      raw_q_s2      <= '0;
      raw_q_s3      <= '0;
      raw_q_s4      <= '0;
      cfg_s2        <= '0;
      cfg_s3        <= '0;
      cfg_s4        <= '0;
    end else begin
      corr_known_s2 <= live_s1 && adc_valid_s1;
      corr_known_s3 <= corr_known_s2;
      corr_known_s4 <= corr_known_s3;
      raw_i_s2      <= adc_i_s1;
      raw_i_s3      <= raw_i_s2;
      raw_i_s4      <= raw_i_s3;
      raw_q_s2      <= adc_q_s1;
      raw_q_s3      <= raw_q_s2;
      raw_q_s4      <= raw_q_s3;
      cfg_s2        <= cfg_front;
      cfg_s3        <= cfg_s2;
      cfg_s4        <= cfg_s3;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      corr_expected_i[lane] = corrected(raw_i_s4[lane], raw_q_s4[lane], cfg_s4.dc_i, cfg_s4.dc_q,
                                        cfg_s4.m00, cfg_s4.m01);
      corr_expected_q[lane] = corrected(raw_i_s4[lane], raw_q_s4[lane], cfg_s4.dc_i, cfg_s4.dc_q,
                                        cfg_s4.m10, cfg_s4.m11);
      corr_expected_clip[lane] = saturated(corr_expected_i[lane]) != corr_expected_i[lane] ||
          saturated(corr_expected_q[lane]) != corr_expected_q[lane];
      corr_sample_match[lane] =
          longint'($signed(lanes_s4.sample_i[lane])) == saturated(corr_expected_i[lane]) &&
          longint'($signed(lanes_s4.sample_q[lane])) == saturated(corr_expected_q[lane]);
    end
  end

  // Window handshake and queue depth
  ready_tracks_depth :
  assert property (@(posedge clk) disable iff (!checking_q) win_ready == (outstanding < DEPTH));

  push_needs_ready :
  assert property (@(posedge clk) disable iff (!checking_q) push == (win_valid && win_ready));

  queue_within_depth :
  assert property (@(posedge clk) disable iff (!checking_q) outstanding <= DEPTH);

  every_window_leaves_once :
  assert property (@(posedge clk) disable iff (!checking_q) (pushed_q - left_q) == 8'(outstanding));

  at_most_two_leave :
  assert property (@(posedge clk) disable iff (!checking_q)
    (2'(open_new) + 2'(retire) + 2'(retire_second)) <= 2'd2);

  one_null_event_per_cycle :
  assert property (@(posedge clk) disable iff (!checking_q) !(retire && retire_second));

  second_leaves_behind_collision :
  assert property (@(posedge clk) disable iff (!checking_q)
    (open_new && retire) |-> (open_second && !head_null && head_collision));

  second_retires_behind_opener :
  assert property (@(posedge clk) disable iff (!checking_q)
    retire_second |-> (open_new && !open_second && second_valid && !second_null
      && second_collision && live_s1 && !tb_jump_s1 && second_first_cycle == ts_s1));

  due_second_collision_leaves :
  assert property (@(posedge clk) disable iff (!checking_q)
    (open_new && !open_second && second_valid && !second_null && second_collision
      && second_first_cycle == ts_s1) |-> retire_second);

  collision_leaves_at_first_sample :
  assert property (@(posedge clk) disable iff (!checking_q)
    (head_valid && !head_null && head_collision && retire)
      |-> (live_s1 && !tb_jump_s1 && head_first_cycle <= ts_s1));

  due_collision_leaves :
  assert property (@(posedge clk) disable iff (!checking_q)
    (head_due && head_collision) |-> (retire && !(open_new && !open_second)));

  // A COLLISION window whose trigger a flush discarded is null by the time it reaches the head
  discarded_collision_is_null :
  assert property (@(posedge clk) disable iff (!checking_q)
    (head_valid && !head_null && head_collision && !head_left) |-> outstanding <= armed_since_flush_q);

  null_head_retires :
  assert property (@(posedge clk) disable iff (!checking_q) (head_valid && head_null) |-> retire);

  real_arm_never_collides :
  assert property (@(posedge clk) disable iff (!checking_q) arm_real_b |-> !arm_collide_b);

  // Open windows
  open_after_previous_ends :
  assert property (@(posedge clk) disable iff (!checking_q) open_new |-> (!open_q || open_last));

  no_open_on_jump :
  assert property (@(posedge clk) disable iff (!checking_q) tb_jump_s1 |-> !open_new);

  jump_empties_queue :
  assert property (@(posedge clk) disable iff (!checking_q) tb_jump_s1 ##1 head_valid |-> head_null);

  lookahead_history_tracks_jumps :
  assert property (@(posedge clk) disable iff (!checking_q) live_s1 |=> jump_history == {$past(
      jump_history[6:0]
  ), $past(
      tb_jump_s1
  )});

  // Lane control at stage 4
  masks_disjoint :
  assert property (@(posedge clk) disable iff (!checking_q) (ctrl_s4.lo_mask & ctrl_s4.hi_mask) == '0);

  lo_mask_shape :
  assert property (@(posedge clk) disable iff (!checking_q)
    ctrl_s4.lo_mask inside {4'b0000, 4'b0001, 4'b0011, 4'b0111, 4'b1111});

  hi_mask_shape :
  assert property (@(posedge clk) disable iff (!checking_q)
    ctrl_s4.hi_mask inside {4'b0000, 4'b1000, 4'b1100, 4'b1110});

  meta_with_lo_lanes :
  assert property (@(posedge clk) disable iff (!checking_q)
    ctrl_s4.meta.valid == (ctrl_s4.lo_mask != '0));

  first_is_index_zero :
  assert property (@(posedge clk) disable iff (!checking_q)
    (ctrl_s4.meta.valid && ctrl_s4.meta.first) |-> (ctrl_s4.meta.index == '0));

  window_cycles_in_order :
  assert property (@(posedge clk) disable iff (!checking_q)
    (ctrl_s4.meta.valid && !ctrl_s4.meta.last) |=>
      (ctrl_s4.meta.valid && !ctrl_s4.meta.first
        && ctrl_s4.meta.index == $past(
      ctrl_s4.meta.index
  ) + 1'b1 && ctrl_s4.meta.tag == $past(
      ctrl_s4.meta.tag
  )));

  empty_mask_no_flags :
  assert property (@(posedge clk) disable iff (!checking_q)
    ((ctrl_s4.lo_mask == '0) |-> (ctrl_s4.lo_flags == '0))
    and ((ctrl_s4.hi_mask == '0) |-> (ctrl_s4.hi_flags == '0)));

  // Copies for the mixers
  localparam int LOAD_BITS = $bits(prod_load_t);

  logic lanes_active_s4;

  assign lanes_active_s4 = (ctrl_s4.lo_mask != '0) || (ctrl_s4.hi_mask != '0);

  // Enable copies
  stage_enable_copies :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) live_ctrl_s1 == live_s1
      && live_lane_s1 == {LANES{live_s1}} && live_lane_s2 == {(LANES * IQ_PARTS) {live_s2}}
      && live_lane_s3 == {LANES{live_s3}});

  sample_valid_copies :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) adc_valid_lane_s1 == {LANES{adc_valid_s1}});

  arm_copies :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
    ready_time == win_ready && arm_load_a == {ENTRY_COPIES{arm_valid_a}});

  for (genvar slot = 0; slot < WINQ_DEPTH; slot++) begin : gen_write_copy
    tail_write_copies :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) arm_write_b[slot]
        == {ENTRY_COPIES{arm_valid_b && queue_tail == 2'(slot)}});
  end

  for (genvar copy = 0; copy < ENTRY_COPIES; copy++) begin : gen_select_copy
    head_select_copies :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q)
      head_select[copy] == WINQ_DEPTH'(1) << queue_head
        && second_select[copy] == WINQ_DEPTH'(1) << 2'(queue_head + 2'd1));
  end

  for (genvar tone = 1; tone < NUM_TONES; tone++) begin : gen_lanes_copy
    lanes_copy_match :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) lanes_copy_s4[tone] == lanes_s4);
  end

  for (genvar tone = 0; tone < NUM_TONES; tone++) begin : gen_load_copy
    load_copy_match :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) load_copy_s4[tone] == {LOAD_BITS{lanes_active_s4}});
  end

  // I' + Q' of every lane, sign-extended, for the three-product mix
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_pair
    pair_is_sum :
    assert property (@(posedge clk) disable iff (!rst_n || !reset_seen_q) $signed(
        lanes_s4.sample_pair[lane]
    ) == CS_PAIR_W'($signed(
        lanes_s4.sample_i[lane]
    )) + CS_PAIR_W'($signed(
        lanes_s4.sample_q[lane]
    )));
  end

  missing_samples_zero :
  assert property (@(posedge clk) disable iff (!checking_q) !adc_valid_s4 |-> (lanes_s4 == '0));

  // IQ correction
  for (genvar lane = 0; lane < LANES; lane++) begin : gen_corr_lane
    corrected_sample :
    assert property (@(posedge clk) disable iff (!checking_q) corr_known_s4 |-> corr_sample_match[lane]);

    clip_marks_overrange :
    assert property (@(posedge clk) disable iff (!checking_q)
      (corr_known_s4 && corr_expected_clip[lane])
        |-> (!ctrl_s4.lo_mask[lane] || ctrl_s4.lo_flags.overrange)
        && (!ctrl_s4.hi_mask[lane] || ctrl_s4.hi_flags.overrange));
  end

  // Capture tap follows the lane control
  assign tap_lo_lanes_expected = (tap_s4.lo.column == 2'd0) ? '1
      : ((LANES'(1'b1) << tap_s4.lo.column) - LANES'(1'b1));
  assign tap_hi_lanes_expected = ~((LANES'(1'b1) << tap_s4.hi.column) - LANES'(1'b1));

  tap_lo_matches_meta :
  assert property (@(posedge clk) disable iff (!checking_q)
    (tap_s4.lo.valid == ctrl_s4.meta.valid)
    and (tap_s4.lo.valid |-> tap_s4.lo.row == ctrl_s4.meta.index
      && tap_s4.lo.shot == ctrl_s4.meta.tag.shot && tap_s4.lo.capture == ctrl_s4.meta.tag.capture
      && tap_s4.lo.last == ctrl_s4.meta.last));

  tap_lo_lanes :
  assert property (@(posedge clk) disable iff (!checking_q)
    tap_s4.lo.valid |-> ctrl_s4.lo_mask == tap_lo_lanes_expected);

  tap_hi_lanes :
  assert property (@(posedge clk) disable iff (!checking_q)
    (tap_s4.hi.valid == (ctrl_s4.hi_mask != '0))
    and (tap_s4.hi.valid |-> tap_s4.hi.column != 2'd0
      && ctrl_s4.hi_mask == tap_hi_lanes_expected && !tap_s4.hi.last));

  tap_first_row_zero :
  assert property (@(posedge clk) disable iff (!checking_q)
    ((tap_s4.lo.valid && tap_s4.lo.first) |-> tap_s4.lo.row == '0 && tap_s4.lo.column == 2'd0)
    and ((tap_s4.hi.valid && tap_s4.hi.first) |-> tap_s4.hi.row == '0));

  tap_hi_continues_lo :
  assert property (@(posedge clk) disable iff (!checking_q)
    (tap_s4.hi.valid && !tap_s4.hi.first) |-> tap_s4.lo.valid && !tap_s4.lo.last
      && tap_s4.hi.row == tap_s4.lo.row + 1'b1 && tap_s4.hi.shot == tap_s4.lo.shot
      && tap_s4.hi.column == tap_s4.lo.column);

  tap_hi_row_completes_next :
  assert property (@(posedge clk) disable iff (!checking_q)
    tap_s4.hi.valid |=> tap_s4.lo.valid && !tap_s4.lo.first && tap_s4.lo.row == $past(
      tap_s4.hi.row
  ) && tap_s4.lo.shot == $past(
      tap_s4.hi.shot
  ) && tap_s4.lo.column == $past(
      tap_s4.hi.column
  ));

  for (genvar lane = 0; lane < LANES; lane++) begin : gen_tap_lane
    tap_missing_zero :
    assert property (@(posedge clk) disable iff (!checking_q)
      (tap_s4.sample[lane].missing == !adc_valid_s4)
      and (tap_s4.sample[lane].missing |-> tap_s4.sample[lane].i == '0
        && tap_s4.sample[lane].q == '0 && !tap_s4.sample[lane].overrange));

    tap_raw_samples :
    assert property (@(posedge clk) disable iff (!checking_q) ($past(
        live_s1, 3
    ) && $past(
        adc_valid_s1, 3
    )) |-> tap_s4.sample[lane].i == $past(
        adc_i_s1[lane], 3
    ) && tap_s4.sample[lane].q == $past(
        adc_q_s1[lane], 3
    ) && tap_s4.sample[lane].overrange == $past(
        adc_ovr_s1[lane], 3
    ));
  end

  // Null windows, jumps and counters
  null_has_one_cause :
  assert property (@(posedge clk) disable iff (!checking_q) null_valid |-> $onehot(null_cause));

  jump_counted :
  assert property (@(posedge clk) disable iff (!checking_q) acq_err.timebase == ERR_INC_W'(acq_tb_jump));

  collision_counted :
  assert property (@(posedge clk) disable iff (!checking_q)
    acq_err.collision == ERR_INC_W'(null_valid && null_cause.collision));

  window_flags_counted_at_end :
  assert property (@(posedge clk) disable iff (!checking_q)
    (acq_err.overrange != '0 || acq_err.gap != '0)
      |-> (acq_err.overrange <= 1 && acq_err.gap <= 1 && ctrl_s4.meta.valid && ctrl_s4.meta.last));

  other_counters_zero :
  assert property (@(posedge clk) disable iff (!checking_q)
    acq_err.guard == '0 && acq_err.outlier == '0 && acq_err.capture_drop == '0
    && acq_err.queue_overflow == '0 && acq_err.lost_frames == '0 && acq_err.crc == '0
    && acq_err.aborted == '0 && acq_err.order == '0 && acq_err.late == '0);

  busy_while_queued :
  assert property (@(posedge clk) disable iff (!checking_q)
    (outstanding != '0 || open_q || ctrl_s4.lo_mask != '0 || ctrl_s4.hi_mask != '0)
      |-> acq_busy);

  timestamp_steps :
  assert property (@(posedge clk) disable iff (!checking_q) (live_s1 && $past(
      live_s1
  ) && !tb_jump_s1) |-> ts_s1 == $past(
      ts_s1
  ) + 1'b1);

endmodule

bind eqr_acq_front eqr_acq_front_sva u_acq_front_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .live_s1           (live_s1),
    .adc_valid_s1      (adc_valid_s1),
    .cfg_front         (cfg_front_i),
    .adc_i_s1          (adc_i_s1),
    .adc_q_s1          (adc_q_s1),
    .adc_ovr_s1        (adc_ovr_s1),
    .tap_s4            (tap_s4),
    .tb_jump_s1        (tb_jump_s1),
    .acq_tb_jump       (acq_tb_jump_o),
    .acq_err           (acq_err_o),
    .acq_busy          (acq_busy_o),
    .lanes_s4          (acq_demod_lanes_s4_o[0]),
    .lanes_copy_s4     (acq_demod_lanes_s4_o),
    .load_copy_s4      (acq_demod_load_s4_o),
    .ctrl_s4           (ctrl_s4),
    .null_valid        (acq_null_o.valid),
    .null_cause        (acq_null_o.cause),
    .ts_s1             (ts_s1),
    .win_valid         (seq_acq_win_valid_i),
    .win_ready         (acq_seq_win_ready_o),
    .push              (u_window.push),
    .flush             (seq_acq_flush_i),
    .arm_valid_a       (u_window.arm_valid_a),
    .arm_valid_b       (u_window.arm_valid_b),
    .arm_real_b        (u_window.arm_real_b),
    .arm_collide_b     (u_window.arm_collide_b),
    .queue_count       (u_window.queue_count_q),
    .head_valid        (u_window.head_valid),
    .head_null         (u_window.head.is_null),
    .head_collision    (u_window.head.cause.collision),
    .head_left         (u_window.head.left),
    .head_due          (u_window.head_due),
    .head_first_cycle  (u_window.head.first_cycle),
    .open_q            (u_window.open_q),
    .open_last         (u_window.open_last),
    .open_new          (u_window.open_new),
    .open_second       (u_window.open_second),
    .retire            (u_window.retire),
    .retire_second     (u_window.retire_second),
    .second_valid      (u_window.queue_count_q > 3'd1),
    .second_null       (u_window.second.is_null),
    .second_collision  (u_window.second.cause.collision),
    .second_first_cycle(u_window.second.first_cycle),
    .jump_history      (u_window.jump_history_q),
    .live_s2           (live_s2),
    .live_s3           (live_s3),
    .live_ctrl_s1      (live_ctrl_s1),
    .live_lane_s1      (live_lane_s1),
    .adc_valid_lane_s1 (adc_valid_lane_s1),
    .live_lane_s2      (live_lane_s2),
    .live_lane_s3      (live_lane_s3),
    .ready_time        (u_window.ready_time_q),
    .arm_load_a        (u_window.arm_load_a),
    .arm_write_b       (u_window.arm_write_b),
    .queue_tail        (u_window.queue_tail),
    .queue_head        (u_window.queue_head_q),
    .head_select       (u_window.head_select_q),
    .second_select     (u_window.second_select_q)
);
