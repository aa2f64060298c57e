/* Eder-QRS peer port delays */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define EXPECTED_REG 2
#define PATH_OFFSET 8
#define PEER_TIMEOUT 200
#define HOLD_TIMEOUT 0xFFFFFu
#define RESTART_PC 16

/* Every run starts with a jump to its own mark, so that its stamps are known */
#define DELAY_BASE 0x52000000LL
#define DELAY_STRIDE 0x100000LL
#define DELAY_FORWARD 0x40000LL
#define DELAY_BACKWARD 0x80000LL
#define JUMP_AT 40
#define START_AT 10
#define RESTART_AT 40
#define SETTLE 20
#define FRAME_AT 60
#define SECOND_FRAME 20
#define NEXT_SHOT_SEND 100

/* A SEND is on the peer's link_tx 2 cycles after it executes, and a jump ignores 4 + D port cycles */
#define SEND_LATENCY 2
#define IGNORED_BASE 4
#define FIRST_REL (-4)
#define MAX_RUNS 8
#define MAX_FRAMES 512
#define MAX_CODES 64

enum { PATH_CLEAR, PATH_EXCITED, PATH_FLAGGED, PATH_TIMEOUT };

struct planned_frame {
  int64_t send_ts;
  int64_t port_ts;
  int port;
  int data;
  int run;
  int sent;
};

struct delay_run {
  int64_t mark;
  int64_t last_old;
  int64_t new_mark;
  int jumps;
  int jump_seen;
  char label[96];
};

static struct planned_frame frames[MAX_FRAMES];
static int frame_count;
static struct delay_run runs[MAX_RUNS];
static int run_count;
static int64_t previous_ts;
static int expected_codes[MAX_CODES];
static int expected_code_count;
static int64_t timeline;
static int port_a;
static int port_b;
static int reg_delay[EQR_STIM_PORTS];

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

static uint64_t ins_wait_peer(int port, int reg, uint32_t earliest, uint32_t timeout, int timeout_target) {
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_EARLIEST(earliest) | EQR_F_PEER(port) |
         EQR_F_REG(reg) | EQR_F_TIMEOUT_TARGET(timeout_target) | EQR_F_T(timeout);
}

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

static void read_link_counters(void) {
  read_reg(EQR_ERR(EQR_ERR_CRC));
  read_reg(EQR_ERR(EQR_ERR_LOST_FRAMES));
  read_reg(EQR_ERR(EQR_ERR_QUEUE_OVERFLOW));
}

