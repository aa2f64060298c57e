/* Eder-QRS release scenarios */
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "eqr_scn_lib.h"

#define TRAFFIC_LENGTH 64
#define TRAFFIC_SHOTS 4
#define TRAFFIC_TIMEOUT 2000
#define PEER_TIMEOUT 90
#define EXPECTED_REG 2
#define FAIL_CODE 0x7E
#define CHATTER_PERIOD 37
#define NOISE_PERIOD 53

#define COUNTER_FULL 0xFFFFu
#define BURST_LEAD 10
#define BURST_GAP 400
#define CLEAR_BURST 300
#define BURST_SETTLE 40
#define SATURATION_MARK 0x40000000LL
#define JUMP_LOW 0x20000000u
#define JUMP_HIGH 0x30000000u

#define CREDITS 128
#define CREDIT_TONES 3
#define CREDIT_LENGTH 32
#define CREDIT_SPACING 40
#define CREDIT_LEAD 2000
#define CREDIT_EXTRA 38
#define CREDIT_PULSE 13

#define REORDER_SHOTS 14
#define REORDER_LENGTH 64
#define REORDER_PERIOD 420
#define PATH_OFFSET 8

static int scenario_tones;
static int scenario_mask;
static int planned_paths;
static int sweep_points;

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

static uint64_t ins_wait_peer(int port, int reg, uint32_t earliest, uint32_t timeout, int timeout_target) {
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_EARLIEST(earliest) | EQR_F_PEER(port) |
         EQR_F_REG(reg) | EQR_F_TIMEOUT_TARGET(timeout_target) | EQR_F_T(timeout);
}

static uint64_t ins_send_last(int tone) { return EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_TONE(tone); }

static uint64_t ins_send_value(int state, int flagged) {
  return EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_IMMEDIATE(1) | EQR_F_SEND_STATE(state) | EQR_F_SEND_FLAGGED(flagged);
}

static void expect_counter(int index, uint32_t value) { expect_reg(EQR_ERR(index), value, 0xFFFFFFFFu); }

static uint32_t peer_mask(void) { return EQR_NUM_PEERS > 0 ? (1u << EQR_NUM_PEERS) - 1u : 0u; }

/* Records leave in shot order and tone order, one per enabled tone of every shot.
   A reset may cut the shot in flight short, and the next shot after it is id 0. */
static void check_record_stream(int mask, int breaks_allowed) {
  int first_tone = 0;
  while (!((mask >> first_tone) & 1)) first_tone++;
  int breaks = 0;
  int faults = 0;
  unsigned shot = 0;
  int next_tone = first_tone;
  for (int index = 0; index < seen_record_count(); index++) {
    const struct seen_record *entry = seen_record_at(index);
    unsigned seen_shot = REC_SHOT(entry->beat0);
    int tone = REC_TONE(entry->beat0);
    unsigned expected_shot = next_tone == first_tone ? (shot + 1) & 0xFFFFu : shot;
    int in_order = index == 0 ? tone == first_tone : seen_shot == expected_shot && tone == next_tone;
    if (!in_order && index > 0 && seen_shot == 0 && tone == first_tone && breaks < breaks_allowed) {
      breaks++;
      in_order = 1;
    }
    if (!in_order) {
      if (faults < 8) report("record %d: shot %u tone %d out of order", index, seen_shot, tone);
      faults++;
    }
    shot = seen_shot;
    next_tone = tone + 1;
    while (next_tone < EQR_STIM_TONES && !((mask >> next_tone) & 1)) next_tone++;
    if (next_tone >= EQR_STIM_TONES) next_tone = first_tone;
  }
  checkf(faults == 0, "%d records out of shot or tone order over %d records", faults, seen_record_count());
  if (breaks_allowed > 0) report("shot ids restarted %d times over %d resets", breaks, breaks_allowed);
}

/* Peers for the traffic program: port 0 chatters, the last port sends corrupted frames */
static int chatter_seq;
static int64_t chatter_cycle;

static void traffic_peers(int64_t ts, int *rx_valid, int *rx_data) {
  (void)ts;
  if (EQR_NUM_PEERS == 0) return;
  if (chatter_cycle % CHATTER_PERIOD == 0) {
    rx_valid[0] = 1;
    rx_data[0] = frame_word(chatter_seq, chatter_seq % 3, chatter_seq % 5 == 4);
    chatter_seq = (chatter_seq + 1) & 15;
  }
  if (EQR_NUM_PEERS > 1 && chatter_cycle % NOISE_PERIOD == 0) {
    rx_valid[EQR_NUM_PEERS - 1] = 1;
    rx_data[EQR_NUM_PEERS - 1] = frame_word((int)(chatter_cycle / NOISE_PERIOD), 1, 0) ^ 0x04;
  }
  chatter_cycle++;
}

/* Measure with capture, wait, send, trigger and wait on a peer, once per shot */
static void traffic_program(int tones, int shots) {
  int mask = all_tones(tones);
  int peer = EQR_NUM_PEERS > 0;
  uint64_t program[16];
  int pc = 0;
  program[pc++] = ins_set(1, shots);
  program[pc++] = ins_setref(BASE_NOW, 24);
  program[pc++] = ins_measure(BASE_TREF, 0, 1, 0, mask, TRAFFIC_LENGTH) | EQR_F_CAPTURE(1);
  int wait_at = pc++;
  program[pc] = ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, pc + 1, pc + 1);
  pc++;
  program[pc++] = ins_trig(BASE_RTIME, 3, FEEDBACK_CHANNEL, 0x40, 2);
  program[pc++] = ins_send_last(0);
  if (peer) {
    program[pc++] = ins_set(EXPECTED_REG, 3);
    program[pc] = ins_wait_peer(0, EXPECTED_REG, 0, PEER_TIMEOUT, pc + 1);
    pc++;
  }
  program[pc++] = ins_loop(1, 1);
  program[pc++] = ins_halt();
  int fail = pc;
  program[pc++] = ins_irq(FAIL_CODE);
  program[pc++] = ins_halt();
  program[wait_at] = ins_wait(0, mask, TRAFFIC_TIMEOUT, fail);
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);
}

static void traffic_stim(int tones) {
  default_stim(tones, TRAFFIC_LENGTH);
  stim.saturation_fraction = 0.1;
  stim.gap_fraction = 0.05;
  chatter_seq = 0;
  chatter_cycle = 0;
  stim.peers = traffic_peers;
}

/* Front, tone registers and the first kernel entries of each tone, then a swap */
static void configure_short(const struct profile *shape) {
  derive_calibration(shape);
  write_front();
  for (int tone = 0; tone < shape->tones; tone++) {
    write_tone_registers(tone);
    for (int index = 0; index < shape->length; index++)
      write_word(EQR_KERNEL(tone, index), kernel_word(&cal[tone], index));
  }
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  idle(8);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
}

/* Host stop swept over a shot with records, captures and link frames in flight */
static const int stop_offsets[] = {3,   4,   5,   9,   17,  26,  33,  41,  50,  58,  63,  70,  77,  84,
                                   88,  91,  94,  97,  99,  101, 103, 106, 110, 115, 121, 128, 136, 147,
                                   158, 169, 181, 193, 205, 220, 236, 251, 267, 283, 301, 322, 347, 371};
#define STOP_OFFSETS ((int)(sizeof stop_offsets / sizeof stop_offsets[0]))

