// Demodulator netlist testbench

`timescale 1ns / 1ps

module eqr_demod_netlist_tb;
  import eqr_pkg::*;

  localparam int RESET_CYCLES = 4;
  localparam int KNOWN_CYCLES = 32;
  localparam int RUN_CYCLES = 400;
  localparam int WINDOWS = 6;
  localparam int LATENCY = STAGE_DEMOD - STAGE_CORR;
  localparam int NCO_LEAD = STAGE_CORR - 1;
  localparam longint LANE_MAX = (64'sd1 <<< (CS_W - 1)) - 1;
  localparam longint NCO_LIMIT = 524287;
  localparam logic [MAX_TONES-1:0] TONE_MASK = MAX_TONES'((1 << NUM_TONES) - 1);

  // First timestamp of a run, 256 cycles before the timestamp wraps
  localparam logic [TS_W-1:0] START_TS = {TS_W{1'b1}} - TS_W'(255);

  logic                                  clk;
  logic                                  rst_n;
  cfg_nco_t    [MAX_TONES-1:0]           cfg;
  logic        [     TS_W-1:0]           ts_s1;
  cs_lanes_t   [NUM_TONES-1:0]           lanes;
  prod_load_t  [NUM_TONES-1:0]           load;
  acq_ctrl_t                             ctrl;
  wcyc_t                                 wcyc;
  cplx_d_t     [MAX_TONES-1:0]           data;
  logic                                  busy;

  int                                    failures;
  int                                    checks;
  int                                    stimulus_failures;
  int                                    stimulus_checks;
  int unsigned                           random_state;

  // Quarter-wave table and slopes of the NCO section
  longint                                sine_table         [       256];
  longint                                slope_table        [       256];

  // Windows of one run: ADC cycle and lane of the first sample, length in window cycles
  int                                    window_count;
  int                                    window_cycle       [   WINDOWS];
  int                                    window_lane        [   WINDOWS];
  int                                    window_length      [   WINDOWS];

  // Stage-4 inputs of one run, by cycle, with the timestamp of each ADC cycle
  logic        [     TS_W-1:0]           plan_ts            [RUN_CYCLES];
  logic        [    LANES-1:0][CS_W-1:0] plan_i             [RUN_CYCLES];
  logic        [    LANES-1:0][CS_W-1:0] plan_q             [RUN_CYCLES];
  acq_ctrl_t                             plan_ctrl          [RUN_CYCLES];

  // Expected window cycles by cycle
  bit                                    expect_valid       [RUN_CYCLES];
  wcyc_t                                 expect_wcyc        [RUN_CYCLES];
  cplx_d_t                               expect_data        [RUN_CYCLES] [NUM_TONES];
  bit                                    expect_busy        [RUN_CYCLES];
  bit                                    expect_idle        [RUN_CYCLES];

  int                                    window_cycles_seen;
  longint                                largest_component;

  eqr_demod u_demod (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_nco_i            (cfg),
      .acq_demod_ts_s1_i    (ts_s1),
      .acq_demod_lanes_s4_i (lanes),
      .acq_demod_load_s4_i  (load),
      .acq_demod_ctrl_s4_i  (ctrl),
      .demod_integ_wcyc_s6_o(wcyc),
      .demod_integ_data_s6_o(data),
      .demod_busy_o         (busy)
  );

  initial begin
    clk = 1'b0;
    forever #6.25 clk = !clk;
  end

  task automatic check(input bit condition, input string what);
    checks++;
    if (!condition) begin
      failures++;
      $display("netlist: eqr_demod FAIL at %0t: %s", $time, what);
    end
  endtask

  // Count a check of the stimulus apart from the design checks
  task automatic check_stimulus(input bit condition, input string what);
    stimulus_checks++;
    if (!condition) begin
      stimulus_failures++;
      $display("netlist: eqr_demod STIMULUS FAIL at %0t: %s", $time, what);
    end
  endtask

  function automatic int unsigned next_random();
    random_state ^= random_state << 13;
    random_state ^= random_state >> 17;
    random_state ^= random_state << 5;
    return random_state;
  endfunction

  function automatic logic [CS_W-1:0] random_lane(input bit extreme);
    if (extreme) return (next_random() % 2) ? CS_W'(LANE_MAX) : CS_W'(-LANE_MAX - 1);
    return CS_W'(longint'(next_random() % (2 * LANE_MAX + 2)) - LANE_MAX - 1);
  endfunction

  // Round half up of x / 2^shift
  function automatic longint round_shift(input longint value, input int shift);
    if (shift == 0) return value;
    return (value + (longint'(1) <<< (shift - 1))) >>> shift;
  endfunction

  // Table of the NCO section, scaled by the midpoint k of the cosine over half a bin
  task automatic build_tables();
    real pi;
    real scale;
    pi = 3.14159265358979323846;
    scale = (1.0 + $cos(pi / 1024.0)) / 2.0;
    for (int address = 0; address < 256; address++) begin
      real theta;
      theta = pi / 2.0 * (address + 0.5) / 256.0;
      sine_table[address] = longint'($rtoi(2.0 ** 21 * scale * $sin(theta) + 0.5));
      slope_table[address] = longint'($rtoi(2.0 ** 12 * scale * $sin(theta) * pi / 4.0 + 0.5));
    end
    check_stimulus(sine_table[255] < (64'sd1 <<< 21) && slope_table[255] == 3217, $sformatf(
                   "NCO table ends at T %0d G %0d, expected below 2^21 and 3217",
                   sine_table[255],
                   slope_table[255]
                   ));
  endtask

  // Sine and cosine of sample n of a tone
  task automatic nco(input cfg_nco_t tone_cfg, input logic [TS_W+1:0] sample, output longint sine,
                     output longint cosine);
    logic   [PHASE_W-1:0] phase;
    int                   quadrant;
    int                   address;
    longint               offset;
    longint               bin_offset;
    longint               s1;
    longint               c1;
    longint               s;
    longint               c;
    phase = tone_cfg.freq * sample[PHASE_W-1:0] + tone_cfg.phase;
    quadrant = int'(phase[31:30]);
    address = int'(phase[29:22]);
    offset = longint'(phase[21:0]) - (64'sd1 <<< 21);
    bin_offset = round_shift(offset, 10);
    s1 = sine_table[address] + round_shift(slope_table[255-address] * bin_offset, 10);
    c1 = sine_table[255-address] - round_shift(slope_table[address] * bin_offset, 10);
    s = round_shift(s1, 2);
    c = round_shift(c1, 2);
    if (s > NCO_LIMIT) s = NCO_LIMIT;
    if (c > NCO_LIMIT) c = NCO_LIMIT;
    case (quadrant)
      0: begin
        sine   = s;
        cosine = c;
      end
      1: begin
        sine   = c;
        cosine = -s;
      end
      2: begin
        sine   = -s;
        cosine = -c;
      end
      default: begin
        sine   = -c;
        cosine = s;
      end
    endcase
  endtask

  // Check every control output for unknown bits
  task automatic check_known(input string when);
    check(!$isunknown(wcyc.meta.valid), {"demod_integ_wcyc_s6_o valid unknown ", when});
    check(!$isunknown(busy), {"demod_busy_o unknown ", when});
  endtask

  function automatic logic [LANES-1:0] low_lanes(input int lane);
    return LANES'((1 << lane) - 1);
  endfunction

  // Place a window whose first sample is on a lane of an ADC cycle of the run
  task automatic plan_window(input int cycle, input int lane, input int length);
    window_cycle[window_count]  = cycle;
    window_lane[window_count]   = lane;
    window_length[window_count] = length;
    window_count++;
  endtask

  // Lane masks, window cycles and flags of every ADC cycle from the windows
  task automatic build_plan(input bit extreme);
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      plan_ts[cycle] = START_TS + TS_W'(cycle);
      for (int lane = 0; lane < LANES; lane++) begin
        plan_i[cycle][lane] = random_lane(extreme);
        plan_q[cycle][lane] = random_lane(extreme);
      end
      plan_ctrl[cycle] = '0;
      expect_valid[cycle] = 1'b0;
      expect_busy[cycle] = 1'b0;
      expect_idle[cycle] = 1'b1;
    end

    for (int window = 0; window < window_count; window++) begin
      win_tag_t tag;
      tag.shot = SHOT_W'(16'h6100 + window);
      tag.tones = TONE_MASK;
      tag.capture = 1'(window);
      for (int index = 0; index < window_length[window]; index++) begin
        int        start;
        int        finish;
        acq_ctrl_t control;

        // Window cycle k starts on the window's lane of ADC cycle c0 + k
        start   = window_cycle[window] + index;
        finish  = (window_lane[window] == 0) ? start : start + 1;
        control = plan_ctrl[start];
        if (window_lane[window] == 0) begin
          control.lo_mask = '1;
          if (next_random() % 7 == 0) control.lo_flags = sflags_t'(next_random());
        end else begin
          control.hi_mask = ~low_lanes(window_lane[window]);
          if (next_random() % 7 == 0) control.hi_flags = sflags_t'(next_random());
        end
        plan_ctrl[start] = control;
        control = plan_ctrl[finish];
        if (window_lane[window] != 0) begin
          control.lo_mask = low_lanes(window_lane[window]);
          if (next_random() % 7 == 0) control.lo_flags = sflags_t'(next_random());
        end
        control.meta.valid = 1'b1;
        control.meta.first = index == 0;
        control.meta.last  = index == window_length[window] - 1;
        control.meta.index = KIDX_W'(index);
        control.meta.tag   = tag;
        plan_ctrl[finish]  = control;
      end
    end
  endtask

  // Expected value of every window cycle, from the NCO and mixing sections
  task automatic predict();
    for (int cycle = 0; cycle < RUN_CYCLES - LATENCY; cycle++) begin
      acq_ctrl_t control;
      acq_ctrl_t previous;
      wcyc_t     expected;
      control  = plan_ctrl[cycle];
      previous = (cycle > 0) ? plan_ctrl[cycle-1] : '0;
      if (control.lo_mask != '0 || control.hi_mask != '0) begin
        for (int later = cycle + 1; later <= cycle + LATENCY; later++) expect_busy[later] = 1'b1;
        for (int later = cycle; later <= cycle + LATENCY + 2; later++) expect_idle[later] = 1'b0;
      end
      if (!control.meta.valid) continue;
      expected.meta = control.meta;
      expected.sflags = control.lo_flags | ((previous.hi_mask != '0) ? previous.hi_flags : '0);
      expect_valid[cycle+LATENCY] = 1'b1;
      expect_wcyc[cycle+LATENCY] = expected;
      for (int tone = 0; tone < NUM_TONES; tone++) begin
        longint  sum_re;
        longint  sum_im;
        cplx_d_t value;
        sum_re = 0;
        sum_im = 0;

        // Carried lanes of the ADC cycle before, then the lanes that complete the window cycle
        for (int part = 0; part < 2; part++) begin
          int               source;
          logic [LANES-1:0] mask;
          source = cycle - 1 + part;
          mask   = part ? control.lo_mask : previous.hi_mask;
          if (source < 0) continue;
          for (int lane = 0; lane < LANES; lane++) begin
            longint sample_i;
            longint sample_q;
            longint sine;
            longint cosine;
            if (!mask[lane]) continue;
            nco(cfg[tone], {plan_ts[source], 2'(lane)}, sine, cosine);
            sample_i = longint'($signed(plan_i[source][lane]));
            sample_q = longint'($signed(plan_q[source][lane]));
            sum_re += sample_i * cosine + sample_q * sine;
            sum_im += sample_q * cosine - sample_i * sine;
          end
        end
        value.re = D_W'(round_shift(sum_re, D_SHIFT));
        value.im = D_W'(round_shift(sum_im, D_SHIFT));
        expect_data[cycle+LATENCY][tone] = value;
        if (round_shift(sum_re, D_SHIFT) > largest_component) begin
          largest_component = round_shift(sum_re, D_SHIFT);
        end
        if (-round_shift(sum_im, D_SHIFT) > largest_component) begin
          largest_component = -round_shift(sum_im, D_SHIFT);
        end
      end
    end
  endtask

  task automatic check_cycle(input int cycle);
    string where;
    where = $sformatf("in run cycle %0d", cycle);
    check_known(where);
    check(wcyc.meta.valid === expect_valid[cycle], $sformatf(
          "window cycle valid %b, expected %b %s", wcyc.meta.valid, expect_valid[cycle], where));
    if (expect_valid[cycle] && wcyc.meta.valid === 1'b1) begin
      window_cycles_seen++;
      check(wcyc === expect_wcyc[cycle], $sformatf(
            "window cycle %h, expected %h %s", wcyc, expect_wcyc[cycle], where));
      for (int tone = 0; tone < NUM_TONES; tone++) begin
        cplx_d_t value;
        cplx_d_t expected;
        value = data[tone];
        expected = expect_data[cycle][tone];
        check(value === expected, $sformatf(
              "tone %0d D %0d %0d, expected %0d %0d %s",
              tone,
              value.re,
              value.im,
              expected.re,
              expected.im,
              where
              ));
      end
    end
    for (int tone = NUM_TONES; tone < MAX_TONES; tone++) begin
      check(data[tone] === '0, $sformatf("absent tone %0d drives %h %s", tone, data[tone], where));
    end
    if (expect_busy[cycle]) check(busy === 1'b1, {"demod_busy_o low with lanes in flight ", where});
    if (expect_idle[cycle]) check(busy === 1'b0, {"demod_busy_o high with no lanes ", where});
  endtask

  // Drive one run. The NCO takes its timestamp three cycles ahead of the lanes.
  task automatic run_plan(input bit extreme);
    build_plan(extreme);
    predict();
    for (int cycle = 0; cycle < RUN_CYCLES; cycle++) begin
      acq_ctrl_t control;
      @(negedge clk);
      check_cycle(cycle);
      ts_s1   = START_TS + TS_W'(cycle + NCO_LEAD);
      control = plan_ctrl[cycle];
      ctrl    = control;
      for (int tone = 0; tone < NUM_TONES; tone++) begin
        cs_lanes_t                                        tone_lanes;
        prod_load_t                                       tone_load;
        logic       [PROD_LOAD_GROUPS-1:0]                group_load;
        logic       [           LANES-1:0][     CS_W-1:0] sample_i;
        logic       [           LANES-1:0][     CS_W-1:0] sample_q;
        logic       [           LANES-1:0][CS_PAIR_W-1:0] sample_pair;
        for (int lane = 0; lane < LANES; lane++) begin
          sample_i[lane] = plan_i[cycle][lane];
          sample_q[lane] = plan_q[cycle][lane];
          sample_pair[lane] = CS_PAIR_W
              '(longint'($signed(plan_i[cycle][lane])) + longint'($signed(plan_q[cycle][lane])));
        end
        tone_lanes.sample_i = sample_i;
        tone_lanes.sample_q = sample_q;
        tone_lanes.sample_pair = sample_pair;

        // Every product of a pair of lanes loads while either mask holds one of them
        for (int group = 0; group < PROD_LOAD_GROUPS; group++) begin
          group_load[group] = |((control.lo_mask | control.hi_mask) >> (group * PROD_LOAD_LANES) &
                                2'b11);
        end
        tone_load   = {MIX_PRODUCTS{group_load}};
        lanes[tone] = tone_lanes;
        load[tone]  = tone_load;
      end
    end
  endtask

  task automatic set_cfg(input logic [PHASE_W-1:0] freq, input logic [PHASE_W-1:0] phase);
    @(negedge clk);
    for (int tone = 0; tone < MAX_TONES; tone++) begin
      cfg_nco_t tone_cfg;
      tone_cfg.freq = freq + PHASE_W'(tone) * 32'h0123_4567;
      tone_cfg.phase = phase + PHASE_W'(tone) * 32'h0765_4321;
      cfg[tone] = tone_cfg;
    end
  endtask

  initial begin
    failures = 0;
    checks = 0;
    stimulus_failures = 0;
    stimulus_checks = 0;
    random_state = 32'h0DE3_0D11;
    window_cycles_seen = 0;
    largest_component = 0;
    build_tables();

    // Hold reset with every input and register at X
    $display("netlist: eqr_demod reset from X, %0d tones", NUM_TONES);
    rst_n = 1'b0;
    cfg   = 'x;
    ts_s1 = 'x;
    lanes = 'x;
    load  = 'x;
    ctrl  = 'x;
    repeat (RESET_CYCLES) @(negedge clk);
    check_known("in reset");
    check(busy === 1'b0, "demod_busy_o high in reset");

    // Leave reset with no lanes in use, as the front drives them
    rst_n = 1'b1;
    lanes = '0;
    load  = '0;
    ctrl  = '0;
    for (int cycle = 0; cycle < KNOWN_CYCLES; cycle++) begin
      @(negedge clk);
      ts_s1 = START_TS + TS_W'(cycle);
      check_known($sformatf("in cycle %0d after reset", cycle));
      check(wcyc.meta.valid === 1'b0, $sformatf("window cycle in cycle %0d after reset", cycle));
    end
    $display("netlist: eqr_demod control outputs checked for %0d cycles after reset, %0d failures",
             KNOWN_CYCLES, failures);

    // Windows on every first lane, two back to back, across the timestamp wrap
    $display("netlist: eqr_demod random tone, windows on lanes 0, 1, 3 and 2");
    set_cfg(32'h1A2B_3C4D, 32'h9E37_79B9);
    window_count = 0;
    plan_window(8, 0, 32);
    plan_window(48, 1, 33);
    plan_window(81, 1, 32);
    plan_window(130, 3, 32);
    plan_window(200, 2, 40);
    plan_window(250, 0, 36);
    run_plan(1'b0);

    // Tone at the band edge, F = 2^31
    $display("netlist: eqr_demod tone at the band edge");
    set_cfg(32'h8000_0000, 32'h4000_0000);
    window_count = 0;
    plan_window(10, 2, 32);
    plan_window(60, 0, 32);
    plan_window(110, 3, 32);
    run_plan(1'b0);

    // Phase 0 with F = 0, where the cosine is held at its limit
    $display("netlist: eqr_demod phase 0, cosine at its limit, full-scale lanes");
    set_cfg(32'h0000_0000, 32'h0000_0000);
    window_count = 0;
    plan_window(10, 0, 32);
    plan_window(50, 1, 32);
    run_plan(1'b1);

    // Slow sweep through the quadrants with full-scale lanes
    $display("netlist: eqr_demod slow tone with full-scale lanes");
    set_cfg(32'h0001_0000, 32'hC000_0000);
    window_count = 0;
    plan_window(10, 3, 64);
    plan_window(80, 0, 64);
    run_plan(1'b1);

    check(window_cycles_seen > 400, $sformatf("%0d window cycles checked", window_cycles_seen));
    $display("netlist: eqr_demod %0d window cycles, largest component %0d", window_cycles_seen,
             largest_component);

    if (failures == 0 && stimulus_failures == 0) begin
      $display("netlist: eqr_demod PASSED, %0d design checks, %0d stimulus checks", checks,
               stimulus_checks);
    end else begin
      $display("netlist: eqr_demod FAILED, %0d of %0d design checks, %0d of %0d stimulus checks",
               failures, checks, stimulus_failures, stimulus_checks);
    end
    $finish;
  end

  // Watchdog
  initial begin
    #10ms;
    $display("netlist: eqr_demod FAILED, watchdog expired");
    $finish;
  end

endmodule