static void expect_status(uint32_t state, uint32_t cause, unsigned pc) {
  expect_reg(EQR_STATUS, state | cause << EQR_STATUS_CAUSE_SHIFT | (uint32_t)pc << EQR_STATUS_PC_SHIFT,
             EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                 EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
}

/* PEER_DELAY fields of the ports this build has */
static uint32_t delay_fields(uint32_t value) {
  uint32_t mask = 0;
  for (int port = 0; port < EQR_NUM_PEERS; port++) mask |= 7u << (4 * port);
  return value & mask;
}

static uint32_t stim_delays(void) {
  uint32_t value = 0;
  for (int port = 0; port < EQR_STIM_PORTS; port++) value |= (uint32_t)stim.peer_delay[port] << (4 * port);
  return delay_fields(value);
}

/* Host operations on a known timeline */
static void idle_until(int64_t ts) {
  if (ts <= timeline) {
    fprintf(stderr, "linkdelay: schedule behind by %lld cycles\n", (long long)(timeline - ts));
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

/* The START write completes one cycle after it starts, and TREF is the stamp of the cycle after that */
static int64_t start_program(void) {
  int64_t tref = timeline + 2;
  timed_write(EQR_CTRL, EQR_CTRL_START);
  idle(4);
  timeline += 4;
  return tref;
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
  port_a = 0;
  port_b = EQR_NUM_PEERS > 1 ? EQR_NUM_PEERS - 1 : -1;
}

static int run_open(int backward, const char *label) {
  if (run_count >= MAX_RUNS) {
    fprintf(stderr, "linkdelay: too many runs\n");
    exit(1);
  }
  struct delay_run *entry = &runs[run_count];
  entry->mark = DELAY_BASE + DELAY_STRIDE * run_count;
  entry->last_old = entry->mark + JUMP_AT - 1;
  entry->new_mark = backward ? entry->mark - DELAY_BACKWARD : entry->mark + DELAY_FORWARD;
  entry->jumps = 1;
  entry->jump_seen = 0;
  snprintf(entry->label, sizeof entry->label, "%s jump, %s", backward ? "backward" : "forward", label);
  return run_count++;
}

/* A run without a jump at J, whose stamps carry on through J */
static int run_open_still(const char *label) {
  int run = run_open(0, label);
  runs[run].new_mark = runs[run].last_old + 1;
  runs[run].jumps = 0;
  snprintf(runs[run].label, sizeof runs[run].label, "%s", label);
  return run;
}

static int64_t stamp_at(int run, int rel) {
  return rel < 0 ? runs[run].last_old + 1 + rel : runs[run].new_mark + rel;
}

static void add_frame(int run, int port, int64_t send_ts, int64_t port_ts, int data) {
  if (frame_count >= MAX_FRAMES) {
    fprintf(stderr, "linkdelay: frame list full\n");
    exit(1);
  }
  for (int index = 0; index < frame_count; index++) {
    if (frames[index].port == port && frames[index].send_ts == send_ts) {
      fprintf(stderr, "linkdelay: two frames on port %d at ts 0x%llx\n", port, (long long)send_ts);
      exit(1);
    }
  }
  frames[frame_count++] = (struct planned_frame){send_ts, port_ts, port, data, run, 0};
}

/* A frame on the port in cycle J + rel, which the peer sent D cycles earlier */
static void add_port_frame(int run, int port, int rel, int data) {
  add_frame(run, port, stamp_at(run, rel - stim.peer_delay[port]), stamp_at(run, rel), data);
}

/* A frame the peer sends at a stamp of a run's timeline, away from its jump */
static void add_sent_frame(int run, int port, int64_t send_ts, int data) {
  add_frame(run, port, send_ts, send_ts + stim.peer_delay[port], data);
}

/* The peers put the planned frames on their link_tx ports; the bench delays them to the design */
static void play_frames(int64_t ts, int *rx_valid, int *rx_data) {
  for (int run = 0; run < run_count; run++)
    if (runs[run].jumps && previous_ts == runs[run].last_old && ts == runs[run].new_mark) runs[run].jump_seen = 1;
  previous_ts = ts;
  for (int index = 0; index < frame_count; index++) {
    struct planned_frame *entry = &frames[index];
    if (entry->send_ts != ts) continue;
    rx_valid[entry->port] = 1;
    rx_data[entry->port] = entry->data;
    entry->sent = 1;
  }
}

/* Every frame was sent in its cycle and reached its port in the planned cycle, and nothing else did */
static void check_reached(void) {
  int on_port = eqr_stim_port_frame_count();
  int found_total = 0;
  for (int run = 0; run < run_count; run++) {
    int planned = 0, sent = 0, found = 0;
    for (int index = 0; index < frame_count; index++) {
      const struct planned_frame *entry = &frames[index];
      if (entry->run != run) continue;
      planned++;
      sent += entry->sent;
      for (int at = 0; at < on_port; at++) {
        const struct eqr_stim_port_frame_seen *seen = eqr_stim_port_frame_at(at);
        if (seen->ts == entry->port_ts && seen->port == entry->port && seen->data == entry->data) {
          found++;
          break;
        }
      }
    }
    found_total += found;
    if (runs[run].jumps) {
      report("run %d, %s: jump from ts 0x%llx to 0x%llx %s, %d of %d frames sent, %d on their port in time", run,
             runs[run].label, (long long)runs[run].last_old, (long long)runs[run].new_mark,
             runs[run].jump_seen ? "seen" : "missed", sent, planned, found);
      checkf(runs[run].jump_seen, "run %d: the jump came in the planned cycle", run);
    } else {
      report("run %d, %s: %d of %d frames sent, %d on their port in time", run, runs[run].label, sent, planned,
             found);
    }
    checkf(sent == planned, "run %d: %d of %d frames sent", run, sent, planned);
    checkf(found == planned, "run %d: %d of %d frames on their port after the port's delay", run, found, planned);
  }
  checkf(on_port == found_total, "%d frames on the receive ports, %d planned", on_port, found_total);
}

static int path_code(int run, int block, int path) { return 0x80 | (run & 7) << 4 | (block & 3) << 2 | path; }

static void expect_path(int run, int block, int path) {
  if (expected_code_count < MAX_CODES) expected_codes[expected_code_count++] = path_code(run, block, path);
}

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
  static const char *const names[4] = {"clear", "excited", "flagged", "timeout"};
  int mismatches = 0;
  for (int index = 0; index < count && index < expected_code_count && index < MAX_CODES; index++) {
    if (seen_codes[index] == expected_codes[index]) continue;
    report("path trigger %d: run %d block %d %s, expected run %d block %d %s", index, (seen_codes[index] >> 4) & 7,
           (seen_codes[index] >> 2) & 3, names[seen_codes[index] & 3], (expected_codes[index] >> 4) & 7,
           (expected_codes[index] >> 2) & 3, names[expected_codes[index] & 3]);
    mismatches++;
  }
  checkf(count == expected_code_count, "%d path triggers left, expected %d", count, expected_code_count);
  checkf(mismatches == 0, "%d path triggers took the wrong path", mismatches);
}

/* One peer WAIT and its four paths, 11 words from base, then on to base + 11.
   The timeout path runs a BRANCH first so that FLAGACC is clear for the next block. */
static int wait_block(uint64_t *words, int base, int port, int expected, uint32_t earliest, int run, int block) {
  words[base + 0] = ins_set(EXPECTED_REG, expected & 15);
  words[base + 1] = ins_wait_peer(port, EXPECTED_REG, earliest, PEER_TIMEOUT, base + 9);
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

/* Set the delays of the bench's links into PEER_DELAY while the ports are still disabled, then enable them */
static void program_delays(uint32_t enabled) {
  uint32_t delays = stim_delays();
  for (int port = 0; port < EQR_STIM_PORTS; port++) reg_delay[port] = stim.peer_delay[port];
  write_reg(EQR_PEER_DELAY, delays);
  expect_reg(EQR_PEER_DELAY, delays, 0xFFFFFFFFu);
  write_reg(EQR_PEER_ENABLE, enabled);
  expect_reg(EQR_PEER_DELAY, delays, 0xFFFFFFFFu);
}

static uint32_t ports_used(void) { return 1u << port_a | (port_b >= 0 ? 1u << port_b : 0u); }

/* Without peer ports PEER_DELAY reads 0 and a peer WAIT is a program error */
static void build_without_peers(void) {
  note("no peer ports: PEER_DELAY reads 0 and a peer WAIT aborts PROGRAM");
  expect_write_ok(EQR_PEER_DELAY, 0x07777777u);
  expect_reg(EQR_PEER_DELAY, 0, 0xFFFFFFFFu);
  write_reg(EQR_PEER_ENABLE, 0x7F);
  expect_reg(EQR_PEER_ENABLE, 0, 0xFFFFFFFFu);
  uint64_t program[] = {
      ins_set(EXPECTED_REG, 0),
      ins_wait_peer(0, EXPECTED_REG, 0, PEER_TIMEOUT, 2),
      ins_halt(),
  };
  load_program(program, 3);
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(4);
  wait_halt(2000, EQR_STATE_ABORTED);
  expect_status(EQR_STATE_ABORTED, EQR_ABORT_PROGRAM, 1);
  expected_records = 0;
}

/* Frames on every port cycle from J - 4 to J + 6 + D. J skips two numbers and is counted against the old
   base. The ignored cycles carry bad CRCs, skips and, in the last of them, the expected number in leakage,
   so a frame taken there changes a counter or a path. J + 5 + D sets the base excited and J + 6 + D
   follows on clear. */
static int jump_frame(int delay, int old_base, int new_base, int rel) {
  int last_ignored = IGNORED_BASE + delay;
  if (rel < 0) return frame_word(old_base + rel, 0, 0);
  if (rel == 0) return frame_word(old_base + 2, 0, 0);
  if (rel == last_ignored) return frame_word(new_base, 2, 0);
  if (rel < last_ignored && (rel & 1)) return bad_crc(frame_word(new_base + 3, 1, 0));
  if (rel < last_ignored) return frame_word(new_base + 5 + rel, 1, 0);
  if (rel == last_ignored + 1) return frame_word(new_base, 1, 0);
  return frame_word(new_base + 1, 0, 0);
}

static int jump_lost;

static void build_delay_jump(int delay_a, int delay_b) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;
  stim.peer_delay[port_a] = delay_a;
  if (port_b >= 0) stim.peer_delay[port_b] = delay_b;
  program_delays(ports_used());

  note("START completes at J + 1, with frames on the ports from J - 4 to J + 6 + D");
  jump_lost = 0;
  static uint64_t words[64];
  for (int backward = 0; backward < 2; backward++) {
    char label[64];
    if (port_b >= 0)
      snprintf(label, sizeof label, "port %d delay %d, port %d delay %d", port_a, delay_a, port_b, delay_b);
    else
      snprintf(label, sizeof label, "port %d delay %d", port_a, delay_a);
    int run = run_open(backward, label);
    int old_a = 3 + 5 * run, new_a = 9 + 4 * run;
    int old_b = 11 + 3 * run, new_b = 1 + 7 * run;

    for (int rel = FIRST_REL; rel <= 6 + delay_a; rel++)
      add_port_frame(run, port_a, rel, jump_frame(delay_a, old_a, new_a, rel));
    jump_lost += 2;
    if (port_b >= 0) {
      for (int rel = FIRST_REL; rel <= 6 + delay_b; rel++)
        add_port_frame(run, port_b, rel, jump_frame(delay_b, old_b, new_b, rel));
      jump_lost += 2;
    }

    int pc = wait_block(words, 0, port_a, new_a, 0, run, 0);
    expect_path(run, 0, PATH_EXCITED);
    if (port_b >= 0) {
      pc = wait_block(words, pc, port_b, new_b, 0, run, 1);
      expect_path(run, 1, PATH_EXCITED);
    }
    pc = wait_block(words, pc, port_a, new_a + 1, 0, run, 2);
    expect_path(run, 2, PATH_CLEAR);
    if (port_b >= 0) {
      pc = wait_block(words, pc, port_b, new_b + 1, 0, run, 3);
      expect_path(run, 3, PATH_CLEAR);
    }
    words[pc++] = ins_halt();
    load_program(words, pc);
    write_reg(EQR_START_PC, 0);

    jump_to(runs[run].mark);
    idle_until(runs[run].mark + JUMP_AT);
    jump_to(runs[run].new_mark);
    start_program();
    wait_halt(3000, EQR_STATE_HALTED);
    drain(2000);
    read_link_counters();
  }

  note("reading the counters: the frames at J counted, none of the ignored ones");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)(2 * run_count));
  expect_counter(EQR_ERR_ABORTED, 0);
  expect_counter(EQR_ERR_CRC, 0);
  expect_counter(EQR_ERR_LOST_FRAMES, (uint32_t)jump_lost);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

static void build_delay_jump_max(void) { build_delay_jump(7, 7); }
static void build_delay_jump_zero(void) { build_delay_jump(0, 0); }
static void build_delay_jump_skew(void) { build_delay_jump(1, 6); }

static void finish_delay_jump(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_reached();
  report("%d runs, %d frames lost at the jump cycles", run_count, jump_lost);
  check_paths();
}

/* A peer WAIT whose earliest time is one cycle before, at or one cycle after the arrival time of a frame
   sent at the run's mark + 60. The next frame, 20 cycles later, carries the next number. A frame that
   is early enough completes the first WAIT excited, and the next frame completes the second WAIT clear.
   One that is too early is dropped, so the next frame completes the first WAIT flagged as newer and
   the second WAIT times out. */
static void earliest_run(int run, const int *ports, int count, int offset) {
  static uint64_t words[64];
  const struct delay_run *entry = &runs[run];
  int64_t sent = entry->mark + FRAME_AT;
  int64_t tref = entry->mark + SETTLE + 2;
  int pc = 0;
  for (int pass = 0; pass < 2; pass++) {
    for (int index = 0; index < count; index++) {
      int port = ports[index];
      int seq = 4 + 3 * run + 5 * index;
      int64_t arrival = sent + stim.peer_delay[port] - reg_delay[port];
      uint32_t earliest = (uint32_t)(arrival + offset - tref);
      int block = pass * count + index;
      pc = wait_block(words, pc, port, seq + pass, earliest, run, block);
      if (offset <= 0) expect_path(run, block, pass ? PATH_CLEAR : PATH_EXCITED);
      else expect_path(run, block, pass ? PATH_TIMEOUT : PATH_FLAGGED);
      if (pass == 0) {
        add_sent_frame(run, port, sent, frame_word(seq, 1, 0));
        add_sent_frame(run, port, sent + SECOND_FRAME, frame_word(seq + 1, 0, 0));
      }
    }
  }
  words[pc++] = ins_halt();
  load_program(words, pc);
  write_reg(EQR_START_PC, 0);

  jump_to(entry->mark);
  idle_until(entry->mark + SETTLE);
  if (start_program() != tref) {
    fprintf(stderr, "linkdelay: TREF off the plan\n");
    exit(1);
  }
  wait_halt(3000, EQR_STATE_HALTED);
  drain(2000);
  read_link_counters();
}

static void build_delay_earliest(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;
  stim.peer_delay[port_a] = 7;
  if (port_b >= 0) stim.peer_delay[port_b] = 0;
  program_delays(ports_used());
  int ports[2] = {port_a, port_b};
  int count = port_b >= 0 ? 2 : 1;

  note("peer WAITs with the earliest time 1 before, at and 1 after the arrival, on delays 7 and 0");
  for (int offset = -1; offset <= 1; offset++) {
    char label[64];
    snprintf(label, sizeof label, "earliest time at arrival %+d", offset);
    int run = run_open_still(label);
    earliest_run(run, ports, count, offset);
  }

  note("reading the counters");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)run_count);
  expect_counter(EQR_ERR_ABORTED, 0);
  expect_counter(EQR_ERR_CRC, 0);
  expect_counter(EQR_ERR_LOST_FRAMES, 0);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

