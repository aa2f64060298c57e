/* Eder-QRS directed checks */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define SHORT_LENGTH 32
#define SHOT_PERIOD 150
#define LONG_TIMEOUT 2000

static int scenario_tones;

static void swap_in(void) {
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

/* Load the calibration with only the kernel entries a short window uses */
static void load_short(const struct profile *shape) {
  derive_calibration(shape);
  note("loading calibration and short kernels");
  write_front();
  for (int tone = 0; tone < shape->tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < shape->length; index++)
      write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
  }
  swap_in();
}

static uint32_t q14(double value) { return (uint32_t)clamp16(16384.0 * value) & 0xFFFFu; }

static uint32_t pair16(uint32_t low, uint32_t high) { return (low & 0xFFFFu) | (high & 0xFFFFu) << 16; }

static uint32_t dc_pair(int dc_i, int dc_q) { return ((uint32_t)dc_i & 0xFFFu) | ((uint32_t)dc_q & 0xFFFu) << 16; }

/* IQ correction with a full matrix */
#define MATRIX_SHOTS 3

struct matrix_run {
  int sign;
  int clean_dc_i, clean_dc_q;
  int clip_dc_i, clip_dc_q;
};

/* The clipping offsets alone put I' near 8,070 ADC LSB, beyond the clip at 4,096 */
static const struct matrix_run matrix_runs[] = {
    {-1, 37, -53, -2048, 2047},
    {1, -41, 29, -2048, -2048},
};

#define MATRIX_RUNS ((int)(sizeof matrix_runs / sizeof matrix_runs[0]))

static void build_iq_matrix(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.noise_sigma = 30.0;
  stim.p_decay = 0.0;
  for (int tone = 0; tone < tones; tone++) stim.amplitude[tone] = 850.0 / tones * (1.0 - 0.04 * tone);
  load_short(&shape);

  for (int run = 0; run < MATRIX_RUNS; run++) {
    const struct matrix_run *entry = &matrix_runs[run];
    write_reg(EQR_IQ_M0, pair16(q14(1.99), q14(1.95 * entry->sign)));
    write_reg(EQR_IQ_M1, pair16(q14(1.3 * entry->sign), q14(1.7)));

    note(entry->sign < 0 ? "negative m01 and m10, small DC offsets" : "positive m01 and m10, small DC offsets");
    write_reg(EQR_DC, dc_pair(entry->clean_dc_i, entry->clean_dc_q));
    swap_in();
    backpressure_program(&shape, MATRIX_SHOTS, SHOT_PERIOD);
    run_to_halt(10000, EQR_STATE_HALTED);
    drain(10000);

    note("large DC offsets, corrected samples clip");
    write_reg(EQR_DC, dc_pair(entry->clip_dc_i, entry->clip_dc_q));
    swap_in();
    backpressure_program(&shape, MATRIX_SHOTS, SHOT_PERIOD);
    run_to_halt(10000, EQR_STATE_HALTED);
    drain(10000);
    read_reg(EQR_ERR(EQR_ERR_OVERRANGE));
  }
  scenario_tones = tones;
  expected_records = 4 * MATRIX_SHOTS * tones;
}

static void finish_iq_matrix(void) {
  int clipped[MATRIX_RUNS] = {0};
  int exact = 0;
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    unsigned shot = REC_SHOT(entry->beat0);
    int run = (int)shot / (2 * MATRIX_SHOTS);
    int clip_group = ((int)shot / MATRIX_SHOTS) % 2;
    unsigned flags = REC_FLAGS(entry->beat0);
    if (entry->beat1 == entry->expect1)
      exact++;
    else
      checkf(0, "shot %u tone %d IQ (%d, %d), model (%d, %d)", shot, REC_TONE(entry->beat0), REC_I(entry->beat1),
             REC_Q(entry->beat1), REC_I(entry->expect1), REC_Q(entry->expect1));
    if (run >= MATRIX_RUNS) {
      checkf(0, "record of shot %u outside the plan", shot);
      continue;
    }
    if (clip_group)
      clipped[run] += (flags & EQR_FLAG_OVERRANGE) != 0;
    else
      checkf(!(flags & EQR_FLAG_OVERRANGE), "shot %u tone %d: no correction clip with small offsets", shot,
             REC_TONE(entry->beat0));
  }
  report("%d of %d records match the model IQ to the bit", exact, seen_record_count());
  for (int run = 0; run < MATRIX_RUNS; run++) {
    report("run %d: %d records with OVERRANGE from correction clips", run, clipped[run]);
    checkf(clipped[run] >= scenario_tones, "run %d: a clipping window flags OVERRANGE on its tones", run);
  }
}

/* Discriminator input clipping */
#define SATURATION_SHOTS 6
#define SATURATION_GUARD 2000
#define SATURATION_CONF_LO 10000
#define SATURATION_CONF_HI 40000
#define LEAK_LEVEL 60000
#define NCO_TURN_35 0x18E38E39u

struct saturation_run {
  int32_t centre_i, centre_q;
  double angle;
  double gain;
};

/* Each rotation puts the 0/1 boundary between a clipped state 1 point and where it would be unclipped */
static const struct saturation_run saturation_runs[] = {
    {20000, -30000, -53.0, 0.9},
    {-15000, 25000, -48.0, 1.1},
};

#define SATURATION_RUNS ((int)(sizeof saturation_runs / sizeof saturation_runs[0]))

static int saturation_shift[EQR_STIM_TONES];