static void build_stop_sweep(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, TRAFFIC_LENGTH, 1, 0, 1, 0};
  traffic_stim(tones);
  configure(&shape);
  write_reg(EQR_PEER_ENABLE, peer_mask());
  write_reg(EQR_IRQ_ENABLE, EQR_IRQ_STOPPED | EQR_IRQ_HALT | EQR_IRQ_ABORT);
  traffic_program(tones, TRAFFIC_SHOTS);

  note("host stop at 42 points of a run, sink ready 60 percent");
  sink(60);
  for (int index = 0; index < STOP_OFFSETS; index++) {
    write_reg(EQR_CTRL, EQR_CTRL_START);
    idle(stop_offsets[index]);
    write_reg(EQR_CTRL, EQR_CTRL_STOP);
    idle(6);
    expect_reg(EQR_STATUS, EQR_STATE_STOPPED, EQR_STATUS_STATE_MASK);
    expect_reg(EQR_IRQ_STATUS, EQR_IRQ_STOPPED, EQR_IRQ_STOPPED | EQR_IRQ_HALT | EQR_IRQ_ABORT);
    drain(20000);
    expect_reg(EQR_STATUS, 0, EQR_STATUS_BUSY);
    write_reg(EQR_IRQ_STATUS, 0x3Fu);
  }

  note("a whole run after the stops");
  run_to_halt(20000, EQR_STATE_HALTED);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_HALT, EQR_IRQ_STOPPED | EQR_IRQ_HALT | EQR_IRQ_ABORT);
  drain(20000);
  for (int index = 0; index < EQR_NUM_ERR; index++) read_reg(EQR_ERR(index));
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  scenario_tones = tones;
  scenario_mask = all_tones(tones);
  sweep_points = STOP_OFFSETS;
  expected_records = -1;
}

static void finish_stop_sweep(void) {
  check_record_stream(scenario_mask, 0);
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  int records = seen_record_count();
  checkf(records % scenario_tones == 0, "%d records, a whole number of shots of %d tones", records, scenario_tones);
  checkf(readouts >= TRAFFIC_SHOTS && readouts <= TRAFFIC_SHOTS * (sweep_points + 1),
         "%d readout triggers over %d stopped runs and one whole run", readouts, sweep_points);
  checkf(seen_triggers_on(FEEDBACK_CHANNEL, 0x40, 0) >= TRAFFIC_SHOTS, "the whole run gives every feedback trigger");
}

/* Reset swept over a shot with records, captures and link frames in flight */
static const int reset_offsets[] = {4, 19, 40, 62, 77, 86, 93, 98, 104, 131, 190, 260, 330, 410, 505};
#define RESET_OFFSETS ((int)(sizeof reset_offsets / sizeof reset_offsets[0]))

static void build_reset_sweep(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, TRAFFIC_LENGTH, 1, 0, 1, 0};
  traffic_stim(tones);
  configure(&shape);
  traffic_program(tones, TRAFFIC_SHOTS);

  note("reset at 15 points of a run, some with a swap pending, sink ready 50 percent");
  for (int index = 0; index < RESET_OFFSETS; index++) {
    write_reg(EQR_PEER_ENABLE, peer_mask());
    write_reg(EQR_IRQ_ENABLE, 0x3Fu);
    sink(50);
    write_reg(EQR_CTRL, EQR_CTRL_START);
    if (index % 3 == 1) {
      write_reg(EQR_NCO_PHASE(0), 0x1000u * (uint32_t)index);
      write_reg(EQR_CTRL, EQR_CTRL_SWAP);
    }
    idle(reset_offsets[index]);
    reset(1 + index % 3);
    if (index % 2 == 0) {
      expect_reg(EQR_ID, EQR_ID_VALUE, 0xFFFFFFFFu);
    } else {
      write_reg(EQR_START_PC, 0);
      expect_reg(EQR_START_PC, 0, 0xFFFFFFFFu);
    }
    expect_cleared();
    expect_reg(EQR_IRQ_ENABLE, 0, 0xFFFFFFFFu);
    expect_reg(EQR_ERR(EQR_ERR_CRC), 0, 0xFFFFFFFFu);
    configure_short(&shape);
  }

  note("a whole run after the resets");
  write_reg(EQR_PEER_ENABLE, peer_mask());
  sink(50);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  for (int index = 0; index < EQR_NUM_ERR; index++) read_reg(EQR_ERR(index));
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  scenario_tones = tones;
  scenario_mask = all_tones(tones);
  sweep_points = RESET_OFFSETS;
  expected_records = -1;
}

static void finish_reset_sweep(void) {
  check_record_stream(scenario_mask, sweep_points);
  const struct seen_record *list[EQR_STIM_TONES];
  int last_run = records_of_shot(TRAFFIC_SHOTS - 1, list, EQR_STIM_TONES);
  checkf(last_run >= scenario_tones, "the last shot of the whole run has its %d records (%d seen)", scenario_tones,
         last_run);
  checkf(seen_triggers_on(FEEDBACK_CHANNEL, 0x40, 0) >= TRAFFIC_SHOTS, "the whole run gives every feedback trigger");
}

/* Swap requested across shot boundaries, and while windows run back to back */
#define SWAP_RUNS 30
#define SWAP_SHOTS 3
#define SWAP_FIRST 40
#define SWAP_STEP 5

static void build_swap_sweep(void) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, TRAFFIC_LENGTH, 2, 0, 1, 0};
  default_stim(tones, shape.length);
  stim.p_decay = 0.0;
  configure(&shape);
  feedback_program(&shape, SWAP_SHOTS, 0, 3);
  uint32_t base_phase = cal[0].phase;
  int table_tone = tones > 1 ? 1 : 0;

  note("swap requested at 30 points of a run, with new phases and tables");
  for (int run = 0; run < SWAP_RUNS; run++) {
    write_reg(EQR_NCO_PHASE(0), base_phase + (uint32_t)(run + 1) * 0x02000000u);
    write_reg(EQR_DC, ((uint32_t)(run % 7) & 0xFFFu) | ((uint32_t)(-(run % 5)) & 0xFFFu) << 16);
    if (run % 10 == 3) {
      /* Rewrite the whole table, so that either bank holds a known kernel */
      for (int index = 0; index < EQR_MAX_WINDOW; index++) {
        uint64_t word = kernel_word(&cal[table_tone], index);
        uint64_t weight = (uint64_t)(uint16_t)(-(int16_t)(word & 0xFFFF)) | (uint64_t)(uint16_t)(-(int16_t)(word >> 16 & 0xFFFF)) << 16;
        if (run % 20 == 3) weight = word & 0xFFFFFFFFu;
        write_word(EQR_KERNEL(table_tone, index), (word & ~0xFFFFFFFFull) | weight);
      }
    }
    write_reg(EQR_CTRL, EQR_CTRL_START);
    idle(SWAP_FIRST + SWAP_STEP * run);
    write_reg(EQR_CTRL, EQR_CTRL_SWAP);
    write_reg(EQR_NCO_FREQ(0), cal[0].freq);
    wait_halt(20000, EQR_STATE_HALTED);
    idle(20);
    expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
    expect_reg(EQR_IRQ_STATUS, EQR_IRQ_SWAP, EQR_IRQ_SWAP);
    drain(20000);
    write_reg(EQR_IRQ_STATUS, 0x3Fu);
  }

  note("swap requested while windows run back to back");
  write_reg(EQR_NCO_PHASE(0), base_phase);
  backpressure_program(&shape, 40, TRAFFIC_LENGTH);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(300);
  write_reg(EQR_CTRL, EQR_CTRL_SWAP);
  for (int step = 0; step < 6; step++) {
    idle(250);
    expect_reg(EQR_STATUS, EQR_STATUS_SWAP_PENDING | EQR_STATE_RUNNING,
               EQR_STATUS_SWAP_PENDING | EQR_STATUS_STATE_MASK);
    expect_error_write(EQR_NCO_PHASE(0), base_phase + 0x1000u);
  }
  wait_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_STATUS, 0, EQR_STATUS_SWAP_PENDING);
  expect_reg(EQR_IRQ_STATUS, EQR_IRQ_SWAP, EQR_IRQ_SWAP);
  expect_reg(EQR_NCO_PHASE(0), base_phase, 0xFFFFFFFFu);

  note("one more run on the swapped bank");
  feedback_program(&shape, SWAP_SHOTS, 0, 3);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expected_records = (SWAP_RUNS * SWAP_SHOTS + 40 + SWAP_SHOTS) * tones;
  latency_exact = SPEC_LATENCY;
  latency_expected_count = SWAP_RUNS * SWAP_SHOTS + SWAP_SHOTS;
}

