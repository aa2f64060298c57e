/* Eder-QRS top-level scenarios */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_regs.h"
#include "eqr_scenarios.h"

#ifndef M_PI
#define M_PI 3.14159265358979323846
#endif

#define READOUT_CHANNEL 0
#define FEEDBACK_CHANNEL 1
#define SPEC_LATENCY 15
#define LATENCY_LIMIT 16
#define NCO_PEAK 32767.0
#define UNIT_WEIGHT 16384.0
#define TARGET_RADIUS 24000.0

#define BASE_TREF 0
#define BASE_RTIME 1
#define BASE_NOW 2

struct op {
  int kind;
  int addr;
  uint32_t data;
  int strobe;
  int check;
  uint32_t expect;
  uint32_t mask;
  const char *note;
};

/* Calibration of one tone, derived from the feedline settings */
struct tone_cal {
  uint32_t freq;
  uint32_t phase;
  int early;
  int min_length;
  int thr_shift;
  int shift;
  int32_t centre_i;
  int32_t centre_q;
  int32_t rot_re;
  int32_t rot_im;
  int32_t normal_a[3];
  int32_t normal_b[3];
  int32_t offset[3];
  uint32_t guard;
  uint32_t conf_lo;
  uint32_t conf_hi;
  uint64_t radius2;
  int32_t weight_re;
  int32_t weight_im;
  double step;
};

struct profile {
  int tones;
  int length;
  int readout_offset;
  int early_mask;
  int min_length;
  uint32_t nco_phase;
};

struct scenario {
  const char *name;
  void (*build)(void);
};

static struct op *ops;
static int op_count;
static int op_capacity;
static int op_next;
static const struct op *op_current;

static const char *scenario_name = "none";
static int checks;
static int failures;
static int expected_records;
static int cycle_limit;
static int latency_exact;
static int latency_expected_count;

static struct eqr_stim_config stim;
static struct tone_cal cal[EQR_STIM_TONES];

/* Report a scenario check */
static void check(int condition, const char *what) {
  checks++;
  if (!condition) {
    failures++;
    printf("[%s] FAIL %s\n", scenario_name, what);
  }
}

/* Append operations */
static struct op *push(int kind, int addr, uint32_t data) {
  if (op_count == op_capacity) {
    op_capacity = op_capacity ? 2 * op_capacity : 1024;
    ops = realloc(ops, (size_t)op_capacity * sizeof *ops);
    if (!ops) {
      fprintf(stderr, "scenario: out of memory\n");
      exit(1);
    }
  }
  struct op *entry = &ops[op_count++];
  memset(entry, 0, sizeof *entry);
  entry->kind = kind;
  entry->addr = addr;
  entry->data = data;
  entry->strobe = 0xF;
  return entry;
}

static void note(const char *text) { push(EQR_OP_IDLE, 0, 0)->note = text; }

static void write_reg(uint32_t addr, uint32_t data) { push(EQR_OP_APB_WRITE, (int)addr, data); }

static void expect_error_strobe(uint32_t addr, uint32_t data, int strobe) {
  struct op *entry = push(EQR_OP_APB_WRITE, (int)addr, data);
  entry->strobe = strobe;
  entry->check = 2;
}

/* Read for the model to check, with no expectation of its own */
static void read_reg(uint32_t addr) { push(EQR_OP_APB_READ, (int)addr, 0); }

static void expect_reg(uint32_t addr, uint32_t value, uint32_t mask) {
  struct op *entry = push(EQR_OP_APB_READ, (int)addr, 0);
  entry->check = 1;
  entry->expect = value;
  entry->mask = mask;
}

/* Expect a bus error on a read: the expected value field carries no meaning */
static void expect_error_read(uint32_t addr) { push(EQR_OP_APB_READ, (int)addr, 0)->check = 2; }

static void expect_error_write(uint32_t addr, uint32_t data) {
  push(EQR_OP_APB_WRITE, (int)addr, data)->check = 2;
}

static void idle(int cycles) { push(EQR_OP_IDLE, 0, (uint32_t)cycles); }
static void reset(int cycles) { push(EQR_OP_RESET, 0, (uint32_t)cycles); }
static void sink(int percent) { push(EQR_OP_SINK, 0, (uint32_t)percent); }
static void drain(int limit) { push(EQR_OP_DRAIN, 0, (uint32_t)limit); }

static void wait_halt(int limit, uint32_t state) {
  struct op *entry = push(EQR_OP_WAIT_HALT, 0, (uint32_t)limit);
  entry->check = 1;
  entry->expect = state;
  entry->mask = EQR_STATUS_STATE_MASK;
}

static void write_word(uint32_t addr, uint64_t word) {
  write_reg(addr, (uint32_t)word);
  write_reg(addr + 4, (uint32_t)(word >> 32));
}

/* Instruction assembly */
static uint64_t ins_trig(int base, uint32_t t, int channel, int waveform, int offset) {
  return EQR_F_OP(EQR_OP_TRIG) | EQR_F_BASE(base) | EQR_F_CHANNEL(channel) | EQR_F_WAVEFORM(waveform) |
         EQR_F_OFFSET(offset) | EQR_F_T(t);
}

static uint64_t ins_measure(int base, uint32_t t, int offset, int reg, int tones, int length) {
  return EQR_F_OP(EQR_OP_MEASURE) | EQR_F_BASE(base) | EQR_F_CHANNEL(READOUT_CHANNEL) | EQR_F_WAVEFORM(1) |
         EQR_F_OFFSET(offset) | EQR_F_REG(reg) | EQR_F_TONES(tones) | EQR_F_LENGTH(length) | EQR_F_T(t);
}