static void saturation_registers(const struct saturation_run *entry, int tones) {
  double radians = entry->angle * M_PI / 180.0;
  uint32_t rot_re = (uint32_t)clamp16(UNIT_WEIGHT * entry->gain * cos(radians));
  uint32_t rot_im = (uint32_t)clamp16(UNIT_WEIGHT * entry->gain * sin(radians));
  for (int tone = 0; tone < tones; tone++) {
    write_reg(EQR_NCO_PHASE(tone), NCO_TURN_35);
    write_reg(EQR_DISC_SHIFT(tone), (uint32_t)saturation_shift[tone]);
    write_reg(EQR_CENTRE_I(tone), (uint32_t)entry->centre_i & 0x3FFFFu);
    write_reg(EQR_CENTRE_Q(tone), (uint32_t)entry->centre_q & 0x3FFFFu);
    write_reg(EQR_ROT(tone), pair16(rot_re, rot_im));
    write_reg(EQR_B01(tone), pair16(32767, 0));
    write_reg(EQR_E01(tone), 0);
    write_reg(EQR_B02(tone), pair16(0, 32767));
    write_reg(EQR_E02(tone), (uint32_t)-LEAK_LEVEL & 0xFFFFFu);
    write_reg(EQR_B12(tone), pair16(0, 32767));
    write_reg(EQR_E12(tone), (uint32_t)-LEAK_LEVEL & 0xFFFFFu);
    write_reg(EQR_GUARD(tone), SATURATION_GUARD);
    write_reg(EQR_CONF_LO(tone), SATURATION_CONF_LO);
    write_reg(EQR_CONF_HI(tone), SATURATION_CONF_HI);
    write_reg(EQR_RADIUS2_LO(tone), 0xFFFFFFFFu);
    write_reg(EQR_RADIUS2_HI(tone), 0xFFu);
  }
  swap_in();
}

static void build_disc_saturation(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  load_short(&shape);

  /* A shift 4 below the calibrated one puts the state points at 8 to 16 times 2^14 */
  for (int tone = 0; tone < tones; tone++) saturation_shift[tone] = cal[tone].shift >= 4 ? cal[tone].shift - 4 : 0;
  for (int run = 0; run < SATURATION_RUNS; run++) {
    note(run == 0 ? "centre (+, -), rotation -53 degrees" : "centre (-, +), rotation -48 degrees");
    saturation_registers(&saturation_runs[run], tones);
    backpressure_program(&shape, SATURATION_SHOTS, 100);
    run_to_halt(10000, EQR_STATE_HALTED);
    drain(10000);
    read_reg(EQR_ERR(EQR_ERR_GUARD));
  }
  scenario_tones = tones;
  expected_records = SATURATION_RUNS * SATURATION_SHOTS * tones;
}

/* State and margin of a point, rows in order */
static int region_of(double s01, double s02, double s12, double *margin) {
  if (s01 < 0 && s02 < 0) {
    *margin = fmin(fabs(s01), fabs(s02));
    return 0;
  }
  if (s01 >= 0 && s12 < 0) {
    *margin = fmin(fabs(s01), fabs(s12));
    return 1;
  }
  if (s02 >= 0 && s12 >= 0) {
    *margin = fmin(fabs(s02), fabs(s12));
    return 2;
  }
  *margin = 0.0;
  return STATE_NONE;
}

static double limit(double value, int bits) {
  double high = ldexp(1.0, bits - 1) - 1.0;
  double low = -ldexp(1.0, bits - 1);
  return value > high ? high : value < low ? low : value;
}

/* Discriminate a z point with the run's settings, limiting z, u and v when asked */
static int classify(const struct saturation_run *entry, double z_re, double z_im, int clip, double *margin) {
  double radians = entry->angle * M_PI / 180.0;
  double rot_re = clamp16(UNIT_WEIGHT * entry->gain * cos(radians)) / UNIT_WEIGHT;
  double rot_im = clamp16(UNIT_WEIGHT * entry->gain * sin(radians)) / UNIT_WEIGHT;
  if (clip) {
    z_re = limit(z_re, 18);
    z_im = limit(z_im, 18);
  }
  double x = z_re - entry->centre_i;
  double y = z_im - entry->centre_q;
  double u = rot_re * x - rot_im * y;
  double v = rot_re * y + rot_im * x;
  if (clip) {
    u = limit(u, 20);
    v = limit(v, 20);
  }
  double a = 32767.0 / 32768.0;
  return region_of(a * u, a * v - LEAK_LEVEL, a * v - LEAK_LEVEL, margin);
}

