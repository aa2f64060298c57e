/* Eder-QRS corner-case and review scenarios */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define LONG_TIMEOUT 4000
#define MID_LENGTH (EQR_MAX_WINDOW < 128 ? EQR_MAX_WINDOW : 128)
#define SHOT_RECORDS 8

static int scenario_tones;
static int scenario_length;

/* Load thresholds that decide on the first eligible cycle, then swap */
static void write_deciding_tables(int tones) {
  note("loading thresholds that decide at once");
  for (int tone = 0; tone < tones; tone++) {
    for (int index = 0; index < EQR_MAX_WINDOW; index++) {
      uint64_t word = kernel_word(&cal[tone], index) & 0xFFFFFFFFull;
      write_word(EQR_KERNEL(tone, index), word);
    }
  }
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

/* Swap in register changes only, keeping the tables */
static void swap_registers(void) {
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

/* Guard 0 and no radius limit, so only the feedline flags a result */
static void relax_discriminator(int tones) {
  for (int tone = 0; tone < tones; tone++) {
    write_reg(EQR_GUARD(tone), 0);
    write_reg(EQR_RADIUS2_LO(tone), 0xFFFFFFFFu);
    write_reg(EQR_RADIUS2_HI(tone), 0xFFu);
  }
  swap_registers();
}

static void start_program(void) {
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
}

/* Check that records arrive shot by shot, tone by tone */
static void check_record_order(unsigned shot, int shots, int tones) {
  int expected = shots * tones;
  checkf(seen_record_count() == expected, "%d records in order, expected %d", seen_record_count(), expected);
  for (int index = 0; index < seen_record_count() && index < expected; index++) {
    const struct seen_record *entry = seen_record_at(index);
    unsigned want_shot = (shot + (unsigned)(index / tones)) & 0xFFFFu;
    int want_tone = index % tones;
    if (REC_SHOT(entry->beat0) != want_shot || REC_TONE(entry->beat0) != want_tone) {
      checkf(0, "record %d is shot %u tone %d, expected shot %u tone %d", index, REC_SHOT(entry->beat0),
             REC_TONE(entry->beat0), want_shot, want_tone);
      return;
    }
  }
}

/* Check every record of a shot for a null window of the given cause */
static void check_null_shot(unsigned shot, unsigned cause, int tones) {
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(shot, list, SHOT_RECORDS);
  checkf(count == tones, "shot %u has %d records, expected %d", shot, count, tones);
  for (int index = 0; index < count && index < SHOT_RECORDS; index++) {
    uint64_t beat0 = list[index]->beat0;
    int null = REC_STATE(beat0) == STATE_NONE && REC_CONF(beat0) == 0 && REC_FLAGS(beat0) == cause &&
               REC_CYCLE(beat0) == 0 && list[index]->beat1 == 0;
    checkf(null, "shot %u tone %d is a null record with flags 0x%03x (header 0x%016llx)", shot,
           REC_TONE(beat0), cause, (unsigned long long)beat0);
  }
}

/* Check a shot that ran: full length, no null cause, and some flags set or clear */
static void check_run_shot(unsigned shot, int tones, int length, unsigned must, unsigned must_not) {
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(shot, list, SHOT_RECORDS);
  checkf(count == tones, "shot %u has %d records, expected %d", shot, count, tones);
  for (int index = 0; index < count && index < SHOT_RECORDS; index++) {
    uint64_t beat0 = list[index]->beat0;
    unsigned flags = REC_FLAGS(beat0);
    checkf((flags & must) == must && (flags & must_not) == 0 && (length < 0 || REC_CYCLE(beat0) == length - 1),
           "shot %u tone %d flags 0x%03x cycle %d: want flags 0x%03x set, 0x%03x clear, cycle %d", shot,
           REC_TONE(beat0), flags, REC_CYCLE(beat0), must, must_not, length - 1);
  }
}

/* Compare states with the feedline's own draw where the result is clean */
static void check_truth(unsigned shot, int stim_index, int tones, int invert) {
  const struct eqr_stim_shot *played = eqr_stim_shot_at(stim_index);
  const struct seen_record *list[SHOT_RECORDS];
  int count = records_of_shot(shot, list, SHOT_RECORDS);
  if (!played) {
    checkf(0, "feedline shot %d was never played", stim_index);
    return;
  }
  for (int index = 0; index < count && index < SHOT_RECORDS; index++) {
    uint64_t beat0 = list[index]->beat0;
    int tone = REC_TONE(beat0);
    int truth = played->state[tone];
    if (REC_FLAGS(beat0) & EQR_FLAG_ERRORS) continue;
    if (truth == 2 || ((played->decayed >> tone) & 1)) continue;
    int want = invert ? 1 - truth : truth;
    checkf(REC_STATE(beat0) == want, "shot %u tone %d state %d, feedline drew %d%s", shot, tone, REC_STATE(beat0),
           truth, invert ? " and the new bank inverts it" : "");
  }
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

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

/* Window inside the cable delay */
static void build_cable_delay(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, 64, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.delay_cycles = 100;
  stim.delay_samples = 0;
  stim.p_decay = 0.0;
  configure(&shape);

  /* Shot 1 is armed and triggered before shot 0's response arrives, shot 2 overlaps shot 1 */
  int mask = all_tones(tones);
  uint64_t program[] = {
      ins_setref(BASE_NOW, 20),
      ins_measure(BASE_TREF, 0, 0, 0, mask, 64),
      ins_measure(BASE_TREF, 64, 0, 1, mask, 64),
      ins_measure(BASE_TREF, 100, 0, 2, mask, 64),
      ins_measure(BASE_TREF, 128, 0, 3, mask, 64),
      ins_wait(3, mask, LONG_TIMEOUT, 8),
      ins_trig(BASE_RTIME, 3, FEEDBACK_CHANNEL, 0x20, 0),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  note("four readouts queued inside a 100-cycle cable delay");
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_counter(EQR_ERR_COLLISION, 1);
  scenario_tones = tones;
  scenario_length = shape.length;
  expected_records = 4 * tones;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = 1;
}

static void finish_cable_delay(void) {
  check_record_order(0, 4, scenario_tones);
  check_run_shot(0, scenario_tones, scenario_length, 0, EQR_FLAG_COLLISION);
  check_run_shot(1, scenario_tones, scenario_length, 0, EQR_FLAG_COLLISION);
  check_null_shot(2, EQR_FLAG_COLLISION, scenario_tones);
  check_run_shot(3, scenario_tones, scenario_length, 0, EQR_FLAG_COLLISION);
  check_truth(0, 0, scenario_tones, 0);
  const struct eqr_stim_shot *second = eqr_stim_shot_at(1);
  const struct eqr_stim_shot *first = eqr_stim_shot_at(0);
  if (first && second)
    checkf(second->trigger_ts < first->first_cycle, "shot 1 triggered at %lld, before shot 0's window at %lld",
           (long long)second->trigger_ts, (long long)first->first_cycle);
}

/* Early decision on the first eligible cycle */
static int early_min_length;

static void build_early_first_cycle(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, MID_LENGTH, 0, all_tones(tones), 20, 0};
  default_stim(tones, shape.length);
  stim.burst_shots = 1ull << 1;
  stim.burst_at = 8;
  stim.gap_shots = 1ull << 2;
  stim.gap_at = 40;
  configure(&shape);
  write_deciding_tables(tones);

  note("early decision at cycle 19, burst before it on shot 1, gap after it on shot 2");
  backpressure_program(&shape, 4, 200);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);

  note("minimum length 0 acts as 1, after a register-only swap");
  for (int tone = 0; tone < tones; tone++)
    write_reg(EQR_INTEG(tone), (uint32_t)cal[tone].thr_shift << EQR_INTEG_THR_SHIFT_SHIFT | EQR_INTEG_EARLY_EN);
  swap_registers();
  backpressure_program(&shape, 2, 200);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  scenario_tones = tones;
  early_min_length = shape.min_length;
  expected_records = 6 * tones;
}

static void finish_early_first_cycle(void) {
  check_record_order(0, 6, scenario_tones);
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    uint64_t beat0 = entry->beat0;
    unsigned shot = REC_SHOT(beat0);
    int want_cycle = shot < 4 ? early_min_length - 1 : 0;
    unsigned flags = REC_FLAGS(beat0);
    int32_t value = REC_I(entry->beat1);
    checkf((flags & EQR_FLAG_EARLY) && REC_CONF(beat0) == 3 && REC_CYCLE(beat0) == want_cycle,
           "shot %u tone %d: EARLY, confidence 3 and cycle %d expected, header 0x%016llx", shot, REC_TONE(beat0),
           want_cycle, (unsigned long long)beat0);
    checkf((REC_STATE(beat0) == 1 && value >= 0) || (REC_STATE(beat0) == 0 && value <= 0),
           "shot %u tone %d: early state %d against integrated I %d", shot, REC_TONE(beat0), REC_STATE(beat0),
           value);
    if (shot == 1)
      checkf(flags & EQR_FLAG_OVERRANGE, "shot 1 tone %d: burst before the decision gives OVERRANGE",
             REC_TONE(beat0));
    else
      checkf(!(flags & EQR_FLAG_OVERRANGE), "shot %u tone %d: no OVERRANGE", shot, REC_TONE(beat0));
    checkf(!(flags & EQR_FLAG_GAP), "shot %u tone %d: gap after the decision leaves GAP clear", shot,
           REC_TONE(beat0));
  }
}

/* Result and timeout on the same cycle */
#define TIMEOUT_SETREF 30
#define TIMEOUT_LENGTH 64
#define TIMEOUT_DELAY 6

static void timeout_program(int tones, uint32_t timeout) {
  int mask = all_tones(tones);
  uint32_t marker = timeout + 6 - TIMEOUT_SETREF;
  uint64_t program[] = {
      ins_setref(BASE_NOW, TIMEOUT_SETREF),
      ins_measure(BASE_TREF, 0, 0, 0, mask, TIMEOUT_LENGTH),
      ins_wait(0, mask, timeout, 6),
      ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, 4, 4),
      ins_trig(BASE_RTIME, 3, FEEDBACK_CHANNEL, 0x20, 0),
      ins_halt(),
      ins_trig(BASE_TREF, marker, MARKER_CHANNEL, 0x5E, 0),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
}

/* WAIT starts 2 cycles after SETREF and the result reaches the slots 12 cycles after the last sample */
static uint32_t same_cycle_timeout(void) {
  return TIMEOUT_SETREF + TIMEOUT_DELAY + TIMEOUT_LENGTH - 1 + RESULT_DELAY - 2;
}

static void build_result_timeout(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, TIMEOUT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.delay_cycles = TIMEOUT_DELAY;
  stim.delay_samples = 0;
  configure(&shape);
  uint32_t same = same_cycle_timeout();

  note("timeout one cycle before the result: the timeout path runs");
  timeout_program(tones, same - 1);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);

  note("timeout on the result's cycle: the result wins");
  timeout_program(tones, same);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);

  note("timeout one cycle after the result");
  timeout_program(tones, same + 1);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  scenario_tones = tones;
  expected_records = 3 * tones;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = 2;
}

