/* Eder-QRS model known-answer tests */
#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_dpi.h"
#include "eqr_model.h"
#include "../../sw/eqr_regs.h"

static int passed, failed;

static void check(int ok, const char *what) {
  if (ok) {
    passed++;
    printf("  pass  %s\n", what);
  } else {
    failed++;
    printf("  FAIL  %s\n", what);
  }
}

static void check_value(long long seen, long long expected, const char *what) {
  char text[160];
  snprintf(text, sizeof(text), "%s (expected %lld, got %lld)", what, expected, seen);
  check(seen == expected, text);
}

/* CRC by polynomial long division over x^8 + x^5 + x^3 + x^2 + x + 1 */
static unsigned crc_division(unsigned byte) {
  unsigned remainder = ((byte ^ 0xFF) & 0xFF) << 8;
  for (int bit = 15; bit >= 8; bit--)
    if (remainder & (1u << bit)) remainder ^= 0x12Fu << (bit - 8);
  return remainder & 0xFF;
}

static void test_crc(void) {
  printf("crc: known bytes\n");
  check_value(eqr_crc8(0x00), 0x42, "CRC of 0x00 worked by hand");
  int all = 1;
  for (unsigned b = 0; b < 256; b++)
    if (eqr_crc8(b) != crc_division(b)) all = 0;
  check(all, "CRC of all 256 bytes equals long division");
  check_value(eqr_frame(1, 1, 0), (0x14 << 8) | crc_division(0x14), "frame seq 1, state 1");
  check_value(eqr_frame(15, 2, 1), (0xFA << 8) | crc_division(0xFA), "frame seq 15, state 2, flagged");
}

static void test_rounding(void) {
  printf("arithmetic: rounding and saturation\n");
  check_value(eqr_rnd(3, 1), 2, "rnd(3, 1)");
  check_value(eqr_rnd(-3, 1), -1, "rnd(-3, 1)");
  check_value(eqr_rnd(-1, 1), 0, "rnd(-1, 1) rounds half up");
  check_value(eqr_rnd(-5, 0), -5, "rnd(x, 0)");
  check_value(eqr_sat(9000, 14), 8191, "sat to 14 bits, high");
  check_value(eqr_sat(-9000, 14), -8192, "sat to 14 bits, low");
  check_value(eqr_sext(0xFFF, 12), -1, "sign extension of 12 bits");
}

static void test_nco(void) {
  printf("nco: table and corrected outputs\n");
  check_value(eqr_nco_table(0), 101, "T[0]");
  check_value(eqr_nco_table(1), 302, "T[1]");
  check_value(eqr_nco_table(128), 23241, "T[128]");
  check_value(eqr_nco_table(255), 32767, "T[255]");

  int s, c;
  eqr_nco(0, &s, &c);
  check(abs(s) <= 1 && c == 32767, "phase 0 gives sine 0 and cosine 32767");
  eqr_nco(0x40000000u, &s, &c);
  check(s == 32767 && abs(c) <= 1, "quarter turn gives sine 32767");
  eqr_nco(0x80000000u, &s, &c);
  check(abs(s) <= 1 && c == -32767, "half turn gives cosine -32767");

  double worst = 0;
  uint32_t phase = 12345;
  for (int i = 0; i < 200000; i++) {
    phase = phase * 1664525u + 1013904223u;
    eqr_nco(phase, &s, &c);
    double angle = 2 * EQR_PI * phase / 4294967296.0;
    worst = fmax(worst, fabs(s - 32767 * sin(angle)));
    worst = fmax(worst, fabs(c - 32767 * cos(angle)));
  }
  printf("  nco: largest error against exact sine %.3f LSB\n", worst);
  /* Table rounding 0.5, correction rounding 0.5 and the dropped second-order term 0.154 */
  check(worst <= 1.16, "NCO within 1.16 LSB of 32767 sin and cos");
}

static void test_correction(void) {
  printf("front: IQ correction\n");
  struct cal_bank bank;
  memset(&bank, 0, sizeof(bank));
  bank.iq_m0 = 16384;
  bank.iq_m1 = 16384u << 16;
  int i_out, q_out, clipped;
  double ideal_i, ideal_q;
  eqr_correct(&bank, 1000, -2048, &i_out, &q_out, &clipped, &ideal_i, &ideal_q);
  check(i_out == 1000 && q_out == -2048 && !clipped, "identity passes samples through");

  bank.dc = (0xFFFu << 16) | 10;
  bank.iq_m0 = 0x10000u | 32767;
  eqr_correct(&bank, 2047, 5, &i_out, &q_out, &clipped, &ideal_i, &ideal_q);
  /* I' = rnd(32767 * 2037 + 1 * 6, 14) = rnd(66746385, 14) = 4074 */
  check_value(i_out, 4074, "DC and matrix, I");
  check_value(q_out, 6, "DC and matrix, Q");

  bank.dc = 0x08000800u;
  bank.iq_m0 = 0x7FFF7FFFu;
  eqr_correct(&bank, 2047, 2047, &i_out, &q_out, &clipped, &ideal_i, &ideal_q);
  check(i_out == 8191 && clipped, "correction clips to 8191 and reports it");
}