static void finish_delay_plain(void) {
  if (EQR_NUM_PEERS == 0) return;
  check_reached();
  check_paths();
}

/* A peer's shot is aborted by the jump, and its SEND in the cycle before the peer's own TIMEBASE abort
   (J + 1), or in the abort cycle (J + 2), is on this block's port 2 + D cycles after it leaves the peer.
   The peer's next shot sends its frame 100 cycles after the jump. Either this block is halted at the
   jump and started by a START write that completes at J + 1, so that its earliest time admits the
   aborted frame, or it waits on the peer across the jump and is restarted 40 cycles later. */
#define ABORTED_DELAY 2
#define HOLD_PC 1

struct aborted_case {
  int send_at;
  int sends;
  int holding;
  int skipped;
  int expect_offset;
  int path;
  const char *label;
};

static const struct aborted_case aborted_cases[] = {
    {1, 1, 0, 0, 0, PATH_FLAGGED, "SEND at J + 1, started at J + 1 expecting the aborted number"},
    {1, 1, 1, 1, 2, PATH_CLEAR, "SEND at J + 1, restarted, the next frame skips one and sets the base"},
    {2, 1, 0, 0, 0, PATH_FLAGGED, "SEND at J + 2, started at J + 1 expecting the aborted number"},
    {2, 1, 1, 1, 2, PATH_CLEAR, "SEND at J + 2, restarted, the next frame skips one and sets the base"},
    {-2, 5, 0, 0, 4, PATH_FLAGGED, "SENDs from J - 2 to J + 2, started at J + 1 expecting the last"},
    {-2, 5, 1, 1, 6, PATH_CLEAR, "SENDs from J - 2 to J + 2, restarted, the next frame skips one"},
};