static uint64_t ins_wait(int reg, int tones, uint32_t timeout, int timeout_target) {
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_REG(reg) | EQR_F_TONES(tones) | EQR_F_TIMEOUT_TARGET(timeout_target) |
         EQR_F_T(timeout);
}

static uint64_t ins_branch(int value, int mask, int parity, int policy, int policy_target, int taken_target) {
  return EQR_F_OP(EQR_OP_BRANCH) | EQR_F_VALUE(value) | EQR_F_MASK(mask) | EQR_F_PARITY(parity) |
         EQR_F_POLICY(policy) | EQR_F_POLICY_TARGET(policy_target) | EQR_F_TAKEN_TARGET(taken_target);
}

static uint64_t ins_setref(int base, uint32_t t) { return EQR_F_OP(EQR_OP_SETREF) | EQR_F_BASE(base) | EQR_F_T(t); }
static uint64_t ins_waituntil(uint32_t t) { return EQR_F_OP(EQR_OP_WAITUNTIL) | EQR_F_T(t); }
static uint64_t ins_jump(int target) { return EQR_F_OP(EQR_OP_JUMP) | EQR_F_TARGET(target); }
static uint64_t ins_loop(int reg, int target) { return EQR_F_OP(EQR_OP_LOOP) | EQR_F_REG(reg) | EQR_F_TARGET(target); }
static uint64_t ins_set(int reg, int imm) { return EQR_F_OP(EQR_OP_SET) | EQR_F_REG(reg) | EQR_F_IMM(imm); }
static uint64_t ins_irq(int code) { return EQR_F_OP(EQR_OP_IRQ) | EQR_F_CODE(code); }
static uint64_t ins_halt(void) { return EQR_F_OP(EQR_OP_HALT); }

static void load_program(const uint64_t *words, int count) {
  for (int index = 0; index < count; index++) write_word(EQR_PROG(index), words[index]);
}

static int all_tones(int tones) { return (1 << tones) - 1; }

static int log2_int(int value) {
  int bits = 0;
  while ((1 << bits) < value) bits++;
  return bits;
}

static int32_t clamp16(double value) {
  long rounded = lround(value);
  if (rounded > 32767) return 32767;
  if (rounded < -32768) return -32768;
  return (int32_t)rounded;
}

/* Default feedline: tones 30 MHz apart, so a window holds whole beat periods */
static void default_stim(int tones, int length) {
  memset(&stim, 0, sizeof stim);
  stim.ts_start = 0xFFFF0000LL;
  stim.tones = tones;
  for (int tone = 0; tone < EQR_STIM_TONES; tone++) {
    double megahertz = -105.0 + 30.0 * tone;
    stim.freq[tone] = (uint32_t)(int64_t)llround(megahertz / 320.0 * 4294967296.0);
    stim.amplitude[tone] = tones == 1 ? 600.0 : 150.0 - 15.0 * tone;
    stim.phase[tone] = 0.4 + 0.7 * tone;
  }
  stim.leak_scale = 0.8;
  stim.readout_channel = READOUT_CHANNEL;
  stim.feedback_channel = FEEDBACK_CHANNEL;
  stim.delay_cycles = 6;
  stim.delay_samples = 1;
  stim.pulse_cycles = length;
  stim.noise_sigma = 60.0;
  stim.dc_i = 0.0;
  stim.dc_q = 0.0;
  stim.imbalance_gain = 1.0;
  stim.imbalance_phase = 0.0;
  stim.p_excited = 0.45;
  stim.p_leak = 0.1;
  stim.p_decay = 0.1;
}