static void finish_result_timeout(void) {
  int64_t marker = -1;
  int markers = seen_triggers_on(MARKER_CHANNEL, 0x5E, &marker);
  checkf(markers == 1, "timeout path taken %d times, expected once", markers);
  const struct eqr_stim_shot *first = eqr_stim_shot_at(0);
  if (first && markers == 1) {
    int64_t start = first->trigger_ts - TIMEOUT_SETREF + 2;
    int64_t due = start + (same_cycle_timeout() - 1) + 4;
    checkf(marker == due, "timeout marker at %lld, expected %lld", (long long)marker, (long long)due);
  }
  checkf(seen_triggers_on(FEEDBACK_CHANNEL, 0x20, 0) == 2, "result path taken %d times, expected twice",
         seen_triggers_on(FEEDBACK_CHANNEL, 0x20, 0));
  for (int run = 1; run <= 2; run++) {
    const struct eqr_stim_shot *played = eqr_stim_shot_at(run);
    int64_t fired = trigger_time(FEEDBACK_CHANNEL, 0x20, run - 1);
    if (played)
      checkf(fired == played->last_cycle + SPEC_LATENCY, "run %d: feedback trigger at %lld, expected %lld", run,
             (long long)fired, (long long)(played->last_cycle + SPEC_LATENCY));
  }
}