static void test_discriminator(void) {
  printf("discriminator: hand-worked case\n");
  struct tone_cal tc;
  memset(&tc, 0, sizeof(tc));
  tc.centre_i = 100;
  tc.rot = 16384;
  tc.b01 = 16384;
  tc.e01 = (uint32_t)(-50) & 0xFFFFF;
  tc.b02 = 16384u << 16;
  tc.b12 = 32767u << 16;
  tc.e12 = 10;
  tc.guard = 30;
  tc.conf_lo = 35;
  tc.conf_hi = 45;
  tc.radius2_lo = 42499;

  struct disc_cal dc;
  struct disc_out out;
  eqr_disc_decode(&tc, &dc);
  eqr_discriminate(&dc, 300, -50, &out);
  /* u 200, v -50, s01 50, s02 -25, s12 -40: state 1 with margin 40 */
  check_value(out.fixed_state, 1, "fixed-point state");
  check_value(out.fixed_conf, 2, "fixed-point confidence");
  check_value(out.fixed_flags, FLAG_OUTLIER, "fixed-point flags (outlier only)");
  check_value(out.state, 1, "double-precision state");
  check(fabs(out.margin - 39.9985) < 1e-3, "double-precision margin 39.9985");
  check(!out.state_uncertain, "state is outside the guard band");

  tc.radius2_lo = 42500;
  eqr_disc_decode(&tc, &dc);
  eqr_discriminate(&dc, 300, -50, &out);
  check(!(out.fixed_flags & FLAG_OUTLIER), "radius equal to radius2 is not an outlier");
  check(out.uncertain_flags & FLAG_OUTLIER, "radius at radius2 is masked");

  eqr_discriminate(&dc, 300, 22, &out);
  /* v 22: s02 = 11, s12 = 21.99, s01 = 50: state 1 with margin 21.99, inside the guard */
  check(out.flags & FLAG_GUARD, "margin below guard sets GUARD");
  check(out.state_uncertain, "state inside the guard band is masked");

  eqr_discriminate(&dc, 1LL << 40, 0, &out);
  check(out.fixed_flags & FLAG_SATURATED, "large sum saturates z");
}

static void test_early(void) {
  printf("integrator: early-decision compare\n");
  check_value(eqr_early_compare(1000 << 4, -5, 1000, 4), 1, "at hi decides 1");
  check_value(eqr_early_compare((1000 << 4) - 1, -5, 1000, 4), -1, "below hi undecided");
  check_value(eqr_early_compare(-5 * 16, -5, 1000, 4), 0, "at lo decides 0");
  check_value(eqr_early_compare(-5 * 16 + 1, -5, 1000, 4), -1, "above lo undecided");
}

/* Bench stand-in for the end-to-end cases */
#define BASE_TS 1000
#define TONE_FREQ 0x0A3D70A4u
#define AMPLITUDE 1000

static int64_t bench_ts;
static int frames_on_port[8];
static int frame_data[8];

static void adc_sample(int64_t ts, int *adc_i, int *adc_q) {
  for (int j = 0; j < 4; j++) {
    uint32_t phi = (uint32_t)((uint64_t)TONE_FREQ * (uint64_t)(4 * ts + j));
    double angle = 2 * EQR_PI * phi / 4294967296.0;
    adc_i[j] = (int)lround(AMPLITUDE * cos(angle));
    adc_q[j] = (int)lround(AMPLITUDE * sin(angle));
  }
}

static void run(int cycles) {
  for (int i = 0; i < cycles; i++) {
    int adc_i[4], adc_q[4];
    adc_sample(bench_ts, adc_i, adc_q);
    eqr_model_cycle(bench_ts, 0, 1, adc_i, adc_q, 0, frames_on_port, frame_data);
    memset(frames_on_port, 0, sizeof(frames_on_port));
    bench_ts++;
  }
}

static int apb(int write, int addr, uint32_t data, uint32_t *rdata) {
  uint32_t value = 0;
  int slverr = 0, check_flag = 0;
  eqr_model_apb(bench_ts - 1, write, addr, data, &value, &slverr, &check_flag);
  if (rdata) *rdata = value;
  run(1);
  return slverr;
}