/* Work out the calibration that matches the feedline model */
static void derive_calibration(const struct profile *shape) {
  for (int tone = 0; tone < shape->tones; tone++) {
    struct tone_cal *entry = &cal[tone];
    memset(entry, 0, sizeof *entry);
    entry->freq = stim.freq[tone];
    entry->phase = shape->nco_phase;
    entry->early = (shape->early_mask >> tone) & 1;
    entry->min_length = shape->min_length;

    /* Align the state 0 to 1 axis with the real part */
    double nco_angle = 2.0 * M_PI * (double)shape->nco_phase / 4294967296.0;
    double excited_angle = stim.phase[tone] + M_PI - nco_angle;
    entry->weight_re = clamp16(UNIT_WEIGHT * cos(-excited_angle));
    entry->weight_im = clamp16(UNIT_WEIGHT * sin(-excited_angle));

    /* Expected integrated points of the three states */
    double amplitude = 4.0 * NCO_PEAK * stim.amplitude[tone];
    double point_re[3], point_im[3];
    double state_angle[3] = {stim.phase[tone], stim.phase[tone] + M_PI, stim.phase[tone] + M_PI / 2.0};
    double state_scale[3] = {1.0, 1.0, stim.leak_scale};
    for (int state = 0; state < 3; state++) {
      double demod_re = amplitude * state_scale[state] * cos(state_angle[state] - nco_angle);
      double demod_im = amplitude * state_scale[state] * sin(state_angle[state] - nco_angle);
      point_re[state] = shape->length * (entry->weight_re * demod_re - entry->weight_im * demod_im);
      point_im[state] = shape->length * (entry->weight_re * demod_im + entry->weight_im * demod_re);
    }
    entry->step = point_re[1] / shape->length;

    /* Scale into the 18-bit discriminator input */
    double full = hypot(point_re[1], point_im[1]);
    entry->shift = (int)ceil(log2(full / TARGET_RADIUS));
    if (entry->shift < 0) entry->shift = 0;
    double scale = ldexp(1.0, -entry->shift);
    double centre_re = 0.5 * (point_re[0] + point_re[1]) * scale;
    double centre_im = 0.5 * (point_im[0] + point_im[1]) * scale;
    entry->centre_i = (int32_t)lround(centre_re);
    entry->centre_q = (int32_t)lround(centre_im);

    /* Rotate so that state 1 lies on positive u */
    double axis = atan2(point_im[1] - point_im[0], point_re[1] - point_re[0]);
    entry->rot_re = clamp16(UNIT_WEIGHT * cos(-axis));
    entry->rot_im = clamp16(UNIT_WEIGHT * sin(-axis));
    double u[3], v[3];
    for (int state = 0; state < 3; state++) {
      double x = point_re[state] * scale - entry->centre_i;
      double y = point_im[state] * scale - entry->centre_q;
      u[state] = (entry->rot_re * x - entry->rot_im * y) / UNIT_WEIGHT;
      v[state] = (entry->rot_re * y + entry->rot_im * x) / UNIT_WEIGHT;
    }

    /* Perpendicular bisectors, positive towards the higher state */
    static const int pair_low[3] = {0, 0, 1};
    static const int pair_high[3] = {1, 2, 2};
    for (int pair = 0; pair < 3; pair++) {
      int low = pair_low[pair];
      int high = pair_high[pair];
      double normal_u = u[high] - u[low];
      double normal_v = v[high] - v[low];
      double length = hypot(normal_u, normal_v);
      normal_u /= length;
      normal_v /= length;
      double middle_u = 0.5 * (u[high] + u[low]);
      double middle_v = 0.5 * (v[high] + v[low]);
      entry->normal_a[pair] = clamp16(32767.0 * normal_u);
      entry->normal_b[pair] = clamp16(32767.0 * normal_v);
      entry->offset[pair] = (int32_t)lround(-(normal_u * middle_u + normal_v * middle_v));
    }

    double radius = 0.5 * hypot(u[1] - u[0], v[1] - v[0]);
    entry->guard = (uint32_t)lround(0.08 * radius);
    entry->conf_lo = (uint32_t)lround(0.2 * radius);
    entry->conf_hi = (uint32_t)lround(0.4 * radius);
    entry->radius2 = (uint64_t)llround(3.24 * radius * radius);

    /* Threshold scale so that the largest table value fits 16 bits */
    double largest = 0.8 * fabs(entry->step) * EQR_MAX_WINDOW;
    entry->thr_shift = largest > 30000.0 ? (int)ceil(log2(largest / 30000.0)) : 0;
  }
}

static uint64_t kernel_word(const struct tone_cal *entry, int index) {
  double scale = ldexp(1.0, -entry->thr_shift);
  int32_t high = clamp16(0.8 * fabs(entry->step) * (index + 1) * scale);
  int32_t low = -high;
  return (uint64_t)(uint16_t)entry->weight_re | (uint64_t)(uint16_t)entry->weight_im << 16 |
         (uint64_t)(uint16_t)low << 32 | (uint64_t)(uint16_t)high << 48;
}

static void write_tone_registers(int tone) {
  const struct tone_cal *entry = &cal[tone];
  uint32_t integ = (uint32_t)entry->min_length << EQR_INTEG_MIN_LENGTH_SHIFT |
                   (uint32_t)entry->thr_shift << EQR_INTEG_THR_SHIFT_SHIFT | (entry->early ? EQR_INTEG_EARLY_EN : 0);
  write_reg(EQR_NCO_FREQ(tone), entry->freq);
  write_reg(EQR_NCO_PHASE(tone), entry->phase);
  write_reg(EQR_INTEG(tone), integ);
  write_reg(EQR_DISC_SHIFT(tone), (uint32_t)entry->shift);
  write_reg(EQR_CENTRE_I(tone), (uint32_t)entry->centre_i & 0x3FFFFu);
  write_reg(EQR_CENTRE_Q(tone), (uint32_t)entry->centre_q & 0x3FFFFu);
  write_reg(EQR_ROT(tone), ((uint32_t)entry->rot_re & 0xFFFFu) | (uint32_t)entry->rot_im << 16);
  write_reg(EQR_B01(tone), ((uint32_t)entry->normal_a[0] & 0xFFFFu) | (uint32_t)entry->normal_b[0] << 16);
  write_reg(EQR_E01(tone), (uint32_t)entry->offset[0] & 0xFFFFFu);
  write_reg(EQR_B02(tone), ((uint32_t)entry->normal_a[1] & 0xFFFFu) | (uint32_t)entry->normal_b[1] << 16);
  write_reg(EQR_E02(tone), (uint32_t)entry->offset[1] & 0xFFFFFu);
  write_reg(EQR_B12(tone), ((uint32_t)entry->normal_a[2] & 0xFFFFu) | (uint32_t)entry->normal_b[2] << 16);
  write_reg(EQR_E12(tone), (uint32_t)entry->offset[2] & 0xFFFFFu);
  write_reg(EQR_GUARD(tone), entry->guard);
  write_reg(EQR_CONF_LO(tone), entry->conf_lo);
  write_reg(EQR_CONF_HI(tone), entry->conf_hi);
  write_reg(EQR_RADIUS2_LO(tone), (uint32_t)entry->radius2);
  write_reg(EQR_RADIUS2_HI(tone), (uint32_t)(entry->radius2 >> 32) & 0xFFu);
}