static void finish_disc_saturation(void) {
  int saturated = 0;
  int moved = 0;
  int compared = 0;
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    unsigned shot = REC_SHOT(entry->beat0);
    int tone = REC_TONE(entry->beat0);
    int run = (int)shot / SATURATION_SHOTS;
    unsigned flags = REC_FLAGS(entry->beat0);
    if (run >= SATURATION_RUNS || tone >= scenario_tones) {
      checkf(0, "record of shot %u tone %d outside the plan", shot, tone);
      continue;
    }
    const struct saturation_run *settings = &saturation_runs[run];

    /* Rebuild z from the 32-bit output, which carries the sum to within half an output LSB */
    int step = 18 + log2_int(EQR_MAX_WINDOW) - saturation_shift[tone];
    double z_re = ldexp((double)REC_I(entry->beat1), step);
    double z_im = ldexp((double)REC_Q(entry->beat1), step);
    double z_tol = ldexp(0.5, step) + 1.0;
    double s_tol = 2.0 * (settings->gain * z_tol + 1.0) + 2.0;
    double edge = ldexp(1.0, 17);
    double largest = fmax(fabs(z_re), fabs(z_im));

    if (largest > edge + z_tol) {
      checkf(flags & EQR_FLAG_SATURATED, "shot %u tone %d: z (%.0f, %.0f) clips, SATURATED expected", shot, tone,
             z_re, z_im);
      saturated += (flags & EQR_FLAG_SATURATED) != 0;
    }

    double clipped_margin, free_margin;
    int clipped_state = classify(settings, z_re, z_im, 1, &clipped_margin);
    int free_state = classify(settings, z_re, z_im, 0, &free_margin);
    if (clipped_margin < SATURATION_GUARD + s_tol) continue;
    compared++;
    checkf(REC_STATE(entry->beat0) == clipped_state, "shot %u tone %d: state %d, the clipped point gives %d", shot,
           tone, REC_STATE(entry->beat0), clipped_state);
    if (free_state != clipped_state && free_margin > s_tol) moved++;
  }
  report("%d records saturated, %d states compared, %d decided differently by the clip", saturated, compared,
         moved);
  checkf(saturated >= SATURATION_RUNS * SATURATION_SHOTS, "SATURATED on every shot's clipping tones (%d)",
         saturated);
  checkf(moved > 0, "some state depends on the clip, so the check tells the two points apart");
}

/* Capture buffer release at c + 4 and c + 5 */
#define CAPTURE_DELAY 6
#define CAPTURE_GAP 300
#define RELEASE_KEPT (CAPTURE_DELAY + 4)
#define RELEASE_DROPPED (CAPTURE_DELAY + 5)

static int release_count;
static int64_t release_trigger[4];
static int64_t release_accepted[4];

void eqr_scn_capture_release(int64_t trigger_ts, int64_t accepted_ts) {
  if (release_count < 4) {
    release_trigger[release_count] = trigger_ts;
    release_accepted[release_count] = accepted_ts;
  }
  release_count++;
}

static void capture_pair(int tones, int hold) {
  int mask = all_tones(tones);
  uint64_t capture = EQR_F_CAPTURE(1);
  uint64_t program[] = {
      ins_setref(BASE_NOW, 48),
      ins_measure(BASE_TREF, 0, 0, 0, mask, SHORT_LENGTH) | capture,
      ins_measure(BASE_TREF, CAPTURE_GAP, 0, 1, mask, SHORT_LENGTH) | capture,
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
  sink_hold(hold);
  run_to_halt(2000, EQR_STATE_HALTED);
  drain(10000);
}

static void build_capture_release(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.delay_cycles = CAPTURE_DELAY;
  stim.delay_samples = 0;
  load_short(&shape);
  capture_log_clear();
  release_count = 0;

  note("last beat of shot 0's capture accepted at c + 4 of shot 1");
  capture_pair(tones, RELEASE_KEPT);
  expect_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP), 0, 0xFFFFFFFFu);

  note("last beat of shot 2's capture accepted at c + 5 of shot 3");
  capture_pair(tones, RELEASE_DROPPED);
  expect_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP), 1, 0xFFFFFFFFu);
  scenario_tones = tones;
  expected_records = 4 * tones;
}

static void finish_capture_release(void) {
  static const int delays[2] = {RELEASE_KEPT, RELEASE_DROPPED};
  int packets = (SHORT_LENGTH + 15) / 16;
  checkf(release_count == 2, "%d held capture beats released, expected 2", release_count);
  for (int pair = 0; pair < 2 && pair < release_count; pair++) {
    const struct eqr_stim_trigger_seen *readout = 0;
    int seen = 0;
    for (int index = 0; index < seen_trigger_count(); index++) {
      const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
      if (entry->channel == READOUT_CHANNEL && seen++ == 2 * pair + 1) readout = entry;
    }
    checkf(readout && readout->ts == release_trigger[pair], "pair %d: release counted from shot %d's readout",
           pair, 2 * pair + 1);
    checkf(release_accepted[pair] == release_trigger[pair] + delays[pair],
           "pair %d: last beat accepted at %lld, planned %lld (c + %d)", pair, (long long)release_accepted[pair],
           (long long)(release_trigger[pair] + delays[pair]), delays[pair] - CAPTURE_DELAY);
  }
  checkf(capture_packets_of(0) == packets, "shot 0 capture sent (%d packets)", capture_packets_of(0));
  checkf(capture_packets_of(1) == packets, "shot 1 capture kept at c + 4 (%d packets)", capture_packets_of(1));
  checkf(capture_packets_of(2) == packets, "shot 2 capture sent (%d packets)", capture_packets_of(2));
  checkf(capture_packets_of(3) == 0, "shot 3 capture dropped at c + 5 (%d packets)", capture_packets_of(3));
}

/* NEXT_SHOT while a window is in flight */
#define BUSY_SETREF 300
#define BUSY_SHOT 0x1234u