static void write64(int addr, uint64_t word) {
  apb(1, addr, (uint32_t)word, NULL);
  apb(1, addr + 4, (uint32_t)(word >> 32), NULL);
}

static void start_from_reset(void) {
  for (int i = 0; i < 3; i++) eqr_model_reset();
  bench_ts = BASE_TS;
  run(3);
}

static void load_calibration(int early) {
  apb(1, EQR_IQ_M0, 16384, NULL);
  apb(1, EQR_IQ_M1, 16384u << 16, NULL);
  apb(1, EQR_DELAY, 2, NULL);
  apb(1, EQR_NCO_FREQ(0), TONE_FREQ, NULL);
  apb(1, EQR_DISC_SHIFT(0), 31, NULL);
  apb(1, EQR_ROT(0), 16384, NULL);
  apb(1, EQR_B01(0), 32767, NULL);
  apb(1, EQR_E01(0), (uint32_t)(-30000) & 0xFFFFF, NULL);
  apb(1, EQR_B12(0), (uint32_t)(-32767) & 0xFFFF, NULL);
  apb(1, EQR_GUARD(0), 100, NULL);
  apb(1, EQR_CONF_LO(0), 1000, NULL);
  apb(1, EQR_CONF_HI(0), 10000, NULL);
  apb(1, EQR_RADIUS2_HI(0), 0xFF, NULL);
  /* Early decision at hi 1 and thr_shift 20, which the first window cycle already passes */
  uint64_t thresholds = early ? (1ull << 48) | (0x8000ull << 32) : 0;
  if (early) apb(1, EQR_INTEG(0), EQR_INTEG_EARLY_EN | (20u << EQR_INTEG_THR_SHIFT_SHIFT) | 1, NULL);
  for (int k = 0; k < 32; k++) write64((int)EQR_KERNEL(0, k), 32767 | thresholds);
  apb(1, EQR_CTRL, EQR_CTRL_SWAP, NULL);
  run(4);
}

static uint64_t measure(int t, int length) {
  return EQR_F_OP(EQR_OP_MEASURE) | EQR_F_CHANNEL(1) | EQR_F_WAVEFORM(5) | EQR_F_REG(0) |
         EQR_F_TONES(1) | EQR_F_LENGTH(length) | EQR_F_T(t);
}

static uint64_t trig_rtime(int channel, int t) {
  return EQR_F_OP(EQR_OP_TRIG) | EQR_F_BASE(1) | EQR_F_CHANNEL(channel) | EQR_F_T(t);
}

