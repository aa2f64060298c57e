/* Eder-QRS repeat policy scenarios */
#include <stdint.h>
#include <stdio.h>

#include "eqr_scn_lib.h"

#define REPEAT_LENGTH 32
#define TONE_MASK 1
#define SHOT_REG 0
#define PEER_PORT 0
#define PROGRAM_WORDS 64
#define SLOT_TREF 10
#define WAIT_TIMEOUT 100
#define TIMEOUT_CODE 0x7E

#define FALL_CHANNEL 1
#define POLICY_CHANNEL 2
#define TAKEN_CHANNEL 3
#define REPEAT_CHANNEL 4
#define PROBE_REPEAT_CHANNEL 5
#define PROBE_POLICY_CHANNEL 6

/* With no cable delay, the window read out at TREF has its last sample at TREF + 31 and its result in
   the slots at TREF + 43. The peer sends its frame 20 cycles after each readout trigger, so the frame
   is on the port at TREF + 20 and visible to a WAIT at TREF + 22 */
#define TONE_ARRIVAL 43
#define PEER_SEND_DELAY 20
#define PEER_ARRIVAL 22

/* Sections of a generated program, in the low three bits of every waveform index */
#define SECTION_WORDS 8
#define SECTION_BRANCH 4
#define SECTION_REPEAT 7
#define BELOW_LIMIT 2
#define BELOW_SECTIONS (BELOW_LIMIT + 1)
#define PRESET_SECTION 3
#define PROBE_SECTION 4
#define BLOCK_SECTION 7
#define PRESET_DELAY 9
#define PROBE_DELAY 9
#define PRESET_LIMIT 15

/* Result in the slots 5 cycles before the WAIT starts */
#define ALREADY_THERE (-5)

struct repeat_run {
  int peer;
  int policy;
  int preset;
  int delay;
  int counter;
};

#define MAX_RUNS 32
static struct repeat_run runs[MAX_RUNS];
static int run_count;
static int scenario_aborts;
static int scenario_shots;

static const int sweep_delays[] = {ALREADY_THERE, 0, 1, 2, 3, 4, 5, 9};
#define SWEEP_DELAYS ((int)(sizeof sweep_delays / sizeof sweep_delays[0]))

/* Frame with the flagged bit set, state 0, and its CRC-8 (polynomial 0x2F, MSB first, initial 0xFF) */
static int flagged_frame(int seq) {
  unsigned upper = (unsigned)(seq & 15) << 4 | 1u << 1;
  unsigned crc = 0xFF;
  for (int bit = 7; bit >= 0; bit--) {
    unsigned feedback = ((crc >> 7) ^ (upper >> bit)) & 1;
    crc = (crc << 1) & 0xFF;
    if (feedback) crc ^= 0x2F;
  }
  return (int)(upper << 8 | crc);
}

#define FRAMES_DUE 16
static int triggers_read;
static int frames_sent;
static int64_t frame_due[FRAMES_DUE];
static int due_head;
static int due_count;

/* Send one flagged frame per readout trigger. Every MEASURE is read out, so frame k carries shot id k */
static void play_peer(int64_t ts, int *rx_valid, int *rx_data) {
  while (triggers_read < eqr_stim_trigger_count()) {
    const struct eqr_stim_trigger_seen *seen = eqr_stim_trigger_at(triggers_read++);
    if (seen->channel != READOUT_CHANNEL || due_count == FRAMES_DUE) continue;
    frame_due[(due_head + due_count++) % FRAMES_DUE] = seen->ts + PEER_SEND_DELAY;
  }
  if (due_count == 0 || frame_due[due_head] != ts) return;
  rx_valid[PEER_PORT] = 1;
  rx_data[PEER_PORT] = flagged_frame(frames_sent++);
  due_head = (due_head + 1) % FRAMES_DUE;
  due_count--;
}

static int peer_runs_enabled(void) { return EQR_NUM_PEERS > 0; }