/* Bank swap requested while a shot is in flight */
static void build_swap_mid_shot(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, EQR_MAX_WINDOW, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  configure(&shape);

  int mask = all_tones(tones);
  uint64_t program[] = {
      ins_set(1, 3),
      ins_setref(BASE_NOW, 40),
      ins_measure(BASE_TREF, 0, 0, 0, mask, shape.length),
      ins_wait(0, mask, LONG_TIMEOUT, 6),
      ins_loop(1, 1),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  note("turning every rotation by half a turn while shot 0 integrates");
  start_program();
  idle(70);
  for (int tone = 0; tone < tones; tone++) {
    int32_t rot_re = -cal[tone].rot_re;
    int32_t rot_im = -cal[tone].rot_im;
    write_reg(EQR_ROT(tone), ((uint32_t)rot_re & 0xFFFFu) | (uint32_t)rot_im << 16);
  }
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  expect_reg(EQR_STATUS, EQR_STATUS_SWAP_PENDING | EQR_STATE_RUNNING,
             EQR_STATUS_SWAP_PENDING | EQR_STATUS_STATE_MASK);
  expect_error_write(EQR_ROT(0), 0);
  expect_error_write(EQR_KERNEL(0, 1), 0);
  expect_reg(EQR_IRQ_STATUS, 0, EQR_IRQ_SWAP);
  if (shape.length >= 256) {
    idle(50);
    expect_reg(EQR_STATUS, EQR_STATUS_SWAP_PENDING, EQR_STATUS_SWAP_PENDING);
  }
  note("the swap applies in the idle cycles before shot 1");
  wait_halt(40000, EQR_STATE_HALTED);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_SWAP, EQR_IRQ_SWAP);
  drain(20000);
  scenario_tones = tones;
  expected_records = 3 * tones;
}

static void finish_swap_mid_shot(void) {
  check_record_order(0, 3, scenario_tones);
  check_truth(0, 0, scenario_tones, 0);
  check_truth(1, 1, scenario_tones, 1);
  check_truth(2, 2, scenario_tones, 1);
}

