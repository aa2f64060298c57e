/* Eder-QRS peer frames around a timebase jump */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define EXPECTED_REG 2
#define PATH_OFFSET 8
#define PEER_TIMEOUT 200
#define HOLD_UNTIL 0xFFFFFu

/* Every run starts with a jump to its own mark, so that its stamps are known */
#define JUMP_BASE 0x44000000LL
#define JUMP_STRIDE 0x100000LL
#define JUMP_FORWARD 0x40000LL
#define JUMP_BACKWARD 0x80000LL
#define JUMP_AT 40
#define START_AT 10
#define RESTART_AT 40
#define LATE_FRAME 100
#define LATE_FRAME_OTHER 110

/* Frames on a port from 4 cycles before the jump cycle J to 6 after it, so that both ends of the four
   ignored cycles J + 1 to J + 4 are hit */
#define FIRST_REL (-4)
#define LAST_REL 6
#define IGNORED_LAST 4
#define SPAN (LAST_REL - FIRST_REL + 1)
#define MAX_RUNS 16
#define MAX_FRAMES 512
#define MAX_CODES 64

enum { PATH_CLEAR, PATH_EXCITED, PATH_FLAGGED, PATH_TIMEOUT };

struct planned_frame {
  int64_t ts;
  int port;
  int data;
  int run;
  int rel;
  int seen;
};

struct jump_run {
  int64_t mark;
  int64_t last_old;
  int64_t new_mark;
  int jumps;
  int jump_seen;
  char label[96];
};

static struct planned_frame frames[MAX_FRAMES];
static int frame_count;
static struct jump_run runs[MAX_RUNS];
static int run_count;
static int64_t previous_ts;
static int expected_codes[MAX_CODES];
static int expected_code_count;
static int64_t timeline;
static int other_port;

/* CRC-8, polynomial 0x2F, MSB first, initial 0xFF */
static int crc8(unsigned byte) {
  unsigned crc = 0xFF;
  for (int bit = 7; bit >= 0; bit--) {
    unsigned feedback = ((crc >> 7) ^ (byte >> bit)) & 1;
    crc = (crc << 1) & 0xFF;
    if (feedback) crc ^= 0x2F;
  }
  return (int)crc;
}

static int frame_word(int seq, int state, int flagged) {
  unsigned upper = (unsigned)(seq & 15) << 4 | (unsigned)(state & 3) << 2 | (unsigned)(flagged & 1) << 1;
  return (int)(upper << 8 | (unsigned)crc8(upper));
}

static int bad_crc(int data) { return data ^ 0x01; }

static uint64_t ins_wait_peer(int port, int reg, uint32_t timeout, int timeout_target) {
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_PEER(port) | EQR_F_REG(reg) |
         EQR_F_TIMEOUT_TARGET(timeout_target) | EQR_F_T(timeout);
}

static uint64_t ins_send_value(int state) {
  return EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_IMMEDIATE(1) | EQR_F_SEND_STATE(state);
}

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

/* Link counters after each run, for the model to check */
static void read_link_counters(void) {
  read_reg(EQR_ERR(EQR_ERR_CRC));
  read_reg(EQR_ERR(EQR_ERR_LOST_FRAMES));
}