/* Load tone 0 with RADIUS2 = 0, so that every full result carries OUTLIER */
static void load_calibration(int peer) {
  struct profile shape = {1, REPEAT_LENGTH, 0, 0, 1, 0};
  default_stim(1, REPEAT_LENGTH);
  stim.delay_cycles = 0;
  stim.delay_samples = 0;
  stim.p_decay = 0.0;
  derive_calibration(&shape);
  cal[0].radius2 = 0;

  note("loading tone 0 with RADIUS2 = 0 and no cable delay");
  write_front();
  write_tone_registers(0);
  for (int index = 0; index < REPEAT_LENGTH; index++) write_word(EQR_KERNEL(0, index), kernel_word(&cal[0], index));
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);

  triggers_read = 0;
  frames_sent = 0;
  due_head = 0;
  due_count = 0;
  stim.peers = 0;
  if (peer) {
    stim.peers = play_peer;
    write_reg(EQR_PEER_ENABLE, 1u << PEER_PORT);
  }
  run_count = 0;
  scenario_aborts = 0;
  scenario_shots = 0;
}

static void start_program(unsigned pc) {
  write_reg(EQR_START_PC, pc);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(4);
}

static void expect_flagged_abort(unsigned pc) {
  expect_reg(EQR_STATUS,
             EQR_STATE_ABORTED | EQR_ABORT_FLAGGED << EQR_STATUS_CAUSE_SHIFT | pc << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
}

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

static uint64_t measure_tagged(int tag) {
  return (ins_measure(BASE_TREF, 0, 0, SHOT_REG, TONE_MASK, REPEAT_LENGTH) & ~EQR_F_WAVEFORM(0xFF)) |
         EQR_F_WAVEFORM(tag);
}

static uint64_t wait_on(int peer, uint32_t timeout, int timeout_target) {
  if (!peer) return ins_wait(SHOT_REG, TONE_MASK, timeout, timeout_target);
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_EARLIEST(0) | EQR_F_PEER(PEER_PORT) |
         EQR_F_REG(SHOT_REG) | EQR_F_TIMEOUT_TARGET(timeout_target) | EQR_F_T(timeout);
}

static int arrival(int peer) { return peer ? PEER_ARRIVAL : TONE_ARRIVAL; }

/* Collect the triggers of one channel whose waveform belongs to a run, in time order */
static int triggers_of(int channel, int run, int64_t *times, int *sections, int capacity) {
  int count = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel != channel || entry->waveform >> 3 != run) continue;
    if (count < capacity) {
      times[count] = entry->ts;
      sections[count] = entry->waveform & 7;
    }
    count++;
  }
  return count;
}

/* WAIT done one cycle after its start, joined to a REPEAT_THEN_ABORT BRANCH on c2 with limit 1 */
#define REPORT_BRANCH_PC 5
#define REPORT_TIMEOUT 60
#define REPORT_TIMEOUT_PC 9

static void report_program(int peer) {
  int start_offset = arrival(peer) - 2;
  uint64_t program[] = {
      ins_setref(BASE_NOW, SLOT_TREF),
      ins_measure(BASE_TREF, 0, 0, SHOT_REG, TONE_MASK, REPEAT_LENGTH),
      ins_setref(BASE_TREF, (uint32_t)start_offset),
      ins_waituntil(0),
      wait_on(peer, REPORT_TIMEOUT, REPORT_TIMEOUT_PC),
      ins_branch_repeat(EQR_POLICY_REPEAT_THEN_ABORT, 1, 2, 0, 7, 7),
      ins_trig(BASE_RTIME, 3, FALL_CHANNEL, 0, 0),
      ins_trig(BASE_RTIME, 4, POLICY_CHANNEL, 0, 0),
      ins_halt(),
      ins_trig(BASE_RTIME, 3, TAKEN_CHANNEL, 0, 0),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));

  note(peer ? "peer WAIT done by a frame in its second cycle, REPEAT_THEN_ABORT with limit 1"
            : "tone WAIT done 1 cycle after its start, REPEAT_THEN_ABORT with limit 1");
  start_program(0);
  wait_halt(20000, EQR_STATE_ABORTED);
  expect_flagged_abort(REPORT_BRANCH_PC);
  expect_counter(EQR_ERR_ABORTED, 1);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_ABORT, EQR_IRQ_ABORT | EQR_IRQ_HALT);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  drain(20000);
  expected_records = 2;
}