/* Tone at the band edge */
static void build_band_edge(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, MID_LENGTH, 1, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.freq[0] = 0x80000000u;
  if (tones > 1) stim.freq[1] = 0x80000000u - 0x02000000u;
  stim.p_decay = 0.0;
  configure(&shape);
  feedback_program(&shape, 16, 0, 3);
  note("tone 0 at F = 2^31, tone 1 at 157.5 MHz");
  run_to_halt(40000, EQR_STATE_HALTED);
  drain(20000);
  scenario_tones = tones;
  expected_records = 16 * tones;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = 16;
}

static void finish_band_edge(void) {
  for (int shot = 0; shot < 16; shot++) check_truth((unsigned)shot, shot, scenario_tones, 0);
  int clean = 0;
  for (int index = 0; index < seen_record_count(); index++) {
    uint64_t beat0 = seen_record_at(index)->beat0;
    if (REC_TONE(beat0) == 0 && !(REC_FLAGS(beat0) & EQR_FLAG_ERRORS)) clean++;
  }
  checkf(clean >= 8, "tone 0 gives %d clean results out of 16", clean);
}

/* Sample gap on a window's last cycle */
static void build_gap_final_cycle(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, 64, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.delay_samples = 0;
  stim.gap_shots = 0x55;
  stim.gap_at = EQR_STIM_AT_LAST;
  configure(&shape);
  note("eight aligned windows back to back, even shots lose their last cycle");
  backpressure_program(&shape, 8, 64);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_counter(EQR_ERR_GAP, 4);
  scenario_tones = tones;
  scenario_length = shape.length;
  expected_records = 8 * tones;
}

static void finish_gap_final_cycle(void) {
  check_record_order(0, 8, scenario_tones);
  for (unsigned shot = 0; shot < 8; shot++) {
    if (shot % 2 == 0)
      check_run_shot(shot, scenario_tones, scenario_length, EQR_FLAG_GAP, 0);
    else
      check_run_shot(shot, scenario_tones, scenario_length, 0, EQR_FLAG_GAP);
  }
  for (int shot = 0; shot < 8; shot += 2) {
    const struct eqr_stim_shot *played = eqr_stim_shot_at(shot);
    const struct eqr_stim_shot *next = eqr_stim_shot_at(shot + 1);
    if (played && next)
      checkf(next->first_cycle == played->last_cycle + 1, "shot %d follows shot %d without a gap", shot + 1,
             shot);
  }
}

/* R1: register-only swap after a table swap */
static void build_stale_tables(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, MID_LENGTH, 2, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  configure(&shape);
  note("two register-only swaps after the table swap");
  write_reg(EQR_DC, 0);
  swap_registers();
  write_reg(EQR_NCO_PHASE(0), cal[0].phase);
  swap_registers();
  feedback_program(&shape, 12, 0, 3);
  run_to_halt(40000, EQR_STATE_HALTED);
  drain(20000);
  scenario_tones = tones;
  expected_records = 12 * tones;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = 12;
}

static void finish_stale_tables(void) {
  for (int shot = 0; shot < 12; shot++) check_truth((unsigned)shot, shot, scenario_tones, 0);
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    checkf(entry->beat1 != 0, "record %d has non-zero IQ", index);
  }
}