static int aborted_holds;

static void build_delay_aborted_send(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;
  stim.peer_delay[port_a] = ABORTED_DELAY;
  program_delays(1u << port_a);

  note("a peer's SENDs up to its TIMEBASE abort reach a port with delay 2 in the ignored cycles");
  static uint64_t words[64];
  aborted_holds = 0;
  for (int index = 0; index < (int)(sizeof aborted_cases / sizeof aborted_cases[0]); index++) {
    const struct aborted_case *entry = &aborted_cases[index];
    int run = run_open(index & 1, entry->label);
    int old_seq = 6 + 3 * run;

    /* The peer's last frame before the aborted shot, then the aborted shot's SENDs */
    add_port_frame(run, port_a, -20 + SEND_LATENCY + ABORTED_DELAY, frame_word(old_seq - 1, 0, 0));
    for (int send = 0; send < entry->sends; send++)
      add_port_frame(run, port_a, entry->send_at + send + SEND_LATENCY + ABORTED_DELAY,
                     frame_word(old_seq + send, 1, 0));
    int next_seq = old_seq + entry->sends + entry->skipped;
    add_sent_frame(run, port_a, stamp_at(run, NEXT_SHOT_SEND + SEND_LATENCY), frame_word(next_seq, 0, 0));

    /* A WAIT for the aborted frame to hold in, and the program that runs after the jump */
    memset(words, 0, sizeof words);
    words[0] = ins_set(EXPECTED_REG, old_seq);
    words[HOLD_PC] = ins_wait_peer(port_a, EXPECTED_REG, 0, HOLD_TIMEOUT, 2);
    words[2] = ins_halt();
    int pc = wait_block(words, RESTART_PC, port_a, old_seq + entry->expect_offset, 0, run, 0);
    expect_path(run, 0, entry->path);
    words[pc++] = ins_halt();
    load_program(words, pc);

    jump_to(runs[run].mark);
    idle_until(runs[run].mark + START_AT);
    if (entry->holding) {
      timed_write(EQR_START_PC, 0);
      start_program();
    } else {
      timed_write(EQR_START_PC, RESTART_PC);
    }
    idle_until(runs[run].mark + JUMP_AT);
    jump_to(runs[run].new_mark);
    if (entry->holding) {
      idle_until(runs[run].new_mark + RESTART_AT);
      timed_status(EQR_STATE_ABORTED, EQR_ABORT_TIMEBASE, HOLD_PC);
      timed_write(EQR_START_PC, RESTART_PC);
      aborted_holds++;
    }
    start_program();
    wait_halt(3000, EQR_STATE_HALTED);
    drain(2000);
    read_link_counters();
  }

  note("reading the counters: no aborted frame taken or counted");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)(2 * run_count));
  expect_counter(EQR_ERR_ABORTED, (uint32_t)aborted_holds);
  expect_counter(EQR_ERR_CRC, 0);
  expect_counter(EQR_ERR_LOST_FRAMES, 0);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);
  expected_records = 0;
}