static void check_report_outcome(int peer) {
  int64_t first = -1;
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, &first);
  checkf(readouts == 2, "%d readout triggers, expected 2 (c2 goes to 1 and the program jumps to 0 once)",
         readouts);

  /* The WAIT starts at TREF + arrival - 1, and the jump to 0 runs 5 cycles after that */
  int64_t pass = arrival(peer) - 1 + 5 + SLOT_TREF;
  int64_t second = -1;
  for (int index = 0, seen = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *entry = seen_trigger_at(index);
    if (entry->channel == READOUT_CHANNEL && seen++ == 1) second = entry->ts;
  }
  if (readouts >= 2)
    checkf(second - first == pass, "second pass read out %lld cycles after the first, expected %lld",
           (long long)(second - first), (long long)pass);
  checkf(seen_triggers_on(POLICY_CHANNEL, -1, 0) == 0, "no trigger on channel 2");
  checkf(seen_triggers_on(FALL_CHANNEL, -1, 0) == 0, "no trigger on channel 1");
  checkf(seen_triggers_on(TAKEN_CHANNEL, -1, 0) == 0, "no trigger on channel 3");

  /* Every result of tone 0 is an outlier */
  for (int index = 0; index < seen_record_count(); index++) {
    uint64_t beat0 = seen_record_at(index)->beat0;
    checkf(REC_TONE(beat0) == 0 && (REC_FLAGS(beat0) & EQR_FLAG_OUTLIER),
           "record of shot %u tone %d carries OUTLIER (flags 0x%03x)", REC_SHOT(beat0), REC_TONE(beat0),
           REC_FLAGS(beat0));
  }
}

static void build_repeat_wait_one_cycle(void) {
  load_calibration(0);
  report_program(0);
  expect_counter(EQR_ERR_OUTLIER, 2);
}

static void finish_repeat_wait_one_cycle(void) { check_report_outcome(0); }

static void build_repeat_peer_second_cycle(void) {
  load_calibration(1);
  report_program(1);
  expect_counter(EQR_ERR_LOST_FRAMES, 0);
  expect_counter(EQR_ERR_CRC, 0);
}

static void finish_repeat_peer_second_cycle(void) { check_report_outcome(1); }

/* Generated runs. A section reads out at TREF = slot 10 and waits with WAITUNTIL so that its WAIT
   starts delay cycles before the result */
static int section_address(int section, int sections) {
  if (section == PRESET_SECTION) return SECTION_WORDS * sections + 1;
  return SECTION_WORDS * section;
}

static int policy_address(int sections) { return SECTION_WORDS * sections + SECTION_WORDS + 2; }

static void put_section(uint64_t *program, int at, const struct repeat_run *run, int tag, int delay, uint64_t branch,
                        int timeout_target) {
  program[at + 0] = ins_setref(BASE_NOW, SLOT_TREF);
  program[at + 1] = measure_tagged(tag);
  program[at + 2] = ins_waituntil((uint32_t)(arrival(run->peer) - 1 - delay));
  program[at + 3] = wait_on(run->peer, WAIT_TIMEOUT, timeout_target);
  program[at + 4] = branch;
  program[at + 5] = ins_trig(BASE_RTIME, 3, FALL_CHANNEL, tag, 0);
  program[at + 6] = ins_halt();
  program[at + 7] = ins_trig(BASE_RTIME, 3, REPEAT_CHANNEL, tag, 0);
}

static const char *policy_name(int policy) {
  return policy == EQR_POLICY_REPEAT_THEN_ABORT ? "REPEAT_THEN_ABORT" : "REPEAT_THEN_DEFAULT";
}