/* Error counters driven to 0xFFFE, across 0xFFFF in one cycle, and on when saturated */
struct burst {
  int64_t start;
  int cycles;
  int ports;
  int corrupt;
};

#define BURSTS 7
static struct burst bursts[BURSTS];

static void saturation_peers(int64_t ts, int *rx_valid, int *rx_data) {
  for (int index = 0; index < BURSTS; index++) {
    const struct burst *entry = &bursts[index];
    if (ts < entry->start || ts >= entry->start + entry->cycles) continue;
    for (int port = 0; port < entry->ports; port++) {
      rx_valid[port] = 1;
      rx_data[port] = entry->corrupt ? frame_word(5, 1, 0) ^ 0x01 : frame_word(5, 1, 0);
    }
  }
}

static uint32_t capped(int64_t value) { return value > COUNTER_FULL ? COUNTER_FULL : (uint32_t)value; }

/* Timestamp of the next bench cycle, advanced by 2 cycles per register access */
static int64_t timeline;

static void idle_until(int64_t ts) {
  if (ts <= timeline) {
    fprintf(stderr, "counter_saturation: schedule behind by %lld cycles\n", (long long)(timeline - ts));
    exit(1);
  }
  idle((int)(ts - timeline));
  timeline = ts;
}

static void timed_counter(int index, uint32_t value) {
  expect_counter(index, value);
  timeline += 2;
}

static void timed_read(uint32_t addr) {
  read_reg(addr);
  timeline += 2;
}

static void timed_write(uint32_t addr, uint32_t data) {
  write_reg(addr, data);
  timeline += 2;
}

static void timed_error_bit(int set) {
  expect_reg(EQR_IRQ_STATUS, set ? EQR_IRQ_ERROR : 0, EQR_IRQ_ERROR);
  timeline += 2;
}

static void expect_error_bit(int set) { expect_reg(EQR_IRQ_STATUS, set ? EQR_IRQ_ERROR : 0, EQR_IRQ_ERROR); }

/* Jumps on every cycle, for a build without peer ports */
static void build_saturation_timebase(void) {
  write_reg(EQR_IRQ_ENABLE, EQR_IRQ_ERROR);
  note("65,534 timebase jumps, one a cycle");
  for (int jump = 0; jump < (int)COUNTER_FULL - 1; jump++) {
    jump_timebase(jump & 1 ? JUMP_HIGH : JUMP_LOW);
    idle(1);
  }
  idle(50);
  expect_counter(EQR_ERR_TIMEBASE, COUNTER_FULL - 1);
  expect_error_bit(1);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  expect_error_bit(0);
  note("one more jump saturates the counter");
  jump_timebase(JUMP_LOW + 0x1000u);
  idle(50);
  expect_counter(EQR_ERR_TIMEBASE, COUNTER_FULL);
  expect_error_bit(1);
  write_reg(EQR_IRQ_STATUS, 0x3Fu);
  note("a jump on the saturated counter");
  jump_timebase(JUMP_HIGH + 0x1000u);
  idle(50);
  expect_counter(EQR_ERR_TIMEBASE, COUNTER_FULL);
  read_reg(EQR_IRQ_STATUS);
  write_reg(EQR_ERR(EQR_ERR_TIMEBASE), 1);
  expect_counter(EQR_ERR_TIMEBASE, 0);
  expected_records = 0;
}

static void build_counter_saturation(void) {
  default_stim(1, 64);
  stim.noise_sigma = 0.0;
  if (EQR_NUM_PEERS == 0) {
    build_saturation_timebase();
    return;
  }

  /* Bursts on a schedule of timestamps after one jump, so that the host reads land between them */
  int ports = EQR_NUM_PEERS;
  int fill = ((int)COUNTER_FULL - 1) / ports;
  int64_t at = SATURATION_MARK + BURST_LEAD;
  bursts[0] = (struct burst){at, 8 + fill, ports, 0};
  at += bursts[0].cycles + BURST_GAP;
  bursts[1] = (struct burst){at, 1, ports, 0};
  at += 1 + BURST_GAP;
  bursts[2] = (struct burst){at, 1, 1, 0};
  at += 1 + BURST_GAP;
  bursts[3] = (struct burst){at, CLEAR_BURST, ports, 0};
  at += CLEAR_BURST + BURST_GAP;
  bursts[4] = (struct burst){at, fill, ports, 1};
  at += fill + BURST_GAP;
  bursts[5] = (struct burst){at, 1, ports, 1};
  at += 1 + BURST_GAP;
  bursts[6] = (struct burst){at, 1, 1, 1};
  stim.peers = saturation_peers;

  write_reg(EQR_PEER_ENABLE, peer_mask());
  write_reg(EQR_IRQ_ENABLE, EQR_IRQ_ERROR);
  idle(20);
  jump_timebase((uint32_t)SATURATION_MARK);
  timeline = SATURATION_MARK;
  int64_t good = (int64_t)ports * (bursts[0].cycles - 1);

  note("good frames with a repeated sequence number fill the overflow counter to 0xFFFE");
  idle_until(bursts[0].start + bursts[0].cycles + BURST_SETTLE);
  timed_counter(EQR_ERR_QUEUE_OVERFLOW, capped((int64_t)ports * fill));
  timed_counter(EQR_ERR_LOST_FRAMES, capped(good * 15));
  timed_counter(EQR_ERR_TIMEBASE, 1);
  timed_error_bit(1);
  timed_write(EQR_IRQ_STATUS, 0x3Fu);
  timed_error_bit(0);

  note("one cycle of frames on every port crosses 0xFFFF");
  idle_until(bursts[1].start + BURST_SETTLE);
  timed_counter(EQR_ERR_QUEUE_OVERFLOW, capped((int64_t)ports * (fill + 1)));
  timed_counter(EQR_ERR_LOST_FRAMES, COUNTER_FULL);
  timed_error_bit(1);
  timed_write(EQR_IRQ_STATUS, 0x3Fu);
  timed_error_bit(0);

  note("one frame on saturated counters");
  idle_until(bursts[2].start + BURST_SETTLE);
  timed_counter(EQR_ERR_QUEUE_OVERFLOW, COUNTER_FULL);
  timed_counter(EQR_ERR_LOST_FRAMES, COUNTER_FULL);
  timed_read(EQR_IRQ_STATUS);
  timed_write(EQR_IRQ_STATUS, 0x3Fu);
  timed_write(EQR_ERR(EQR_ERR_QUEUE_OVERFLOW), 1);
  timed_counter(EQR_ERR_QUEUE_OVERFLOW, 0);

  note("the lost-frame counter cleared in the middle of a burst");
  idle_until(bursts[3].start + CLEAR_BURST / 2);
  timed_write(EQR_ERR(EQR_ERR_LOST_FRAMES), 1);
  idle_until(bursts[3].start + CLEAR_BURST + BURST_SETTLE);
  timed_read(EQR_ERR(EQR_ERR_LOST_FRAMES));
  timed_counter(EQR_ERR_QUEUE_OVERFLOW, (uint32_t)(ports * CLEAR_BURST));
  timed_write(EQR_IRQ_STATUS, 0x3Fu);

  note("corrupted frames fill the CRC counter to 0xFFFE");
  idle_until(bursts[4].start + bursts[4].cycles + BURST_SETTLE);
  timed_counter(EQR_ERR_CRC, capped((int64_t)ports * fill));
  timed_error_bit(1);
  timed_write(EQR_IRQ_STATUS, 0x3Fu);

  note("one cycle of corrupted frames crosses 0xFFFF");
  idle_until(bursts[5].start + BURST_SETTLE);
  timed_counter(EQR_ERR_CRC, capped((int64_t)ports * (fill + 1)));
  timed_error_bit(1);
  timed_write(EQR_IRQ_STATUS, 0x3Fu);
  timed_error_bit(0);

  note("one corrupted frame on the saturated counter");
  idle_until(bursts[6].start + BURST_SETTLE);
  timed_counter(EQR_ERR_CRC, COUNTER_FULL);
  timed_read(EQR_IRQ_STATUS);
  timed_write(EQR_ERR(EQR_ERR_CRC), 1);
  timed_counter(EQR_ERR_CRC, 0);
  for (int index = 0; index < EQR_NUM_ERR; index++) read_reg(EQR_ERR(index));
  expected_records = 0;
}