static void test_feedback(int early) {
  printf("end to end: MEASURE, WAIT, BRANCH, TRIG at RTIME + 3, SEND, %s\n",
         early ? "early decision on the first eligible cycle" : "full window");
  start_from_reset();
  load_calibration(early);

  uint64_t program[] = {
      EQR_F_OP(EQR_OP_SETREF) | EQR_F_BASE(2) | EQR_F_T(10),
      measure(0, 32),
      EQR_F_OP(EQR_OP_WAIT) | EQR_F_REG(0) | EQR_F_TONES(1) | EQR_F_TIMEOUT_TARGET(10) |
          EQR_F_T(1000),
      EQR_F_OP(EQR_OP_BRANCH) | EQR_F_VALUE(1) | EQR_F_MASK(1) | EQR_F_POLICY_TARGET(8) |
          EQR_F_TAKEN_TARGET(6),
      trig_rtime(2, 3),
      EQR_F_OP(EQR_OP_HALT),
      trig_rtime(3, 3),
      EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_TONE(0),
      EQR_F_OP(EQR_OP_HALT),
      EQR_F_OP(EQR_OP_HALT),
      EQR_F_OP(EQR_OP_HALT),
  };
  for (int i = 0; i < (int)(sizeof(program) / sizeof(program[0])); i++)
    write64((int)EQR_PROG(i), program[i]);

  int64_t start_ts = bench_ts - 1;
  apb(1, EQR_CTRL, EQR_CTRL_START, NULL);
  run(150);

  /* SETREF runs 3 cycles after START, so the readout leaves at start + 13 */
  int64_t readout = start_ts + 13;
  int64_t last_sample_cycle = readout + 2 + (early ? 0 : 31);
  int64_t ts;
  int channel, waveform, offset;
  check(eqr_model_pop_trigger(&ts, &channel, &waveform, &offset), "readout trigger predicted");
  check_value(ts, readout, "readout trigger time");
  check(channel == 1 && waveform == 5 && offset == 0, "readout trigger channel and waveform");
  check(eqr_model_pop_trigger(&ts, &channel, &waveform, &offset), "feedback trigger predicted");
  check_value(channel, 3, "feedback trigger takes the state-1 branch");
  check_value(ts - last_sample_cycle, 15, "feedback latency in cycles");

  uint64_t beat0, beat1, mask0;
  int iq_tol;
  check(eqr_model_pop_record(&beat0, &beat1, &mask0, &iq_tol), "record predicted");
  check_value(beat0 & 0xF, 1, "record type");
  check_value((beat0 >> 24) & 3, 1, "record state");
  check_value((beat0 >> 26) & 3, 3, "record confidence");
  check_value((beat0 >> 28) & 0x7FF, early ? EQR_FLAG_EARLY : 0, "record flags");
  check_value((beat0 >> 39) & 0x1FF, early ? 0 : 31, "record decision cycle");
  if (early) {
    check_value(eqr_m.early_count, 1, "early result counted");
    return;
  }
  check_value(mask0, ~0ull, "record fully checked");
  check_value(iq_tol, 2, "IQ tolerance");

  /* Ideal integrated I from the same ADC samples with exact sine and cosine */
  double sum_i = 0, sum_q = 0;
  for (int64_t n = 4 * (readout + 2); n < 4 * (readout + 2) + 128; n++) {
    int adc_i[4], adc_q[4];
    adc_sample(n / 4, adc_i, adc_q);
    uint32_t phi = (uint32_t)((uint64_t)TONE_FREQ * (uint64_t)n);
    double angle = 2 * EQR_PI * phi / 4294967296.0;
    double x = adc_i[n % 4], y = adc_q[n % 4];
    sum_i += 32767.0 * 32767.0 * (x * cos(angle) + y * sin(angle));
    sum_q += 32767.0 * 32767.0 * (y * cos(angle) - x * sin(angle));
  }
  double scale = ldexp(1.0, -eqr_acc_w() + 32);
  int32_t iq_i = (int32_t)(beat1 & 0xFFFFFFFF), iq_q = (int32_t)(beat1 >> 32);
  double ideal_i = floor(sum_i * scale + 0.5), ideal_q = floor(sum_q * scale + 0.5);
  printf("  integrated I %d, ideal %.0f; Q %d, ideal %.0f\n", iq_i, ideal_i, iq_q, ideal_q);
  check(fabs(iq_i - ideal_i) < 1e-4 * fabs(ideal_i), "integrated I within 1e-4 of the ideal sum");
  check_value((long long)eqr_m.max_dev_ideal,
              (long long)fmax(fabs(iq_i - ideal_i), fabs(iq_q - ideal_q)),
              "tracked deviation from the ideal model");

  int frame;
  check(eqr_model_pop_frame(&ts, &frame), "SEND frame predicted");
  check_value(ts, last_sample_cycle + 12 + 2 + 2, "SEND frame time");
  check_value(frame, eqr_frame(0, 1, 0), "SEND frame carries state 1");

  uint32_t status;
  apb(0, EQR_STATUS, 0, &status);
  check_value(status & 3, EQR_STATE_HALTED, "program halted");
  check_value(eqr_model_irq(), 0, "irq low with no enables");
}

static void test_late_and_timeout(void) {
  printf("end to end: timeout path, ORDER abort and ABORTED null window\n");
  start_from_reset();
  load_calibration(0);

  uint64_t program[] = {
      EQR_F_OP(EQR_OP_SETREF) | EQR_F_BASE(2),
      measure(200, 32),
      EQR_F_OP(EQR_OP_WAIT) | EQR_F_REG(0) | EQR_F_TONES(1) | EQR_F_TIMEOUT_TARGET(5) | EQR_F_T(20),
      EQR_F_OP(EQR_OP_HALT),
      EQR_F_OP(EQR_OP_HALT),
      EQR_F_OP(EQR_OP_SETREF) | EQR_F_BASE(2),
      EQR_F_OP(EQR_OP_TRIG) | EQR_F_CHANNEL(6) | EQR_F_T(3),
      EQR_F_OP(EQR_OP_TRIG) | EQR_F_CHANNEL(7) | EQR_F_T(5),
      EQR_F_OP(EQR_OP_TRIG) | EQR_F_CHANNEL(8) | EQR_F_T(5),
  };
  for (int i = 0; i < (int)(sizeof(program) / sizeof(program[0])); i++)
    write64((int)EQR_PROG(i), program[i]);
  int64_t start_ts = bench_ts - 1;
  apb(1, EQR_CTRL, EQR_CTRL_START, NULL);
  run(60);

  /* WAIT starts at start + 5, the timeout path at start + 27, its trigger 3 later */
  int64_t ts;
  int channel, waveform, offset;
  int got = eqr_model_pop_trigger(&ts, &channel, &waveform, &offset);
  check(got && channel == 6, "timeout path trigger scheduled");
  check_value(ts - start_ts, 30, "timeout path trigger time");
  check(!eqr_model_pop_trigger(&ts, &channel, &waveform, &offset),
        "triggers discarded by the ORDER abort never leave");

  uint32_t status;
  apb(0, EQR_STATUS, 0, &status);
  check_value(status & 3, EQR_STATE_ABORTED, "program aborted");
  check_value((status >> 4) & 15, EQR_ABORT_ORDER, "abort cause ORDER");
  check_value((status >> 8) & 0x3FF, 8, "abort PC");
  uint32_t count;
  apb(0, (int)EQR_ERR(EQR_ERR_ORDER), 0, &count);
  check_value(count, 1, "ORDER counter");

  uint64_t beat0, beat1, mask0;
  int iq_tol;
  check(eqr_model_pop_record(&beat0, &beat1, &mask0, &iq_tol), "null record predicted");
  check_value((beat0 >> 24) & 3, 3, "null record state NONE");
  check_value((beat0 >> 28) & 0x7FF, EQR_FLAG_ABORTED, "null record flagged ABORTED");
  check_value(beat1, 0, "null record IQ zero");
}

