/* Eder-QRS coverage gap scenarios */
#include <math.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define SHORT_LENGTH 32
#define SHOT_RECORDS 8
#define LONG_TIMEOUT 2000

static int scenario_tones;
static int scenario_shots;

static void swap_in(void) {
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

/* Load the calibration with only the kernel entries a window of the profile uses */
static void load_short(const struct profile *shape) {
  derive_calibration(shape);
  note("loading calibration and kernels");
  write_front();
  for (int tone = 0; tone < shape->tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < shape->length; index++)
      write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
  }
  swap_in();
}

/* Guard 0 and no radius limit, so only the feedline can flag a result */
static void relax_discriminator(int tones) {
  for (int tone = 0; tone < tones; tone++) {
    write_reg(EQR_GUARD(tone), 0);
    write_reg(EQR_RADIUS2_LO(tone), 0xFFFFFFFFu);
    write_reg(EQR_RADIUS2_HI(tone), 0xFFu);
  }
  swap_in();
}

static uint32_t pair16(int32_t low, int32_t high) {
  return ((uint32_t)low & 0xFFFFu) | ((uint32_t)high & 0xFFFFu) << 16;
}

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

static void expect_abort(uint32_t cause, unsigned pc) {
  expect_reg(EQR_STATUS, EQR_STATE_ABORTED | cause << EQR_STATUS_CAUSE_SHIFT | pc << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
}

static int64_t trigger_time(int channel, int waveform, int occurrence) {
  int seen = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel != channel || entry->waveform != waveform) continue;
    if (seen++ == occurrence) return entry->ts;
  }
  return -1;
}

/* Compare clean states with the feedline's own draw */
static int check_truth(unsigned shot, int stim_index) {
  const struct eqr_stim_shot *played = eqr_stim_shot_at(stim_index);
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(shot, list, SHOT_RECORDS);
  int compared = 0;
  if (!played) {
    checkf(0, "feedline shot %d was never played", stim_index);
    return 0;
  }
  for (int index = 0; index < count && index < SHOT_RECORDS; index++) {
    uint64_t beat0 = list[index]->beat0;
    int tone = REC_TONE(beat0);
    int truth = played->state[tone];
    if (REC_FLAGS(beat0) & EQR_FLAG_ERRORS) continue;
    if (truth == 2 || ((played->decayed >> tone) & 1)) continue;
    checkf(REC_STATE(beat0) == truth, "shot %u tone %d state %d, feedline drew %d", shot, tone, REC_STATE(beat0),
           truth);
    compared++;
  }
  return compared;
}

/* NCO phase sweep in both bands */
#define SWEEP_POSITIVE 0x1B4F5C69u
#define SWEEP_NEGATIVE 0xE4B0A397u
#define SWEEP_SHOTS 24
#define SWEEP_LENGTH 64

static void build_nco_sweep(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, SWEEP_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;

  /* These words sweep all 1,024 quadrant and address pairs within about 1,100 samples. 0x12345679 does
     not, because it lies within one LSB of 16/225 turn and visits only about 300 of them. */
  stim.freq[0] = SWEEP_POSITIVE;
  if (tones > 1) stim.freq[1] = SWEEP_NEGATIVE;
  load_short(&shape);

  note("back-to-back windows, tone 0 at +34.1 MHz and tone 1 at -34.1 MHz");
  backpressure_program(&shape, SWEEP_SHOTS, SWEEP_LENGTH);
  run_to_halt(40000, EQR_STATE_HALTED);
  drain(20000);
  scenario_tones = tones;
  expected_records = SWEEP_SHOTS * tones;
}

/* Count the quadrant and address pairs that the window samples visited */
static int swept_pairs(uint32_t freq) {
  static uint8_t hit[1024];
  int distinct = 0;
  memset(hit, 0, sizeof hit);
  for (int shot = 0; shot < SWEEP_SHOTS; shot++) {
    int64_t trigger = trigger_time(READOUT_CHANNEL, 1, shot);
    if (trigger < 0) break;
    int64_t first = 4 * (trigger + stim.delay_cycles) + stim.delay_samples;
    for (int64_t sample = first; sample < first + 4 * SWEEP_LENGTH; sample++) {
      uint32_t phi = (uint32_t)((uint64_t)freq * (uint64_t)sample);
      int bin = (int)(phi >> 22);
      distinct += !hit[bin];
      hit[bin] = 1;
    }
  }
  return distinct;
}