static void single_shot(int tones) {
  uint64_t program[] = {
      ins_setref(BASE_NOW, BUSY_SETREF),
      ins_measure(BASE_TREF, 0, 0, 0, all_tones(tones), SHORT_LENGTH),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
}

static void build_next_shot_busy(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  load_short(&shape);

  note("halted with shot 0 queued");
  single_shot(tones);
  run_to_halt(2000, EQR_STATE_HALTED);
  expect_reg(EQR_STATUS, EQR_STATE_HALTED | EQR_STATUS_BUSY, EQR_STATUS_STATE_MASK | EQR_STATUS_BUSY);
  expect_error_write(EQR_NEXT_SHOT, BUSY_SHOT);
  expect_reg(EQR_NEXT_SHOT, 1, 0xFFFFFFFFu);

  note("halted with shot 0 on the feedline");
  idle(BUSY_SETREF);
  expect_reg(EQR_STATUS, EQR_STATE_HALTED | EQR_STATUS_BUSY, EQR_STATUS_STATE_MASK | EQR_STATUS_BUSY);
  expect_error_write(EQR_NEXT_SHOT, BUSY_SHOT);
  expect_reg(EQR_NEXT_SHOT, 1, 0xFFFFFFFFu);

  note("datapath idle, the write is taken");
  drain(10000);
  expect_reg(EQR_STATUS, EQR_STATE_HALTED, EQR_STATUS_STATE_MASK | EQR_STATUS_BUSY);
  expect_write_ok(EQR_NEXT_SHOT, BUSY_SHOT);
  expect_reg(EQR_NEXT_SHOT, BUSY_SHOT, 0xFFFFFFFFu);
  single_shot(tones);
  run_to_halt(2000, EQR_STATE_HALTED);
  drain(10000);
  expect_reg(EQR_NEXT_SHOT, BUSY_SHOT + 1, 0xFFFFFFFFu);
  scenario_tones = tones;
  expected_records = 2 * tones;
}

static void finish_next_shot_busy(void) {
  const struct seen_record *list[EQR_STIM_TONES];
  checkf(records_of_shot(0, list, EQR_STIM_TONES) == scenario_tones, "shot 0 keeps its id");
  checkf(records_of_shot(1, list, EQR_STIM_TONES) == 0, "no shot 1 after the preset");
  checkf(records_of_shot(BUSY_SHOT, list, EQR_STIM_TONES) == scenario_tones, "second shot takes id 0x%04x",
         BUSY_SHOT);
}

/* Failing accesses between passing ones */
#define HELD_ENTRY 9
#define HELD_LOW 0x13579BDFu
#define HELD_HIGH 0x2468ACE0u
#define STRAY_WORD 0xDEADBEEFu
#define RUN_HOLD 3000
#define PRESET_SHOT 0x0055u
#define PROGRAM_END 0x4000u
#define TABLE_BELOW 0x7FFCu

/* Read both halves of a program word */
static void expect_program_word(unsigned entry, uint64_t word) {
  expect_reg(EQR_PROG(entry), (uint32_t)word, 0xFFFFFFFFu);
  expect_reg(EQR_PROG(entry) + 4, (uint32_t)(word >> 32), 0xFFFFFFFFu);
}

/* Pick a table-range address that no tone or entry maps, or else the word below the tables */
static uint32_t table_gap(void) {
  if (EQR_MAX_WINDOW < 512) return EQR_KERNEL(EQR_NUM_TONES - 1, EQR_MAX_WINDOW) + 4;
  if (EQR_NUM_TONES < 8) return EQR_KERNEL(EQR_NUM_TONES, 0);
  return TABLE_BELOW;
}

/* Access the three unaligned addresses above a word, each between reads of the word, which keeps its value */
static void unaligned_around(uint32_t addr, uint32_t value, uint32_t data) {
  for (uint32_t offset = 1; offset < 4; offset++) {
    expect_reg(addr, value, 0xFFFFFFFFu);
    expect_error_read(addr + offset);
    expect_reg(addr, value, 0xFFFFFFFFu);
    expect_error_write(addr + offset, data);
  }
  expect_reg(addr, value, 0xFFFFFFFFu);
}

static void build_bus_error_response(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  uint64_t held = (uint64_t)HELD_HIGH << 32 | HELD_LOW;
  uint64_t table_word = 0x0123456789ABCDEFull;
  uint32_t last_table = EQR_KERNEL(tones - 1, EQR_MAX_WINDOW - 1);
  uint32_t build = (uint32_t)tones | (uint32_t)log2_int(EQR_MAX_WINDOW) << 4 | (uint32_t)EQR_NUM_PEERS << 8;
  default_stim(tones, shape.length);

  note("failing table read in the first cycle after reset, then a program read");
  write_word(EQR_PROG(HELD_ENTRY), held);
  reset(1);
  expect_error_read(table_gap());
  expect_program_word(HELD_ENTRY, held);
  expect_error_write(EQR_ID, STRAY_WORD);
  expect_reg(EQR_ID, EQR_ID_VALUE, 0xFFFFFFFFu);

  /* The held low word is a register, so the reset clears it and a high word write stores zero below it */
  note("partial program write in the first cycle after reset");
  write_reg(EQR_PROG(HELD_ENTRY), HELD_HIGH);
  reset(2);
  expect_error_strobe(EQR_PROG(HELD_ENTRY), STRAY_WORD, 0x3);
  write_reg(EQR_PROG(HELD_ENTRY) + 4, HELD_HIGH);
  expect_program_word(HELD_ENTRY, (uint64_t)HELD_HIGH << 32);
  write_word(EQR_PROG(HELD_ENTRY), held);

  note("unmapped read and read-only write in the first cycle after reset");
  reset(3);
  expect_error_read(0x002Cu);
  expect_reg(EQR_START_PC, 0, 0xFFFFFFFFu);
  reset(1);
  expect_error_write(EQR_STATUS, EQR_STATE_RUNNING);
  expect_reg(EQR_STATUS, 0, 0xFFFFFFFFu);

  note("unaligned read and write in the first cycle after reset");
  reset(1);
  expect_error_read(EQR_START_PC + 2);
  expect_reg(EQR_START_PC, 0, 0xFFFFFFFFu);
  reset(1);
  expect_error_write(EQR_START_PC + 1, 0x3FFu);
  expect_reg(EQR_START_PC, 0, 0xFFFFFFFFu);

  /* START acts in the cycle after its write, so STATUS is read from W + 4 */
  note("partial CTRL write in the first cycle after reset");
  reset(1);
  expect_error_strobe(EQR_CTRL, EQR_CTRL_START | EQR_CTRL_SWAP, 0x1);
  expect_reg(EQR_ID, EQR_ID_VALUE, 0xFFFFFFFFu);
  expect_reg(EQR_STATUS, 0, 0xFFFFFFFFu);
  expect_reg(EQR_IRQ_STATUS, 0, 0xFFFFFFFFu);

  note("unmapped addresses between program and table reads");
  write_word(last_table, table_word);
  uint32_t unmapped[] = {0x002Cu,
                         0x00FCu,
                         0x0110u,
                         0x017Cu,
                         EQR_ERR(EQR_NUM_ERR),
                         0x03FCu,
                         EQR_TONE_BASE(0) + 0x48u,
                         EQR_TONE_BASE(tones - 1) + 0x7Cu,
                         EQR_TONE_BASE(tones),
                         0x1FFCu,
                         PROGRAM_END,
                         TABLE_BELOW,
                         table_gap(),
                         tones < 8 ? EQR_KERNEL(tones, 0) : PROGRAM_END + 4};
  int count = (int)(sizeof unmapped / sizeof unmapped[0]);
  for (int index = 0; index < count; index++) {
    if (index % 2) expect_reg(last_table + 4, (uint32_t)(table_word >> 32), 0xFFFFFFFFu);
    else expect_reg(EQR_PROG(HELD_ENTRY), HELD_LOW, 0xFFFFFFFFu);
    expect_error_read(unmapped[index]);
    expect_reg(EQR_BUILD, build, 0xFFFFFFFFu);
    expect_error_write(unmapped[index], 0xFFFFFFFFu);
    expect_reg(EQR_PROG(HELD_ENTRY) + 4, HELD_HIGH, 0xFFFFFFFFu);
  }

  note("read-only writes between passing accesses");
  expect_error_write(EQR_ID, 0);
  expect_reg(EQR_ID, EQR_ID_VALUE, 0xFFFFFFFFu);
  expect_error_write(EQR_BUILD, 0);
  expect_program_word(HELD_ENTRY, held);
  expect_error_write(EQR_STATUS, EQR_STATE_RUNNING | EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_START_PC, 0x155);
  expect_error_write(EQR_IRQ_CODE, 0xFF);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFFFFFFFu);
  expect_reg(EQR_BUILD, build, 0xFFFFFFFFu);
  expect_reg(EQR_STATUS, 0, 0xFFFFFFFFu);

  note("partial writes change nothing");
  static const int strobes[] = {0x0, 0x1, 0x2, 0x4, 0x8, 0x7, 0xE};
  for (int index = 0; index < (int)(sizeof strobes / sizeof strobes[0]); index++) {
    expect_error_strobe(EQR_START_PC, 0x2AA, strobes[index]);
    expect_reg(EQR_START_PC, 0x155, 0xFFFFFFFFu);
  }
  write_reg(EQR_DC, 0x00120034u);
  expect_error_strobe(EQR_DC, 0x0FFF0FFFu, 0xC);
  expect_reg(EQR_DC, 0x00120034u, 0xFFFFFFFFu);
  expect_error_strobe(EQR_NCO_FREQ(tones - 1), STRAY_WORD, 0x8);
  expect_reg(EQR_NCO_FREQ(tones - 1), 0, 0xFFFFFFFFu);
  expect_error_strobe(EQR_ID, 0, 0x0);
  expect_error_strobe(0x002Cu, 0, 0x1);
  expect_reg(EQR_ID, EQR_ID_VALUE, 0xFFFFFFFFu);

  note("unaligned addresses in the global, front and tone registers");
  uint32_t tone_word = 0x2468ACE1u;
  write_reg(EQR_NCO_FREQ(tones - 1), tone_word);
  unaligned_around(EQR_ID, EQR_ID_VALUE, 0);
  unaligned_around(EQR_START_PC, 0x155, ~0x155u);
  unaligned_around(EQR_CTRL, 0, EQR_CTRL_START | EQR_CTRL_SWAP);
  unaligned_around(EQR_DC, 0x00120034u, ~0x00120034u);
  unaligned_around(EQR_NCO_FREQ(tones - 1), tone_word, ~tone_word);
  expect_reg(EQR_STATUS, 0, 0xFFFFFFFFu);

  /* An unaligned low word write must not replace the held word, which the high word write then stores */
  note("unaligned addresses in the program and table");
  write_reg(EQR_PROG(HELD_ENTRY), HELD_HIGH);
  unaligned_around(EQR_PROG(HELD_ENTRY), HELD_LOW, STRAY_WORD);
  unaligned_around(EQR_PROG(HELD_ENTRY) + 4, HELD_HIGH, STRAY_WORD);
  write_reg(EQR_PROG(HELD_ENTRY) + 4, HELD_LOW);
  expect_program_word(HELD_ENTRY, (uint64_t)HELD_LOW << 32 | HELD_HIGH);
  write_reg(last_table, HELD_LOW);
  unaligned_around(last_table, (uint32_t)table_word, STRAY_WORD);
  unaligned_around(last_table + 4, (uint32_t)(table_word >> 32), STRAY_WORD);
  write_reg(last_table + 4, HELD_HIGH);
  expect_reg(last_table, HELD_LOW, 0xFFFFFFFFu);
  expect_reg(last_table + 4, HELD_HIGH, 0xFFFFFFFFu);
  write_word(EQR_PROG(HELD_ENTRY), held);
  write_word(last_table, table_word);

  note("reads with nonzero pstrb");
  expect_reg_strobe(EQR_ID, EQR_ID_VALUE, 0xFFFFFFFFu, 0xF);
  expect_reg_strobe(EQR_BUILD, build, 0xFFFFFFFFu, 0x1);
  expect_reg_strobe(EQR_START_PC, 0x155, 0xFFFFFFFFu, 0x8);
  expect_reg_strobe(EQR_CTRL, 0, 0xFFFFFFFFu, 0x7);
  expect_reg_strobe(EQR_DC, 0x00120034u, 0xFFFFFFFFu, 0x6);
  expect_reg_strobe(EQR_NCO_FREQ(tones - 1), tone_word, 0xFFFFFFFFu, 0xA);
  expect_reg_strobe(EQR_PROG(HELD_ENTRY), HELD_LOW, 0xFFFFFFFFu, 0x3);
  expect_reg_strobe(EQR_PROG(HELD_ENTRY) + 4, HELD_HIGH, 0xFFFFFFFFu, 0xF);
  expect_reg_strobe(last_table, (uint32_t)table_word, 0xFFFFFFFFu, 0xC);
  expect_reg_strobe(last_table + 4, (uint32_t)(table_word >> 32), 0xFFFFFFFFu, 0x5);
  expect_error_read_strobe(0x002Cu, 0xF);
  expect_error_read_strobe(EQR_START_PC + 1, 0xF);
  expect_error_read_strobe(table_gap(), 0x9);
  expect_reg(EQR_START_PC, 0x155, 0xFFFFFFFFu);

  /* A failing low word write must leave the held word, which the next high word write stores */
  note("partial RAM writes keep the held low word and the stored words");
  write_reg(EQR_PROG(HELD_ENTRY), HELD_HIGH);
  expect_error_strobe(EQR_PROG(HELD_ENTRY), STRAY_WORD, 0x7);
  expect_error_strobe(last_table, STRAY_WORD, 0xB);
  write_reg(EQR_PROG(HELD_ENTRY) + 4, HELD_LOW);
  expect_program_word(HELD_ENTRY, (uint64_t)HELD_LOW << 32 | HELD_HIGH);
  expect_error_strobe(EQR_PROG(HELD_ENTRY) + 4, STRAY_WORD, 0xD);
  expect_error_strobe(last_table + 4, STRAY_WORD, 0x1);
  expect_program_word(HELD_ENTRY, (uint64_t)HELD_LOW << 32 | HELD_HIGH);
  expect_reg(last_table, (uint32_t)table_word, 0xFFFFFFFFu);
  expect_reg(last_table + 4, (uint32_t)(table_word >> 32), 0xFFFFFFFFu);
  write_word(EQR_PROG(HELD_ENTRY), held);

  note("partial clears of a counter and of IRQ_STATUS");
  uint64_t broken[] = {EQR_F_OP(15), ins_halt()};
  load_program(broken, 2);
  write_reg(EQR_START_PC, 0);
  run_to_halt(1000, EQR_STATE_ABORTED);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), 1, 0xFFFFFFFFu);
  expect_error_strobe(EQR_ERR(EQR_ERR_ABORTED), 1, 0x1);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), 1, 0xFFFFFFFFu);
  expect_error_strobe(EQR_IRQ_STATUS, 0x3Fu, 0x1);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_ABORT | EQR_IRQ_ERROR, 0xFFFFFFFFu);

  note("unaligned clears of a counter and of IRQ_STATUS");
  unaligned_around(EQR_ERR(EQR_ERR_ABORTED), 1, 0xFFFFFFFFu);
  unaligned_around(EQR_IRQ_STATUS, EQR_IRQ_ABORT | EQR_IRQ_ERROR, 0x3Fu);
  expect_reg_strobe(EQR_ERR(EQR_ERR_ABORTED), 1, 0xFFFFFFFFu, 0x1);
  expect_reg_strobe(EQR_IRQ_STATUS, EQR_IRQ_ABORT | EQR_IRQ_ERROR, 0xFFFFFFFFu, 0xF);
  write_reg(EQR_ERR(EQR_ERR_ABORTED), 1);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), 0, 0xFFFFFFFFu);
  expect_reg(EQR_IRQ_STATUS, 0, 0xFFFFFFFFu);

  note("program and NEXT_SHOT accesses while the program runs");
  uint64_t waiting[] = {ins_setref(BASE_NOW, 0), ins_waituntil(RUN_HOLD), ins_halt()};
  load_program(waiting, 3);
  write_reg(EQR_PROG(HELD_ENTRY), HELD_HIGH);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(10);
  expect_reg(EQR_STATUS, EQR_STATE_RUNNING, EQR_STATUS_STATE_MASK);
  expect_error_read(EQR_PROG(1));
  expect_reg(last_table, (uint32_t)table_word, 0xFFFFFFFFu);
  expect_error_read(EQR_PROG(HELD_ENTRY) + 4);
  expect_reg(EQR_ID, EQR_ID_VALUE, 0xFFFFFFFFu);
  expect_error_write(EQR_PROG(HELD_ENTRY), STRAY_WORD);
  write_reg(EQR_START_PC, 0);
  expect_error_write(EQR_PROG(HELD_ENTRY) + 4, STRAY_WORD);
  expect_reg(last_table + 4, (uint32_t)(table_word >> 32), 0xFFFFFFFFu);
  expect_error_write(EQR_NEXT_SHOT, PRESET_SHOT);
  expect_reg(EQR_NEXT_SHOT, 0, 0xFFFFFFFFu);
  expect_error_strobe(EQR_NEXT_SHOT, PRESET_SHOT, 0x3);
  expect_error_read(EQR_PROG(0));
  write_reg(EQR_CTRL, EQR_CTRL_STOP);
  idle(4);
  expect_reg(EQR_STATUS, EQR_STATE_STOPPED, EQR_STATUS_STATE_MASK);
  write_reg(EQR_PROG(HELD_ENTRY) + 4, HELD_LOW);
  expect_program_word(HELD_ENTRY, (uint64_t)HELD_LOW << 32 | HELD_HIGH);
  expect_reg(EQR_NEXT_SHOT, 0, 0xFFFFFFFFu);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);

  note("NEXT_SHOT and shadow writes while a window is in flight and a swap is pending");
  load_short(&shape);
  uint32_t shadow_entry = EQR_KERNEL(0, EQR_MAX_WINDOW - 1);
  write_word(shadow_entry, table_word);
  single_shot(tones);
  run_to_halt(2000, EQR_STATE_HALTED);
  expect_reg(EQR_STATUS, EQR_STATE_HALTED | EQR_STATUS_BUSY, EQR_STATUS_STATE_MASK | EQR_STATUS_BUSY);
  expect_error_write(EQR_NEXT_SHOT, PRESET_SHOT);
  expect_reg(EQR_PROG(HELD_ENTRY), HELD_HIGH, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, 1, 0xFFFFFFFFu);
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  expect_reg(EQR_STATUS, EQR_STATE_HALTED | EQR_STATUS_BUSY | EQR_STATUS_SWAP_PENDING,
             EQR_STATUS_STATE_MASK | EQR_STATUS_BUSY | EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_PROG(HELD_ENTRY), HELD_LOW);
  expect_error_write(shadow_entry, STRAY_WORD);
  expect_reg(shadow_entry, (uint32_t)table_word, 0xFFFFFFFFu);
  expect_error_write(EQR_DC, STRAY_WORD);
  expect_reg(EQR_DC, 0, 0xFFFFFFFFu);
  expect_error_write(EQR_NCO_PHASE(tones - 1), STRAY_WORD);
  expect_reg(shadow_entry + 4, (uint32_t)(table_word >> 32), 0xFFFFFFFFu);
  expect_error_write(shadow_entry + 4, STRAY_WORD);
  expect_reg(EQR_NCO_PHASE(tones - 1), cal[tones - 1].phase, 0xFFFFFFFFu);
  expect_reg(shadow_entry + 4, (uint32_t)(table_word >> 32), 0xFFFFFFFFu);
  write_reg(EQR_PROG(HELD_ENTRY) + 4, HELD_HIGH);
  expect_error_write(EQR_NEXT_SHOT, PRESET_SHOT);
  expect_program_word(HELD_ENTRY, held);
  expect_error_strobe(EQR_DC, STRAY_WORD, 0x6);
  expect_reg(EQR_NEXT_SHOT, 1, 0xFFFFFFFFu);

  note("window out and swap applied, the same writes pass");
  drain(10000);
  expect_reg(EQR_STATUS, EQR_STATE_HALTED,
             EQR_STATUS_STATE_MASK | EQR_STATUS_BUSY | EQR_STATUS_SWAP_PENDING);
  expect_write_ok(EQR_NEXT_SHOT, PRESET_SHOT);
  expect_reg(EQR_NEXT_SHOT, PRESET_SHOT, 0xFFFFFFFFu);
  expect_write_ok(EQR_DC, 0x00340012u);
  expect_reg(EQR_DC, 0x00340012u, 0xFFFFFFFFu);
  expect_error_strobe(EQR_NEXT_SHOT, 0, 0x3);
  expect_reg(EQR_NEXT_SHOT, PRESET_SHOT, 0xFFFFFFFFu);
  scenario_tones = tones;
  expected_records = tones;
}