static void expect_status(uint32_t state, uint32_t cause, unsigned pc) {
  expect_reg(EQR_STATUS, state | cause << EQR_STATUS_CAUSE_SHIFT | (uint32_t)pc << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
}

/* Host operations on a known timeline */
static void idle_until(int64_t ts) {
  if (ts <= timeline) {
    fprintf(stderr, "jump: schedule behind by %lld cycles\n", (long long)(timeline - ts));
    exit(1);
  }
  idle((int)(ts - timeline));
  timeline = ts;
}

static void timed_write(uint32_t addr, uint32_t data) {
  write_reg(addr, data);
  timeline += 2;
}

static void timed_status(uint32_t state, uint32_t cause, unsigned pc) {
  expect_status(state, cause, pc);
  timeline += 2;
}

/* STATUS shows the run only from the second cycle after the START write, so wait before polling */
static void start_program(void) {
  timed_write(EQR_CTRL, EQR_CTRL_START);
  idle(4);
  timeline += 4;
}

static void jump_to(int64_t ts) {
  jump_timebase((uint32_t)ts);
  timeline = ts;
}

/* Runs and their frames */
static void plan_open(void) {
  frame_count = 0;
  run_count = 0;
  previous_ts = -1;
  expected_code_count = 0;
  other_port = EQR_NUM_PEERS > 1 ? EQR_NUM_PEERS - 1 : -1;
}

static int run_open(int backward) {
  if (run_count >= MAX_RUNS) {
    fprintf(stderr, "jump: too many runs\n");
    exit(1);
  }
  struct jump_run *entry = &runs[run_count];
  entry->mark = JUMP_BASE + JUMP_STRIDE * run_count;
  entry->last_old = entry->mark + JUMP_AT - 1;
  entry->new_mark = backward ? entry->mark - JUMP_BACKWARD : entry->mark + JUMP_FORWARD;
  entry->jumps = 1;
  entry->jump_seen = 0;
  snprintf(entry->label, sizeof entry->label, "%s jump", backward ? "backward" : "forward");
  return run_count++;
}

/* A run without a jump at J, whose stamps carry on through J */
static int run_open_still(const char *label) {
  int run = run_open(0);
  struct jump_run *entry = &runs[run];
  entry->new_mark = entry->last_old + 1;
  entry->jumps = 0;
  snprintf(entry->label, sizeof entry->label, "%s", label);
  return run;
}

static void add_frame(int run, int port, int rel, int data) {
  if (frame_count >= MAX_FRAMES) {
    fprintf(stderr, "jump: frame list full\n");
    exit(1);
  }
  const struct jump_run *entry = &runs[run];
  int64_t ts = rel < 0 ? entry->last_old + 1 + rel : entry->new_mark + rel;
  frames[frame_count++] = (struct planned_frame){ts, port, data, run, rel, 0};
}

/* A frame at a stamp of a run without a jump */
static void add_frame_at(int run, int port, int64_t ts, int data) {
  add_frame(run, port, (int)(ts - runs[run].new_mark), data);
}

/* Puts the planned frames on their ports and notes each jump it sees */
static void play_frames(int64_t ts, int *rx_valid, int *rx_data) {
  for (int run = 0; run < run_count; run++)
    if (previous_ts == runs[run].last_old && ts == runs[run].new_mark) runs[run].jump_seen = 1;
  previous_ts = ts;
  for (int index = 0; index < frame_count; index++) {
    struct planned_frame *entry = &frames[index];
    if (entry->ts != ts) continue;
    rx_valid[entry->port] = 1;
    rx_data[entry->port] = entry->data;
    entry->seen = 1;
  }
}

/* Every run reached its jump, and every frame went on its port in its cycle */
static void check_reached(void) {
  for (int run = 0; run < run_count; run++) {
    int placed = 0, planned = 0, first = LAST_REL + 1, last = FIRST_REL - 1;
    for (int index = 0; index < frame_count; index++) {
      const struct planned_frame *entry = &frames[index];
      if (entry->run != run) continue;
      planned++;
      if (!entry->seen) continue;
      placed++;
      if (entry->rel >= FIRST_REL && entry->rel <= LAST_REL) {
        if (entry->rel < first) first = entry->rel;
        if (entry->rel > last) last = entry->rel;
      }
    }
    checkf(placed == planned, "run %d: %d of %d frames went on their ports", run, placed, planned);
    if (!runs[run].jumps) {
      report("run %d, %s: %d of %d frames placed", run, runs[run].label, placed, planned);
      continue;
    }
    report("run %d, %s: jump from ts 0x%llx to 0x%llx %s, %d of %d frames placed, J%+d to J%+d", run,
           runs[run].label, (long long)runs[run].last_old, (long long)runs[run].new_mark,
           runs[run].jump_seen ? "seen" : "missed", placed, planned, first, last);
    checkf(runs[run].jump_seen, "run %d: the jump came in the planned cycle", run);
    checkf(first == FIRST_REL && last == LAST_REL, "run %d: frames from J%+d to J%+d, planned J%+d to J%+d", run,
           first, last, FIRST_REL, LAST_REL);
  }
}

static int path_code(int run, int block, int path) { return 0x80 | (run & 7) << 4 | (block & 3) << 2 | path; }

/* Path triggers in the order they left, against the list the spec gives */
static void check_paths(void) {
  int seen_codes[MAX_CODES];
  int count = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(index);
    if (seen->channel != CONDITIONAL_CHANNEL) continue;
    if (count < MAX_CODES) seen_codes[count] = seen->waveform;
    count++;
  }
  int mismatches = 0;
  for (int index = 0; index < count && index < expected_code_count; index++) {
    if (seen_codes[index] == expected_codes[index]) continue;
    report("path trigger %d: run %d block %d path %d, expected run %d block %d path %d", index,
           (seen_codes[index] >> 4) & 7, (seen_codes[index] >> 2) & 3, seen_codes[index] & 3,
           (expected_codes[index] >> 4) & 7, (expected_codes[index] >> 2) & 3, expected_codes[index] & 3);
    mismatches++;
  }
  checkf(count == expected_code_count, "%d path triggers left, expected %d", count, expected_code_count);
  checkf(mismatches == 0, "%d path triggers took the wrong path", mismatches);
}