/* Inverse of the front-end imbalance in Q2.14 */
static void write_front(void) {
  double m10 = -tan(stim.imbalance_phase);
  double m11 = 1.0 / (stim.imbalance_gain * cos(stim.imbalance_phase));
  int32_t dc_i = (int32_t)lround(stim.dc_i);
  int32_t dc_q = (int32_t)lround(stim.dc_q);
  write_reg(EQR_DC, ((uint32_t)dc_i & 0xFFFu) | ((uint32_t)dc_q & 0xFFFu) << 16);
  write_reg(EQR_IQ_M0, 16384u);
  write_reg(EQR_IQ_M1, ((uint32_t)clamp16(16384.0 * m10) & 0xFFFFu) | (uint32_t)clamp16(16384.0 * m11) << 16);
  write_reg(EQR_DELAY, (uint32_t)stim.delay_cycles | (uint32_t)stim.delay_samples << 8);
}

/* Load the whole calibration into the shadow bank and swap it in */
static void configure(const struct profile *shape) {
  derive_calibration(shape);
  note("loading calibration and kernels");
  write_front();
  for (int tone = 0; tone < shape->tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < EQR_MAX_WINDOW; index++) write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
  }
  expect_reg(EQR_DELAY, (uint32_t)stim.delay_cycles | (uint32_t)stim.delay_samples << 8, 0xFFFFFFFFu);
  expect_reg(EQR_NCO_FREQ(shape->tones - 1), cal[shape->tones - 1].freq, 0xFFFFFFFFu);
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_SWAP, EQR_IRQ_SWAP);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

/* Measure, wait, branch and trigger, once per shot */
static void feedback_program(const struct profile *shape, int shots, int parity, int rtime_offset) {
  int mask = all_tones(shape->tones);
  uint32_t timeout = (uint32_t)(shape->length + stim.delay_cycles + 200);
  uint64_t program[] = {
      ins_set(1, shots),
      ins_setref(BASE_NOW, 16),
      ins_measure(BASE_TREF, 0, shape->readout_offset, 0, mask, shape->length),
      ins_wait(0, mask, timeout, 12),
      ins_branch(parity ? 1 : mask, mask, parity, EQR_POLICY_DEFAULT, 9, 7),
      ins_trig(BASE_RTIME, (uint32_t)rtime_offset, FEEDBACK_CHANNEL, 0x20, 0),
      ins_jump(10),
      ins_trig(BASE_RTIME, (uint32_t)rtime_offset, FEEDBACK_CHANNEL, 0x21, 1),
      ins_jump(10),
      ins_trig(BASE_RTIME, (uint32_t)rtime_offset, FEEDBACK_CHANNEL, 0x2F, 2),
      ins_loop(1, 1),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
}

static void run_to_halt(int limit, uint32_t state) {
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(4);
  wait_halt(limit, state);
}

/* Scenarios */
static void build_one_tone(void) {
  struct profile shape = {1, 128 <= EQR_MAX_WINDOW ? 128 : EQR_MAX_WINDOW, 3, 0, 1, 0};
  default_stim(1, shape.length);
  configure(&shape);
  feedback_program(&shape, 24, 0, 3);
  note("running 24 shots on tone 0");
  run_to_halt(40000, EQR_STATE_HALTED);
  drain(20000);
  expected_records = 24;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = 24;
}

static void build_eight_tones(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, 128 <= EQR_MAX_WINDOW ? 128 : EQR_MAX_WINDOW, 2, 0xAA & all_tones(tones), 16, 0};
  default_stim(tones, shape.length);
  stim.noise_sigma = 90.0;
  stim.dc_i = 23.0;
  stim.dc_q = -17.0;
  stim.imbalance_gain = 1.03;
  stim.imbalance_phase = 0.02;
  stim.saturation_fraction = 0.03;
  stim.gap_fraction = 0.02;
  configure(&shape);
  feedback_program(&shape, 1000, 1, 3);
  note("running 1000 shots on every tone");
  run_to_halt(400000, EQR_STATE_HALTED);
  drain(40000);
  expected_records = 1000 * tones;
  latency_exact = -1;
  latency_expected_count = 1000;
}

static void build_feedback(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, EQR_MAX_WINDOW, 1, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  configure(&shape);
  feedback_program(&shape, 12, 0, 3);
  note("running 12 shots with the trigger at RTIME + 3");
  run_to_halt(100000, EQR_STATE_HALTED);
  drain(20000);

  note("running with the trigger at RTIME + 2, expecting a LATE abort");
  feedback_program(&shape, 3, 0, 2);
  run_to_halt(100000, EQR_STATE_ABORTED);
  expect_reg(EQR_STATUS, EQR_STATE_ABORTED | EQR_ABORT_LATE << EQR_STATUS_CAUSE_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT);
  expect_reg(EQR_ERR(EQR_ERR_LATE), 1, 0xFFFFFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), 1, 0xFFFFFFFFu);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_ABORT, EQR_IRQ_ABORT);
  drain(20000);
  expected_records = 13 * tones;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = 12;
}