static void finish_bus_error_response(void) {
  const struct seen_record *list[EQR_STIM_TONES];
  checkf(records_of_shot(0, list, EQR_STIM_TONES) == scenario_tones, "the shot in flight keeps id 0");
  checkf(records_of_shot(PRESET_SHOT, list, EQR_STIM_TONES) == 0, "no record takes the refused id 0x%04x",
         PRESET_SHOT);
}

#if EQR_NUM_TONES >= 2
/* WAIT on a tone its shot did not measure */
#define REUSED_SHOT 0x0105u
#define UNMEASURED_TONE 1
#define LOST_SETREF 40
#define LOST_OFFSET 10
#define MARK_STATE_0 0xB0
#define MARK_STATE_1 0xB1
#define MARK_FLAGGED 0xF1
#define MARK_TIMEOUT 0x7E

static void build_unmeasured_tone(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  stim.p_leak = 0.0;
  load_short(&shape);
  for (int tone = 0; tone < tones; tone++) {
    write_reg(EQR_GUARD(tone), 0);
    write_reg(EQR_RADIUS2_LO(tone), 0xFFFFFFFFu);
    write_reg(EQR_RADIUS2_HI(tone), 0xFFu);
  }
  swap_in();

  note("shot 0x0105 measures every tone");
  write_reg(EQR_NEXT_SHOT, REUSED_SHOT);
  uint64_t first[] = {
      ins_setref(BASE_NOW, LOST_SETREF),
      ins_measure(BASE_TREF, 0, 0, 0, mask, SHORT_LENGTH),
      ins_wait(0, mask, LONG_TIMEOUT, 4),
      ins_halt(),
      ins_irq(MARK_TIMEOUT),
      ins_halt(),
  };
  load_program(first, (int)(sizeof first / sizeof first[0]));
  write_reg(EQR_START_PC, 0);
  run_to_halt(5000, EQR_STATE_HALTED);
  drain(10000);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);

  note("shot 0x0105 again, tone 0 only, WAIT on tone 1");
  write_reg(EQR_NEXT_SHOT, REUSED_SHOT);
  uint64_t again[] = {
      ins_setref(BASE_NOW, LOST_SETREF),
      ins_measure(BASE_TREF, 0, 0, 0, 1, SHORT_LENGTH),
      ins_wait(0, 1 << UNMEASURED_TONE, LONG_TIMEOUT, 11),
      ins_branch(0, 1 << UNMEASURED_TONE, 0, EQR_POLICY_DEFAULT, 8, 6),
      ins_trig(BASE_RTIME, LOST_OFFSET, MARKER_CHANNEL, MARK_STATE_1, 0),
      ins_halt(),
      ins_trig(BASE_RTIME, LOST_OFFSET, MARKER_CHANNEL, MARK_STATE_0, 0),
      ins_halt(),
      ins_trig(BASE_RTIME, LOST_OFFSET, MARKER_CHANNEL, MARK_FLAGGED, 0),
      EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_TONE(UNMEASURED_TONE),
      ins_halt(),
      ins_irq(MARK_TIMEOUT),
      ins_halt(),
  };
  load_program(again, (int)(sizeof again / sizeof again[0]));
  run_to_halt(5000, EQR_STATE_HALTED);
  drain(10000);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  scenario_tones = tones;
  expected_records = tones + 1;
}