/* PEER_DELAY written while port 0 is enabled and while it is disabled. The link of port 0 is 5 cycles
   long. The earliest-time bracket shows the delay in use: a frame sent at S is on the port at S + 5 and
   arrives at S + 5 - PEER_DELAY. */
#define WRITE_WIRE 5

static void bracket(const char *what, int delay) {
  int ports[1] = {port_a};
  for (int offset = -1; offset <= 1; offset++) {
    char label[80];
    snprintf(label, sizeof label, "%s, delay %d in use, earliest at arrival %+d", what, delay, offset);
    int run = run_open_still(label);
    earliest_run(run, ports, 1, offset);
  }
}

/* Port 0 is disabled with delay 0 when a jump comes, or is reset. Right after the jump cycle J, or the last
   release cycle R, a START write completes at J + 1, delay 5 is written at J + 3 and the port enabled at
   J + 5. The delay in each frame's own cycle counts, so J + 6 to J + 9 are ignored, J + 10 sets the base
   excited and J + 11 follows on clear. A WAITUNTIL holds the program until the port is enabled. */
#define LATE_HOLD 12
#define RESET_AT 30
#define RESET_CYCLES 2
#define RELEASE_CYCLES 2

static void late_delay_run(int run, int after_reset) {
  static uint64_t words[32];
  int base = 5 + 3 * run;
  words[0] = ins_waituntil(LATE_HOLD);
  int pc = wait_block(words, 1, port_a, base, 0, run, 0);
  expect_path(run, 0, PATH_EXCITED);
  pc = wait_block(words, pc, port_a, base + 1, 0, run, 1);
  expect_path(run, 1, PATH_CLEAR);
  words[pc++] = ins_halt();
  load_program(words, pc);
  write_reg(EQR_START_PC, 0);

  int64_t first;
  jump_to(runs[run].mark);
  if (after_reset) {
    idle_until(runs[run].mark + RESET_AT);
    reset(RESET_CYCLES);
    timeline += RESET_CYCLES + RELEASE_CYCLES;
    first = timeline;
  } else {
    idle_until(runs[run].mark + JUMP_AT);
    jump_to(runs[run].new_mark);
    first = timeline + 1;
  }
  timed_write(EQR_CTRL, EQR_CTRL_START);
  timed_write(EQR_PEER_DELAY, WRITE_WIRE);
  timed_write(EQR_PEER_ENABLE, 1u << port_a);
  reg_delay[port_a] = WRITE_WIRE;

  /* Frames on the port from J + 6, first - 1 being the jump or release cycle */
  for (int rel = 6; rel <= 11; rel++) {
    int data = jump_frame(WRITE_WIRE, 0, base, rel);
    add_sent_frame(run, port_a, first - 1 + rel - WRITE_WIRE, data);
  }
  wait_halt(3000, EQR_STATE_HALTED);
  drain(2000);
  read_link_counters();
}