/* Record credits held at the edge of the full record FIFO */
static void build_credit_edge(void) {
  int tones = EQR_NUM_TONES < CREDIT_TONES ? EQR_NUM_TONES : CREDIT_TONES;
  int mask = all_tones(tones);
  int full_shots = CREDITS / tones;
  int shots = full_shots + CREDIT_EXTRA;
  struct profile shape = {tones, CREDIT_LENGTH, 0, 0, 1, 0};
  default_stim(tones, shape.length);
  configure(&shape);

  /* The SEND right after each MEASURE puts the cycle in which a stalled MEASURE went on the link */
  uint64_t program[] = {
      ins_set(1, shots),
      ins_setref(BASE_NOW, CREDIT_LEAD),
      ins_measure(BASE_TREF, 0, 0, 0, mask, CREDIT_LENGTH),
      ins_send_value(1, 0),
      ins_setref(BASE_TREF, CREDIT_SPACING),
      ins_loop(1, 2),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);

  note("sink stalled until the record FIFO is full");
  sink(0);
  write_reg(EQR_CTRL, EQR_CTRL_START);
  idle(CREDIT_LEAD + CREDIT_SPACING * (full_shots - 2));
  expect_reg(EQR_STATUS, EQR_STATE_RUNNING, EQR_STATUS_STATE_MASK);
  expect_reg(EQR_NEXT_SHOT, (uint32_t)full_shots, 0xFFFFu);

  note("one record at a time taken every 13 cycles");
  int pulses = (CREDIT_EXTRA + 4) * CREDIT_SPACING / CREDIT_PULSE;
  for (int pulse = 0; pulse < pulses; pulse++) {
    sink(100);
    idle(2);
    sink(0);
    idle(CREDIT_PULSE - 2);
  }
  sink(100);
  wait_halt(40000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_NEXT_SHOT, (uint32_t)shots, 0xFFFFu);
  expect_counter(EQR_ERR_LATE, 0);
  expect_counter(EQR_ERR_ABORTED, 0);
  scenario_tones = tones;
  scenario_mask = mask;
  expected_records = shots * tones;
}

static void finish_credit_edge(void) { check_record_stream(scenario_mask, 0); }

/* Peer frames lost, duplicated, corrupted and reordered while the program waits on them */
enum { PATH_CLEAR, PATH_EXCITED, PATH_FLAGGED, PATH_TIMEOUT };

struct reorder_frame {
  int shot;
  int delay;
  int seq;
  int state;
  int corrupt;
};

static const struct reorder_frame reorder_plan[] = {
    {0, 40, 0, 1, 0},   {1, 44, 2, 0, 0},   {1, 46, 1, 1, 0},   {2, 40, 2, 0, 0},   {2, 41, 2, 1, 0},
    {3, 40, 3, 1, 1},   {3, 48, 3, 1, 0},   {5, 40, 5, 2, 0},   {6, 30, 8, 0, 0},   {6, 31, 7, 1, 0},
    {6, 32, 6, 0, 0},   {7, 40, 9, 1, 0},   {7, 400, 10, 0, 0}, {8, 200, 11, 1, 0}, {9, 40, 12, 0, 0},
    {10, 40, 14, 1, 0}, {10, 45, 13, 0, 0}, {11, 40, 15, 1, 1}, {12, 40, 0, 1, 0},  {13, 40, 1, 0, 0},
};
#define REORDER_FRAMES ((int)(sizeof reorder_plan / sizeof reorder_plan[0]))

static int reorder_readouts;
static int reorder_triggers_read;
static int64_t reorder_cycle;
static int64_t reorder_due[REORDER_FRAMES];

static void reorder_peers(int64_t ts, int *rx_valid, int *rx_data) {
  (void)ts;
  while (reorder_triggers_read < eqr_stim_trigger_count()) {
    const struct eqr_stim_trigger_seen *seen = eqr_stim_trigger_at(reorder_triggers_read++);
    if (seen->channel != READOUT_CHANNEL) continue;
    for (int index = 0; index < REORDER_FRAMES; index++)
      if (reorder_plan[index].shot == reorder_readouts) reorder_due[index] = reorder_cycle + reorder_plan[index].delay - 1;
    reorder_readouts++;
  }
  for (int index = 0; index < REORDER_FRAMES; index++) {
    if (reorder_due[index] < 0 || reorder_due[index] > reorder_cycle || rx_valid[0]) continue;
    const struct reorder_frame *entry = &reorder_plan[index];
    rx_valid[0] = 1;
    rx_data[0] = frame_word(entry->seq, entry->state, 0) ^ (entry->corrupt ? 0x80 : 0);
    reorder_due[index] = -1;
  }
  if (EQR_NUM_PEERS > 1 && reorder_cycle % 7 == 3) {
    rx_valid[1] = 1;
    rx_data[1] = frame_word((int)(reorder_cycle / 7), 0, 0) ^ 0x20;
  }
  reorder_cycle++;
}

static int path_code(int shot, int path) { return (shot & 31) << 2 | path; }