/* One peer WAIT and its four paths, 11 words from base, then on to base + 11.
   The timeout path runs a BRANCH first so that FLAGACC is clear for the next block. */
static int wait_block(uint64_t *words, int base, int port, int expected, int run, int block) {
  words[base + 0] = ins_set(EXPECTED_REG, expected & 15);
  words[base + 1] = ins_wait_peer(port, EXPECTED_REG, PEER_TIMEOUT, base + 9);
  words[base + 2] = ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, base + 7, base + 5);
  words[base + 3] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(run, block, PATH_CLEAR), 0);
  words[base + 4] = ins_jump(base + 11);
  words[base + 5] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(run, block, PATH_EXCITED), 1);
  words[base + 6] = ins_jump(base + 11);
  words[base + 7] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(run, block, PATH_FLAGGED), 2);
  words[base + 8] = ins_jump(base + 11);
  words[base + 9] = ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, base + 10, base + 10);
  words[base + 10] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(run, block, PATH_TIMEOUT), 3);
  return base + 11;
}

static void expect_path(int run, int block, int path) {
  if (expected_code_count < MAX_CODES) expected_codes[expected_code_count++] = path_code(run, block, path);
}

/* Without peer ports the jump still counts, and a peer WAIT is a program error */
static void build_without_peers(void) {
  note("no peer ports: PEER_ENABLE reads 0 and a peer WAIT aborts PROGRAM");
  write_reg(EQR_PEER_ENABLE, 0x7F);
  expect_reg(EQR_PEER_ENABLE, 0, 0xFFFFFFFFu);
  uint64_t program[] = {
      ins_set(EXPECTED_REG, 0),
      ins_wait_peer(0, EXPECTED_REG, PEER_TIMEOUT, 2),
      ins_halt(),
  };
  load_program(program, 3);
  write_reg(EQR_START_PC, 0);
  jump_to(JUMP_BASE);
  idle_until(JUMP_BASE + START_AT);
  start_program();
  wait_halt(2000, EQR_STATE_ABORTED);
  expect_status(EQR_STATE_ABORTED, EQR_ABORT_PROGRAM, 1);
  expect_counter(EQR_ERR_TIMEBASE, 1);
  expect_counter(EQR_ERR_ABORTED, 1);
  expected_records = 0;
}

/* A WAIT on port 0 runs across the jump. The frame it expects is on the port at J + k, with older
   frames before it and newer ones after it, one per cycle from J - 4 to J + 6. */
#define ACROSS_WAIT_PC 1
#define ACROSS_SEND_PC 5
#define ACROSS_TRIG_PC 6
#define ACROSS_HALT_PC 7
#define ACROSS_EXPECTED 8
#define ACROSS_LAST_K 3

struct across_outcome {
  uint32_t state;
  uint32_t cause;
  unsigned pc;
};

static int across_lates;
static int across_aborts;

/* Port 0 around the expected frame at J + k. No frame from J to J + 5 follows on from the one before
   it, so a frame taken in the ignored cycles, or a J + 5 judged against the old base, counts a loss. */
static int across_frame(int k, int rel) {
  static const int ignored_step[IGNORED_LAST] = {3, 7, 11, 13};
  int at_jump = ACROSS_EXPECTED - k;
  if (rel == k) return frame_word(ACROSS_EXPECTED, 1, 0);
  if (rel <= 0) return frame_word(at_jump + rel, 0, 0);
  if (rel < IGNORED_LAST) return frame_word(at_jump + ignored_step[rel - 1], 0, 0);
  if (rel == IGNORED_LAST) return bad_crc(frame_word(at_jump + ignored_step[rel - 1], 0, 0));
  return frame_word(at_jump + 6 + rel - 5, 0, 0);
}