static void backpressure_program(const struct profile *shape, int shots, int period) {
  uint64_t program[] = {
      ins_set(1, shots),
      ins_setref(BASE_NOW, 40),
      ins_measure(BASE_TREF, 0, shape->readout_offset, 0, all_tones(shape->tones), shape->length),
      ins_setref(BASE_TREF, (uint32_t)period),
      ins_loop(1, 2),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
}

static void build_backpressure(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, 32, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.saturation_fraction = 0.05;
  configure(&shape);

  note("back-to-back windows, sink ready 90 percent");
  backpressure_program(&shape, 40, 32);
  sink(90);
  run_to_halt(40000, EQR_STATE_HALTED);
  drain(40000);

  note("windows every 48 cycles, sink ready 40 percent");
  backpressure_program(&shape, 40, 48);
  sink(40);
  run_to_halt(60000, EQR_STATE_HALTED);
  drain(40000);

  note("sink stalled for 500 cycles, then always ready");
  backpressure_program(&shape, 12, 64);
  sink(0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(500);
  sink(100);
  wait_halt(40000, EQR_STATE_HALTED);
  drain(40000);
  expected_records = 92 * tones;
  latency_exact = -1;
  latency_expected_count = -1;
}

/* Sixteen shots fill the record FIFO, so the seventeenth MEASURE must stall and go late */
static void build_credit_stall(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, 64, 0, 0, 1, 0};
  int shots_in_fifo = 128 / tones;
  default_stim(tones, shape.length);
  configure(&shape);
  backpressure_program(&shape, shots_in_fifo + 8, 64);
  sink(0);
  note("sink stalled until the program runs out of record credits");
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(64 * (shots_in_fifo + 8) + 400);
  expect_reg(EQR_STATUS, EQR_STATE_ABORTED | EQR_ABORT_LATE << EQR_STATUS_CAUSE_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT);
  expect_reg(EQR_NEXT_SHOT, (uint32_t)shots_in_fifo, 0xFFFFu);
  expect_reg(EQR_ERR(EQR_ERR_LATE), 1, 0xFFFFFFFFu);
  note("sink released, every armed shot delivers its records");
  sink(100);
  drain(20000);
  expected_records = shots_in_fifo * tones;
  latency_exact = -1;
  latency_expected_count = -1;
}

static void expect_cleared(void) {
  expect_reg(EQR_STATUS, 0, 0xFFFFFFFFu);
  expect_reg(EQR_NEXT_SHOT, 0, 0xFFFFFFFFu);
  expect_reg(EQR_START_PC, 0, 0xFFFFFFFFu);
  expect_reg(EQR_IRQ_STATUS, 0, 0xFFFFFFFFu);
  expect_reg(EQR_PEER_ENABLE, 0, 0xFFFFFFFFu);
  expect_reg(EQR_DC, 0, 0xFFFFFFFFu);
  expect_reg(EQR_NCO_FREQ(0), 0, 0xFFFFFFFFu);
  for (int index = 0; index < EQR_NUM_ERR; index++) expect_reg(EQR_ERR(index), 0, 0xFFFFFFFFu);
}

static void build_reset_mid_traffic(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, 64, 1, 0, 1, 0};
  default_stim(tones, shape.length);
  configure(&shape);
  feedback_program(&shape, 500, 1, 3);
  sink(50);
  note("resetting during shots");
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(1500);
  reset(3);
  expect_cleared();

  note("resetting with the sink stalled and records queued");
  configure(&shape);
  backpressure_program(&shape, 500, 64);
  sink(0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  for (int step = 0; step < 7; step++) {
    idle(100);
    read_reg(EQR_STATUS);
    read_reg(EQR_NEXT_SHOT);
  }
  read_reg(EQR_ERR(EQR_ERR_LATE));
  read_reg(EQR_ERR(EQR_ERR_ABORTED));
  reset(1);
  expect_cleared();

  note("reconfiguring and running again");
  sink(70);
  configure(&shape);
  feedback_program(&shape, 16, 1, 3);
  run_to_halt(40000, EQR_STATE_HALTED);
  drain(20000);
  expected_records = -1;
  latency_exact = -1;
  latency_expected_count = -1;
}

static void build_access_after_reset(void) {
  default_stim(1, 64);
  write_word(EQR_PROG(3), 0x0123456789ABCDEFull);
  write_reg(EQR_START_PC, 0x155);

  note("read in the first cycle after reset");
  reset(1);
  expect_reg(EQR_ID, EQR_ID_VALUE, 0xFFFFFFFFu);

  note("write and read back in the first cycle after reset");
  reset(5);
  write_reg(EQR_START_PC, 0x2AA);
  expect_reg(EQR_START_PC, 0x2AA, 0xFFFFFFFFu);

  note("program memory read with a wait state after reset");
  reset(2);
  expect_reg(EQR_PROG(3), 0x89ABCDEFu, 0xFFFFFFFFu);
  expect_reg(EQR_PROG(3) + 4, 0x01234567u, 0xFFFFFFFFu);
  expect_reg(EQR_START_PC, 0, 0xFFFFFFFFu);

  note("error response in the first cycle after reset");
  reset(3);
  expect_error_write(EQR_ID, 0);
  expect_reg(EQR_STATUS, 0, 0xFFFFFFFFu);
  expected_records = 0;
  latency_exact = -1;
  latency_expected_count = -1;
}

static void read_back(uint32_t addr, uint32_t written, uint32_t mask) {
  write_reg(addr, written);
  expect_reg(addr, written & mask, 0xFFFFFFFFu);
}

static void build_registers(void) {
  int tones = EQR_NUM_TONES;
  default_stim(1, 64);

  note("identification");
  expect_reg(EQR_ID, EQR_ID_VALUE, 0xFFFFFFFFu);
  expect_reg(EQR_BUILD,
             (uint32_t)EQR_NUM_TONES | (uint32_t)log2_int(EQR_MAX_WINDOW) << 4 | (uint32_t)EQR_NUM_PEERS << 8,
             0xFFFFFFFFu);

  note("shadow register read-back");
  static const uint32_t patterns[2] = {0xFFFFFFFFu, 0xA5C3965Au};
  for (int pass = 0; pass < 2; pass++) {
    uint32_t value = patterns[pass];
    read_back(EQR_DC, value, 0x0FFF0FFFu);
    read_back(EQR_IQ_M0, value, 0xFFFFFFFFu);
    read_back(EQR_IQ_M1, ~value, 0xFFFFFFFFu);
    read_back(EQR_DELAY, value, 0x3FFu);
    for (int tone = 0; tone < tones; tone++) {
      uint32_t pattern = value ^ (0x01010101u * (uint32_t)tone);
      read_back(EQR_NCO_FREQ(tone), pattern, 0xFFFFFFFFu);
      read_back(EQR_NCO_PHASE(tone), ~pattern, 0xFFFFFFFFu);
      read_back(EQR_INTEG(tone), pattern, 0x1FFFFu);
      read_back(EQR_DISC_SHIFT(tone), pattern, 0x3Fu);
      read_back(EQR_CENTRE_I(tone), pattern, 0x3FFFFu);
      read_back(EQR_CENTRE_Q(tone), ~pattern, 0x3FFFFu);
      read_back(EQR_ROT(tone), pattern, 0xFFFFFFFFu);
      read_back(EQR_B01(tone), pattern, 0xFFFFFFFFu);
      read_back(EQR_E01(tone), pattern, 0xFFFFFu);
      read_back(EQR_B02(tone), ~pattern, 0xFFFFFFFFu);
      read_back(EQR_E02(tone), ~pattern, 0xFFFFFu);
      read_back(EQR_B12(tone), pattern, 0xFFFFFFFFu);
      read_back(EQR_E12(tone), pattern, 0xFFFFFu);
      read_back(EQR_GUARD(tone), pattern, 0x1FFFFFu);
      read_back(EQR_CONF_LO(tone), ~pattern, 0x1FFFFFu);
      read_back(EQR_CONF_HI(tone), pattern, 0x1FFFFFu);
      read_back(EQR_RADIUS2_LO(tone), pattern, 0xFFFFFFFFu);
      read_back(EQR_RADIUS2_HI(tone), pattern, 0xFFu);
    }
    read_back(EQR_START_PC, value, 0x3FFu);
    read_back(EQR_NEXT_SHOT, value, 0xFFFFu);
    read_back(EQR_IRQ_ENABLE, value, 0x3Fu);
    read_back(EQR_PEER_ENABLE, value, (1u << EQR_NUM_PEERS) - 1u);
  }
  write_reg(EQR_IRQ_ENABLE, 0);
  write_reg(EQR_PEER_ENABLE, 0);
  write_reg(EQR_NEXT_SHOT, 0);

  note("bus errors");
  expect_error_write(EQR_ID, 0x12345678u);
  expect_error_write(EQR_BUILD, 0);
  expect_error_write(EQR_STATUS, 0);
  expect_error_write(EQR_IRQ_CODE, 0);
  expect_error_read(0x0028u);
  expect_error_read(0x00FCu);
  expect_error_read(0x0110u);
  expect_error_read(EQR_ERR(EQR_NUM_ERR));
  expect_error_read(EQR_TONE_BASE(0) + 0x48u);
  expect_error_read(0x2000u + 8u * 1024u);
  expect_error_write(0x0028u, 1);
  if (tones < 8) {
    expect_error_read(EQR_NCO_FREQ(tones));
    expect_error_write(EQR_NCO_FREQ(tones), 1);
    expect_error_read(EQR_KERNEL(tones, 0));
  } else {
    expect_error_read(EQR_TONE_BASE(8));
  }
  if (EQR_MAX_WINDOW < 512) {
    expect_error_read(EQR_KERNEL(0, EQR_MAX_WINDOW));
    expect_error_write(EQR_KERNEL(0, EQR_MAX_WINDOW), 1);
  }
  write_reg(EQR_START_PC, 0x21);
  expect_error_strobe(EQR_START_PC, 0x3FF, 0x1);
  expect_error_strobe(EQR_START_PC, 0x3FF, 0x7);
  expect_error_strobe(EQR_DC, 0x3FF, 0x0);
  expect_reg(EQR_START_PC, 0x21, 0xFFFFFFFFu);
  expect_reg(EQR_DC, patterns[1] & 0x0FFF0FFFu, 0xFFFFFFFFu);
  write_reg(EQR_START_PC, 0);

  note("error counters after reset and clear");
  for (int index = 0; index < EQR_NUM_ERR; index++) {
    expect_reg(EQR_ERR(index), 0, 0xFFFFFFFFu);
    write_reg(EQR_ERR(index), 1);
  }

  note("program access while running");
  uint64_t waiting[] = {ins_setref(BASE_NOW, 0), ins_waituntil(3000), ins_halt()};
  load_program(waiting, 3);
  expect_reg(EQR_PROG(1), (uint32_t)waiting[1], 0xFFFFFFFFu);
  expect_reg(EQR_PROG(1) + 4, (uint32_t)(waiting[1] >> 32), 0xFFFFFFFFu);
  write_reg(EQR_IRQ_ENABLE, EQR_IRQ_STOPPED);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(10);
  expect_reg(EQR_STATUS, EQR_STATE_RUNNING, EQR_STATUS_STATE_MASK);
  expect_error_read(EQR_PROG(0));
  expect_error_write(EQR_PROG(5), 0);
  expect_error_write(EQR_NEXT_SHOT, 7);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  expect_reg(EQR_STATUS, EQR_STATE_RUNNING, EQR_STATUS_STATE_MASK);
  write_reg(EQR_CTRL, EQR_CTRL_STOP);
  idle(4);
  expect_reg(EQR_STATUS, EQR_STATE_STOPPED, EQR_STATUS_STATE_MASK);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_STOPPED, EQR_IRQ_STOPPED);
  expect_reg(EQR_NEXT_SHOT, 0, 0xFFFFFFFFu);
  expect_reg(EQR_PROG(0), (uint32_t)waiting[0], 0xFFFFFFFFu);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  expect_reg(EQR_IRQ_STATUS, 0, 0xFFFFFFFFu);
  write_reg(EQR_ERR(EQR_ERR_ABORTED), 1);

  note("software interrupt and halt");
  uint64_t signalling[] = {ins_irq(0x5A), ins_halt()};
  load_program(signalling, 2);
  write_reg(EQR_IRQ_ENABLE, EQR_IRQ_SOFT | EQR_IRQ_HALT);
  run_to_halt(1000, EQR_STATE_HALTED);
  expect_reg(EQR_IRQ_CODE, 0x5A, 0xFFu);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_SOFT | EQR_IRQ_HALT, 0x3Fu);
  write_reg(EQR_IRQ_STATUS, EQR_IRQ_SOFT);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_HALT, 0x3Fu);
  write_reg(EQR_IRQ_STATUS, EQR_IRQ_HALT);
  expect_reg(EQR_IRQ_STATUS, 0, 0x3Fu);

  note("program error abort");
  uint64_t broken[] = {EQR_F_OP(15), ins_halt()};
  load_program(broken, 2);
  run_to_halt(1000, EQR_STATE_ABORTED);
  expect_reg(EQR_STATUS, EQR_STATE_ABORTED | EQR_ABORT_PROGRAM << EQR_STATUS_CAUSE_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT);
  write_reg(EQR_CTRL, EQR_CTRL_STOP);
  expect_reg(EQR_STATUS, EQR_STATE_ABORTED | EQR_ABORT_PROGRAM << EQR_STATUS_CAUSE_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), 1, 0xFFFFFFFFu);
  write_reg(EQR_ERR(EQR_ERR_ABORTED), 1);
  expect_reg(EQR_ERR(EQR_ERR_ABORTED), 0, 0xFFFFFFFFu);
  write_reg(EQR_IRQ_ENABLE, 0);
  expected_records = 0;
  latency_exact = -1;
  latency_expected_count = -1;
}

