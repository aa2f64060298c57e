// Acquisition front netlist testbench

`timescale 1ns / 1ps

module eqr_acq_front_netlist_tb;
  import eqr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int KNOWN_CYCLES = 40;
  localparam int RUN_CYCLES = 330;
  localparam int WINDOWS = 7;
  localparam logic [MAX_TONES-1:0] TONE_MASK = MAX_TONES'((1 << NUM_TONES) - 1);
  localparam logic [TS_W-1:0] START_TS = 48'h0000_0123_4000;

  // Jump of the timebase and the flush of the directed test
  localparam int JUMP_CYCLE = 210;
  localparam logic [TS_W-1:0] JUMP_STEP = 48'd5000;
  localparam int FLUSH_CYCLE = 240;

  // Corrected lanes saturate to 17 bits
  localparam longint LANE_MAX = (64'sd1 <<< (CS_W - 1)) - 1;
  localparam longint LANE_MIN = -(64'sd1 <<< (CS_W - 1));

  // Window fates
  typedef enum int {
    FATE_OPEN,
    FATE_COLLISION,
    FATE_TIMEBASE,
    FATE_ABORTED
  } fate_e;

  logic                                   clk;
  logic                                   rst_n;
  logic                                   adc_valid;
  logic        [    LANES-1:0][ADC_W-1:0] adc_i;
  logic        [    LANES-1:0][ADC_W-1:0] adc_q;
  logic        [    LANES-1:0]            adc_ovr;
  logic        [     TS_W-1:0]            ts;
  logic                                   ts_sync;
  cfg_front_t                             cfg;
  win_desc_t                              window;
  logic                                   window_valid;
  logic                                   window_ready;
  logic                                   trig_left_valid;
  logic        [   SHOT_W-1:0]            trig_left_shot;
  logic                                   flush;
  logic        [     TS_W-1:0]            ts_s1;
  cs_lanes_t   [NUM_TONES-1:0]            lanes;
  prod_load_t  [NUM_TONES-1:0]            load;
  acq_ctrl_t                              ctrl;
  cap_tap_t                               tap;
  null_evt_t                              null_event;
  logic                                   tb_jump;
  logic                                   busy;
  err_inc_t                               errors;

  int                                     failures;
  int                                     checks;
  int                                     stimulus_failures;
  int                                     stimulus_checks;
  int unsigned                            random_state;

  // Port cycles as driven
  logic        [     TS_W-1:0]            ts_history        [RUN_CYCLES];
  logic                                   valid_history     [RUN_CYCLES];
  logic        [    LANES-1:0][ADC_W-1:0] i_history         [RUN_CYCLES];
  logic        [    LANES-1:0][ADC_W-1:0] q_history         [RUN_CYCLES];
  logic        [    LANES-1:0]            ovr_history       [RUN_CYCLES];

  // Windows of the directed test
  longint                                 window_time       [   WINDOWS];
  int                                     window_offset     [   WINDOWS];
  int                                     window_length     [   WINDOWS];
  win_tag_t                               window_tag        [   WINDOWS];
  int                                     window_arm        [   WINDOWS];
  fate_e                                  window_fate       [   WINDOWS];
  longint                                 window_first      [   WINDOWS];
  int                                     window_seen       [   WINDOWS];
  int                                     collision_count;
  int                                     clipped_count;

  eqr_acq_front u_front (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .adc_valid_i              (adc_valid),
      .adc_i_i                  (adc_i),
      .adc_q_i                  (adc_q),
      .adc_ovr_i                (adc_ovr),
      .ts_i                     (ts),
      .ts_sync_i                (ts_sync),
      .cfg_front_i              (cfg),
      .seq_acq_win_i            (window),
      .seq_acq_win_valid_i      (window_valid),
      .acq_seq_win_ready_o      (window_ready),
      .seq_acq_trig_left_valid_i(trig_left_valid),
      .seq_acq_trig_left_shot_i (trig_left_shot),
      .seq_acq_flush_i          (flush),
      .acq_demod_ts_s1_o        (ts_s1),
      .acq_demod_lanes_s4_o     (lanes),
      .acq_demod_load_s4_o      (load),
      .acq_demod_ctrl_s4_o      (ctrl),
      .acq_stream_tap_s4_o      (tap),
      .acq_null_o               (null_event),
      .acq_tb_jump_o            (tb_jump),
      .acq_busy_o               (busy),
      .acq_err_o                (errors)
  );

  initial begin
    clk = 1'b0;
    forever #6.25 clk = !clk;
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("netlist: eqr_acq_front FAIL at %0t: %s", $time, what);
    end
  endtask

  // Count a check of the stimulus apart from the design checks
  task automatic check_stimulus(input bit condition, input string what);
    stimulus_checks++;
    if (!condition) begin
      stimulus_failures++;
      $display("netlist: eqr_acq_front STIMULUS FAIL at %0t: %s", $time, what);
    end
  endtask

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic logic [ADC_W-1:0] moderate_sample();
    return ADC_W'(int'(next_random() % 3001) - 1500);
  endfunction

  function automatic logic [ADC_W-1:0] extreme_sample();
    return next_random() % 2 ? 12'h7FF : 12'h800;
  endfunction

  // Corrected sample, with the clip that counts as overrange
  task automatic correct(input logic [ADC_W-1:0] i_raw, input logic [ADC_W-1:0] q_raw,
                         output longint i_corrected, output longint q_corrected,
                         output bit clipped);
    longint xi;
    longint xq;
    longint i_sum;
    longint q_sum;
    xi = longint'($signed(i_raw)) - longint'($signed(cfg.dc_i));
    xq = longint'($signed(q_raw)) - longint'($signed(cfg.dc_q));
    i_sum = longint'($signed(cfg.m00)) * xi + longint'($signed(cfg.m01)) * xq;
    q_sum = longint'($signed(cfg.m10)) * xi + longint'($signed(cfg.m11)) * xq;
    i_corrected = (i_sum + 512) >>> 10;
    q_corrected = (q_sum + 512) >>> 10;
    clipped = 1'b0;
    if (i_corrected > LANE_MAX || i_corrected < LANE_MIN) clipped = 1'b1;
    if (q_corrected > LANE_MAX || q_corrected < LANE_MIN) clipped = 1'b1;
    i_corrected = (i_corrected > LANE_MAX) ? LANE_MAX : (i_corrected < LANE_MIN) ? LANE_MIN :
        i_corrected;
    q_corrected = (q_corrected > LANE_MAX) ? LANE_MAX : (q_corrected < LANE_MIN) ? LANE_MIN :
        q_corrected;
  endtask

  // First sample n0 = 4 (T + D) + o + d
  function automatic longint first_sample(input int index);
    return 4 * (window_time[index] + longint'(cfg.delay_cycles)) + window_offset[index] +
        longint'(cfg.delay_samples);
  endfunction

  function automatic longint last_sample(input int index);
    return window_first[index] + 4 * window_length[index] - 1;
  endfunction

  // Window that owns sample n, or -1
  function automatic int owner(input longint sample);
    for (int index = 0; index < WINDOWS; index++) begin
      if (window_fate[index] == FATE_OPEN && sample >= window_first[index] && sample <= last_sample(
              index
          )) begin
        return index;
      end
    end
    return -1;
  endfunction

  // Cycle index of a timestamp on the continuous timebase before the jump or after it
  function automatic int cycle_of(input longint stamp);
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      if (longint'(ts_history[cycle]) == stamp) return cycle;
    end
    return -1;
  endfunction

  // Fields of a planned window's tag
  function automatic logic [SHOT_W-1:0] shot_of(input int index);
    win_tag_t tag;
    tag = window_tag[index];
    return tag.shot;
  endfunction

  function automatic logic capture_of(input int index);
    win_tag_t tag;
    tag = window_tag[index];
    return tag.capture;
  endfunction

  task automatic plan_window(input int index, input int arm, input longint readout,
                             input int offset, input int length, input bit capture,
                             input fate_e fate);
    win_tag_t tag;
    window_time[index] = readout;
    window_offset[index] = offset;
    window_length[index] = length;
    tag.shot = SHOT_W'(16'h0A01 + index);
    tag.tones = TONE_MASK;
    tag.capture = capture;
    window_tag[index] = tag;
    window_arm[index] = arm;
    window_fate[index] = fate;
    window_first[index] = first_sample(index);
    window_seen[index] = 0;
  endtask

  // Check every control output for unknown bits
  task automatic check_known(input string when);
    check(!$isunknown(window_ready), {"acq_seq_win_ready_o unknown ", when});
    check(!$isunknown(ctrl.meta.valid), {"acq_demod_ctrl_s4_o valid unknown ", when});
    check(!$isunknown({ctrl.lo_mask, ctrl.hi_mask}), {"acq_demod_ctrl_s4_o masks unknown ", when});
    check(!$isunknown({ctrl.lo_flags, ctrl.hi_flags}), {"acq_demod_ctrl_s4_o flags unknown ", when
          });
    check(!$isunknown(load), {"acq_demod_load_s4_o unknown ", when});
    check(!$isunknown({tap.lo.valid, tap.hi.valid}), {"acq_stream_tap_s4_o valid unknown ", when});
    check(!$isunknown(null_event.valid), {"acq_null_o valid unknown ", when});
    check(!$isunknown(tb_jump), {"acq_tb_jump_o unknown ", when});
    check(!$isunknown(busy), {"acq_busy_o unknown ", when});
    check(!$isunknown(errors), {"acq_err_o unknown ", when});
  endtask

  // Stage-4 lanes, masks, flags and tap of port cycle c
  task automatic check_stage4(input int cycle);
    longint                        stamp;
    logic        [      LANES-1:0] lo_expected;
    logic        [      LANES-1:0] hi_expected;
    logic        [      LANES-1:0] observed;
    int                            lane_owner        [LANES];
    int                            lane_index        [LANES];
    bit                            lane_flag         [LANES];
    bit                            completes;
    int                            complete_owner;
    int                            complete_index;
    sflags_t                       lo_flags_expected;
    sflags_t                       hi_flags_expected;
    longint                        i_corrected;
    longint                        q_corrected;
    bit                            clipped;
    bit                            missing;
    string                         where;
    logic        [$bits(load)-1:0] load_bits;
    raw_sample_t [      LANES-1:0] tap_samples;

    stamp = longint'(ts_history[cycle]);
    missing = !valid_history[cycle];
    where = $sformatf("of port cycle %0d", cycle);
    lo_expected = '0;
    hi_expected = '0;
    completes = 1'b0;
    complete_owner = -1;
    complete_index = 0;
    lo_flags_expected = '0;
    hi_flags_expected = '0;

    // Owner, window cycle and group of every lane
    for (int lane = 0; lane < LANES; lane++) begin
      longint sample;
      sample = 4 * stamp + lane;
      lane_owner[lane] = owner(sample);
      lane_index[lane] = 0;
      lane_flag[lane] = 1'b0;
      if (lane_owner[lane] >= 0) begin
        longint window_cycle_last;
        lane_index[lane]  = int'((sample - window_first[lane_owner[lane]]) / 4);
        window_cycle_last = window_first[lane_owner[lane]] + 4 * lane_index[lane] + 3;
        correct(i_history[cycle][lane], q_history[cycle][lane], i_corrected, q_corrected, clipped);
        lane_flag[lane] = !missing && (ovr_history[cycle][lane] || clipped);
        clipped_count += int'(!missing && clipped);
        if (window_cycle_last / 4 == stamp) begin
          lo_expected[lane] = 1'b1;
          completes = 1'b1;
          complete_owner = lane_owner[lane];
          complete_index = lane_index[lane];
          lo_flags_expected.gap = missing;
          lo_flags_expected.overrange |= lane_flag[lane];
        end else begin
          hi_expected[lane] = 1'b1;
          hi_flags_expected.gap = missing;
          hi_flags_expected.overrange |= lane_flag[lane];
        end
      end
    end

    // Lane masks, where a missing lane may also be left out
    if (missing) begin
      check((ctrl.lo_mask & ~lo_expected) == '0 && (ctrl.hi_mask & ~hi_expected) == '0, $sformatf(
            "lane masks lo %b hi %b outside lo %b hi %b %s",
            ctrl.lo_mask,
            ctrl.hi_mask,
            lo_expected,
            hi_expected,
            where
            ));
    end else begin
      check(ctrl.lo_mask === lo_expected && ctrl.hi_mask === hi_expected, $sformatf(
            "lane masks lo %b hi %b, expected lo %b hi %b %s",
            ctrl.lo_mask,
            ctrl.hi_mask,
            lo_expected,
            hi_expected,
            where
            ));
    end

    // Sample flags of each group that holds a lane
    if (lo_expected != '0) begin
      check(ctrl.lo_flags === lo_flags_expected, $sformatf(
            "lo flags %b, expected %b %s", ctrl.lo_flags, lo_flags_expected, where));
    end
    if (hi_expected != '0) begin
      check(ctrl.hi_flags === hi_flags_expected, $sformatf(
            "hi flags %b, expected %b %s", ctrl.hi_flags, hi_flags_expected, where));
    end

    // Window cycle completed in this ADC cycle
    check(ctrl.meta.valid === completes, $sformatf(
          "window cycle valid %b, expected %b %s", ctrl.meta.valid, completes, where));
    if (completes && ctrl.meta.valid === 1'b1) begin
      check(
          ctrl.meta.index === KIDX_W'(complete_index) &&
                ctrl.meta.first === (complete_index == 0) &&
                ctrl.meta.last === (complete_index == window_length[complete_owner] - 1),
          $sformatf(
          "window cycle index %0d first %b last %b, expected %0d of %0d %s",
          ctrl.meta.index,
          ctrl.meta.first,
          ctrl.meta.last,
          complete_index,
          window_length[complete_owner],
          where
          ));
      check(ctrl.meta.tag === window_tag[complete_owner], $sformatf(
            "window cycle tag %h, expected %h %s", ctrl.meta.tag, window_tag[complete_owner], where
            ));
    end

    // Corrected lanes of every tone copy, and the product loads of the lanes in use
    observed  = ctrl.lo_mask | ctrl.hi_mask;
    load_bits = load;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_owner[lane] < 0) continue;
      correct(i_history[cycle][lane], q_history[cycle][lane], i_corrected, q_corrected, clipped);
      if (missing) begin
        i_corrected = 0;
        q_corrected = 0;
      end
      for (int tone = 0; tone < NUM_TONES; tone++) begin
        cs_lanes_t                            tone_lanes;
        logic      [LANES-1:0][     CS_W-1:0] sample_i;
        logic      [LANES-1:0][     CS_W-1:0] sample_q;
        logic      [LANES-1:0][CS_PAIR_W-1:0] sample_pair;
        if (missing && observed[lane] !== 1'b1) continue;
        tone_lanes = lanes[tone];
        sample_i = tone_lanes.sample_i;
        sample_q = tone_lanes.sample_q;
        sample_pair = tone_lanes.sample_pair;
        check(
            sample_i[lane] === CS_W'(i_corrected) && sample_q[lane] === CS_W'(q_corrected) &&
                  sample_pair[lane] === CS_PAIR_W'(i_corrected + q_corrected),
            $sformatf(
            "tone %0d lane %0d is I %h Q %h sum %h, expected %h %h %h %s",
            tone,
            lane,
            sample_i[lane],
            sample_q[lane],
            sample_pair[lane],
            CS_W'(i_corrected),
            CS_W'(q_corrected),
            CS_PAIR_W'(i_corrected + q_corrected),
            where
            ));
      end
    end
    for (int tone = 0; tone < NUM_TONES; tone++) begin
      for (int group = 0; group < PROD_LOAD_GROUPS; group++) begin
        if (observed[group*PROD_LOAD_LANES+:PROD_LOAD_LANES] == '0) continue;
        for (int product = 0; product < MIX_PRODUCTS; product++) begin
          check(load_bits[(tone*MIX_PRODUCTS+product)*PROD_LOAD_GROUPS+group] === 1'b1, $sformatf(
                "tone %0d product %0d of lanes %0d and %0d not loaded %s",
                tone,
                product,
                group * PROD_LOAD_LANES,
                group * PROD_LOAD_LANES + 1,
                where
                ));
        end
      end
    end

    // Raw samples and owners of the lanes that a capture window holds
    for (int lane = 0; lane < LANES; lane++) begin
      raw_sample_t raw;
      bit          described;
      if (lane_owner[lane] < 0 || !capture_of(lane_owner[lane])) continue;
      tap_samples = tap.sample;
      raw = tap_samples[lane];
      if (missing) begin
        check(raw.missing === 1'b1, $sformatf("capture lane %0d not missing %s", lane, where));
      end else begin
        check(
            raw.missing === 1'b0 && raw.i === i_history[cycle][lane] &&
                  raw.q === q_history[cycle][lane] && raw.overrange === ovr_history[cycle][lane],
            $sformatf(
            "capture lane %0d is %h, expected I %h Q %h overrange %b %s",
            lane,
            raw,
            i_history[cycle][lane],
            q_history[cycle][lane],
            ovr_history[cycle][lane],
            where
            ));
      end
      described = 1'b0;
      for (int side = 0; side < 2; side++) begin
        cap_group_t group;
        group = side ? tap.hi : tap.lo;
        if (group.valid === 1'b1 && group.shot === shot_of(
                lane_owner[lane]
            ) && group.row === KIDX_W'(lane_index[lane]) &&
                group.column === 2'(window_first[lane_owner[lane]]) && group.capture === 1'b1) begin
          described = 1'b1;
        end
      end
      check(described, $sformatf(
            "no capture group gives lane %0d as row %0d of shot %h %s",
            lane,
            lane_index[lane],
            shot_of(
                lane_owner[lane]
            ),
            where
            ));
    end
  endtask

  // Window counts of overrange and gap, 4 cycles after the window's last sample
  task automatic expected_counts(input int cycle, output int overrange, output int gap);
    overrange = 0;
    gap = 0;
    for (int index = 0; index < WINDOWS; index++) begin
      int last_cycle;
      bit window_overrange;
      bit window_gap;
      if (window_fate[index] != FATE_OPEN) continue;
      last_cycle = cycle_of(last_sample(index) / 4);
      if (last_cycle < 0 || last_cycle + STAGE_CORR != cycle) continue;
      window_overrange = 1'b0;
      window_gap = 1'b0;
      for (int port = cycle_of(window_first[index] / 4); port <= last_cycle; port++) begin
        for (int lane = 0; lane < LANES; lane++) begin
          longint sample;
          longint i_corrected;
          longint q_corrected;
          bit     clipped;
          sample = 4 * longint'(ts_history[port]) + lane;
          if (sample < window_first[index] || sample > last_sample(index)) continue;
          correct(i_history[port][lane], q_history[port][lane], i_corrected, q_corrected, clipped);
          if (!valid_history[port]) window_gap = 1'b1;
          else if (ovr_history[port][lane] || clipped) window_overrange = 1'b1;
        end
      end
      overrange += int'(window_overrange);
      gap += int'(window_gap);
    end
  endtask

  // Null window events, each within its cycles and only once
  task automatic check_null(input int cycle);
    bit matched;
    if (null_event.valid !== 1'b1) return;
    matched = 1'b0;
    for (int index = 0; index < WINDOWS; index++) begin
      int          earliest;
      int          latest;
      null_cause_t cause;
      cause = '0;
      case (window_fate[index])
        FATE_COLLISION: begin
          earliest = cycle_of(window_first[index] / 4) + 1;
          latest = earliest + 1;
          cause.collision = 1'b1;
        end
        FATE_TIMEBASE: begin
          earliest = JUMP_CYCLE + 1;
          latest = JUMP_CYCLE + 4;
          cause.timebase = 1'b1;
        end
        FATE_ABORTED: begin
          earliest = FLUSH_CYCLE + 1;
          latest = FLUSH_CYCLE + 3;
          cause.aborted = 1'b1;
        end
        default: continue;
      endcase
      if (null_event.tag !== window_tag[index]) continue;
      matched = 1'b1;
      window_seen[index]++;
      check(null_event.cause === cause, $sformatf(
            "null window of shot %h has cause %b, expected %b",
            shot_of(
                index
            ),
            null_event.cause,
            cause
            ));
      check(cycle >= earliest && cycle <= latest, $sformatf(
            "null window of shot %h in cycle %0d, expected %0d to %0d",
            shot_of(
                index
            ),
            cycle,
            earliest,
            latest
            ));
    end
    check(matched, $sformatf(
          "unexpected null window of shot %h in cycle %0d", null_event.tag.shot, cycle));
  endtask

  // Outputs of one cycle, read before its inputs are driven
  task automatic check_cycle(input int cycle);
    int       overrange;
    int       gap;
    bit       window_busy;
    string    where;
    err_inc_t others;

    where = $sformatf("in cycle %0d", cycle);
    check_known(where);

    // The timestamp input is ignored in the two release cycles
    if (cycle >= 3) begin
      check(ts_s1 === ts_history[cycle-1], $sformatf(
            "acq_demod_ts_s1_o %h, expected %h %s", ts_s1, ts_history[cycle-1], where));
    end
    if (cycle >= STAGE_CORR) check_stage4(cycle - STAGE_CORR);

    // Error increments and the jump notice
    expected_counts(cycle, overrange, gap);
    check(int'(errors.overrange) == overrange && int'(errors.gap) == gap, $sformatf(
          "overrange %0d gap %0d counted, expected %0d %0d %s",
          errors.overrange,
          errors.gap,
          overrange,
          gap,
          where
          ));
    check(int'(errors.timebase) == int'(cycle == JUMP_CYCLE + 2), $sformatf(
          "timebase %0d counted %s", errors.timebase, where));
    check(tb_jump === (cycle == JUMP_CYCLE + 2), $sformatf("acq_tb_jump_o %b %s", tb_jump, where));
    collision_count += int'(errors.collision);
    others = errors;
    others.overrange = '0;
    others.gap = '0;
    others.timebase = '0;
    others.collision = '0;
    check(others === '0, $sformatf("acq_err_o %h counts another unit's event %s", errors, where));

    check_null(cycle);

    // Busy from a window's arm to its last sample, idle before the first and after the last
    window_busy = 1'b0;
    for (int index = 0; index < WINDOWS; index++) begin
      int last_cycle;
      if (window_fate[index] != FATE_OPEN) continue;
      last_cycle = cycle_of(last_sample(index) / 4);
      if (cycle >= window_arm[index] + 3 && (last_cycle < 0 || cycle <= last_cycle)) begin
        window_busy = 1'b1;
      end
    end
    if (window_busy) check(busy === 1'b1, {"acq_busy_o low with a window armed ", where});
    if (cycle < window_arm[0] || cycle >= RUN_CYCLES - 20) begin
      check(busy === 1'b0, {"acq_busy_o high with no window ", where});
    end
  endtask

  // Inputs of one cycle
  task automatic drive_cycle(input int cycle);
    // Timestamp, with one sync that continues the count and one that jumps
    if (cycle == JUMP_CYCLE) ts = ts + JUMP_STEP;
    else if (cycle > 0) ts = ts + 1'b1;
    ts_sync   = cycle == 20 || cycle == JUMP_CYCLE;

    // Moderate samples, extreme ones in every fifth cycle of the first window
    adc_valid = 1'b1;
    adc_ovr   = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      adc_i[lane] = moderate_sample();
      adc_q[lane] = moderate_sample();
      if (cycle >= 64 && cycle < 104 && cycle % 5 == 2 && next_random() % 2 == 0) begin
        if (next_random() % 2) adc_i[lane] = extreme_sample();
        else adc_q[lane] = extreme_sample();
      end
    end

    // Overrange bits and gaps in and around the windows
    if (cycle < window_arm[0]) adc_ovr = LANES'(next_random());
    if (cycle == 10 || cycle == 11) adc_valid = 1'b0;
    if (cycle == 64) adc_ovr[0] = 1'b1;
    if (cycle == 80) begin
      adc_valid = 1'b0;
      adc_ovr   = '1;
    end
    if (cycle == 90) adc_ovr[1] = 1'b1;
    if (cycle == 104) adc_ovr[2:1] = 2'b11;
    if (cycle == 140) adc_ovr[3] = 1'b1;
    if (cycle == 160) adc_ovr[2] = 1'b1;
    if (cycle == 181) adc_valid = 1'b0;

    ts_history[cycle] = ts;
    valid_history[cycle] = adc_valid;
    i_history[cycle] = adc_i;
    q_history[cycle] = adc_q;
    ovr_history[cycle] = adc_ovr;

    // Arm each window in its cycle
    window_valid = 1'b0;
    window = 'x;
    for (int index = 0; index < WINDOWS; index++) begin
      if (window_arm[index] == cycle) begin
        check(
            window_ready === 1'b1, $sformatf(
            "acq_seq_win_ready_o low for the window of shot %h in cycle %0d", shot_of(index), cycle
            ));
        window_valid = 1'b1;
        window.time_ts = TS_W'(window_time[index]);
        window.offset = 2'(window_offset[index]);
        window.length = LEN_W'(window_length[index]);
        window.tag = window_tag[index];
      end
    end

    // The readout trigger leaves in the cycle of its time, unless a jump or a flush came first
    trig_left_valid = 1'b0;
    trig_left_shot  = 'x;
    for (int index = 0; index < WINDOWS; index++) begin
      if (window_fate[index] != FATE_OPEN && window_fate[index] != FATE_COLLISION) continue;
      if (longint'(ts) == window_time[index] && cycle > window_arm[index]) begin
        trig_left_valid = 1'b1;
        trig_left_shot  = shot_of(index);
      end
    end
    flush = cycle == FLUSH_CYCLE;
  endtask

  initial begin
    failures = 0;
    checks = 0;
    stimulus_failures = 0;
    stimulus_checks = 0;
    collision_count = 0;
    clipped_count = 0;
    random_state = 32'h2545_F491;

    // Calibration with a gain that clips extreme samples, and the cable delay D = 3, d = 2
    cfg.dc_i = -12'sd300;
    cfg.dc_q = 12'sd250;
    cfg.m00 = 16'sd30000;
    cfg.m01 = 16'sd5000;
    cfg.m10 = -16'sd6000;
    cfg.m11 = 16'sd25000;
    cfg.delay_cycles = 8'd3;
    cfg.delay_samples = 2'd2;

    // A capture window at column 1 and one at column 3 that starts in its last ADC cycle. Then a
    // collision inside the second, a column 0 window with a gap in its last cycle, one queued
    // across the jump, one flushed, and a capture window at column 2 after both.
    plan_window(0, 40, START_TS + 60, 3, 40, 1'b1, FATE_OPEN);
    plan_window(1, 41, START_TS + 101, 1, 36, 1'b0, FATE_OPEN);
    plan_window(2, 42, START_TS + 111, 0, 40, 1'b0, FATE_COLLISION);
    plan_window(3, 43, START_TS + 146, 2, 32, 1'b0, FATE_OPEN);
    plan_window(4, 200, START_TS + 260, 0, 32, 1'b0, FATE_TIMEBASE);
    plan_window(5, 230, START_TS + JUMP_STEP + 300, 0, 32, 1'b1, FATE_ABORTED);
    plan_window(6, 250, START_TS + JUMP_STEP + 261, 0, 32, 1'b1, FATE_OPEN);

    // Hold reset with every input and register at X
    $display("netlist: eqr_acq_front reset from X, %0d tones", NUM_TONES);
    rst_n = 1'b0;
    adc_valid = 1'bx;
    adc_i = 'x;
    adc_q = 'x;
    adc_ovr = 'x;
    ts = 'x;
    ts_sync = 1'bx;
    window = 'x;
    window_valid = 1'bx;
    trig_left_valid = 1'bx;
    trig_left_shot = 'x;
    flush = 1'bx;
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");
    check(window_ready === 1'b0, "acq_seq_win_ready_o high in reset");
    check(busy === 1'b0, "acq_busy_o high in reset");

    // Leave reset and run the timestamp from START_TS
    @(negedge clk);
    rst_n = 1'b1;
    ts = START_TS;
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      if (cycle > 0) begin
        @(negedge clk);
        check_cycle(cycle);
      end
      drive_cycle(cycle);
      if (cycle == KNOWN_CYCLES) begin
        $display(
            "netlist: eqr_acq_front control outputs checked for %0d cycles after reset, %0d failures",
            KNOWN_CYCLES, failures);
        $display("netlist: eqr_acq_front windows at columns 1, 3, 0 and 2, a collision, a gap");
      end
      if (cycle == JUMP_CYCLE) $display("netlist: eqr_acq_front timebase jump and flush");
    end

    // Every null window came once, and the collision was counted
    for (int index = 0; index < WINDOWS; index++) begin
      if (window_fate[index] == FATE_OPEN) continue;
      check(window_seen[index] == 1, $sformatf(
            "null window of shot %h seen %0d times", shot_of(index), window_seen[index]));
    end
    check(collision_count == 1, $sformatf("%0d collisions counted, expected 1", collision_count));
    check_stimulus(clipped_count > 0, "no window sample clipped in the correction");

    if (failures == 0 && stimulus_failures == 0) begin
      $display("netlist: eqr_acq_front PASSED, %0d design checks, %0d stimulus checks", checks,
               stimulus_checks);
    end else begin
      $display(
          "netlist: eqr_acq_front FAILED, %0d of %0d design checks, %0d of %0d stimulus checks",
          failures, checks, stimulus_failures, stimulus_checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #1ms;
    $display("netlist: eqr_acq_front FAILED, watchdog expired");
    $finish;
  end

endmodule