static void generated_run(const struct repeat_run *run) {
  int index = run_count;
  if (run_count == MAX_RUNS) {
    check(0, "too many runs for the waveform tags");
    return;
  }
  runs[run_count++] = *run;

  int sections = run->preset ? 1 : BELOW_SECTIONS;
  int limit = run->preset ? 1 : BELOW_LIMIT;
  int policy_pc = policy_address(sections);
  int probe_pc = policy_pc + 1;
  int probe_repeat_pc = probe_pc + SECTION_REPEAT;
  int probe_policy_pc = probe_repeat_pc + 2;
  int taken_pc = probe_policy_pc + 2;
  int timeout_pc = taken_pc + 2;
  int block = index << 3 | BLOCK_SECTION;
  uint64_t program[PROGRAM_WORDS];
  for (int word = 0; word < PROGRAM_WORDS; word++) program[word] = ins_halt();

  /* Sections under test, each repeating into the next */
  for (int section = 0; section < sections; section++) {
    int at = section_address(section, sections);
    uint64_t branch =
        ins_branch_repeat(run->policy, limit, run->counter, at + SECTION_REPEAT, policy_pc, taken_pc);
    put_section(program, at, run, index << 3 | section, run->delay, branch, timeout_pc);
  }

  /* Bring the counter to 1 through a WAIT that completes later, then enter section 0 */
  int preset_pc = section_address(PRESET_SECTION, sections);
  if (run->preset) {
    uint64_t preset_branch = ins_branch_repeat(EQR_POLICY_REPEAT_THEN_DEFAULT, PRESET_LIMIT, run->counter,
                                               preset_pc + SECTION_REPEAT, policy_pc, taken_pc);
    put_section(program, preset_pc, run, index << 3 | PRESET_SECTION, PRESET_DELAY, preset_branch, timeout_pc);
    program[preset_pc + SECTION_WORDS] = ins_jump(0);
  }

  /* Policy path, then a probe that repeats only when the counter was reset */
  program[policy_pc] = ins_trig(BASE_RTIME, 4, POLICY_CHANNEL, block, 0);
  uint64_t probe_branch = ins_branch_repeat(EQR_POLICY_REPEAT_THEN_DEFAULT, 1, run->counter, probe_repeat_pc,
                                            probe_policy_pc, taken_pc);
  put_section(program, probe_pc, run, index << 3 | PROBE_SECTION, PROBE_DELAY, probe_branch, timeout_pc);
  program[probe_repeat_pc] = ins_trig(BASE_RTIME, 3, PROBE_REPEAT_CHANNEL, block, 0);
  program[probe_repeat_pc + 1] = ins_halt();
  program[probe_policy_pc] = ins_trig(BASE_RTIME, 3, PROBE_POLICY_CHANNEL, block, 0);
  program[taken_pc] = ins_trig(BASE_RTIME, 3, TAKEN_CHANNEL, block, 0);
  program[timeout_pc] = ins_irq(TIMEOUT_CODE);
  load_program(program, PROGRAM_WORDS);

  static char titles[MAX_RUNS][120];
  char *title = titles[index];
  if (run->delay == ALREADY_THERE)
    snprintf(title, sizeof titles[0], "run %d: %s WAIT with its result already there, %s, counter c%d %s", index,
             run->peer ? "peer" : "tone", policy_name(run->policy), run->counter,
             run->preset ? "at the limit" : "below the limit");
  else
    snprintf(title, sizeof titles[0], "run %d: %s WAIT done %d cycles after its start, %s, counter c%d %s", index,
             run->peer ? "peer" : "tone", run->delay, policy_name(run->policy), run->counter,
             run->preset ? "at the limit" : "below the limit");
  note(title);

  start_program((unsigned)(run->preset ? preset_pc : 0));
  int shots = sections + (run->preset ? 1 : 0);
  if (run->policy == EQR_POLICY_REPEAT_THEN_ABORT) {
    wait_halt(20000, EQR_STATE_ABORTED);
    expect_flagged_abort((unsigned)(section_address(sections - 1, sections) + SECTION_BRANCH));
    expect_counter(EQR_ERR_ABORTED, (uint32_t)++scenario_aborts);
  } else {
    wait_halt(20000, EQR_STATE_HALTED);
    shots++;
  }
  drain(20000);
  scenario_shots += shots;
  expected_records = scenario_shots;
}

/* RTIME and the successor cycle of a section's WAIT and BRANCH, from the cycle of its readout */
struct section_timing {
  int64_t rtime;
  int64_t successor;
};