/* R2: shot ids wrap from the NEXT_SHOT preset */
static void build_shot_wrap(void) {
  int tones = EQR_NUM_TONES;
  int last = tones - 1;
  struct profile shape = {tones, 64, 1, 0, 1, 0};
  default_stim(tones, shape.length);
  configure(&shape);
  note("six shots from id 0xFFFE");
  write_reg(EQR_NEXT_SHOT, 0xFFFEu);
  feedback_program(&shape, 6, 0, 3);
  run_to_halt(40000, EQR_STATE_HALTED);
  expect_reg(EQR_NEXT_SHOT, 4, 0xFFFFu);
  drain(20000);

  note("reusing id 0xFFFF on the last tone alone, whose slot holds the old result");
  write_reg(EQR_NEXT_SHOT, 0xFFFFu);
  uint64_t program[] = {
      ins_setref(BASE_NOW, 40),
      ins_measure(BASE_TREF, 0, 1, 0, 1 << last, 64),
      ins_wait(0, 1 << last, LONG_TIMEOUT, 5),
      ins_trig(BASE_RTIME, 3, FEEDBACK_CHANNEL, 0x22, 0),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  run_to_halt(20000, EQR_STATE_HALTED);
  expect_reg(EQR_NEXT_SHOT, 0, 0xFFFFu);
  drain(20000);
  scenario_tones = tones;
  expected_records = 6 * tones + 1;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = 7;
}

static void finish_shot_wrap(void) {
  static const unsigned ids[6] = {0xFFFE, 0xFFFF, 0, 1, 2, 3};
  for (int index = 0; index < seen_record_count() && index < 6 * scenario_tones; index++) {
    uint64_t beat0 = seen_record_at(index)->beat0;
    unsigned want = ids[index / scenario_tones];
    checkf(REC_SHOT(beat0) == want, "record %d has shot id 0x%04x, expected 0x%04x", index, REC_SHOT(beat0),
           want);
  }
  const struct seen_record *reused = seen_record_at(6 * scenario_tones);
  if (reused)
    checkf(REC_SHOT(reused->beat0) == 0xFFFF && REC_TONE(reused->beat0) == scenario_tones - 1,
           "reused shot record 0x%016llx", (unsigned long long)reused->beat0);
  const struct eqr_stim_shot *played = eqr_stim_shot_at(6);
  int64_t fired = trigger_time(FEEDBACK_CHANNEL, 0x22, 0);
  if (played)
    checkf(fired == played->last_cycle + SPEC_LATENCY,
           "WAIT on the reused id completes on its new result: trigger at %lld, expected %lld", (long long)fired,
           (long long)(played->last_cycle + SPEC_LATENCY));
}

/* R3: readout triggers discarded by an abort and by a host stop */
static void build_abort_discard(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, 64, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  configure(&shape);

  note("ORDER abort with two readouts queued");
  uint64_t ordered[] = {
      ins_setref(BASE_NOW, 20),
      ins_measure(BASE_TREF, 0, 0, 0, mask, 64),
      ins_measure(BASE_TREF, 600, 0, 1, mask, 64),
      ins_measure(BASE_TREF, 900, 0, 2, mask, 64),
      ins_waituntil(300),
      ins_trig(BASE_TREF, 900, MARKER_CHANNEL, 0x33, 0),
      ins_halt(),
  };
  load_program(ordered, (int)(sizeof ordered / sizeof ordered[0]));
  run_to_halt(20000, EQR_STATE_ABORTED);
  expect_reg(EQR_STATUS, EQR_STATE_ABORTED | EQR_ABORT_ORDER << EQR_STATUS_CAUSE_SHIFT | 5u << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
  expect_counter(EQR_ERR_ORDER, 1);
  expect_counter(EQR_ERR_ABORTED, 1);
  drain(20000);

  note("host stop with two readouts queued");
  uint64_t stopped[] = {
      ins_setref(BASE_NOW, 20),
      ins_measure(BASE_TREF, 0, 0, 0, mask, 64),
      ins_measure(BASE_TREF, 2000, 0, 1, mask, 64),
      ins_measure(BASE_TREF, 3000, 0, 2, mask, 64),
      ins_waituntil(5000),
      ins_halt(),
  };
  load_program(stopped, (int)(sizeof stopped / sizeof stopped[0]));
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  start_program();
  idle(400);
  write_reg(EQR_CTRL, EQR_CTRL_STOP);
  idle(10);
  expect_reg(EQR_STATUS, EQR_STATE_STOPPED, EQR_STATUS_STATE_MASK);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_STOPPED, EQR_IRQ_STOPPED);
  drain(20000);

  note("MEASURE already late arms nothing");
  uint64_t late[] = {
      ins_setref(BASE_NOW, 0),
      ins_measure(BASE_TREF, 0, 0, 0, mask, 64),
      ins_halt(),
  };
  load_program(late, (int)(sizeof late / sizeof late[0]));
  run_to_halt(20000, EQR_STATE_ABORTED);
  expect_state(EQR_STATE_ABORTED, EQR_ABORT_LATE);
  expect_reg(EQR_NEXT_SHOT, 6, 0xFFFFu);
  drain(5000);
  scenario_tones = tones;
  scenario_length = shape.length;
  expected_records = 6 * tones;
}

static void finish_abort_discard(void) {
  check_record_order(0, 6, scenario_tones);
  check_run_shot(0, scenario_tones, scenario_length, 0, EQR_FLAG_ABORTED);
  check_null_shot(1, EQR_FLAG_ABORTED, scenario_tones);
  check_null_shot(2, EQR_FLAG_ABORTED, scenario_tones);
  check_run_shot(3, scenario_tones, scenario_length, 0, EQR_FLAG_ABORTED);
  check_null_shot(4, EQR_FLAG_ABORTED, scenario_tones);
  check_null_shot(5, EQR_FLAG_ABORTED, scenario_tones);
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == 2, "%d readout triggers left, expected 2", readouts);
  checkf(seen_triggers_on(MARKER_CHANNEL, -1, 0) == 0, "the rejected trigger never leaves");
}

/* R4: a conditional trigger inserted ahead of a queued one */
#define AHEAD_LENGTH MID_LENGTH