static void send_peer(int data) {
  frames_on_port[0] = 1;
  frame_data[0] = data;
  run(1);
}

static void test_link(void) {
  if (NUM_PEERS == 0) return;
  printf("link: receive checks and peer WAIT\n");
  start_from_reset();
  apb(1, EQR_PEER_ENABLE, 1, NULL);

  /* Expect sequence 6: frame 3 is older and dropped, frame 6 completes marked */
  uint64_t program[] = {
      EQR_F_OP(EQR_OP_SET) | EQR_F_REG(2) | EQR_F_IMM(6),
      EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_REG(2) | EQR_F_TIMEOUT_TARGET(5) |
          EQR_F_T(40),
      EQR_F_OP(EQR_OP_BRANCH) | EQR_F_MASK(1) | EQR_F_VALUE(1) | EQR_F_POLICY_TARGET(6) |
          EQR_F_TAKEN_TARGET(5),
      EQR_F_OP(EQR_OP_HALT),
      EQR_F_OP(EQR_OP_HALT),
      EQR_F_OP(EQR_OP_HALT),
      EQR_F_OP(EQR_OP_TRIG) | EQR_F_BASE(1) | EQR_F_CHANNEL(9) | EQR_F_T(6),
      EQR_F_OP(EQR_OP_HALT),
  };
  for (int i = 0; i < (int)(sizeof(program) / sizeof(program[0])); i++)
    write64((int)EQR_PROG(i), program[i]);
  int64_t start_ts = bench_ts - 1;
  apb(1, EQR_CTRL, EQR_CTRL_START, NULL);
  send_peer(eqr_frame(3, 1, 0));
  send_peer(eqr_frame(4, 1, 0) ^ 1);
  send_peer(eqr_frame(6, 1, 0));
  run(30);

  /* WAIT starts at start + 4 and drops frame 3, frame 6 is visible at start + 6, and the
     BRANCH successor waits until start + 9 */
  int64_t ts;
  int channel, waveform, offset;
  int got = eqr_model_pop_trigger(&ts, &channel, &waveform, &offset);
  check(got && channel == 9, "marked frame takes the policy path");
  check_value(ts - start_ts, 12, "policy path trigger time");

  uint32_t count;
  apb(0, (int)EQR_ERR(EQR_ERR_CRC), 0, &count);
  check_value(count, 1, "CRC error counted");
  apb(0, (int)EQR_ERR(EQR_ERR_LOST_FRAMES), 0, &count);
  check_value(count, 2, "lost frames counted");
}

/* Sequencer timing and queue release */
#define MARK_CHANNEL 7
#define JUMP_TS 100

static void load_words(const uint64_t *words, int count) {
  for (int i = 0; i < count; i++) write64((int)EQR_PROG(i), words[i]);
}

/* Start the program and return the timestamp of the cycle in which the START write completes */
static int64_t start_program(unsigned pc) {
  apb(1, EQR_START_PC, pc, NULL);
  int64_t start_ts = bench_ts - 1;
  apb(1, EQR_CTRL, EQR_CTRL_START, NULL);
  return start_ts;
}

/* Time of the first predicted trigger on a channel, -1 if none */
static int64_t trigger_on(int channel) {
  int64_t ts, found = -1;
  int seen_channel, waveform, offset;
  while (eqr_model_pop_trigger(&ts, &seen_channel, &waveform, &offset))
    if (seen_channel == channel && found < 0) found = ts;
  return found;
}