static void finish_nco_sweep(void) {
  int positive = swept_pairs(SWEEP_POSITIVE);
  report("tone 0 visited %d of 1024 quadrant and address pairs", positive);
  checkf(positive == 1024, "tone 0 sweeps every table address in every quadrant (%d)", positive);
  if (scenario_tones > 1) {
    int negative = swept_pairs(SWEEP_NEGATIVE);
    report("tone 1 visited %d of 1024 quadrant and address pairs", negative);
    checkf(negative == 1024, "tone 1 sweeps every table address in every quadrant (%d)", negative);
  }

  /* A mirrored or wrong NCO would decide against the feedline on the swept tones */
  int compared = 0;
  for (int shot = 0; shot < SWEEP_SHOTS; shot++) compared += check_truth((unsigned)shot, shot);
  int clean[2] = {0, 0};
  for (int index = 0; index < seen_record_count(); index++) {
    uint64_t beat0 = seen_record_at(index)->beat0;
    int tone = REC_TONE(beat0);
    if (tone < 2 && !(REC_FLAGS(beat0) & EQR_FLAG_ERRORS)) clean[tone]++;
  }
  report("%d clean states compared with the feedline", compared);
  checkf(clean[0] >= SWEEP_SHOTS / 2, "tone 0 gives %d clean results of %d", clean[0], SWEEP_SHOTS);
  if (scenario_tones > 1)
    checkf(clean[1] >= SWEEP_SHOTS / 2, "tone 1 gives %d clean results of %d", clean[1], SWEEP_SHOTS);
}

/* IQ correction clipping above +65535 */
#define CLIP_SHOTS 4
#define GAIN_MAX 32767

static void build_iq_clip_positive(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  load_short(&shape);

  /* With dc = -2048 and every entry near 2.0, I' and Q' sit near 8192 ADC LSB, twice the clip level */
  note("DC offsets of -2048 and a matrix of 2.0, corrected samples clip positive");
  write_reg(EQR_DC, 0x08000800u);
  write_reg(EQR_IQ_M0, pair16(GAIN_MAX, GAIN_MAX));
  write_reg(EQR_IQ_M1, pair16(GAIN_MAX, GAIN_MAX));
  swap_in();
  expect_reg(EQR_DC, 0x08000800u, 0xFFFFFFFFu);
  backpressure_program(&shape, CLIP_SHOTS, 100);
  run_to_halt(10000, EQR_STATE_HALTED);
  drain(10000);
  expect_counter(EQR_ERR_OVERRANGE, CLIP_SHOTS);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_ERROR, EQR_IRQ_ERROR);
  scenario_tones = tones;
  expected_records = CLIP_SHOTS * tones;
}

static void finish_iq_clip_positive(void) {
  int flagged = 0;
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    flagged += (REC_FLAGS(entry->beat0) & EQR_FLAG_OVERRANGE) != 0;
    checkf(entry->beat1 == entry->expect1, "shot %u tone %d IQ (%d, %d), model (%d, %d)", REC_SHOT(entry->beat0),
           REC_TONE(entry->beat0), REC_I(entry->beat1), REC_Q(entry->beat1), REC_I(entry->expect1),
           REC_Q(entry->expect1));
  }
  checkf(flagged == CLIP_SHOTS * scenario_tones, "%d of %d records flag OVERRANGE from the clip", flagged,
         CLIP_SHOTS * scenario_tones);
}

/* COLLISION against a real window */
#define COLLISION_LENGTH 64