static void build_delay_write(void) {
  default_stim(EQR_NUM_TONES, 64);
  stim.noise_sigma = 0.0;
  plan_open();
  if (EQR_NUM_PEERS == 0) {
    build_without_peers();
    return;
  }
  stim.peers = play_frames;
  stim.peer_delay[port_a] = WRITE_WIRE;

  note("PEER_DELAY reads 0 after reset and takes every field while the ports are disabled");
  expect_reg(EQR_PEER_DELAY, 0, 0xFFFFFFFFu);
  expect_write_ok(EQR_PEER_DELAY, 0xFFFFFFFFu);
  expect_reg(EQR_PEER_DELAY, delay_fields(0x77777777u), 0xFFFFFFFFu);
  write_reg(EQR_PEER_DELAY, 0x07654320u | WRITE_WIRE);
  expect_reg(EQR_PEER_DELAY, delay_fields(0x07654320u | WRITE_WIRE), 0xFFFFFFFFu);
  reg_delay[port_a] = WRITE_WIRE;

  note("written while port 0 is enabled: its field keeps 5, the disabled ports take the write");
  write_reg(EQR_PEER_ENABLE, 1u << port_a);
  expect_write_ok(EQR_PEER_DELAY, 0x01111110u);
  expect_reg(EQR_PEER_DELAY, delay_fields(0x01111110u | WRITE_WIRE), 0xFFFFFFFFu);
  bracket("written while enabled", WRITE_WIRE);

  note("written in the access after the disable, which takes effect, and after the enable, which does not");
  write_reg(EQR_PEER_ENABLE, 0);
  write_reg(EQR_PEER_DELAY, 0x02222222u);
  write_reg(EQR_PEER_ENABLE, 1u << port_a);
  write_reg(EQR_PEER_DELAY, 0x03333333u);
  expect_reg(EQR_PEER_DELAY, delay_fields(0x03333332u), 0xFFFFFFFFu);
  reg_delay[port_a] = 2;
  bracket("written while disabled", 2);

  note("delay written from 0 to 5 right after a jump, then the port enabled: the new delay counts");
  write_reg(EQR_PEER_ENABLE, 0);
  write_reg(EQR_PEER_DELAY, 0);
  expect_reg(EQR_PEER_DELAY, 0, 7u);
  int run = run_open(0, "delay 0 at the jump, 5 from J + 4, port enabled from J + 6");
  late_delay_run(run, 0);

  note("reading the counters");
  expect_counter(EQR_ERR_TIMEBASE, (uint32_t)(run_count + 1));
  expect_counter(EQR_ERR_CRC, 0);
  expect_counter(EQR_ERR_LOST_FRAMES, 0);
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, 0);

  note("reset, then delay 5 written and the port enabled right after the release, which counts as a jump");
  run = run_open_still("delay 5 from R + 5, port enabled from R + 7 after the release R");
  late_delay_run(run, 1);
  expect_counter(EQR_ERR_TIMEBASE, 0);
  expect_counter(EQR_ERR_CRC, 0);
  expect_counter(EQR_ERR_LOST_FRAMES, 0);

  note("reset clears PEER_DELAY, read in the first cycle after the reset");
  reset(2);
  expect_reg(EQR_PEER_DELAY, 0, 0xFFFFFFFFu);
  expect_reg(EQR_PEER_ENABLE, 0, 0xFFFFFFFFu);
  expected_records = 0;
}

const struct scenario eqr_linkdelay_scenarios[] = {
    {"link_delay_jump_max", build_delay_jump_max, finish_delay_jump},
    {"link_delay_jump_zero", build_delay_jump_zero, finish_delay_jump},
    {"link_delay_jump_skew", build_delay_jump_skew, finish_delay_jump},
    {"link_delay_earliest", build_delay_earliest, finish_delay_plain},
    {"link_delay_aborted_send", build_delay_aborted_send, finish_delay_plain},
    {"link_delay_write", build_delay_write, finish_delay_plain},
};

const int eqr_linkdelay_scenario_count = (int)(sizeof eqr_linkdelay_scenarios / sizeof eqr_linkdelay_scenarios[0]);