/* The other port: the frame at J skips two numbers in even runs and fails its CRC in odd ones */
static int across_other(int run, int rel) {
  int at_jump = 3 * run;
  if (rel < 0) return frame_word(at_jump + rel, 2, 0);
  if (rel == 0) return run & 1 ? bad_crc(frame_word(at_jump, 2, 0)) : frame_word(at_jump + 2, 2, 0);
  if (rel == 2) return bad_crc(frame_word(at_jump + 5 * rel, 2, 0));
  if (rel <= IGNORED_LAST) return frame_word(at_jump + 5 * rel, 2, 0);
  return frame_word(at_jump + 9 + rel, 2, 0);
}

/* The outcome the spec gives for the expected frame on the port at J + k */
static struct across_outcome across_expected(int k, int backward) {
  /* A frame at J is visible in J + 2, when the abort takes effect, and a later one is never taken, so the
     abort finds the WAIT in either case */
  if (k >= 0) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, ACROSS_WAIT_PC};

  /* The WAIT completes at J + k + 2 with its joined BRANCH, then SEND, TRIG and HALT follow one a cycle */
  int send_at = k + 3;
  int trig_at = k + 4;
  int halt_at = k + 5;
  if (send_at == 2) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, ACROSS_SEND_PC};

  /* RTIME is on the old timebase when the WAIT completed before J */
  int rtime_old = k + 2 < 0;
  if (rtime_old && !backward) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_LATE, ACROSS_TRIG_PC};
  if (trig_at == 2) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, ACROSS_TRIG_PC};
  if (halt_at == 2) return (struct across_outcome){EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, ACROSS_HALT_PC};
  return (struct across_outcome){EQR_STATE_HALTED, EQR_ABORT_NONE, 0};
}

static void build_jump_wait_frames(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;

  uint64_t program[] = {
      ins_set(EXPECTED_REG, ACROSS_EXPECTED),
      ins_wait_peer(0, EXPECTED_REG, PEER_TIMEOUT, 11),
      ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, 9, 5),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(0, 0, PATH_CLEAR), 0),
      ins_halt(),
      ins_send_value(1),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(0, 0, PATH_EXCITED), 1),
      ins_halt(),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(0, 0, PATH_FLAGGED), 2),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(0, 0, PATH_TIMEOUT), 3),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
  uint32_t enabled = 1u | (other_port >= 0 ? 1u << other_port : 0u);
  write_reg(EQR_PEER_ENABLE, enabled);

  note("WAIT on port 0 across a jump, its frame on the port from J - 4 to J + 3, forward and backward");
  across_lates = 0;
  across_aborts = 0;
  int crc_errors = 0, lost = 0;
  for (int backward = 0; backward < 2; backward++) {
    for (int k = FIRST_REL; k <= ACROSS_LAST_K; k++) {
      int run = run_open(backward);
      const struct jump_run *entry = &runs[run];

      /* Older frames up to 7 behind, the expected one at J + k, newer ones after it */
      for (int rel = FIRST_REL; rel <= LAST_REL; rel++) {
        add_frame(run, 0, rel, across_frame(k, rel));
        if (other_port >= 0) add_frame(run, other_port, rel, across_other(run, rel));
      }
      if (other_port >= 0) {
        crc_errors += run & 1;
        lost += run & 1 ? 0 : 2;
      }

      jump_to(entry->mark);
      idle_until(entry->mark + START_AT);
      timed_write(EQR_CTRL, EQR_CTRL_START);
      idle_until(entry->mark + JUMP_AT);
      jump_to(entry->new_mark);

      struct across_outcome outcome = across_expected(k, backward);
      if (outcome.state == EQR_STATE_HALTED)
        snprintf(runs[run].label, sizeof runs[run].label, "%s jump, expected frame at J%+d, halted",
                 backward ? "backward" : "forward", k);
      else
        snprintf(runs[run].label, sizeof runs[run].label, "%s jump, expected frame at J%+d, aborted cause %u at PC %u",
                 backward ? "backward" : "forward", k, outcome.cause, outcome.pc);
      wait_halt(2000, outcome.state);
      if (outcome.state == EQR_STATE_ABORTED) {
        expect_status(outcome.state, outcome.cause, outcome.pc);
        across_aborts++;
        across_lates += outcome.cause == EQR_ABORT_LATE;
      } else {
        expect_reg(EQR_STATUS, outcome.state, EQR_STATUS_STATE_MASK);
      }
      drain(2000);
      read_link_counters();
    }
  }

  note("reading the counters: one timebase error per jump, and the frames at J counted");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)(2 * run_count));
  expect_counter(EQR_ERR_ABORTED, (uint32_t)across_aborts);
  expect_counter(EQR_ERR_LATE, (uint32_t)across_lates);
  expect_counter(EQR_ERR_CRC, (uint32_t)crc_errors);
  expect_counter(EQR_ERR_LOST_FRAMES, (uint32_t)lost);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