static uint32_t read_status(void) {
  uint32_t status;
  apb(0, EQR_STATUS, 0, &status);
  return status;
}

static void check_abort(uint32_t status, unsigned cause, unsigned pc, const char *what) {
  char text[160];
  snprintf(text, sizeof(text), "%s: aborted, cause %u, PC %u (STATUS 0x%05x)", what, cause, pc, status);
  check((status & 3) == EQR_STATE_ABORTED && ((status >> 4) & 15) == cause && ((status >> 8) & 0x3FF) == pc,
        text);
}

static uint64_t op_word(unsigned op) { return EQR_F_OP(op); }

static uint64_t trig_tref(int channel, int t) { return EQR_F_OP(EQR_OP_TRIG) | EQR_F_CHANNEL(channel) | EQR_F_T(t); }

static uint64_t waituntil(int t) { return EQR_F_OP(EQR_OP_WAITUNTIL) | EQR_F_T(t); }

static uint64_t setref_now(int t) { return EQR_F_OP(EQR_OP_SETREF) | EQR_F_BASE(2) | EQR_F_T(t); }

static uint64_t set_reg(int reg, int imm) { return EQR_F_OP(EQR_OP_SET) | EQR_F_REG(reg) | EQR_F_IMM(imm); }

static uint64_t wait_tone(int timeout, int target) {
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_REG(0) | EQR_F_TONES(1) | EQR_F_TIMEOUT_TARGET(target) | EQR_F_T(timeout);
}

/* WAIT start and completion, BRANCH successor and minimum TRIG offset */
struct wait_case {
  int waituntil;
  int value;
  int offset;
  int expect;
  const char *title;
};

/* TREF is start + 13, the window's last ADC cycle start + 46 and its result is in the slot at start + 58 */
static const struct wait_case wait_cases[] = {
    {60, 0, 4, 78, "WAIT done at once, BRANCH falls through, TRIG at RTIME + 4"},
    {60, 0, 3, -5, "WAIT done at once, BRANCH falls through, TRIG at RTIME + 3 is late"},
    {60, 1, 5, 79, "WAIT done at once, BRANCH taken, TRIG at RTIME + 5"},
    {60, 1, 4, -7, "WAIT done at once, BRANCH taken, TRIG at RTIME + 4 is late"},
    {43, 1, 6, 64, "WAIT done 1 cycle after its start, TRIG at RTIME + 6"},
    {42, 0, 5, 63, "WAIT done 2 cycles after its start, TRIG at RTIME + 5"},
    {42, 0, 4, -5, "WAIT done 2 cycles after its start, TRIG at RTIME + 4 is late"},
    {41, 1, 4, 62, "WAIT done 3 cycles after its start, TRIG at RTIME + 4"},
    {40, 0, 3, 61, "WAIT done 4 cycles after its start, TRIG at RTIME + 3"},
};

static void test_wait_timing(void) {
  printf("sequencer: WAIT and BRANCH successor timing\n");
  for (int c = 0; c < (int)(sizeof(wait_cases) / sizeof(wait_cases[0])); c++) {
    const struct wait_case *wc = &wait_cases[c];
    start_from_reset();
    load_calibration(0);
    uint64_t program[] = {
        setref_now(10),
        measure(0, 32),
        waituntil(wc->waituntil),
        wait_tone(100, 9),
        EQR_F_OP(EQR_OP_BRANCH) | EQR_F_VALUE(wc->value) | EQR_F_MASK(1) | EQR_F_POLICY_TARGET(9) |
            EQR_F_TAKEN_TARGET(7),
        trig_rtime(2, wc->offset),
        op_word(EQR_OP_HALT),
        trig_rtime(3, wc->offset),
        op_word(EQR_OP_HALT),
        EQR_F_OP(EQR_OP_IRQ) | EQR_F_CODE(0x7E),
        op_word(EQR_OP_HALT),
    };
    load_words(program, (int)(sizeof(program) / sizeof(program[0])));
    int64_t start_ts = start_program(0);
    run(120);

    int channel = wc->value ? 3 : 2;
    int64_t fired = trigger_on(channel);
    uint32_t status = read_status();
    char text[160];
    if (wc->expect > 0) {
      snprintf(text, sizeof(text), "%s: trigger at start + %d", wc->title, wc->expect);
      check_value(fired - start_ts, wc->expect, text);
      check_value(status & 3, EQR_STATE_HALTED, "program halted");
    } else {
      check(fired < 0, "no dependent trigger");
      check_abort(status, EQR_ABORT_LATE, (unsigned)-wc->expect, wc->title);
    }
  }
}