static void build_swap(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, EQR_MAX_WINDOW, 2, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  configure(&shape);
  uint32_t old_phase = cal[0].phase;

  uint64_t program[] = {
      ins_set(1, 4),
      ins_setref(BASE_NOW, 600),
      ins_measure(BASE_TREF, 0, shape.readout_offset, 0, all_tones(tones), shape.length),
      ins_wait(0, all_tones(tones), (uint32_t)(shape.length + 1000), 9),
      ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, 5, 5),
      ins_trig(BASE_RTIME, 3, FEEDBACK_CHANNEL, 0x30, 0),
      ins_loop(1, 1),
      ins_halt(),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);

  note("shadow writes while running, then a swap request mid-shot");
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(40);

  /* Turn the tone 0 NCO by a quarter turn and undo it in the discriminator, keeping the kernel */
  uint32_t new_phase = old_phase + 0x40000000u;
  int32_t centre_i = cal[0].centre_q;
  int32_t centre_q = -cal[0].centre_i;
  int32_t rot_re = -cal[0].rot_im;
  int32_t rot_im = cal[0].rot_re;
  write_reg(EQR_NCO_PHASE(0), new_phase);
  write_reg(EQR_ROT(0), ((uint32_t)rot_re & 0xFFFFu) | (uint32_t)rot_im << 16);
  write_reg(EQR_CENTRE_I(0), (uint32_t)centre_i & 0x3FFFFu);
  write_reg(EQR_CENTRE_Q(0), (uint32_t)centre_q & 0x3FFFFu);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  expect_reg(EQR_STATUS, EQR_STATUS_SWAP_PENDING | EQR_STATE_RUNNING,
             EQR_STATUS_SWAP_PENDING | EQR_STATUS_STATE_MASK);

  note("shadow writes while the swap is pending");
  expect_error_write(EQR_NCO_PHASE(0), old_phase + 0x1234u);
  expect_error_write(EQR_DC, 0x00010001u);
  expect_error_write(EQR_KERNEL(0, 0), 0);
  expect_reg(EQR_NCO_PHASE(0), new_phase, 0xFFFFFFFFu);
  expect_reg(EQR_DC, 0, 0xFFFFFFFFu);
  expect_reg(EQR_IRQ_STATUS, 0, EQR_IRQ_SWAP);

  note("swap applies between shots");
  wait_halt(40000, EQR_STATE_HALTED);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_SWAP, EQR_IRQ_SWAP);
  write_reg(EQR_NCO_PHASE(0), old_phase);
  expect_reg(EQR_NCO_PHASE(0), old_phase, 0xFFFFFFFFu);
  drain(20000);
  expected_records = 4 * tones;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = 4;
}