/* Every BRANCH here jumps, so one after a WAIT done at once is followed 2 cycles later */
static struct section_timing section_timing(int64_t readout, int peer, int delay) {
  int64_t result = readout + arrival(peer);
  int64_t start = result - delay;
  int64_t complete = start > result ? start : result;
  struct section_timing timing;
  timing.rtime = complete > start + 4 ? complete : start + 4;
  if (complete == start)
    timing.successor = start + 3;
  else
    timing.successor = complete + 1 > start + 5 ? complete + 1 : start + 5;
  return timing;
}

#define MAX_SEEN 8

static void check_generated_run(int index) {
  const struct repeat_run *run = &runs[index];
  int sections = run->preset ? 1 : BELOW_SECTIONS;
  int dflt = run->policy == EQR_POLICY_REPEAT_THEN_DEFAULT;

  /* Sections in the order the policy gives */
  int expected[MAX_SEEN];
  int count = 0;
  if (run->preset) expected[count++] = PRESET_SECTION;
  for (int section = 0; section < sections; section++) expected[count++] = section;
  if (dflt) expected[count++] = PROBE_SECTION;

  int64_t readout[MAX_SEEN];
  int order[MAX_SEEN];
  int seen = triggers_of(READOUT_CHANNEL, index, readout, order, MAX_SEEN);
  int same = seen == count;
  for (int pass = 0; same && pass < count; pass++) same = order[pass] == expected[pass];
  if (!same) {
    char seen_text[3 * MAX_SEEN + 1] = "";
    char expected_text[3 * MAX_SEEN + 1] = "";
    for (int pass = 0; pass < seen && pass < MAX_SEEN; pass++)
      snprintf(seen_text + 2 * pass, 3, " %d", order[pass]);
    for (int pass = 0; pass < count; pass++) snprintf(expected_text + 2 * pass, 3, " %d", expected[pass]);
    checkf(0, "run %d: passes read out sections%s, expected%s", index, seen_text, expected_text);
    return;
  }

  /* Every pass but the last repeats, with its marker at RTIME + 3 and the next readout after it */
  int64_t marker[MAX_SEEN];
  int marked[MAX_SEEN];
  int repeats = triggers_of(REPEAT_CHANNEL, index, marker, marked, MAX_SEEN);
  int last_test = dflt ? count - 2 : count - 1;
  checkf(repeats == last_test, "run %d: %d repeat markers, expected %d", index, repeats, last_test);
  for (int pass = 0; pass < last_test && pass < repeats; pass++) {
    int delay = expected[pass] == PRESET_SECTION ? PRESET_DELAY : run->delay;
    struct section_timing timing = section_timing(readout[pass], run->peer, delay);
    checkf(marked[pass] == expected[pass] && marker[pass] == timing.rtime + 3,
           "run %d: section %d repeats with its marker at readout + %lld, expected + %lld", index, marked[pass],
           (long long)(marker[pass] - readout[pass]), (long long)(timing.rtime + 3 - readout[pass]));
    int64_t next = timing.successor + 1 + SLOT_TREF + (expected[pass] == PRESET_SECTION ? 2 : 0);
    checkf(readout[pass + 1] == next, "run %d: pass %d read out at readout + %lld, expected + %lld", index,
           pass + 1, (long long)(readout[pass + 1] - readout[pass]), (long long)(next - readout[pass]));
  }

  /* REPEAT_THEN_DEFAULT at the limit takes policy_target and resets the counter */
  int64_t times[MAX_SEEN];
  int64_t probe_times[MAX_SEEN];
  int tags[MAX_SEEN];
  int policy = triggers_of(POLICY_CHANNEL, index, times, tags, MAX_SEEN);
  int probe_repeat = triggers_of(PROBE_REPEAT_CHANNEL, index, probe_times, tags, MAX_SEEN);
  if (dflt) {
    struct section_timing timing = section_timing(readout[last_test], run->peer, run->delay);
    checkf(policy == 1 && times[0] == timing.rtime + 4, "run %d: policy_target trigger at readout + %lld, expected + %lld",
           index, policy ? (long long)(times[0] - readout[last_test]) : -1LL,
           (long long)(timing.rtime + 4 - readout[last_test]));
    checkf(readout[count - 1] == timing.successor + 1 + SLOT_TREF, "run %d: probe read out at readout + %lld, expected + %lld",
           index, (long long)(readout[count - 1] - readout[last_test]),
           (long long)(timing.successor + 1 + SLOT_TREF - readout[last_test]));
    struct section_timing probe = section_timing(readout[count - 1], run->peer, PROBE_DELAY);
    checkf(probe_repeat == 1 && probe_times[0] == probe.rtime + 3,
           "run %d: probe repeats, so the counter was reset (%d repeat triggers)", index, probe_repeat);
  } else {
    checkf(policy == 0 && probe_repeat == 0, "run %d: no policy_target trigger after the abort", index);
  }
  checkf(triggers_of(PROBE_POLICY_CHANNEL, index, times, tags, MAX_SEEN) == 0,
         "run %d: the probe never finds the counter at its limit", index);
  checkf(triggers_of(FALL_CHANNEL, index, times, tags, MAX_SEEN) == 0, "run %d: no fall-through trigger", index);
  checkf(triggers_of(TAKEN_CHANNEL, index, times, tags, MAX_SEEN) == 0, "run %d: no taken_target trigger", index);
}