static void build_conditional_ahead(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, AHEAD_LENGTH, 0, mask, 8, 0};
  default_stim(tones, shape.length);
  configure(&shape);
  write_deciding_tables(tones);
  uint32_t queued = (uint32_t)(stim.delay_cycles + AHEAD_LENGTH + 40);
  uint64_t program[] = {
      ins_set(1, 4),
      ins_setref(BASE_NOW, 40),
      ins_measure(BASE_TREF, 0, 0, 0, mask, AHEAD_LENGTH),
      ins_trig(BASE_TREF, queued, MARKER_CHANNEL, 0x44, 0),
      ins_wait(0, mask, LONG_TIMEOUT, 9),
      ins_trig(BASE_RTIME, 4, CONDITIONAL_CHANNEL, 0x20, 0),
      ins_waituntil(queued + 20),
      ins_loop(1, 1),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  note("early decisions put RTIME + 4 ahead of a TRIG queued after the window");
  run_to_halt(40000, EQR_STATE_HALTED);
  drain(20000);
  scenario_tones = tones;
  expected_records = 4 * tones;
}

static void finish_conditional_ahead(void) {
  for (int shot = 0; shot < 4; shot++) {
    int64_t conditional = trigger_time(CONDITIONAL_CHANNEL, 0x20, shot);
    int64_t queued = trigger_time(MARKER_CHANNEL, 0x44, shot);
    checkf(conditional >= 0 && queued >= 0 && conditional < queued,
           "shot %d: conditional trigger at %lld ahead of the queued one at %lld", shot, (long long)conditional,
           (long long)queued);
  }
}

/* R10: timebase jump with windows queued */
static void build_timebase_jump(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, 64, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  configure(&shape);
  uint64_t program[] = {
      ins_setref(BASE_NOW, 40),
      ins_measure(BASE_TREF, 0, 0, 0, mask, 64),
      ins_measure(BASE_TREF, 200, 0, 1, mask, 64),
      ins_measure(BASE_TREF, 400, 0, 2, mask, 64),
      ins_measure(BASE_TREF, 600, 0, 3, mask, 64),
      ins_measure(BASE_TREF, 800, 0, 4, mask, 64),
      ins_waituntil(2000),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  note("timestamp jumps back while shot 0 integrates and four windows wait");
  start_program();
  idle(75);
  jump_timebase(0x00100000u);
  idle(20);
  expect_state(EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE);
  expect_counter(EQR_ERR_TIMEBASE, 1);
  drain(20000);

  note("the first window after the jump does not collide with the old ones");
  uint64_t again[] = {
      ins_setref(BASE_NOW, 40),
      ins_measure(BASE_TREF, 0, 0, 0, mask, 64),
      ins_wait(0, mask, LONG_TIMEOUT, 5),
      ins_halt(),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(again, (int)(sizeof again / sizeof again[0]));
  run_to_halt(20000, EQR_STATE_HALTED);
  expect_counter(EQR_ERR_COLLISION, 0);
  drain(20000);
  scenario_tones = tones;
  scenario_length = shape.length;
  expected_records = 6 * tones;
}

static void finish_timebase_jump(void) {
  check_record_order(0, 6, scenario_tones);
  check_run_shot(0, scenario_tones, scenario_length, EQR_FLAG_TIMEBASE, EQR_FLAG_COLLISION);
  for (unsigned shot = 1; shot <= 4; shot++) check_null_shot(shot, EQR_FLAG_TIMEBASE, scenario_tones);
  check_run_shot(5, scenario_tones, scenario_length, 0,
                 EQR_FLAG_COLLISION | EQR_FLAG_TIMEBASE | EQR_FLAG_ABORTED);
}

/* R11 and the branch policies */
#define MARK_CLEAN 0xC0
#define MARK_DEFAULT 0xDF
#define MARK_REPEAT 0xAE

struct policy_run {
  int policy;
  int limit;
  int counter;
  int loops;
};

static const struct policy_run policy_runs[] = {
    {EQR_POLICY_REPEAT_THEN_DEFAULT, 2, 0, 5},
    {EQR_POLICY_REPEAT_THEN_ABORT, 1, 1, 3},
    {EQR_POLICY_DEFAULT, 0, 2, 3},
    {EQR_POLICY_ABORT, 0, 3, 2},
};

#define POLICY_RUNS ((int)(sizeof policy_runs / sizeof policy_runs[0]))
#define POLICY_BURSTS 0x2BA7Aull
#define POLICY_MARKS 64

static int policy_marks[POLICY_MARKS];
static int policy_mark_count;
static int policy_shots;

/* Independent walk of the policy table over the planned bursts */
static int plan_policy(const struct policy_run *run, int shot, int *aborted) {
  int counter = 0;
  int loops = run->loops;
  *aborted = 0;
  while (loops > 0) {
    int flagged = (int)((POLICY_BURSTS >> shot) & 1);
    shot++;
    if (!flagged) {
      counter = 0;
      policy_marks[policy_mark_count++] = MARK_CLEAN;
      loops--;
      continue;
    }
    int repeats = run->policy == EQR_POLICY_REPEAT_THEN_DEFAULT || run->policy == EQR_POLICY_REPEAT_THEN_ABORT;
    if (repeats && counter < run->limit) {
      counter++;
      policy_marks[policy_mark_count++] = MARK_REPEAT;
      continue;
    }
    counter = 0;
    if (run->policy == EQR_POLICY_DEFAULT || run->policy == EQR_POLICY_REPEAT_THEN_DEFAULT) {
      policy_marks[policy_mark_count++] = MARK_DEFAULT;
      loops--;
      continue;
    }
    *aborted = 1;
    break;
  }
  return shot;
}

static void policy_program(const struct policy_run *run, int tones) {
  int mask = all_tones(tones);
  uint64_t program[] = {
      ins_set(1, run->loops),
      ins_setref(BASE_NOW, 40),
      ins_measure(BASE_TREF, 0, 1, 0, mask, 64),
      ins_wait(0, mask, LONG_TIMEOUT, 13),
      ins_branch_repeat(run->policy, run->limit, run->counter, 9, 7, 5),
      ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, MARK_CLEAN, 0),
      ins_jump(11),
      ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, MARK_DEFAULT, 0),
      ins_jump(11),
      ins_trig(BASE_RTIME, 3, MARKER_CHANNEL, MARK_REPEAT, 0),
      ins_jump(1),
      ins_loop(1, 1),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
}

static void build_repeat_policies(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, 64, 1, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_leak = 0.0;
  stim.burst_shots = POLICY_BURSTS;
  configure(&shape);
  relax_discriminator(tones);

  static const char *titles[POLICY_RUNS] = {
      "REPEAT_THEN_DEFAULT with limit 2", "REPEAT_THEN_ABORT with limit 1", "DEFAULT", "ABORT"};
  int shot = 0;
  int aborts = 0;
  int bursts = 0;
  policy_mark_count = 0;
  for (int index = 0; index < POLICY_RUNS; index++) {
    int aborted;
    int first = shot;
    shot = plan_policy(&policy_runs[index], shot, &aborted);
    for (int played = first; played < shot; played++) bursts += (int)((POLICY_BURSTS >> played) & 1);
    note(titles[index]);
    policy_program(&policy_runs[index], tones);
    run_to_halt(40000, aborted ? EQR_STATE_ABORTED : EQR_STATE_HALTED);
    if (aborted) expect_state(EQR_STATE_ABORTED, EQR_ABORT_FLAGGED);
    aborts += aborted;
    drain(20000);
  }
  expect_counter(EQR_ERR_OVERRANGE, (uint32_t)bursts);
  expect_counter(EQR_ERR_ABORTED, (uint32_t)aborts);
  policy_shots = shot;
  expected_records = shot * tones;
}

static void finish_repeat_policies(void) {
  int seen = 0;
  int matched = 1;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel != MARKER_CHANNEL) continue;
    if (seen >= policy_mark_count || entry->waveform != policy_marks[seen]) {
      checkf(0, "policy outcome %d is 0x%02x, expected 0x%02x", seen, entry->waveform,
             seen < policy_mark_count ? policy_marks[seen] : -1);
      matched = 0;
      break;
    }
    seen++;
  }
  if (matched)
    checkf(seen == policy_mark_count, "%d policy outcomes seen, expected %d", seen, policy_mark_count);
  checkf(eqr_stim_shot_count() == policy_shots, "%d shots measured, expected %d", eqr_stim_shot_count(),
         policy_shots);
}