static void build_collision_real(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, COLLISION_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.delay_samples = 0;
  load_short(&shape);

  /* Shot 0 spans samples n0 to n0 + 255. Shot 1 starts inside it, shot 2 on its last sample and shot 3
     on the sample after it, so only shots 1 and 2 collide. */
  uint64_t program[] = {
      ins_setref(BASE_NOW, 20),
      ins_measure(BASE_TREF, 0, 0, 0, mask, COLLISION_LENGTH),
      ins_waituntil(30),
      ins_measure(BASE_TREF, 40, 0, 1, mask, COLLISION_LENGTH),
      ins_measure(BASE_TREF, COLLISION_LENGTH - 1, 3, 2, mask, COLLISION_LENGTH),
      ins_measure(BASE_TREF, COLLISION_LENGTH, 0, 3, mask, COLLISION_LENGTH),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
  note("two windows collide with an open window, the third starts right after it");
  run_to_halt(5000, EQR_STATE_HALTED);
  drain(10000);
  expect_counter(EQR_ERR_COLLISION, 2);
  scenario_tones = tones;
  expected_records = 4 * tones;
}

static void finish_collision_real(void) {
  for (unsigned shot = 0; shot < 4; shot++) {
    const struct seen_record *list[SHOT_RECORDS];
    int count = records_of_shot(shot, list, SHOT_RECORDS);
    int null = shot == 1 || shot == 2;
    checkf(count == scenario_tones, "shot %u has %d records, expected %d", shot, count, scenario_tones);
    for (int index = 0; index < count && index < SHOT_RECORDS; index++) {
      uint64_t beat0 = list[index]->beat0;
      if (null)
        checkf(REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 && REC_FLAGS(beat0) == EQR_FLAG_COLLISION &&
                   REC_CYCLE(beat0) == 0 && list[index]->beat1 == 0,
               "shot %u tone %d is a COLLISION null record (header 0x%016llx)", shot, REC_TONE(beat0),
               (unsigned long long)beat0);
      else
        checkf(!(REC_FLAGS(beat0) & (EQR_FLAG_COLLISION | EQR_FLAG_ABORTED)) &&
                   REC_CYCLE(beat0) == COLLISION_LENGTH - 1,
               "shot %u tone %d ran its full window (flags 0x%03x, cycle %d)", shot, REC_TONE(beat0),
               REC_FLAGS(beat0), REC_CYCLE(beat0));
    }
  }
}

/* Shadow table read-back */
static uint64_t table_pattern(int tone, int index, int round) {
  uint64_t word = 0x0123456789ABCDEFull ^ (uint64_t)(tone + 1) * 0x1111000011110000ull;
  word ^= (uint64_t)index * 0x0000000100010001ull;
  return round ? ~word : word;
}

static void table_round(const int *indexes, int count, int round) {
  int last = EQR_NUM_TONES - 1;
  for (int tone = 0; tone <= last; tone += last > 0 ? last : 1)
    for (int entry = 0; entry < count; entry++)
      write_word(EQR_KERNEL(tone, indexes[entry]), table_pattern(tone, indexes[entry], round));
}

static void table_expect(const int *indexes, int count, int round) {
  int last = EQR_NUM_TONES - 1;
  for (int tone = 0; tone <= last; tone += last > 0 ? last : 1)
    for (int entry = 0; entry < count; entry++) {
      uint64_t word = table_pattern(tone, indexes[entry], round);
      expect_reg(EQR_KERNEL(tone, indexes[entry]), (uint32_t)word, 0xFFFFFFFFu);
      expect_reg(EQR_KERNEL(tone, indexes[entry]) + 4, (uint32_t)(word >> 32), 0xFFFFFFFFu);
    }
}

static void build_table_readback(void) {
  static const int indexes[] = {0, 1, EQR_MAX_WINDOW / 2, EQR_MAX_WINDOW - 1};
  int count = (int)(sizeof indexes / sizeof indexes[0]);
  default_stim(1, SHORT_LENGTH);

  note("first and last entries of tone 0 and the last tone");
  table_round(indexes, count, 0);
  table_expect(indexes, count, 0);

  note("second contents after a swap, then the first come back to the shadow bank");
  swap_in();
  table_round(indexes, count, 1);
  table_expect(indexes, count, 1);
  swap_in();
  table_expect(indexes, count, 0);

  note("a held low word is written only with the high word");
  uint32_t address = EQR_KERNEL(0, EQR_MAX_WINDOW - 1);
  write_reg(address, 0xCAFEF00Du);
  expect_reg(address, (uint32_t)table_pattern(0, EQR_MAX_WINDOW - 1, 0), 0xFFFFFFFFu);
  write_reg(address + 4, 0x5EED1234u);
  expect_reg(address, 0xCAFEF00Du, 0xFFFFFFFFu);
  expect_reg(address + 4, 0x5EED1234u, 0xFFFFFFFFu);
  expected_records = 0;
}

/* Discriminator NONE and rotation clipping */
#define DISC_SHOTS 4
#define DISC_GUARD 2000
#define DISC_CONF_LO 10000
#define DISC_CONF_HI 40000
#define CENTRE_MAX 131071
#define UNIT_NORMAL 32767
#define ODD_OFFSET 1000

enum { DISC_U_CLIP, DISC_V_CLIP, DISC_NONE, DISC_RUNS };

static void disc_registers(int run, int tones) {
  int32_t centre = run == DISC_NONE ? 0 : CENTRE_MAX;
  int32_t rot_re = run == DISC_NONE ? 16384 : 32767;
  int32_t rot_im = run == DISC_NONE ? 0 : run == DISC_U_CLIP ? -32768 : 32767;
  int32_t normal = run == DISC_NONE ? 0 : UNIT_NORMAL;
  for (int tone = 0; tone < tones; tone++) {
    write_reg(EQR_CENTRE_I(tone), (uint32_t)centre & 0x3FFFFu);
    write_reg(EQR_CENTRE_Q(tone), (uint32_t)centre & 0x3FFFFu);
    write_reg(EQR_ROT(tone), pair16(rot_re, rot_im));
    write_reg(EQR_B01(tone), pair16(normal, 0));
    write_reg(EQR_B02(tone), pair16(normal, 0));
    write_reg(EQR_B12(tone), pair16(0, normal));

    /* Signs that no state row accepts: s01 < 0, s02 >= 0 and s12 < 0 */
    int32_t low = run == DISC_NONE ? -ODD_OFFSET : 0;
    int32_t high = run == DISC_NONE ? ODD_OFFSET : 0;
    write_reg(EQR_E01(tone), (uint32_t)low & 0xFFFFFu);
    write_reg(EQR_E02(tone), (uint32_t)high & 0xFFFFFu);
    write_reg(EQR_E12(tone), (uint32_t)low & 0xFFFFFu);
    write_reg(EQR_GUARD(tone), DISC_GUARD);
    write_reg(EQR_CONF_LO(tone), DISC_CONF_LO);
    write_reg(EQR_CONF_HI(tone), DISC_CONF_HI);
    write_reg(EQR_RADIUS2_LO(tone), 0xFFFFFFFFu);
    write_reg(EQR_RADIUS2_HI(tone), 0xFFu);
  }
  swap_in();
}

static void build_disc_edges(void) {
  static const char *const titles[DISC_RUNS] = {
      "centre at the top corner, u clips negative",
      "centre at the top corner, v clips negative",
      "boundaries with inconsistent signs, every result NONE",
  };
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);

  /* Keep every shot in state 0, so z sits near (-A, 0) with A between 12,000 and 24,000 */
  stim.p_excited = 0.0;
  stim.p_leak = 0.0;
  stim.p_decay = 0.0;
  load_short(&shape);

  for (int run = 0; run < DISC_RUNS; run++) {
    note(titles[run]);
    disc_registers(run, tones);
    backpressure_program(&shape, DISC_SHOTS, 100);
    run_to_halt(10000, EQR_STATE_HALTED);
    drain(10000);
  }
  expect_counter(EQR_ERR_GUARD, (uint32_t)(DISC_SHOTS * tones));
  expect_counter(EQR_ERR_OUTLIER, 0);
  scenario_tones = tones;
  expected_records = DISC_RUNS * DISC_SHOTS * tones;
}