static void finish_generated(void) {
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  checkf(readouts == scenario_shots, "%d readout triggers, expected %d", readouts, scenario_shots);
  for (int index = 0; index < run_count; index++) {
    int64_t times[1];
    int sections[1];
    if (triggers_of(READOUT_CHANNEL, index, times, sections, 1) == 0) {
      checkf(0, "runs %d to %d never read out, so they did not run", index, run_count - 1);
      break;
    }
    check_generated_run(index);
  }
  report("%d runs checked", run_count);
}

static void expect_clean_paths(void) {
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_counter(EQR_ERR_LOST_FRAMES, 0);
  expect_counter(EQR_ERR_CRC, 0);
}

/* Counter at the limit after a pass through a WAIT that completes later */
static void build_repeat_default_at_limit(void) {
  load_calibration(peer_runs_enabled());
  struct repeat_run tone = {0, EQR_POLICY_REPEAT_THEN_DEFAULT, 1, 1, 2};
  generated_run(&tone);
  if (peer_runs_enabled()) {
    struct repeat_run peer = {1, EQR_POLICY_REPEAT_THEN_DEFAULT, 1, 1, 2};
    generated_run(&peer);
  } else {
    note("no peer ports in this build, so the peer run is left out");
  }
  expect_clean_paths();
}

static void sweep(int peer) {
  load_calibration(peer);
  static const int policies[] = {EQR_POLICY_REPEAT_THEN_DEFAULT, EQR_POLICY_REPEAT_THEN_ABORT};
  for (int policy = 0; policy < 2; policy++)
    for (int preset = 0; preset < 2; preset++)
      for (int delay = 0; delay < SWEEP_DELAYS; delay++) {
        struct repeat_run run = {peer, policies[policy], preset, sweep_delays[delay], run_count & 3};
        generated_run(&run);
      }
  expect_clean_paths();
}

static void build_repeat_sweep_tone(void) { sweep(0); }
static void build_repeat_sweep_peer(void) { sweep(1); }

const struct scenario eqr_repeat_scenarios[] = {
    {"repeat_wait_one_cycle", build_repeat_wait_one_cycle, finish_repeat_wait_one_cycle},
    {"repeat_default_at_limit", build_repeat_default_at_limit, finish_generated},
    {"repeat_sweep_tone", build_repeat_sweep_tone, finish_generated},
#if EQR_NUM_PEERS > 0
    {"repeat_peer_second_cycle", build_repeat_peer_second_cycle, finish_repeat_peer_second_cycle},
    {"repeat_sweep_peer", build_repeat_sweep_peer, finish_generated},
#endif
};

const int eqr_repeat_scenario_count = (int)(sizeof eqr_repeat_scenarios / sizeof eqr_repeat_scenarios[0]);