/* S1: a result in flight for a slot given to a newer shot */
static void build_reassigned_slot(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, 64, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  configure(&shape);
  uint64_t program[] = {
      ins_setref(BASE_NOW, 30),
      ins_measure(BASE_TREF, 0, 0, 0, mask, 64),
      ins_measure(BASE_TREF, 100, 0, 1, mask, 64),
      ins_measure(BASE_TREF, 200, 0, 2, mask, 64),
      ins_measure(BASE_TREF, 300, 0, 3, mask, 64),
      ins_waituntil(20),
      ins_measure(BASE_TREF, 400, 0, 4, mask, 64),
      ins_wait(0, mask, LONG_TIMEOUT, 15),
      ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, 9, 13),
      ins_trig(BASE_RTIME, 8, MARKER_CHANNEL, 0x10, 0),
      ins_wait(4, mask, LONG_TIMEOUT, 15),
      ins_trig(BASE_RTIME, 3, FEEDBACK_CHANNEL, 0x20, 0),
      ins_halt(),
      ins_irq(0x55),
      ins_halt(),
      ins_irq(0x7E),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  note("shot 4 takes slot 0 while shot 0 integrates, after its window has left the queue");
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expected_records = 5 * tones;
}

static void finish_reassigned_slot(void) {
  const struct eqr_stim_shot *oldest = eqr_stim_shot_at(0);
  const struct eqr_stim_shot *newest = eqr_stim_shot_at(4);
  int64_t lost = -1;
  checkf(seen_triggers_on(MARKER_CHANNEL, 0x10, &lost) == 1, "WAIT on the reused slot completes LOST");
  if (oldest && lost >= 0)
    checkf(lost < oldest->last_cycle, "LOST path at %lld, before shot 0 ends at %lld", (long long)lost,
           (long long)oldest->last_cycle);
  int64_t fired = trigger_time(FEEDBACK_CHANNEL, 0x20, 0);
  if (newest)
    checkf(fired == newest->last_cycle + SPEC_LATENCY,
           "WAIT on shot 4 completes on its own result: trigger at %lld, expected %lld", (long long)fired,
           (long long)(newest->last_cycle + SPEC_LATENCY));
}