static void finish_disc_edges(void) {
  int per_run[DISC_RUNS] = {0};
  for (int index = 0; index < seen_record_count(); index++) {
    uint64_t beat0 = seen_record_at(index)->beat0;
    unsigned shot = REC_SHOT(beat0);
    int tone = REC_TONE(beat0);
    int run = (int)shot / DISC_SHOTS;
    unsigned flags = REC_FLAGS(beat0);
    if (run >= DISC_RUNS) {
      checkf(0, "record of shot %u outside the plan", shot);
      continue;
    }
    per_run[run]++;
    if (run == DISC_NONE) {
      checkf(REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 && flags == EQR_FLAG_GUARD,
             "shot %u tone %d: state %d conf %d flags 0x%03x, expected NONE, 0, GUARD", shot, tone,
             REC_STATE(beat0), REC_CONF(beat0), flags);
    } else {
      /* Unclipped, the same point is state 0 too, so only the flag tells the clip */
      checkf(REC_STATE(beat0) == 0 && REC_CONF(beat0) >= 2 && flags == EQR_FLAG_SATURATED,
             "shot %u tone %d: state %d conf %d flags 0x%03x, expected state 0, SATURATED only", shot, tone,
             REC_STATE(beat0), REC_CONF(beat0), flags);
    }
  }
  for (int run = 0; run < DISC_RUNS; run++)
    checkf(per_run[run] == DISC_SHOTS * scenario_tones, "run %d has %d records", run, per_run[run]);
}