/* Sixteen triggers 3 cycles apart from TREF + 40, then the TRIG under test */
static int64_t queue_program(int last_t) {
  uint64_t program[24];
  int count = 0;
  program[count++] = setref_now(0);
  for (int entry = 0; entry < 16; entry++) program[count++] = trig_tref(1, 40 + 3 * entry);
  program[count++] = trig_tref(2, last_t);
  program[count++] = setref_now(0);
  program[count++] = waituntil(100);
  program[count++] = trig_tref(MARK_CHANNEL, 110);
  program[count++] = op_word(EQR_OP_HALT);
  load_words(program, count);
  return start_program(0);
}

static void test_trigger_queue(void) {
  printf("sequencer: trigger queue entry release\n");

  /* TREF is start + 3 and the first queued trigger is due at start + 43 */
  start_from_reset();
  int64_t start_ts = queue_program(300);
  run(200);
  check_value(trigger_on(MARK_CHANNEL) - start_ts, 43 + 1 + 110, "stalled TRIG takes the entry at start + 43");

  start_from_reset();
  start_ts = queue_program(42);
  run(200);
  int64_t fired = trigger_on(2);
  check_value(fired - start_ts, 45, "stalled TRIG for 2 cycles after the release is accepted");
  check_value(read_status() & 3, EQR_STATE_HALTED, "program halted");

  start_from_reset();
  start_ts = queue_program(41);
  run(200);
  check(trigger_on(2) < 0, "stalled TRIG for 1 cycle after the release never leaves");
  check_abort(read_status(), EQR_ABORT_LATE, 17, "stalled TRIG for 1 cycle after the release");
}

/* Four windows 40 cycles apart from TREF + 100, a WAITUNTIL and the fifth MEASURE */
static void test_window_queue(void) {
  printf("sequencer: window queue entry release\n");

  /* TREF is start + 3, the oldest window's first sample is on the port at start + 105, it leaves
     the queue at start + 106 and its entry is free at start + 107 */
  static const int arrivals[] = {9, 105, 106, 107};
  for (int c = 0; c < 4; c++) {
    start_from_reset();
    load_calibration(0);
    uint64_t program[] = {
        setref_now(0),
        measure(100, 32),
        measure(140, 32),
        measure(180, 32),
        measure(220, 32),
        waituntil(arrivals[c] - 4),
        measure(260, 32),
        setref_now(0),
        trig_tref(MARK_CHANNEL, 50),
        op_word(EQR_OP_HALT),
    };
    load_words(program, (int)(sizeof(program) / sizeof(program[0])));
    int64_t start_ts = start_program(0);
    run(400);
    char text[160];
    snprintf(text, sizeof(text), "fifth MEASURE reached at start + %d executes at start + 107", arrivals[c]);
    check_value(trigger_on(MARK_CHANNEL) - start_ts, 107 + 1 + 50, text);
  }
}

/* TIMEBASE abort address: straight code, a SEND, a JUMP bubble and a stalled WAITUNTIL */
struct jump_case {
  int abort_at;
  unsigned pc;
  int frames;
  const char *title;
};

static const struct jump_case jump_cases[] = {
    {2, 1, 0, "before the first instruction"},
    {3, 1, 0, "on the first instruction"},
    {5, 3, 1, "on a SEND, which is sent"},
    {8, 8, 1, "in the bubble after a JUMP"},
    {9, 8, 1, "on the JUMP target"},
    {20, 9, 1, "on a stalled WAITUNTIL"},
};

static void test_timebase_pc(void) {
  printf("sequencer: TIMEBASE abort address\n");
  uint64_t program[] = {
      op_word(EQR_OP_HALT),
      set_reg(7, 1),
      set_reg(7, 2),
      EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_IMMEDIATE(1) | EQR_F_SEND_STATE(1),
      set_reg(7, 3),
      EQR_F_OP(EQR_OP_JUMP) | EQR_F_TARGET(8),
      op_word(EQR_OP_HALT),
      op_word(EQR_OP_HALT),
      set_reg(7, 4),
      waituntil(200),
      op_word(EQR_OP_HALT),
  };
  for (int c = 0; c < (int)(sizeof(jump_cases) / sizeof(jump_cases[0])); c++) {
    const struct jump_case *jc = &jump_cases[c];
    start_from_reset();
    load_words(program, (int)(sizeof(program) / sizeof(program[0])));
    apb(1, EQR_START_PC, 1, NULL);

    /* The jump lands 2 cycles before the abort, counted from the cycle of the START write */
    if (jc->abort_at == 2) {
      bench_ts = JUMP_TS;
      run(1);
      apb(1, EQR_CTRL, EQR_CTRL_START, NULL);
    } else if (jc->abort_at == 3) {
      bench_ts = JUMP_TS;
      apb(1, EQR_CTRL, EQR_CTRL_START, NULL);
    } else {
      apb(1, EQR_CTRL, EQR_CTRL_START, NULL);
      run(jc->abort_at - 4);
      bench_ts = JUMP_TS;
    }
    run(30);
    check_abort(read_status(), EQR_ABORT_TIMEBASE, jc->pc, jc->title);
    int64_t ts;
    int frame, frames = 0;
    while (eqr_model_pop_frame(&ts, &frame)) frames++;
    check_value(frames, jc->frames, "frames sent");
  }
}