static void finish_jump_wait_frames(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_reached();
  report("%d runs, %d aborted (%d LATE), every path trigger discarded", run_count, across_aborts, across_lates);
  check_paths();
}

/* No peer WAIT across the jump: the sequencer is halted, or stalled in a WAITUNTIL. Frames queued
   before a backward jump would be newer than the frame that the program expects after its restart. */
#define IDLE_HOLD_PC 1
#define IDLE_RESTART_PC 16
#define IDLE_RUNS 4

/* Port 0: the frame at J skips two numbers, the ignored ones are newer than expected, and J + 5 starts
   a new base 2 behind the expected number, which the peer's frame after the restart follows on from */
static int idle_frame(int expected, int rel) {
  static const int ignored_ahead[IGNORED_LAST] = {2, 3, 1, 4};
  if (rel < 0) return frame_word(expected + 5 + rel, 2, 0);
  if (rel == 0) return frame_word(expected + 7, 2, 0);
  if (rel == 1) return bad_crc(frame_word(expected + ignored_ahead[0], 2, 0));
  if (rel <= IGNORED_LAST) return frame_word(expected + ignored_ahead[rel - 1], 2, 0);
  return frame_word(expected - 7 + rel, 2, 0);
}

/* The other port: a bad CRC at J whose mark the emptying clears, newer frames in the ignored cycles
   and nothing after them, so the peer's frame after the restart sets the base */
static int idle_other(int expected, int rel) {
  if (rel < 0) return frame_word(expected + 5 + rel, 1, 0);
  if (rel == 0) return bad_crc(frame_word(expected + 5, 1, 0));
  return frame_word(expected + rel, 1, 0);
}

static void build_jump_idle_frames(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;

  /* The holding program at 0 and the restart program at 16 */
  static uint64_t words[64];
  memset(words, 0, sizeof words);
  words[0] = ins_setref(BASE_NOW, 0);
  words[1] = ins_waituntil(HOLD_UNTIL);
  words[2] = ins_halt();
  uint32_t enabled = 1u | (other_port >= 0 ? 1u << other_port : 0u);
  write_reg(EQR_PEER_ENABLE, enabled);

  note("frames from J - 4 to J + 6 on the ports with no peer WAIT running, then a restart");
  int aborts = 0;
  int crc_errors = 0;
  for (int index = 0; index < IDLE_RUNS; index++) {
    int holding = index >= 2;
    int backward = !(index & 1);
    int run = run_open(backward);
    const struct jump_run *entry = &runs[run];
    snprintf(runs[run].label, sizeof runs[run].label, "%s jump, sequencer %s", backward ? "backward" : "forward",
             holding ? "in a WAITUNTIL" : "halted");
    int expected = 5 + 3 * run;
    int expected_other = 11 + 5 * run;

    for (int rel = FIRST_REL; rel <= LAST_REL; rel++) {
      add_frame(run, 0, rel, idle_frame(expected, rel));
      if (other_port >= 0 && rel <= IGNORED_LAST) add_frame(run, other_port, rel, idle_other(expected_other, rel));
    }
    if (other_port >= 0) crc_errors++;
    add_frame(run, 0, LATE_FRAME, frame_word(expected, 1, 0));
    if (other_port >= 0) add_frame(run, other_port, LATE_FRAME_OTHER, frame_word(expected_other, 0, 0));

    int pc = wait_block(words, IDLE_RESTART_PC, 0, expected, run, 0);
    expect_path(run, 0, PATH_EXCITED);
    if (other_port >= 0) {
      pc = wait_block(words, pc, other_port, expected_other, run, 1);
      expect_path(run, 1, PATH_CLEAR);
    }
    words[pc++] = ins_halt();
    load_program(words, pc);

    jump_to(entry->mark);
    if (holding) {
      idle_until(entry->mark + START_AT - 2);
      timed_write(EQR_START_PC, 0);
      timed_write(EQR_CTRL, EQR_CTRL_START);
    }
    idle_until(entry->mark + JUMP_AT);
    jump_to(entry->new_mark);

    idle_until(entry->new_mark + RESTART_AT);
    if (holding) {
      timed_status(EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, IDLE_HOLD_PC);
      aborts++;
    }
    timed_write(EQR_START_PC, IDLE_RESTART_PC);
    start_program();
    wait_halt(3000, EQR_STATE_HALTED);
    drain(2000);
    read_link_counters();
  }

  note("reading the counters");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)(2 * run_count));
  expect_counter(EQR_ERR_ABORTED, (uint32_t)aborts);
  expect_counter(EQR_ERR_CRC, (uint32_t)crc_errors);
  expect_counter(EQR_ERR_LOST_FRAMES, (uint32_t)(2 * run_count));
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