static void build_link_reorder(void) {
  if (EQR_NUM_PEERS == 0) {
    note("no peer ports: a peer WAIT aborts PROGRAM");
    uint64_t program[] = {ins_set(EXPECTED_REG, 0), ins_wait_peer(0, EXPECTED_REG, 0, PEER_TIMEOUT, 2), ins_halt()};
    load_program(program, 3);
    write_reg(EQR_START_PC, 0);
    run_to_halt(2000, EQR_STATE_ABORTED);
    expect_state(EQR_STATE_ABORTED, EQR_ABORT_PROGRAM);
    expected_records = 0;
    planned_paths = 0;
    return;
  }
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, REORDER_LENGTH, 0, 0, 1, 0};
  default_stim(tones, REORDER_LENGTH);
  stim.p_decay = 0.0;
  reorder_readouts = 0;
  reorder_triggers_read = 0;
  reorder_cycle = 0;
  for (int index = 0; index < REORDER_FRAMES; index++) reorder_due[index] = -1;
  stim.peers = reorder_peers;
  configure(&shape);
  write_reg(EQR_PEER_ENABLE, EQR_NUM_PEERS > 1 ? 3u : 1u);

  /* One block per shot, each peer WAIT expecting the shot's own sequence number */
  static uint64_t program[512];
  int pc = 0;
  program[pc++] = ins_setref(BASE_NOW, 48);
  int fail_slots[REORDER_SHOTS];
  for (int shot = 0; shot < REORDER_SHOTS; shot++) {
    int base;
    program[pc++] = ins_measure(BASE_TREF, 0, 0, 0, mask, REORDER_LENGTH);
    fail_slots[shot] = pc;
    program[pc++] = 0;
    program[pc] = ins_branch(0, 0, 0, EQR_POLICY_DEFAULT, pc + 1, pc + 1);
    pc++;
    program[pc++] = ins_send_last(0);
    program[pc++] = ins_set(EXPECTED_REG, shot & 15);
    base = pc;
    program[base + 0] = ins_wait_peer(0, EXPECTED_REG, 0, 3 * PEER_TIMEOUT, base + 8);
    program[base + 1] = ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, base + 6, base + 4);
    program[base + 2] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(shot, PATH_CLEAR), 0);
    program[base + 3] = ins_jump(base + 9);
    program[base + 4] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(shot, PATH_EXCITED), 1);
    program[base + 5] = ins_jump(base + 9);
    program[base + 6] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(shot, PATH_FLAGGED), 2);
    program[base + 7] = ins_jump(base + 9);
    program[base + 8] = ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, path_code(shot, PATH_TIMEOUT), 3);
    pc = base + 9;
    program[pc++] = ins_setref(BASE_TREF, REORDER_PERIOD);
  }
  program[pc++] = ins_halt();
  int fail = pc;
  program[pc++] = ins_irq(FAIL_CODE);
  program[pc++] = ins_halt();
  for (int shot = 0; shot < REORDER_SHOTS; shot++) program[fail_slots[shot]] = ins_wait(0, mask, TRAFFIC_TIMEOUT, fail);
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);

  note("14 shots, each waiting on its own frame from peer 0");
  sink(80);
  run_to_halt(40000, EQR_STATE_HALTED);
  drain(20000);
  for (int index = 0; index < EQR_NUM_ERR; index++) read_reg(EQR_ERR(index));
  expect_counter(EQR_ERR_ABORTED, 0);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  scenario_mask = mask;
  planned_paths = REORDER_SHOTS;
  expected_records = REORDER_SHOTS * tones;
}

static void finish_link_reorder(void) {
  if (planned_paths == 0) return;
  check_record_stream(scenario_mask, 0);
  int per_shot[REORDER_SHOTS] = {0};
  int paths[4] = {0};
  int stray = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(index);
    if (seen->channel != CONDITIONAL_CHANNEL) continue;
    int shot = seen->waveform >> 2;
    if (shot < REORDER_SHOTS) {
      per_shot[shot]++;
      paths[seen->waveform & 3]++;
    } else {
      stray++;
    }
  }
  int wrong = stray;
  for (int shot = 0; shot < REORDER_SHOTS; shot++) wrong += per_shot[shot] != 1;
  report("peer waits: %d clear, %d excited, %d flagged, %d timed out", paths[0], paths[1], paths[2], paths[3]);
  checkf(wrong == 0, "every peer WAIT takes exactly one path (%d shots differ)", wrong);
  checkf(paths[PATH_FLAGGED] > 0 && paths[PATH_TIMEOUT] > 0, "the plan reaches the flagged and timeout paths");
}

/* LATE abort swept over three overlapping shots with records, captures and a frame in flight */
#define ABORT_LENGTH 64
#define ABORT_LEAD 30
#define ABORT_SPACING 80
#define ABORT_FIRST 0
#define ABORT_STEP 7
#define ABORT_RUNS 48
#define ABORT_SHOTS 3

static void build_abort_sweep(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, ABORT_LENGTH, 2, 0, 1, 0};
  default_stim(tones, ABORT_LENGTH);
  stim.saturation_fraction = 0.1;
  configure(&shape);
  write_reg(EQR_IRQ_ENABLE, EQR_IRQ_ABORT | EQR_IRQ_HALT);
  sink(60);

  note("LATE abort at 48 points of three overlapping shots, sink ready 60 percent");
  for (int run = 0; run < ABORT_RUNS; run++) {
    int point = ABORT_FIRST + ABORT_STEP * run;
    uint64_t program[] = {
        ins_setref(BASE_NOW, ABORT_LEAD),
        ins_measure(BASE_TREF, 0, 2, 0, mask, ABORT_LENGTH) | EQR_F_CAPTURE(1),
        ins_measure(BASE_TREF, ABORT_SPACING, 1, 1, mask, ABORT_LENGTH) | EQR_F_CAPTURE(1),
        ins_measure(BASE_TREF, 2 * ABORT_SPACING, 0, 2, mask, ABORT_LENGTH) | EQR_F_CAPTURE(1),
        ins_send_value(run % 3, run % 2),
        ins_waituntil((uint32_t)point),
        ins_trig(BASE_TREF, (uint32_t)point, MARKER_CHANNEL, 0x70, 0),
        ins_halt(),
    };
    load_program(program, (int)(sizeof program / sizeof program[0]));
    write_reg(EQR_START_PC, 0);
    run_to_halt(20000, EQR_STATE_ABORTED);
    expect_reg(EQR_STATUS, EQR_STATE_ABORTED | EQR_ABORT_LATE << EQR_STATUS_CAUSE_SHIFT | 6u << EQR_STATUS_PC_SHIFT,
               EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                   EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
    drain(20000);
    expect_reg(EQR_IRQ_STATUS, EQR_IRQ_ABORT, EQR_IRQ_ABORT | EQR_IRQ_HALT | EQR_IRQ_STOPPED);
    write_reg(EQR_IRQ_STATUS, 0x3Fu);
  }
  expect_counter(EQR_ERR_LATE, ABORT_RUNS);
  expect_counter(EQR_ERR_ABORTED, ABORT_RUNS);
  read_reg(EQR_ERR(EQR_ERR_CAPTURE_DROP));
  expect_reg(EQR_NEXT_SHOT, ABORT_RUNS * ABORT_SHOTS, 0xFFFFu);
  scenario_tones = tones;
  scenario_mask = mask;
  expected_records = ABORT_RUNS * ABORT_SHOTS * tones;
}