static void finish_unmeasured_tone(void) {
  const struct seen_record *list[EQR_STIM_TONES + 1];
  int count = records_of_shot(REUSED_SHOT, list, EQR_STIM_TONES + 1);
  checkf(count == scenario_tones + 1, "shot 0x%04x has %d records, expected %d", REUSED_SHOT, count,
         scenario_tones + 1);
  for (int index = 0; index < count && index < scenario_tones; index++) {
    uint64_t beat0 = list[index]->beat0;
    if (REC_TONE(beat0) == UNMEASURED_TONE)
      checkf(!(REC_FLAGS(beat0) & EQR_FLAG_ERRORS) && REC_STATE(beat0) != STATE_NONE,
             "first use of the id leaves a clean tone %d result (flags 0x%03x)", UNMEASURED_TONE, REC_FLAGS(beat0));
  }
  if (count == scenario_tones + 1)
    checkf(REC_TONE(list[scenario_tones]->beat0) == 0, "second use records tone 0 only");

  int64_t flagged = -1;
  checkf(seen_triggers_on(MARKER_CHANNEL, MARK_FLAGGED, &flagged) == 1, "WAIT on tone %d takes the flagged path",
         UNMEASURED_TONE);
  checkf(seen_triggers_on(MARKER_CHANNEL, MARK_STATE_0, 0) + seen_triggers_on(MARKER_CHANNEL, MARK_STATE_1, 0) == 0,
         "the earlier result of the same id is never used");
  int64_t readout = -1;
  int readouts = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel == READOUT_CHANNEL && readouts++ == 1) readout = entry->ts;
  }

  /* SETREF runs in cycle e, so the readout leaves at e + 40. The WAIT starts and completes at once in
     e + 2, which sets RTIME to e + 6 */
  int64_t due = readout - LOST_SETREF + 6 + LOST_OFFSET;
  checkf(readout >= 0 && flagged == due, "flagged path trigger at %lld, expected %lld (WAIT done at once)",
         (long long)flagged, (long long)due);
}
#endif

const struct scenario eqr_check_scenarios[] = {
    {"iq_matrix", build_iq_matrix, finish_iq_matrix},
    {"disc_saturation", build_disc_saturation, finish_disc_saturation},
    {"capture_release", build_capture_release, finish_capture_release},
    {"next_shot_busy", build_next_shot_busy, finish_next_shot_busy},
    {"bus_error_response", build_bus_error_response, finish_bus_error_response},
#if EQR_NUM_TONES >= 2
    {"unmeasured_tone", build_unmeasured_tone, finish_unmeasured_tone},
#endif
};

const int eqr_check_scenario_count = (int)(sizeof eqr_check_scenarios / sizeof eqr_check_scenarios[0]);
