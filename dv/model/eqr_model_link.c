/* Eder-QRS model result link */
#include <stdio.h>
#include <string.h>

#include "eqr_model.h"

/* The two latest jump ticks, and the ticks a jump empties the queues in */
static int64_t jump_last;
static int64_t jump_before;
static int64_t empty_tick[4];

/* The last release cycle, tick 0, counts as a jump for the ignored ticks, because a jump the peers saw
   during the reset was not seen here */
void eqr_link_reset(void) {
  jump_last = 0;
  jump_before = -1000;
  for (int index = 0; index < 4; index++) empty_tick[index] = -1000;
  eqr_m.tx_seq = 0;
  eqr_m.frame_out_count = 0;
  memset(eqr_m.rx, 0, sizeof(eqr_m.rx));
}

int eqr_frame(int seq, int state, int flagged) {
  unsigned upper = ((unsigned)(seq & 15) << 4) | ((unsigned)(state & 3) << 2) |
                   ((unsigned)(flagged & 1) << 1);
  return (int)((upper << 8) | eqr_crc8(upper));
}

void eqr_link_send(int state, int flagged) {
  if (eqr_m.frame_out_count >= FRAME_OUT_LIST) {
    fprintf(stderr, "model: frame output list overflow\n");
    return;
  }
  struct frame_out *out = &eqr_m.frame_out[eqr_m.frame_out_count++];
  out->tick = eqr_m.tick + 2;
  out->frame = eqr_frame(eqr_m.tx_seq, state, flagged);
  eqr_m.tx_seq = (eqr_m.tx_seq + 1) & 15;
}

struct rx_port *eqr_link_port(int peer) { return &eqr_m.rx[peer]; }

void eqr_link_pop(int peer) {
  struct rx_port *port = &eqr_m.rx[peer];
  if (port->count == 0) return;
  memmove(&port->queue[0], &port->queue[1], sizeof(struct rx_entry) * (size_t)(port->count - 1));
  port->count--;
}

static void clear_port(struct rx_port *port) { memset(port, 0, sizeof(*port)); }

void eqr_link_enable(uint32_t old_mask, uint32_t new_mask) {
  for (int p = 0; p < NUM_PEERS; p++) {
    int was = (old_mask >> p) & 1;
    int now = (new_mask >> p) & 1;
    if (was != now) clear_port(&eqr_m.rx[p]);
  }
}

/* Take the delay fields of the ports that are disabled now */
void eqr_link_delay_write(uint32_t value) {
  for (int p = 0; p < NUM_PEERS; p++)
    if (!((eqr_m.peer_enable >> p) & 1)) eqr_m.peer_delay[p] = (int)((value >> (4 * p)) & PEER_DELAY_MAX);
}

uint32_t eqr_link_delay_read(void) {
  uint32_t value = 0;
  for (int p = 0; p < NUM_PEERS; p++) value |= (uint32_t)eqr_m.peer_delay[p] << (4 * p);
  return value;
}

/* Jumps up to two ticks apart each keep their own emptying */
void eqr_link_timebase(void) {
  jump_before = jump_last;
  jump_last = eqr_m.tick;
  empty_tick[(eqr_m.tick + 2) & 3] = eqr_m.tick + 2;
}

/* A frame is ignored within 4 + D ticks after any jump before its own tick, so only the latest such
   jump matters, and a jump inside those ticks starts them again */
static int ignored_now(int peer) {
  int64_t jump = jump_last < eqr_m.tick ? jump_last : jump_before;
  int64_t since = eqr_m.tick - jump;
  return since >= 1 && since <= 4 + eqr_m.peer_delay[peer];
}

/* Check a frame held from the previous cycle; its counters step one cycle later */
static void receive(int peer, int data, int64_t arrival) {
  struct rx_port *port = &eqr_m.rx[peer];
  unsigned upper = ((unsigned)data >> 8) & 0xFF;
  int seq = (data >> 12) & 15;
  int64_t count_tick = eqr_m.tick + 1;

  /* Check CRC */
  if (eqr_crc8(upper) != (data & 0xFF)) {
    port->pending_marks |= MARK_CRC;
    eqr_event(count_tick, ERR_CRC, 1, IRQ_ERROR);
    return;
  }

  /* Check sequence */
  if (!port->based) {
    port->based = 1;
  } else if (seq != ((port->last_seq + 1) & 15)) {
    unsigned lost = (unsigned)((seq - port->last_seq - 1) & 15);
    eqr_event(count_tick, ERR_LOST_FRAMES, lost, IRQ_ERROR);
    port->pending_marks |= MARK_LOSS;
  }
  port->last_seq = seq;

  /* Enter the queue */
  if (port->count >= RX_QUEUE_DEPTH) {
    port->pending_marks |= MARK_LOSS;
    eqr_event(count_tick, ERR_QUEUE_OVERFLOW, 1, IRQ_ERROR);
    return;
  }
  struct rx_entry *entry = &port->queue[port->count++];
  entry->seq = seq;
  entry->state = (data >> 10) & 3;
  entry->flagged = (data >> 9) & 1;
  entry->marks = port->pending_marks;
  entry->arrival = arrival;
  entry->visible_tick = eqr_m.tick + 1;
  port->pending_marks = 0;
}

/* Runs after the sequencer, so that a pop in this cycle makes room for the frame held from the last one */
void eqr_link_rx(const int *rx_valid, const int *rx_data) {
  for (int p = 0; p < NUM_PEERS; p++) {
    struct rx_port *port = &eqr_m.rx[p];
    int enabled = (eqr_m.peer_enable >> p) & 1;

    /* Check the held frame if the port stayed enabled */
    if (port->held && enabled) receive(p, port->held_data, port->held_ts);
    port->held = 0;

    if (eqr_m.tick == empty_tick[eqr_m.tick & 3]) clear_port(port);

    /* Hold a new frame for one cycle, stamped with its arrival time, which stops at 0 */
    if (!ignored_now(p) && enabled && rx_valid[p]) {
      port->held = 1;
      port->held_data = rx_data[p] & 0xFFFF;
      port->held_ts = eqr_m.ts >= eqr_m.peer_delay[p] ? eqr_m.ts - eqr_m.peer_delay[p] : 0;
    }
  }
}