static void finish_abort_sweep(void) {
  check_record_stream(scenario_mask, 0);
  int aborted = 0;
  for (int index = 0; index < seen_record_count(); index++)
    aborted += (REC_FLAGS(seen_record_at(index)->beat0) & EQR_FLAG_ABORTED) != 0;
  int readouts = seen_triggers_on(READOUT_CHANNEL, -1, 0);
  report("%d readout triggers left, %d records ABORTED", readouts, aborted);
  checkf(aborted == (ABORT_RUNS * ABORT_SHOTS - readouts) * scenario_tones,
         "every shot whose readout never left is an ABORTED null shot (%d records)", aborted);
  checkf(seen_triggers_on(MARKER_CHANNEL, -1, 0) == 0, "the LATE trigger never leaves");
}

/* A peer port disabled and enabled again while a WAIT waits on it */
#define DISABLE_MARK 0x50000000LL
#define DISABLE_STRIDE 0x100000LL
#define DISABLE_FRAME 300
#define DISABLE_TIMEOUT 600
#define DISABLE_RUNS 10

#define DISABLE_WAIT_PC 2

static const int disable_at[DISABLE_RUNS] = {100, 100, 296, 297, 298, 299, 300, 301, 302, 303};
static const int enable_at[DISABLE_RUNS] = {200, 0, 420, 420, 420, 420, 420, 420, 420, 420};
static int disable_aborts;

/* The disable write completes at offset disable_at, so the bit reads 0 from the next cycle. The frame
   completes the WAIT 2 cycles after it is on the port and the successor runs one cycle later, so a bit
   that reads 0 by the completion cycle aborts the WAIT. */
static int disable_aborts_wait(int run) { return disable_at[run] + 1 <= DISABLE_FRAME + 2; }

static void disable_peers(int64_t ts, int *rx_valid, int *rx_data) {
  int64_t offset = (ts - DISABLE_MARK) % DISABLE_STRIDE;
  if (ts < DISABLE_MARK || offset != DISABLE_FRAME) return;
  rx_valid[0] = 1;
  rx_data[0] = frame_word(0, 1, 0);
}

static void build_peer_disable_wait(void) {
  default_stim(1, 64);
  stim.noise_sigma = 0.0;
  if (EQR_NUM_PEERS == 0) {
    note("no peer ports: PEER_ENABLE reads 0");
    write_reg(EQR_PEER_ENABLE, 1);
    expect_reg(EQR_PEER_ENABLE, 0, 0xFFFFFFFFu);
    expected_records = 0;
    planned_paths = 0;
    return;
  }
  stim.peers = disable_peers;
  uint64_t program[] = {
      ins_setref(BASE_NOW, 0),
      ins_set(EXPECTED_REG, 0),
      ins_wait_peer(0, EXPECTED_REG, 0, DISABLE_TIMEOUT, 10),
      ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, 8, 6),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, 0x60, 0),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, 0x61, 1),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, 0x62, 2),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, 0x63, 3),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);

  note("port 0 disabled while its WAIT runs, around the cycle its frame arrives");
  int aborts = 0;
  for (int run = 0; run < DISABLE_RUNS; run++) {
    int64_t mark = DISABLE_MARK + DISABLE_STRIDE * run;
    write_reg(EQR_PEER_ENABLE, 1);
    jump_timebase((uint32_t)mark);
    timeline = mark;
    idle_until(mark + 10);
    timed_write(EQR_CTRL, EQR_CTRL_START);
    idle_until(mark + disable_at[run] - 1);
    timed_write(EQR_PEER_ENABLE, 0);
    if (enable_at[run] > 0) {
      idle_until(mark + enable_at[run] - 1);
      timed_write(EQR_PEER_ENABLE, 1);
    }
    if (disable_aborts_wait(run)) {
      wait_halt(4000, EQR_STATE_ABORTED);
      expect_reg(EQR_STATUS,
                 EQR_STATE_ABORTED | EQR_ABORT_PROGRAM << EQR_STATUS_CAUSE_SHIFT | DISABLE_WAIT_PC << EQR_STATUS_PC_SHIFT,
                 EQR_STATUS_STATE_MASK | EQR_STATUS_CAUSE_MASK << EQR_STATUS_CAUSE_SHIFT |
                     EQR_STATUS_PC_MASK << EQR_STATUS_PC_SHIFT);
      aborts++;
    } else {
      wait_halt(4000, EQR_STATE_HALTED);
      expect_reg(EQR_STATUS, EQR_STATE_HALTED, EQR_STATUS_STATE_MASK);
    }
    drain(4000);
  }
  for (int index = 0; index < EQR_NUM_ERR; index++) read_reg(EQR_ERR(index));
  expect_counter(EQR_ERR_ABORTED, (uint32_t)aborts);
  disable_aborts = aborts;
  planned_paths = DISABLE_RUNS - aborts;
  expected_records = 0;
}

static void finish_peer_disable_wait(void) {
  if (planned_paths == 0) return;
  int paths[4] = {0};
  int total = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(index);
    if (seen->channel != CONDITIONAL_CHANNEL || (seen->waveform & ~3) != 0x60) continue;
    paths[seen->waveform & 3]++;
    total++;
  }
  report("peer waits: %d clear, %d excited, %d flagged, %d timed out, %d aborted PROGRAM", paths[0], paths[1],
         paths[2], paths[3], disable_aborts);
  checkf(total == planned_paths && paths[1] == planned_paths,
         "%d peer WAITs ended on a path, %d on the excited one, expected %d", total, paths[1], planned_paths);
}

/* A frame arriving at a full receive queue around the cycle in which a WAIT starts to drop its frames */
#define FULL_MARK 0x60000000LL
#define FULL_STRIDE 0x100000LL
#define FULL_FILL 20
#define FULL_START 60
#define FULL_RUNS 6
#define FULL_TIMEOUT 100
#define FULL_DROPPED 2

static void full_queue_peers(int64_t ts, int *rx_valid, int *rx_data) {
  if (ts < FULL_MARK) return;
  int64_t run = (ts - FULL_MARK) / FULL_STRIDE;
  int64_t offset = (ts - FULL_MARK) % FULL_STRIDE;
  if (run >= FULL_RUNS) return;
  if (offset >= FULL_FILL && offset < FULL_FILL + 8) {
    rx_valid[0] = 1;
    rx_data[0] = frame_word((int)(offset - FULL_FILL), 0, 0);
  }

  /* The START write completes at offset FULL_START + 1, and run r puts the ninth frame r + 1 cycles later.
     The WAIT starts dropping at offset FULL_START + 5, so the ninth frame of runs 0 and 1 meets a full queue
     and is dropped, and that of run 2 or 3 finds room made by the pop in the cycle after or the cycle it is
     on the port. */
  if (offset == FULL_START + 1 + run + 1) {
    rx_valid[0] = 1;
    rx_data[0] = frame_word(8, 1, 0);
  }
}