/* PROGRAM aborts from bad operands */
static void abort_run(const uint64_t *program, int count, unsigned pc, uint32_t aborted) {
  load_program(program, count);
  write_reg(EQR_START_PC, 0);
  run_to_halt(2000, EQR_STATE_ABORTED);
  expect_abort(EQR_ABORT_PROGRAM, pc);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_ABORT, EQR_IRQ_ABORT);
  expect_counter(EQR_ERR_ABORTED, aborted);
  expect_reg(EQR_NEXT_SHOT, 0, 0xFFFFFFFFu);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

static void build_program_aborts(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  uint32_t aborted = 0;
  default_stim(tones, SHORT_LENGTH);

  note("MEASURE with an empty tone mask");
  uint64_t empty[] = {ins_setref(BASE_NOW, 40), ins_measure(BASE_TREF, 0, 0, 0, 0, SHORT_LENGTH), ins_halt()};
  abort_run(empty, 3, 1, ++aborted);

  if (tones < 8) {
    note("MEASURE naming a tone at NUM_TONES");
    uint64_t beyond[] = {ins_setref(BASE_NOW, 40), ins_measure(BASE_TREF, 0, 0, 0, mask | 1 << tones, SHORT_LENGTH),
                         ins_halt()};
    abort_run(beyond, 3, 1, ++aborted);
  }

  note("MEASURE of 31 cycles and of MAX_WINDOW + 1 cycles");
  uint64_t short_window[] = {ins_setref(BASE_NOW, 40), ins_set(2, 9), ins_measure(BASE_TREF, 0, 0, 0, mask, 31),
                             ins_halt()};
  abort_run(short_window, 4, 2, ++aborted);
  uint64_t long_window[] = {ins_setref(BASE_NOW, 40), ins_measure(BASE_TREF, 0, 0, 0, mask, EQR_MAX_WINDOW + 1),
                            ins_halt()};
  abort_run(long_window, 3, 1, ++aborted);

  /* With peers, every port but the named one is enabled */
  note("WAIT on a disabled peer");
  int peer = EQR_NUM_PEERS > 0 ? EQR_NUM_PEERS - 1 : 0;
  write_reg(EQR_PEER_ENABLE, EQR_NUM_PEERS > 0 ? ((1u << EQR_NUM_PEERS) - 1u) & ~(1u << peer) : 0);
  uint64_t peer_wait[] = {
      ins_set(0, 3),
      EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_PEER(peer) | EQR_F_REG(0) | EQR_F_TIMEOUT_TARGET(3) |
          EQR_F_T(100),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  abort_run(peer_wait, 5, 1, ++aborted);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  write_reg(EQR_PEER_ENABLE, 0);
  expected_records = 0;
}

static void finish_program_aborts(void) {
  checkf(seen_trigger_count() == 0, "no trigger leaves an aborted program (%d seen)", seen_trigger_count());
}

/* Execution timing around WAIT and BRANCH */
#define MARK_BASE 0x41
#define MARK_SKIPPED 0xEE
#define MARK_TIMEOUT 0x7E
#define MARK_OFFSET 6

static void build_branch_timing(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  load_short(&shape);
  relax_discriminator(tones);

  /* Each WAIT finds its results in place, so it completes at once and stamps RTIME with its own cycle.
     BRANCH mask 0 is always taken, and in parity mode with value 1 never. */
  uint64_t program[] = {
      ins_setref(BASE_NOW, 40),
      ins_measure(BASE_TREF, 0, 0, 0, mask, SHORT_LENGTH),
      ins_waituntil(200),
      ins_wait(0, mask, LONG_TIMEOUT, 20),
      ins_trig(BASE_RTIME, MARK_OFFSET, MARKER_CHANNEL, MARK_BASE, 0),
      ins_wait(0, mask, LONG_TIMEOUT, 20),
      ins_trig(BASE_RTIME, MARK_OFFSET, MARKER_CHANNEL, MARK_BASE + 1, 1),
      ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, 20, 10),
      ins_irq(MARK_SKIPPED),
      ins_halt(),
      ins_wait(0, mask, LONG_TIMEOUT, 20),
      ins_trig(BASE_RTIME, MARK_OFFSET, MARKER_CHANNEL, MARK_BASE + 2, 2),
      ins_branch(1, 0, 1, EQR_POLICY_DEFAULT, 20, 18),
      ins_wait(0, mask, LONG_TIMEOUT, 20),
      ins_trig(BASE_RTIME, MARK_OFFSET, MARKER_CHANNEL, MARK_BASE + 3, 3),
      ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, 20, 16),
      ins_wait(0, mask, LONG_TIMEOUT, 20),
      ins_trig(BASE_RTIME, MARK_OFFSET, MARKER_CHANNEL, MARK_BASE + 4, 0),
      ins_halt(),
      ins_halt(),
      ins_irq(MARK_TIMEOUT),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
  note("WAITs that complete at once, BRANCHes that follow a TRIG");
  run_to_halt(5000, EQR_STATE_HALTED);
  drain(10000);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_reg(EQR_IRQ_STATUS, 0, EQR_IRQ_SOFT);
  expected_records = tones;
}