static const struct scenario scenarios[] = {
    {"registers", build_registers},
    {"access_after_reset", build_access_after_reset},
    {"one_tone", build_one_tone},
    {"eight_tones", build_eight_tones},
    {"feedback", build_feedback},
    {"backpressure", build_backpressure},
    {"swap", build_swap},
    {"reset_mid_traffic", build_reset_mid_traffic},
    {"credit_stall", build_credit_stall},
};

#define SCENARIO_COUNT ((int)(sizeof scenarios / sizeof scenarios[0]))

int eqr_scn_count(void) { return SCENARIO_COUNT; }

const char *eqr_scn_name(int index) { return index >= 0 && index < SCENARIO_COUNT ? scenarios[index].name : ""; }

int eqr_scn_open(const char *name, int seed) {
  op_count = 0;
  op_next = 0;
  op_current = 0;
  checks = 0;
  failures = 0;
  expected_records = -1;
  latency_exact = -1;
  latency_expected_count = -1;
  cycle_limit = 1000000;

  for (int index = 0; index < SCENARIO_COUNT; index++) {
    if (strcmp(name, scenarios[index].name) != 0) continue;
    scenario_name = scenarios[index].name;
    uint64_t hash = 1469598103934665603ull;
    for (const char *letter = name; *letter; letter++) hash = (hash ^ (uint8_t)*letter) * 1099511628211ull;
    scenarios[index].build();
    eqr_stim_open(&stim, hash ^ (uint64_t)(uint32_t)seed);
    printf("[%s] %d host operations, seed %d\n", scenario_name, op_count, seed);
    return 1;
  }
  scenario_name = "none";
  return 0;
}