static void finish_jump_idle_frames(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_reached();
  check_paths();
}

/* The START write completes at J + 1, so the program starts on the new timebase and its first WAIT
   sees the frames after the ignored cycles. TREF is the stamp of J + 2, so a frame on the port from
   J + 2 to J + 4 would pass the earliest check if it were taken. */
static int start_crc_errors;
static int start_lost;

/* Port 0: J - 1 skips a number and J fails its CRC, and the mark it owes goes with the emptying.
   J + 2 and J + 4 carry the number the first WAIT expects, excited, and J + 5 carries it clear. */
static int start_frame(int base, int rel) {
  switch (rel) {
    case -1: return frame_word(base - 4, 0, 0);
    case 0: return bad_crc(frame_word(base - 3, 0, 0));
    case 1: return bad_crc(frame_word(base, 0, 0));
    case 2: return frame_word(base, 1, 0);
    case 3: return frame_word(base + 3, 0, 0);
    case 4: return frame_word(base, 1, 0);
    case 5: return frame_word(base, 0, 0);
    case 6: return frame_word(base + 1, 1, 0);
    default: return frame_word(base - 4 + rel, 0, 0);
  }
}

/* The other port: newer frames excited in the ignored cycles, then the expected number in leakage */
static int start_other(int base, int rel) {
  if (rel <= 0) return frame_word(base - 10 + rel, 1, 0);
  if (rel <= IGNORED_LAST) return frame_word(base + rel, 1, 0);
  return frame_word(base + rel - 5, 2, 0);
}

static void build_jump_start_frames(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;
  uint32_t enabled = 1u | (other_port >= 0 ? 1u << other_port : 0u);
  write_reg(EQR_PEER_ENABLE, enabled);
  write_reg(EQR_START_PC, 0);

  note("CTRL.START completes at J + 1, with frames on the ports from J - 4 to J + 6");
  start_crc_errors = 0;
  start_lost = 0;
  static uint64_t words[64];
  for (int backward = 0; backward < 2; backward++) {
    int run = run_open(backward);
    const struct jump_run *entry = &runs[run];
    snprintf(runs[run].label, sizeof runs[run].label, "%s jump, START write completing at J+1",
             backward ? "backward" : "forward");
    int base = 9 + 4 * run;
    int base_other = 2 + 7 * run;

    for (int rel = FIRST_REL; rel <= LAST_REL; rel++) {
      add_frame(run, 0, rel, start_frame(base, rel));
      if (other_port >= 0) add_frame(run, other_port, rel, start_other(base_other, rel));
    }
    start_crc_errors++;
    start_lost++;

    int pc = wait_block(words, 0, 0, base, run, 0);
    expect_path(run, 0, PATH_CLEAR);
    pc = wait_block(words, pc, 0, base + 1, run, 1);
    expect_path(run, 1, PATH_EXCITED);
    if (other_port >= 0) {
      pc = wait_block(words, pc, other_port, base_other, run, 2);
      expect_path(run, 2, PATH_CLEAR);
    }
    words[pc++] = ins_halt();
    load_program(words, pc);

    jump_to(entry->mark);
    idle_until(entry->mark + JUMP_AT);
    jump_to(entry->new_mark);
    start_program();
    wait_halt(3000, EQR_STATE_HALTED);
    expect_reg(EQR_STATUS, EQR_STATE_HALTED, EQR_STATUS_STATE_MASK);
    drain(2000);
    read_link_counters();
  }

  note("reading the counters");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)(2 * run_count));
  expect_counter(EQR_ERR_ABORTED, 0);
  expect_counter(EQR_ERR_CRC, (uint32_t)start_crc_errors);
  expect_counter(EQR_ERR_LOST_FRAMES, (uint32_t)start_lost);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