static void finish_branch_timing(void) {
  /* Cycles after the first WAIT: next instruction +1, taken BRANCH +2, fall-through and branch to the
     next instruction +1 */
  static const int steps[5] = {0, 2, 6, 9, 12};
  int64_t first = trigger_time(MARKER_CHANNEL, MARK_BASE, 0);
  checkf(first >= 0, "first marker issued");
  for (int mark = 1; mark < 5 && first >= 0; mark++) {
    int64_t seen = trigger_time(MARKER_CHANNEL, MARK_BASE + mark, 0);
    checkf(seen == first + steps[mark], "marker %d at first + %lld, expected first + %d", mark,
           (long long)(seen - first), steps[mark]);
  }
  checkf(seen_triggers_on(MARKER_CHANNEL, -1, 0) == 5, "five markers issued, %d seen",
         seen_triggers_on(MARKER_CHANNEL, -1, 0));
}

/* Full trigger queue */
#define QUEUE_DEPTH 16
#define QUEUE_SPACING 10
#define QUEUE_SETREF 60
#define QUEUE_LATE_MARK 0x50
#define QUEUE_NEXT_MARK 0x51
#define QUEUE_NEXT_OFFSET 20
#define QUEUE_LATE_TIME 300

static void build_trigger_queue_full(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  load_short(&shape);

  /* The shot only gives the WAIT after the stalled TRIG a result to stamp RTIME with */
  uint64_t program[QUEUE_DEPTH + 16];
  int count = 0;
  program[count++] = ins_setref(BASE_NOW, 20);
  program[count++] = ins_measure(BASE_TREF, 0, 0, 0, mask, SHORT_LENGTH);
  program[count++] = ins_waituntil(150);
  program[count++] = ins_setref(BASE_NOW, QUEUE_SETREF);
  for (int entry = 0; entry < QUEUE_DEPTH; entry++)
    program[count++] = ins_trig(BASE_TREF, (uint32_t)(QUEUE_SPACING * entry), MARKER_CHANNEL, entry, entry & 3);
  program[count++] = ins_trig(BASE_TREF, QUEUE_LATE_TIME, MARKER_CHANNEL, QUEUE_LATE_MARK, 0);
  int wait = count;
  program[count++] = ins_wait(0, mask, LONG_TIMEOUT, wait + 3);
  program[count++] = ins_trig(BASE_RTIME, QUEUE_NEXT_OFFSET, MARKER_CHANNEL, QUEUE_NEXT_MARK, 0);
  program[count++] = ins_halt();
  program[count++] = ins_irq(MARK_TIMEOUT);
  program[count++] = ins_halt();
  load_program(program, count);
  write_reg(EQR_START_PC, 0);
  note("sixteen queued triggers, a seventeenth TRIG stalls until the first leaves");
  run_to_halt(5000, EQR_STATE_HALTED);

  /* The model hands a trigger to the bench only in its own cycle, so let the last one leave first */
  idle(QUEUE_LATE_TIME);
  drain(10000);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_counter(EQR_ERR_LATE, 0);
  expected_records = tones;
}