int eqr_scn_next_op(int *kind, int *addr, uint32_t *data) {
  while (op_next < op_count && ops[op_next].note) {
    printf("[%s] %s\n", scenario_name, ops[op_next].note);
    op_next++;
  }
  if (op_next >= op_count) {
    op_current = 0;
    *kind = EQR_OP_END;
    *addr = 0;
    *data = 0;
    return 0;
  }
  op_current = &ops[op_next++];
  *kind = op_current->kind;
  *addr = op_current->addr;
  *data = op_current->data;
  if (op_current->kind == EQR_OP_TS_JUMP) eqr_stim_jump((int64_t)op_current->data);
  return 1;
}

int eqr_scn_strobe(void) {
  return op_current && op_current->kind == EQR_OP_APB_WRITE ? op_current->strobe : 0xF;
}

int eqr_scn_cycle_limit(void) { return cycle_limit; }

/* Check a completed access of the current operation */
void eqr_scn_read_result(int addr, uint32_t data, int slverr) {
  if (!op_current || !op_current->check) return;
  char text[160];
  if (op_current->check == 2) {
    snprintf(text, sizeof text, "access to 0x%04x gives PSLVERR", (unsigned)addr);
    check(slverr == 1, text);
    return;
  }
  snprintf(text, sizeof text, "read 0x%04x = 0x%08x, expected 0x%08x under mask 0x%08x%s", (unsigned)addr, data,
           op_current->expect, op_current->mask, slverr ? " (PSLVERR)" : "");
  check(!slverr && ((data ^ op_current->expect) & op_current->mask) == 0, text);
}

static int compare_int(const void *left, const void *right) {
  return *(const int *)left - *(const int *)right;
}

void eqr_scn_close(int records_seen, int *checks_out, int *failures_out) {
  char text[160];

  /* Record count from the armed shots and enabled tones */
  if (expected_records >= 0) {
    snprintf(text, sizeof text, "records seen %d, expected %d", records_seen, expected_records);
    check(records_seen == expected_records, text);
  }

  /* Feedback latency at the ports */
  static int values[EQR_STIM_MAX_LATENCIES];
  int count = eqr_stim_latencies(values, EQR_STIM_MAX_LATENCIES);
  if (count > 0) {
    qsort(values, (size_t)count, sizeof values[0], compare_int);
    printf("[%s] feedback latency over %d triggers: min %d, median %d, max %d cycles\n", scenario_name, count,
           values[0], values[count / 2], values[count - 1]);
  }
  if (latency_expected_count >= 0) {
    snprintf(text, sizeof text, "feedback triggers measured %d, expected %d", count, latency_expected_count);
    check(count == latency_expected_count, text);
  }
  if (count > 0 && latency_exact >= 0) {
    snprintf(text, sizeof text, "every feedback latency is %d cycles", latency_exact);
    check(values[0] == latency_exact && values[count - 1] == latency_exact, text);
    snprintf(text, sizeof text, "feedback latency within %d cycles", LATENCY_LIMIT);
    check(values[count - 1] <= LATENCY_LIMIT, text);
  }

  int shots, saturated, gapped, decayed;
  eqr_stim_counts(&shots, &saturated, &gapped, &decayed);
  printf("[%s] feedline: %d shots, %d with saturation bursts, %d with valid gaps, %d tones decayed\n", scenario_name,
         shots, saturated, gapped, decayed);

  *checks_out = checks;
  *failures_out = failures;
}