static void build_rx_full_pop(void) {
  default_stim(1, 64);
  stim.noise_sigma = 0.0;
  if (EQR_NUM_PEERS == 0) {
    note("no peer ports: PEER_ENABLE reads 0");
    write_reg(EQR_PEER_ENABLE, 1);
    expect_reg(EQR_PEER_ENABLE, 0, 0xFFFFFFFFu);
    expected_records = 0;
    planned_paths = 0;
    return;
  }
  stim.peers = full_queue_peers;

  /* Every queued frame arrived before TREF, so the WAIT drops one a cycle from its first cycle */
  uint64_t program[] = {
      ins_set(EXPECTED_REG, 8),
      ins_wait_peer(0, EXPECTED_REG, 0, FULL_TIMEOUT, 9),
      ins_branch(1, 1, 0, EQR_POLICY_DEFAULT, 7, 5),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, 0x60, 0),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, 0x61, 1),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, 0x62, 2),
      ins_halt(),
      ins_trig(BASE_RTIME, PATH_OFFSET, CONDITIONAL_CHANNEL, 0x63, 3),
      ins_halt(),
  };
  load_program(program, (int)(sizeof program / sizeof program[0]));
  write_reg(EQR_START_PC, 0);
  write_reg(EQR_PEER_ENABLE, 1);

  note("eight old frames fill the queue, a ninth arrives 1 to 6 cycles after the START write");
  for (int run = 0; run < FULL_RUNS; run++) {
    int64_t mark = FULL_MARK + FULL_STRIDE * run;
    jump_timebase((uint32_t)mark);
    timeline = mark;
    idle_until(mark + FULL_START);
    timed_write(EQR_CTRL, EQR_CTRL_START);
    wait_halt(4000, EQR_STATE_HALTED);
    drain(4000);
  }
  for (int index = 0; index < EQR_NUM_ERR; index++) read_reg(EQR_ERR(index));
  expect_counter(EQR_ERR_QUEUE_OVERFLOW, FULL_DROPPED);
  expect_counter(EQR_ERR_LOST_FRAMES, 0);
  planned_paths = FULL_RUNS;
  expected_records = 0;
}

static void finish_rx_full_pop(void) {
  if (planned_paths == 0) return;
  int paths[4] = {0};
  int total = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(index);
    if (seen->channel != CONDITIONAL_CHANNEL || (seen->waveform & ~3) != 0x60) continue;
    paths[seen->waveform & 3]++;
    total++;
  }
  report("peer waits: %d clear, %d excited, %d flagged, %d timed out", paths[0], paths[1], paths[2], paths[3]);
  checkf(total == planned_paths, "%d peer WAITs ended on a path, expected %d", total, planned_paths);
  checkf(paths[3] == FULL_DROPPED && paths[1] == planned_paths - FULL_DROPPED,
         "a WAIT times out exactly where its frame was dropped (%d timed out, %d excited)", paths[3], paths[1]);
}

/* Null windows whose records wait behind a long open window */
#define ARMED_NULLS 7
#define ARMED_SHORT 32
#define ARMED_AFTER 80
#define QUEUED_SPACING 4
#define PACED_SPACING 6
#define PACED_LEAD 8

/* Seven windows collide with a long one. Unpaced, they fill the window queue and each later MEASURE
   waits for a colliding window to leave; paced, they never fill it, and the last MEASURE waits only
   for the eight armed shots. The SEND after each MEASURE puts the cycle in which it went on the link. */
static void collision_program(int paced) {
  int mask = all_tones(EQR_NUM_TONES);
  int spacing = paced ? PACED_SPACING : QUEUED_SPACING;
  int lead = paced ? PACED_LEAD : 0;
  int late_start = EQR_MAX_WINDOW - spacing * (ARMED_NULLS + 1) - lead - 8;
  uint64_t program[16];
  int pc = 0;
  program[pc++] = ins_set(1, ARMED_NULLS);
  program[pc++] = ins_setref(BASE_NOW, 40);
  program[pc++] = ins_measure(BASE_TREF, 0, 0, 0, mask, EQR_MAX_WINDOW);
  program[pc++] = ins_setref(BASE_TREF, (uint32_t)late_start);
  int body = pc;
  program[pc++] = ins_setref(BASE_TREF, (uint32_t)spacing);
  if (paced) program[pc++] = ins_waituntil(0);
  program[pc++] = ins_measure(BASE_TREF, (uint32_t)lead, 0, 0, mask, ARMED_SHORT);
  program[pc++] = ins_send_value(0, 0);
  program[pc++] = ins_loop(1, body);
  program[pc++] = ins_setref(BASE_TREF, ARMED_AFTER);
  program[pc++] = ins_measure(BASE_TREF, 0, 0, 0, mask, ARMED_SHORT);
  program[pc++] = ins_send_value(1, 0);
  program[pc++] = ins_halt();
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);
}

static void build_collision_run(int paced) {
  int tones = EQR_NUM_TONES;
  struct profile shape = {tones, EQR_MAX_WINDOW, 0, 0, 1, 0};
  default_stim(tones, EQR_MAX_WINDOW);
  configure(&shape);
  collision_program(paced);
  note(paced ? "a long window, seven paced windows colliding with it, then a MEASURE held by eight armed shots"
             : "a long window, seven windows colliding with it filling the window queue, then one more MEASURE");
  sink(100);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_NEXT_SHOT, ARMED_NULLS + 2, 0xFFFFu);
  expect_counter(EQR_ERR_COLLISION, ARMED_NULLS);
  expect_counter(EQR_ERR_LATE, 0);
  expect_counter(EQR_ERR_ABORTED, 0);
  scenario_tones = tones;
  scenario_mask = all_tones(tones);
  expected_records = (ARMED_NULLS + 2) * tones;
}

static void build_collision_queue(void) { build_collision_run(0); }
static void build_armed_limit(void) { build_collision_run(1); }

static void finish_collision_run(void) {
  check_record_stream(scenario_mask, 0);
  int collisions = 0;
  for (int index = 0; index < seen_record_count(); index++)
    collisions += (REC_FLAGS(seen_record_at(index)->beat0) & EQR_FLAG_COLLISION) != 0;
  checkf(collisions == ARMED_NULLS * scenario_tones, "%d COLLISION records, expected %d", collisions,
         ARMED_NULLS * scenario_tones);
}

/* Null results timed from the cycle their window leaves the window queue. With the default delay of
   6 cycles and 1 sample, offset 3 puts the first sample in lane 0 of ADC cycle T + 7 and offsets 0 to 2
   put it in lanes 1 to 3 of cycle T + 6, so windows with triggers one cycle apart can start in one ADC
   cycle. */
#define NULL_LONG 64
#define NULL_SHORT 32
#define NULL_LEAD 40
#define NULL_BEHIND 20
#define NULL_TIMEOUT 1000
#define NULL_MARK 0x21
#define RTIME_OFFSET 3

static int64_t readout_trigger(int which) {
  int count = 0;
  for (int index = 0; index < seen_trigger_count(); index++) {
    const struct eqr_stim_trigger_seen *seen = seen_trigger_at(index);
    if (seen->channel != READOUT_CHANNEL) continue;
    if (count++ == which) return seen->ts;
  }
  return -1;
}

/* Timestamp of the ADC cycle that carries the first sample of a window triggered at ts */
static int64_t first_adc_cycle(int64_t ts, int offset) {
  return ts + stim.delay_cycles + (offset + stim.delay_samples) / 4;
}

static void check_marker(int waveform, int64_t expected, const char *what) {
  int64_t seen_ts = -1;
  int count = seen_triggers_on(MARKER_CHANNEL, waveform, &seen_ts);
  checkf(count == 1 && seen_ts == expected, "%s: marker 0x%02x at ts %lld, expected %lld (%d seen)", what,
         waveform, (long long)seen_ts, (long long)expected, count);
}

/* One WAIT on a COLLISION window. Alone, it collides with a long window ahead. Paired, it starts in lane 1
   of the ADC cycle whose lane 0 starts the real window ahead of it. */
static int null_paired;

