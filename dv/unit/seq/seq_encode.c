/* Sequencer instruction encoding */
#include <stdint.h>

#include "eqr_regs.h"

uint64_t seq_enc_halt(void) { return EQR_F_OP(EQR_OP_HALT); }

uint64_t seq_enc_raw_op(int op) { return EQR_F_OP(op); }

uint64_t seq_enc_trig(int base, int channel, int waveform, int offset, int t) {
  return EQR_F_OP(EQR_OP_TRIG) | EQR_F_BASE(base) | EQR_F_CHANNEL(channel) |
         EQR_F_WAVEFORM(waveform) | EQR_F_OFFSET(offset) | EQR_F_T(t);
}

uint64_t seq_enc_measure(int base, int channel, int waveform, int offset, int reg, int capture,
                         int tones, int length, int t) {
  return EQR_F_OP(EQR_OP_MEASURE) | EQR_F_BASE(base) | EQR_F_CHANNEL(channel) |
         EQR_F_WAVEFORM(waveform) | EQR_F_OFFSET(offset) | EQR_F_REG(reg) |
         EQR_F_CAPTURE(capture) | EQR_F_TONES(tones) | EQR_F_LENGTH(length) | EQR_F_T(t);
}

uint64_t seq_enc_wait_tones(int reg, int tones, int timeout_target, int t) {
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_REG(reg) | EQR_F_TONES(tones) |
         EQR_F_TIMEOUT_TARGET(timeout_target) | EQR_F_T(t);
}

uint64_t seq_enc_wait_peer(int peer, int reg, int earliest, int timeout_target, int t) {
  return EQR_F_OP(EQR_OP_WAIT) | EQR_F_PEER_MODE(1) | EQR_F_EARLIEST(earliest) |
         EQR_F_PEER(peer) | EQR_F_REG(reg) | EQR_F_TIMEOUT_TARGET(timeout_target) | EQR_F_T(t);
}

uint64_t seq_enc_branch(int value, int mask, int parity, int leak, int limit, int counter,
                        int policy, int repeat_target, int policy_target, int taken_target) {
  return EQR_F_OP(EQR_OP_BRANCH) | EQR_F_VALUE(value) | EQR_F_MASK(mask) |
         EQR_F_PARITY(parity) | EQR_F_LEAK(leak) | EQR_F_LIMIT(limit) | EQR_F_COUNTER(counter) |
         EQR_F_POLICY(policy) | EQR_F_REPEAT_TARGET(repeat_target) |
         EQR_F_POLICY_TARGET(policy_target) | EQR_F_TAKEN_TARGET(taken_target);
}

uint64_t seq_enc_send(int immediate, int state, int flagged, int tone) {
  return EQR_F_OP(EQR_OP_SEND) | EQR_F_SEND_IMMEDIATE(immediate) | EQR_F_SEND_STATE(state) |
         EQR_F_SEND_FLAGGED(flagged) | EQR_F_SEND_TONE(tone);
}

uint64_t seq_enc_setref(int base, int t) {
  return EQR_F_OP(EQR_OP_SETREF) | EQR_F_BASE(base) | EQR_F_T(t);
}

uint64_t seq_enc_waituntil(int t) { return EQR_F_OP(EQR_OP_WAITUNTIL) | EQR_F_T(t); }

uint64_t seq_enc_jump(int target) { return EQR_F_OP(EQR_OP_JUMP) | EQR_F_TARGET(target); }

uint64_t seq_enc_loop(int reg, int target) {
  return EQR_F_OP(EQR_OP_LOOP) | EQR_F_REG(reg) | EQR_F_TARGET(target);
}

uint64_t seq_enc_set(int reg, int imm) {
  return EQR_F_OP(EQR_OP_SET) | EQR_F_REG(reg) | EQR_F_IMM(imm);
}

uint64_t seq_enc_irq(int code) { return EQR_F_OP(EQR_OP_IRQ) | EQR_F_CODE(code); }