/* Discriminator flags on chosen tones, feedline flags on chosen shots */
static int flag_tones;

static void build_result_flags(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, 64, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  stim.burst_shots = 0x0A;
  stim.gap_shots = 0x14;
  stim.gap_at = 10;
  configure(&shape);
  note("tone 0 clips, tone 1 has no radius, tone 2 is all guard band");
  write_reg(EQR_DISC_SHIFT(0), (uint32_t)(cal[0].shift - 4));
  if (tones > 1) {
    write_reg(EQR_RADIUS2_LO(1), 0);
    write_reg(EQR_RADIUS2_HI(1), 0);
  }
  if (tones > 2) write_reg(EQR_GUARD(2), 0x1FFFFFu);
  swap_registers();
  for (int index = 0; index < EQR_NUM_ERR; index++) write_reg(EQR_ERR(index), 1);
  backpressure_program(&shape, 6, 100);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_counter(EQR_ERR_OVERRANGE, 2);
  expect_counter(EQR_ERR_GAP, 2);
  note("reading the result counters for the record check");
  read_reg(EQR_ERR(EQR_ERR_OUTLIER));
  read_reg(EQR_ERR(EQR_ERR_GUARD));
  flag_tones = tones;
  expected_records = 6 * tones;
}

static void finish_result_flags(void) {
  int outliers = 0;
  int guards = 0;
  for (int index = 0; index < seen_record_count(); index++) {
    uint64_t beat0 = seen_record_at(index)->beat0;
    unsigned shot = REC_SHOT(beat0);
    int tone = REC_TONE(beat0);
    unsigned flags = REC_FLAGS(beat0);
    outliers += (flags & EQR_FLAG_OUTLIER) != 0;
    guards += (flags & EQR_FLAG_GUARD) != 0;
    if (tone == 0) checkf(flags & EQR_FLAG_SATURATED, "shot %u tone 0 SATURATED", shot);
    if (tone == 1) checkf(flags & EQR_FLAG_OUTLIER, "shot %u tone 1 OUTLIER", shot);
    if (tone == 2) checkf(flags & EQR_FLAG_GUARD, "shot %u tone 2 GUARD", shot);
    int burst = (0x0A >> shot) & 1;
    int gap = (0x14 >> shot) & 1;
    checkf(!(flags & EQR_FLAG_OVERRANGE) == !burst, "shot %u tone %d OVERRANGE %s", shot, tone,
           burst ? "set" : "clear");
    checkf(!(flags & EQR_FLAG_GAP) == !gap, "shot %u tone %d GAP %s", shot, tone, gap ? "set" : "clear");
  }
  report("%d records with OUTLIER and %d with GUARD across %d tones", outliers, guards, flag_tones);
  if (flag_tones > 1) checkf(outliers >= 6, "every tone 1 result is an outlier (%d)", outliers);
  if (flag_tones > 2) checkf(guards >= 6, "every tone 2 result is in the guard band (%d)", guards);
}

const struct scenario eqr_corner_scenarios[] = {
    {"cable_delay", build_cable_delay, finish_cable_delay},
    {"early_first_cycle", build_early_first_cycle, finish_early_first_cycle},
    {"result_timeout", build_result_timeout, finish_result_timeout},
    {"swap_mid_shot", build_swap_mid_shot, finish_swap_mid_shot},
    {"band_edge", build_band_edge, finish_band_edge},
    {"gap_final_cycle", build_gap_final_cycle, finish_gap_final_cycle},
    {"stale_tables", build_stale_tables, finish_stale_tables},
    {"shot_wrap", build_shot_wrap, finish_shot_wrap},
    {"abort_discard", build_abort_discard, finish_abort_discard},
    {"conditional_ahead", build_conditional_ahead, finish_conditional_ahead},
    {"timebase_jump", build_timebase_jump, finish_timebase_jump},
    {"repeat_policies", build_repeat_policies, finish_repeat_policies},
    {"reassigned_slot", build_reassigned_slot, finish_reassigned_slot},
    {"result_flags", build_result_flags, finish_result_flags},
};

const int eqr_corner_scenario_count = (int)(sizeof eqr_corner_scenarios / sizeof eqr_corner_scenarios[0]);