static void build_null_run(int paired) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, NULL_LONG, 0, 0, 1, 0};
  default_stim(tones, NULL_LONG);
  configure(&shape);

  uint64_t program[12];
  int pc = 0;
  program[pc++] = ins_setref(BASE_NOW, NULL_LEAD);
  if (paired) {
    program[pc++] = ins_measure(BASE_TREF, 0, 3, 2, mask, NULL_SHORT);
    program[pc++] = ins_measure(BASE_TREF, 1, 0, 1, mask, NULL_SHORT);
  } else {
    program[pc++] = ins_measure(BASE_TREF, 0, 0, 2, mask, NULL_LONG);
    program[pc++] = ins_measure(BASE_TREF, NULL_BEHIND, 0, 1, mask, NULL_SHORT);
  }
  int wait_at = pc++;
  program[pc++] = ins_trig(BASE_RTIME, RTIME_OFFSET, MARKER_CHANNEL, NULL_MARK, 0);
  program[pc++] = ins_halt();
  int fail = pc;
  program[pc++] = ins_irq(FAIL_CODE);
  program[pc++] = ins_halt();
  program[wait_at] = ins_wait(1, mask, NULL_TIMEOUT, fail);
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);

  note(paired ? "WAIT on a COLLISION window that starts in the ADC cycle of the real window ahead of it"
              : "WAIT on a COLLISION window behind a long window");
  sink(100);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_counter(EQR_ERR_COLLISION, 1);
  null_paired = paired;
  scenario_tones = tones;
  scenario_mask = mask;
  expected_records = 2 * tones;
}

static void build_null_result_cycle(void) { build_null_run(0); }
static void build_null_pair_cycle(void) { build_null_run(1); }

/* The COLLISION window leaves the queue in the cycle after its first ADC cycle and its null result is in
   the slots one cycle later. The WAIT started long before, so it completes there and RTIME is that cycle. */
static void finish_null_run(void) {
  check_record_stream(scenario_mask, 0);
  int64_t first = readout_trigger(0);
  checkf(first >= 0, "readout trigger of the first shot seen");
  int64_t start;
  if (null_paired) {
    start = first_adc_cycle(first + 1, 0);
    checkf(first_adc_cycle(first, 3) == start, "both windows of the pair start in one ADC cycle");
  } else {
    start = first_adc_cycle(first + NULL_BEHIND, 0);
  }
  check_marker(NULL_MARK, start + 2 + RTIME_OFFSET,
               null_paired ? "WAIT on the COLLISION shot paired with a real window"
                           : "WAIT on the COLLISION shot behind a long window");
}

/* A long window ends in lane 0 of ADC cycle F. The window after it starts in that lane and collides, and
   the next starts in lane 1 and opens, so both leave the window queue in F + 1. A colliding window that
   starts in F + 1 and one more keep the queue full, so the MEASURE behind them executes in F + 2. The
   window of F + 1 reaches the head in F + 2 and leaves there only if the pair left together. */
#define PAIR_LONG 64
#define PAIR_SHORT 32
#define PAIR_FILL 90
#define PAIR_LATE 200
#define PAIR_MARK 0x31
#define PAIR_NOW_OFFSET 4

static void build_collision_pair(void) {
  int tones = EQR_NUM_TONES;
  int mask = all_tones(tones);
  struct profile shape = {tones, PAIR_LONG, 0, 0, 1, 0};
  default_stim(tones, PAIR_LONG);
  configure(&shape);

  uint64_t program[16];
  int pc = 0;
  program[pc++] = ins_setref(BASE_NOW, NULL_LEAD);
  program[pc++] = ins_measure(BASE_TREF, 0, 0, 2, mask, PAIR_LONG);
  program[pc++] = ins_measure(BASE_TREF, PAIR_LONG - 1, 3, 2, mask, PAIR_SHORT);
  program[pc++] = ins_measure(BASE_TREF, PAIR_LONG, 0, 2, mask, PAIR_SHORT);
  program[pc++] = ins_measure(BASE_TREF, PAIR_LONG + 1, 0, 1, mask, PAIR_SHORT);
  program[pc++] = ins_measure(BASE_TREF, PAIR_FILL, 0, 2, mask, PAIR_SHORT);
  program[pc++] = ins_measure(BASE_TREF, PAIR_LATE, 0, 2, mask, PAIR_SHORT);
  int wait_at = pc++;
  program[pc++] = ins_setref(BASE_NOW, PAIR_NOW_OFFSET);
  program[pc++] = ins_trig(BASE_TREF, 0, MARKER_CHANNEL, PAIR_MARK, 0);
  program[pc++] = ins_halt();
  int fail = pc;
  program[pc++] = ins_irq(FAIL_CODE);
  program[pc++] = ins_halt();
  program[wait_at] = ins_wait(1, mask, NULL_TIMEOUT, fail);
  load_program(program, pc);
  write_reg(EQR_START_PC, 0);

  note("a COLLISION window and a real window start in one ADC cycle and leave a full window queue together");
  sink(100);
  run_to_halt(20000, EQR_STATE_HALTED);
  drain(20000);
  expect_reg(EQR_IRQ_CODE, 0, 0xFFu);
  expect_counter(EQR_ERR_COLLISION, 3);
  scenario_tones = tones;
  scenario_mask = mask;
  expected_records = 6 * tones;
}

/* The stalled MEASURE executes in F + 2 and the WAIT on the window of F + 1 starts in F + 3, where that
   window's null result arrives, so the SETREF after it executes in F + 4 */
static void finish_collision_pair(void) {
  check_record_stream(scenario_mask, 0);
  int64_t first = readout_trigger(0);
  checkf(first >= 0, "readout trigger of the first shot seen");
  int64_t pair = first_adc_cycle(first + PAIR_LONG - 1, 3);
  checkf(pair == first_adc_cycle(first + PAIR_LONG, 0) && pair == first_adc_cycle(first, 0) + PAIR_LONG &&
             first_adc_cycle(first + PAIR_LONG + 1, 0) == pair + 1,
         "the pair starts in the ADC cycle in which the long window ends, the next window one cycle later");
  check_marker(PAIR_MARK, pair + 4 + PAIR_NOW_OFFSET, "WAIT after the MEASURE stalled by the full queue");
}

const struct scenario eqr_release_scenarios[] = {
    {"stop_sweep", build_stop_sweep, finish_stop_sweep},
    {"reset_sweep", build_reset_sweep, finish_reset_sweep},
    {"swap_sweep", build_swap_sweep, 0},
    {"counter_saturation", build_counter_saturation, 0},
    {"credit_edge", build_credit_edge, finish_credit_edge},
    {"link_reorder", build_link_reorder, finish_link_reorder},
    {"abort_sweep", build_abort_sweep, finish_abort_sweep},
    {"peer_disable_wait", build_peer_disable_wait, finish_peer_disable_wait},
    {"rx_full_pop", build_rx_full_pop, finish_rx_full_pop},
    {"collision_queue", build_collision_queue, finish_collision_run},
    {"armed_limit", build_armed_limit, finish_collision_run},
    {"null_result_cycle", build_null_result_cycle, finish_null_run},
    {"null_pair_cycle", build_null_pair_cycle, finish_null_run},
    {"collision_pair", build_collision_pair, finish_collision_pair},
};

const int eqr_release_scenario_count = (int)(sizeof eqr_release_scenarios / sizeof eqr_release_scenarios[0]);
