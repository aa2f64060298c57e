/* Eder-QRS register read timing scenario */
#include <stdint.h>

#include "eqr_scn_lib.h"

#define HOLD_PC 5
#define SIGNAL_PC 16
#define HOLD_TIME 0xFFFFFu
#define SIGNAL_WAIT 10
#define SIGNAL_CODE 0x3A
#define ALL_IRQ 0x3Fu

/* STATUS with the datapath idle */
static uint32_t status_word(uint32_t state, uint32_t cause, unsigned pc, int swap) {
  return state | (swap ? EQR_STATUS_SWAP_PENDING : 0) | cause << EQR_STATUS_CAUSE_SHIFT |
         (uint32_t)pc << EQR_STATUS_PC_SHIFT;
}

static void expect_word(uint32_t addr, uint32_t value) { expect_reg(addr, value, 0xFFFFFFFFu); }

static void load_at(unsigned pc, const uint64_t *words, int count) {
  for (int index = 0; index < count; index++) write_word(EQR_PROG(pc + (unsigned)index), words[index]);
}

/* Every read is one setup and one access cycle, so reads that follow a write directly have their access
   phases at W + 2, W + 4 and so on. One idle cycle after the write moves them to W + 3, W + 5. */
static void build_status_read_timing(void) {
  default_stim(1, 64);
  uint64_t hold[] = {ins_waituntil(HOLD_TIME), ins_halt()};
  uint64_t signal[] = {ins_waituntil(SIGNAL_WAIT), ins_irq(SIGNAL_CODE), ins_waituntil(HOLD_TIME), ins_halt()};
  load_at(HOLD_PC, hold, 2);
  load_at(SIGNAL_PC, signal, 4);
  write_reg(EQR_START_PC, HOLD_PC);

  note("after reset: halted at PC 0, no interrupt status");
  expect_word(EQR_STATUS, status_word(EQR_STATE_HALTED, EQR_ABORT_NONE, 0, 0));
  expect_word(EQR_IRQ_STATUS, 0);

  uint32_t before = status_word(EQR_STATE_HALTED, EQR_ABORT_NONE, 0, 0);
  uint32_t running = status_word(EQR_STATE_RUNNING, EQR_ABORT_NONE, HOLD_PC, 0);
  uint32_t stopped = status_word(EQR_STATE_STOPPED, EQR_ABORT_NONE, HOLD_PC, 0);
  for (int gap = 0; gap <= 1; gap++) {
    note(gap ? "CTRL.START, then STATUS from access phase W + 3" : "CTRL.START, then STATUS from access phase W + 2");
    write_reg(EQR_CTRL, EQR_CTRL_START);
    idle(gap);
    if (!gap) expect_word(EQR_STATUS, before);
    expect_word(EQR_STATUS, running);
    expect_word(EQR_STATUS, running);

    note(gap ? "CTRL.STOP, then STATUS from access phase W + 3" : "CTRL.STOP, then STATUS from access phase W + 2");
    write_reg(EQR_CTRL, EQR_CTRL_STOP);
    idle(gap);
    if (!gap) expect_word(EQR_STATUS, running);
    expect_word(EQR_STATUS, stopped);
    expect_word(EQR_IRQ_STATUS, EQR_IRQ_STOPPED);

    note("IRQ_STATUS cleared, then read from the next access phase");
    write_reg(EQR_IRQ_STATUS, ALL_IRQ);
    idle(gap);
    expect_word(EQR_IRQ_STATUS, 0);
    before = stopped;
  }

  /* With nothing in flight the swap applies in the cycle after the write */
  for (int gap = 0; gap <= 1; gap++) {
    note(gap ? "CTRL.SWAP with the datapath idle, STATUS from access phase W + 3"
             : "CTRL.SWAP with the datapath idle, STATUS from access phase W + 2");
    write_reg(EQR_CTRL, EQR_CTRL_SWAP);
    idle(gap);
    if (!gap) expect_word(EQR_STATUS, status_word(EQR_STATE_STOPPED, EQR_ABORT_NONE, HOLD_PC, 1));
    expect_word(EQR_STATUS, stopped);
    expect_word(EQR_IRQ_STATUS, EQR_IRQ_SWAP);
    write_reg(EQR_IRQ_STATUS, ALL_IRQ);
    expect_word(EQR_IRQ_STATUS, 0);
  }

  /* The IRQ executes SIGNAL_WAIT + 2 cycles after the START write completes, and the clear completes
     lead cycles after it */
  write_reg(EQR_START_PC, SIGNAL_PC);
  for (int lead = -1; lead <= 1; lead++) {
    note(lead < 0   ? "IRQ_STATUS clear one cycle before a SOFT event"
         : lead > 0 ? "IRQ_STATUS clear one cycle after a SOFT event"
                    : "IRQ_STATUS clear in the cycle of a SOFT event");
    write_reg(EQR_CTRL, EQR_CTRL_START);
    idle(SIGNAL_WAIT + lead);
    write_reg(EQR_IRQ_STATUS, ALL_IRQ);
    expect_word(EQR_IRQ_STATUS, lead == 0 ? EQR_IRQ_SOFT : 0);
    expect_word(EQR_IRQ_STATUS, lead <= 0 ? EQR_IRQ_SOFT : 0);
    expect_word(EQR_IRQ_CODE, SIGNAL_CODE);
    write_reg(EQR_CTRL, EQR_CTRL_STOP);
    idle(4);
    expect_word(EQR_STATUS, status_word(EQR_STATE_STOPPED, EQR_ABORT_NONE, SIGNAL_PC + 2, 0));
    write_reg(EQR_IRQ_STATUS, ALL_IRQ);
    expect_word(EQR_IRQ_STATUS, 0);
  }
  expected_records = 0;
}

const struct scenario eqr_read_timing_scenarios[] = {
    {"status_read_timing", build_status_read_timing, 0},
};

const int eqr_read_timing_scenario_count =
    (int)(sizeof eqr_read_timing_scenarios / sizeof eqr_read_timing_scenarios[0]);