static void finish_trigger_queue_full(void) {
  int64_t first = trigger_time(MARKER_CHANNEL, 0, 0);
  checkf(first >= 0, "first queued trigger issued");
  for (int entry = 1; entry < QUEUE_DEPTH && first >= 0; entry++) {
    int64_t seen = trigger_time(MARKER_CHANNEL, entry, 0);
    checkf(seen == first + QUEUE_SPACING * entry, "queued trigger %d at first + %lld, expected + %d", entry,
           (long long)(seen - first), QUEUE_SPACING * entry);
  }
  int64_t late = trigger_time(MARKER_CHANNEL, QUEUE_LATE_MARK, 0);
  checkf(late == first + QUEUE_LATE_TIME, "stalled TRIG scheduled at first + %d (seen + %lld)", QUEUE_LATE_TIME,
         (long long)(late - first));

  /* The slot frees in the cycle the first trigger leaves or the one after, so the WAIT that follows
     the stalled TRIG runs 1 or 2 cycles after that trigger */
  int64_t next = trigger_time(MARKER_CHANNEL, QUEUE_NEXT_MARK, 0);
  int64_t delay = next - first - QUEUE_NEXT_OFFSET;
  checkf(next >= 0 && delay >= 1 && delay <= 2,
         "WAIT after the stalled TRIG ran %lld cycles after the first trigger", (long long)delay);
}

/* MEASURE on a queued trigger time */
static void build_measure_order(void) {
  int tones = EQR_NUM_TONES;
  default_stim(tones, SHORT_LENGTH);
  uint64_t program[] = {
      ins_setref(BASE_NOW, 100),
      ins_trig(BASE_TREF, 50, MARKER_CHANNEL, 0x60, 0),
      ins_measure(BASE_TREF, 50, 2, 0, all_tones(tones), SHORT_LENGTH),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
  note("readout trigger time equal to a queued trigger");
  run_to_halt(2000, EQR_STATE_ABORTED);
  expect_abort(EQR_ABORT_ORDER, 2);
  expect_counter(EQR_ERR_ORDER, 1);
  expect_counter(EQR_ERR_ABORTED, 1);
  expect_reg(EQR_NEXT_SHOT, 0, 0xFFFFFFFFu);
  idle(200);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_BUSY);
  expected_records = 0;
}

static void finish_measure_order(void) {
  checkf(seen_trigger_count() == 0, "the queued trigger is discarded and nothing is armed (%d triggers)",
         seen_trigger_count());
}

/* Unused tone words and counter saturation */
#define JUMP_LOW 0x00100000u
#define JUMP_HIGH 0x00200000u
#define COUNTER_FULL 0xFFFFu

static void timebase_jumps(int count) {
  static int parity;
  for (int jump = 0; jump < count; jump++) {
    jump_timebase(parity ? JUMP_HIGH : JUMP_LOW);
    idle(2);
    parity ^= 1;
  }
}

static void build_host_edges(void) {
  int last = EQR_NUM_TONES - 1;
  default_stim(1, SHORT_LENGTH);

  note("unused words of the first and last tone blocks");
  for (int tone = 0; tone <= last; tone += last > 0 ? last : 1) {
    write_reg(EQR_RADIUS2_HI(tone), 0x5Au);
    for (uint32_t offset = 0x48; offset < 0x80; offset += 4) {
      expect_error_write(EQR_TONE_BASE(tone) + offset, 0xFFFFFFFFu);
      expect_error_read(EQR_TONE_BASE(tone) + offset);
    }
    expect_reg(EQR_RADIUS2_HI(tone), 0x5Au, 0xFFFFFFFFu);
    expect_reg(EQR_NCO_FREQ(tone), 0, 0xFFFFFFFFu);
  }

  note("timebase jumps up to one below saturation");
  timebase_jumps((int)COUNTER_FULL - 1);
  idle(16);
  expect_counter(EQR_ERR_TIMEBASE, COUNTER_FULL - 1);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_ERROR, EQR_IRQ_ERROR);

  note("three more jumps, the counter stops at 0xFFFF");
  timebase_jumps(3);
  idle(16);
  expect_counter(EQR_ERR_TIMEBASE, COUNTER_FULL);
  timebase_jumps(1);
  idle(16);
  expect_counter(EQR_ERR_TIMEBASE, COUNTER_FULL);

  note("clear, then count again");
  write_reg(EQR_ERR(EQR_ERR_TIMEBASE), 1);
  expect_counter(EQR_ERR_TIMEBASE, 0);
  timebase_jumps(1);
  idle(16);
  expect_counter(EQR_ERR_TIMEBASE, 1);
  expected_records = 0;
}