static void finish_jump_start_frames(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_reached();
  check_paths();
}

/* A bad CRC as the first frame after reset, after an enable and after the ignored cycles of a jump
   marks the frame that sets the base LINK_CRC, so its peer WAIT takes the policy path */
#define RESET_CYCLES 3
#define RELEASE_CYCLES 2
#define CRC_BASE_GAP 20

static int crc_base_errors;
static int crc_base_lost;

static void timed_load(const uint64_t *words, int count) {
  load_program(words, count);
  timeline += 4 * count;
}

/* A WAIT block on port 0 and one on the other port, then HALT */
static void crc_base_program(int run, int expected, int path, int expected_other, int path_other) {
  static uint64_t words[32];
  int pc = wait_block(words, 0, 0, expected, run, 0);
  expect_path(run, 0, path);
  if (other_port >= 0) {
    pc = wait_block(words, pc, other_port, expected_other, run, 1);
    expect_path(run, 1, path_other);
  }
  words[pc++] = ins_halt();
  timed_load(words, pc);
  timed_write(EQR_START_PC, 0);
}

static void add_other_at(int run, int64_t ts, int data) {
  if (other_port >= 0) add_frame_at(run, other_port, ts, data);
}

static void finish_run(void) {
  wait_halt(3000, EQR_STATE_HALTED);
  drain(2000);
  read_link_counters();
}

