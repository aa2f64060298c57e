/* Eder-QRS model raw capture */
#include <stdio.h>
#include <string.h>

#include "eqr_dpi.h"
#include "eqr_model.h"

#define CAPTURE_TYPE 2
#define ROWS_PER_PACKET 16
#define CAPTURE_OUT_LIST (2 * MAX_WINDOW + MAX_WINDOW / ROWS_PER_PACKET + 8)

/* A window whose first sample is in cycle c keeps its capture when the previous capture's last beat
   is accepted in cycle c + RELEASE_WINDOW or earlier */
#define RELEASE_WINDOW 4
#define DROP_COUNT_DELAY 5

struct capture_beat {
  uint64_t beat;
  int last;
};

static struct {
  int busy;
  int pending;
  int64_t open_tick;
  int filling;
  uint16_t shot;
  int length;
  uint32_t samples[MAX_WINDOW][LANES];
  struct capture_beat out[CAPTURE_OUT_LIST];
  int out_head;
  int out_count;
} cap;

void eqr_capture_reset(void) {
  cap.busy = 0;
  cap.pending = 0;
  cap.open_tick = -1000;
  cap.filling = -1;
  cap.out_head = 0;
  cap.out_count = 0;
}

static void emit(uint64_t beat, int last) {
  if (cap.out_count >= CAPTURE_OUT_LIST) {
    fprintf(stderr, "model: capture output list overflow\n");
    return;
  }
  struct capture_beat *entry = &cap.out[(cap.out_head + cap.out_count++) % CAPTURE_OUT_LIST];
  entry->beat = beat;
  entry->last = last;
}

/* Two samples per beat, each I, Q, overrange and missing */
static uint64_t sample_pair(const uint32_t *row, int first) {
  return (uint64_t)row[first] | (uint64_t)row[first + 1] << 32;
}

static void send_packets(void) {
  int packets = (cap.length + ROWS_PER_PACKET - 1) / ROWS_PER_PACKET;
  for (int p = 0; p < packets; p++) {
    int first_row = p * ROWS_PER_PACKET;
    int rows = cap.length - first_row < ROWS_PER_PACKET ? cap.length - first_row : ROWS_PER_PACKET;
    uint64_t header = (uint64_t)CAPTURE_TYPE | (uint64_t)(p == packets - 1) << 7 |
                      (uint64_t)cap.shot << 8 | (uint64_t)(first_row & 0x1FF) << 24 |
                      (uint64_t)((2 * rows - 1) & 0x3F) << 33;
    emit(header, 0);
    for (int r = 0; r < rows; r++) {
      const uint32_t *row = cap.samples[first_row + r];
      emit(sample_pair(row, 0), 0);
      emit(sample_pair(row, 2), r == rows - 1);
    }
  }
}

/* A window opens on the feedline */
void eqr_capture_open(int index) {
  struct window *w = eqr_window_at(index);
  if (!w->capture) return;

  /* Fill while the previous capture drains, and settle the drop once its release time is over */
  cap.pending = cap.busy;
  cap.busy = 1;
  cap.open_tick = eqr_m.tick;
  cap.filling = index;
  cap.shot = w->shot;
  cap.length = w->length;
  memset(cap.samples, 0, sizeof(cap.samples));
}

/* Drop a capture whose buffer was not released in time */
void eqr_capture_tick(void) {
  if (!cap.pending || eqr_m.tick <= cap.open_tick + RELEASE_WINDOW) return;
  cap.pending = 0;
  cap.filling = -1;
  eqr_event(cap.open_tick + DROP_COUNT_DELAY, ERR_CAPTURE_DROP, 1, IRQ_ERROR);
}

/* Raw sample at window position pos, before correction */
void eqr_capture_sample(int index, int64_t pos, int raw_i, int raw_q, int overrange, int missing) {
  if (index != cap.filling || pos < 0 || pos >= 4 * (int64_t)cap.length) return;
  uint32_t value = 0;
  if (missing)
    value = 1u << 25;
  else
    value = ((uint32_t)raw_i & 0xFFF) | ((uint32_t)raw_q & 0xFFF) << 12 | (uint32_t)(overrange & 1) << 24;
  cap.samples[pos / 4][pos % 4] = value;
  if (pos == 4 * (int64_t)cap.length - 1) {
    send_packets();
    cap.filling = -1;
  }
}

int eqr_model_pop_capture(uint64_t *beat, int *last) {
  if (cap.out_count == 0) return 0;
  struct capture_beat *entry = &cap.out[cap.out_head];
  *beat = entry->beat;
  *last = entry->last;
  cap.out_head = (cap.out_head + 1) % CAPTURE_OUT_LIST;
  cap.out_count--;
  return 1;
}

/* The sink took the last beat of a window's capture in this cycle */
void eqr_model_capture_done(void) {
  if (cap.pending) {
    cap.pending = 0;
    return;
  }
  cap.busy = 0;
}