/* Capture on each lane while records flow */
#define LANE_PAIRS 4
#define LANE_PERIOD 300

static void build_capture_lanes(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, SHORT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.delay_samples = 0;
  load_short(&shape);
  capture_log_clear();

  /* Each capture window opens right after a plain one, as the plain window's records leave. Its
     readout offset puts its first sample on lane o, because D is whole cycles and d is 0. */
  uint64_t program[3 * LANE_PAIRS + 2];
  int count = 0;
  program[count++] = ins_setref(BASE_NOW, 40);
  for (int pair = 0; pair < LANE_PAIRS; pair++) {
    program[count++] = ins_measure(BASE_TREF, 0, 0, 0, mask, SHORT_LENGTH);
    program[count++] = ins_measure(BASE_TREF, SHORT_LENGTH, pair, 1, mask, SHORT_LENGTH) | EQR_F_CAPTURE(1);
    program[count++] = ins_setref(BASE_TREF, LANE_PERIOD);
  }
  program[count++] = ins_halt();
  load_program(program, count);
  write_reg(EQR_START_PC, 0);
  note("capture windows starting on lanes 0 to 3");
  run_to_halt(10000, EQR_STATE_HALTED);
  drain(20000);
  expect_counter(EQR_ERR_CAPTURE_DROP, 0);
  scenario_tones = tones;
  scenario_shots = 2 * LANE_PAIRS;
  expected_records = scenario_shots * tones;
}

static void finish_capture_lanes(void) {
  int packets = (SHORT_LENGTH + 15) / 16;
  for (unsigned shot = 0; shot < (unsigned)scenario_shots; shot++) {
    int expected = shot % 2 ? packets : 0;
    checkf(capture_packets_of(shot) == expected, "shot %u: %d capture packets, expected %d", shot,
           capture_packets_of(shot), expected);
  }

  /* The capture window of pair o starts o samples after the plain window ends, on lane o */
  for (int pair = 0; pair < LANE_PAIRS; pair++) {
    int64_t plain = trigger_time(READOUT_CHANNEL, 1, 2 * pair);
    int64_t captured = trigger_time(READOUT_CHANNEL, 1, 2 * pair + 1);
    int64_t gap = 4 * (captured - plain) + pair - 4 * SHORT_LENGTH;
    checkf(plain >= 0 && captured >= 0 && gap == pair,
           "pair %d: capture window starts %lld samples after the plain one ends", pair, (long long)gap);
  }

  /* The capture's records come after its own packets or between them, never lost */
  const struct seen_record *list[SHOT_RECORDS];
  for (unsigned shot = 0; shot < (unsigned)scenario_shots; shot++)
    checkf(records_of_shot(shot, list, SHOT_RECORDS) == scenario_tones, "shot %u delivers every record", shot);
}

const struct scenario eqr_gap_scenarios[] = {
    {"nco_sweep", build_nco_sweep, finish_nco_sweep},
    {"iq_clip_positive", build_iq_clip_positive, finish_iq_clip_positive},
    {"collision_real", build_collision_real, finish_collision_real},
    {"table_readback", build_table_readback, 0},
    {"disc_edges", build_disc_edges, finish_disc_edges},
    {"program_aborts", build_program_aborts, finish_program_aborts},
    {"branch_timing", build_branch_timing, finish_branch_timing},
    {"trigger_queue_full", build_trigger_queue_full, finish_trigger_queue_full},
    {"measure_order", build_measure_order, finish_measure_order},
    {"host_edges", build_host_edges, 0},
    {"capture_lanes", build_capture_lanes, finish_capture_lanes},
};

const int eqr_gap_scenario_count = (int)(sizeof eqr_gap_scenarios / sizeof eqr_gap_scenarios[0]);