static void build_link_crc_base(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;
  uint32_t both = 1u | (other_port >= 0 ? 1u << other_port : 0u);
  crc_base_errors = 0;
  crc_base_lost = 0;

  /* Reset with a mark owed on each port, then a bad CRC before the base on port 0 only */
  note("reset: bad CRC, then the base frame");
  int run = run_open_still("reset, bad CRC before the base frame");
  int64_t at = runs[run].mark + CRC_BASE_GAP;
  jump_to(runs[run].mark);
  timed_write(EQR_PEER_ENABLE, both);
  add_frame_at(run, 0, at, frame_word(1, 0, 0));
  add_frame_at(run, 0, at + 1, bad_crc(frame_word(2, 0, 0)));
  add_other_at(run, at, frame_word(8, 0, 0));
  add_other_at(run, at + 1, bad_crc(frame_word(9, 0, 0)));
  idle_until(at + CRC_BASE_GAP);
  reset(RESET_CYCLES);
  timeline += RESET_CYCLES + RELEASE_CYCLES;
  crc_base_program(run, 6, PATH_FLAGGED, 12, PATH_CLEAR);
  timed_write(EQR_PEER_ENABLE, both);
  start_program();
  at = timeline + CRC_BASE_GAP;
  add_frame_at(run, 0, at, bad_crc(frame_word(5, 1, 0)));
  add_frame_at(run, 0, at + 1, frame_word(6, 1, 0));
  add_other_at(run, at, frame_word(12, 0, 0));
  crc_base_errors++;
  finish_run();

  /* The enable of port 0 clears its mark owed, and the write leaves the other port's mark */
  note("enable: a mark owed before the disable is cleared");
  run = run_open_still("enable after a mark owed, clean base frame");
  crc_base_program(run, 4, PATH_EXCITED, 6, PATH_FLAGGED);
  at = runs[run].mark + CRC_BASE_GAP;
  jump_to(runs[run].mark);
  add_frame_at(run, 0, at, frame_word(3, 0, 0));
  add_frame_at(run, 0, at + 1, bad_crc(frame_word(4, 0, 0)));
  add_other_at(run, at, frame_word(5, 0, 0));
  add_other_at(run, at + 1, bad_crc(frame_word(6, 1, 0)));
  idle_until(at + CRC_BASE_GAP);
  timed_write(EQR_PEER_ENABLE, both & ~1u);
  idle_until(timeline + 4);
  timed_write(EQR_PEER_ENABLE, both);
  start_program();
  at = timeline + CRC_BASE_GAP;
  add_frame_at(run, 0, at, frame_word(4, 1, 0));
  add_other_at(run, at, frame_word(6, 1, 0));
  crc_base_errors += other_port >= 0 ? 2 : 1;
  finish_run();

  note("enable: bad CRC, then the base frame");
  run = run_open_still("enable, bad CRC before the base frame");
  crc_base_program(run, 11, PATH_FLAGGED, 2, PATH_CLEAR);
  at = runs[run].mark + CRC_BASE_GAP;
  jump_to(runs[run].mark);
  add_frame_at(run, 0, at, frame_word(7, 0, 0));
  add_other_at(run, at, frame_word(1, 0, 0));
  idle_until(at + CRC_BASE_GAP);
  timed_write(EQR_PEER_ENABLE, both & ~1u);
  idle_until(timeline + 4);
  timed_write(EQR_PEER_ENABLE, both);
  start_program();
  at = timeline + CRC_BASE_GAP;
  add_frame_at(run, 0, at, bad_crc(frame_word(10, 1, 0)));
  add_frame_at(run, 0, at + 1, frame_word(11, 1, 0));
  add_other_at(run, at, frame_word(2, 0, 0));
  crc_base_errors++;
  finish_run();

  /* Port 0: J - 1 fails its CRC and J counts it lost. The ignored cycles carry the expected number
     clear and bad CRCs, J + 5 fails its CRC and J + 6 sets the base excited. The other port sets
     its base at J + 5 after bad CRCs in the ignored cycles. */
  note("jump: bad CRC at J + 5, then the base frame at J + 6");
  run = run_open(0);
  snprintf(runs[run].label, sizeof runs[run].label, "forward jump, START write completing at J+1, bad CRC at J+5");
  crc_base_program(run, 9, PATH_FLAGGED, 3, PATH_CLEAR);
  for (int rel = FIRST_REL; rel <= LAST_REL; rel++) {
    int data;
    if (rel < -1) data = frame_word(rel + 5, 0, 0);
    else if (rel == -1) data = bad_crc(frame_word(4, 0, 0));
    else if (rel == 0) data = frame_word(5, 0, 0);
    else if (rel == 1 || rel == 3) data = frame_word(9, 0, 0);
    else if (rel < 6) data = bad_crc(frame_word(9, 1, 0));
    else data = frame_word(9, 1, 0);
    add_frame(run, 0, rel, data);
    if (rel <= 0) add_other_at(run, runs[run].new_mark + rel, frame_word(rel + 15, 0, 0));
    else if (rel <= IGNORED_LAST) add_other_at(run, runs[run].new_mark + rel, bad_crc(frame_word(rel, 0, 0)));
    else add_other_at(run, runs[run].new_mark + rel, frame_word(rel - 2, 0, 0));
  }
  crc_base_errors += 2;
  crc_base_lost++;
  jump_to(runs[run].mark);
  idle_until(runs[run].mark + JUMP_AT);
  jump_to(runs[run].new_mark);
  start_program();
  finish_run();

  note("reading the counters");
  expect_counter(EQR_ERR_TIMEBASE, 4);
  expect_counter(EQR_ERR_ABORTED, 0);
  expect_counter(EQR_ERR_CRC, (uint32_t)crc_base_errors);
  expect_counter(EQR_ERR_LOST_FRAMES, (uint32_t)crc_base_lost);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

static void finish_link_crc_base(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_reached();
  report("%d runs, %d CRC errors and %d lost frame counted after the reset", run_count, crc_base_errors,
         crc_base_lost);
  check_paths();
}

const struct scenario eqr_jump_scenarios[] = {
    {"jump_wait_frames", build_jump_wait_frames, finish_jump_wait_frames},
    {"jump_idle_frames", build_jump_idle_frames, finish_jump_idle_frames},
    {"jump_start_frames", build_jump_start_frames, finish_jump_start_frames},
    {"link_crc_base", build_link_crc_base, finish_link_crc_base},
};

const int eqr_jump_scenario_count = (int)(sizeof eqr_jump_scenarios / sizeof eqr_jump_scenarios[0]);