/* TIMEBASE abort while a WAIT holds the execute stage, and on an instruction that aborts */
static void test_timebase_wait(void) {
  printf("sequencer: TIMEBASE abort at a WAIT and at an ORDER abort\n");
  uint64_t program[] = {
      setref_now(10),
      measure(0, 32),
      waituntil(42),
      wait_tone(100, 9),
      EQR_F_OP(EQR_OP_BRANCH) | EQR_F_MASK(1) | EQR_F_POLICY_TARGET(9) | EQR_F_TAKEN_TARGET(7),
      trig_rtime(2, 5),
      op_word(EQR_OP_HALT),
      op_word(EQR_OP_HALT),
      op_word(EQR_OP_HALT),
      op_word(EQR_OP_HALT),
  };

  /* The joined WAIT completes at start + 58 and its successor enters at start + 61 */
  static const int aborts[] = {58, 59, 60};
  for (int c = 0; c < 3; c++) {
    start_from_reset();
    load_calibration(0);
    load_words(program, (int)(sizeof(program) / sizeof(program[0])));
    start_program(0);
    run(aborts[c] - 4);
    bench_ts = JUMP_TS;
    run(40);
    char text[80];
    snprintf(text, sizeof(text), "joined WAIT, abort at start + %d", aborts[c]);
    check_abort(read_status(), EQR_ABORT_TIMEBASE, 3, text);
  }

  /* A WAIT that times out at start + 39 holds the stage until its path starts at start + 41 */
  start_from_reset();
  load_calibration(0);
  program[2] = waituntil(20);
  program[3] = wait_tone(5, 9);
  load_words(program, (int)(sizeof(program) / sizeof(program[0])));
  start_program(0);
  run(40 - 4);
  bench_ts = JUMP_TS;
  run(40);
  check_abort(read_status(), EQR_ABORT_TIMEBASE, 3, "WAIT between its timeout and its timeout path");

  /* The TRIG at the abort cycle aborts for ORDER itself */
  start_from_reset();
  uint64_t order[] = {setref_now(100), trig_tref(1, 50), set_reg(7, 0), trig_tref(2, 50), op_word(EQR_OP_HALT)};
  load_words(order, 5);
  start_program(0);
  run(6 - 4);
  bench_ts = JUMP_TS;
  run(40);
  check_abort(read_status(), EQR_ABORT_ORDER, 3, "ORDER abort in the cycle the jump takes effect");
}

static void test_registers(void) {
  printf("registers: read-back and bus errors\n");
  start_from_reset();
  uint32_t value;
  apb(0, EQR_ID, 0, &value);
  check_value(value, EQR_ID_VALUE, "ID");
  check(apb(1, EQR_ID, 1, NULL), "write to ID is an error");
  check(apb(0, 0x0028, 0, NULL), "unmapped address is an error");
  apb(1, EQR_DC, 0xFFFFFFFFu, NULL);
  apb(0, EQR_DC, 0, &value);
  check_value(value, 0x0FFF0FFF, "DC unused bits read 0");
  apb(1, EQR_CTRL, EQR_CTRL_SWAP, NULL);
  check(apb(1, EQR_DC, 1, NULL), "shadow write in the cycle the swap applies is rejected");
  run(5);
  check(!apb(1, EQR_DC, 1, NULL), "shadow write after the swap is accepted");
  if (MAX_WINDOW < 512)
    check(apb(0, (int)EQR_KERNEL(0, MAX_WINDOW), 0, NULL), "table entry beyond MAX_WINDOW");
  if (NUM_TONES < 8) check(apb(1, (int)EQR_NCO_FREQ(NUM_TONES), 1, NULL), "tone beyond NUM_TONES");
}

int main(void) {
  test_crc();
  test_rounding();
  test_nco();
  test_correction();
  test_discriminator();
  test_early();
  test_feedback(0);
  test_feedback(1);
  test_late_and_timeout();
  test_link();
  test_wait_timing();
  test_trigger_queue();
  test_window_queue();
  test_timebase_pc();
  test_timebase_wait();
  test_registers();
  eqr_model_report();
  printf("%d passed, %d failed\n", passed, failed);
  return failed ? 1 : 0;
}
