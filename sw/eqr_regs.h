/* Eder-QRS register map */
#ifndef EQR_REGS_H
#define EQR_REGS_H

/* Global registers */
#define EQR_ID 0x0000u
#define EQR_ID_VALUE 0x45515253u
#define EQR_BUILD 0x0004u
#define EQR_CTRL 0x0008u
#define EQR_CTRL_START (1u << 0)
#define EQR_CTRL_STOP (1u << 1)
#define EQR_CTRL_SWAP (1u << 2)
#define EQR_STATUS 0x000Cu
#define EQR_STATUS_STATE_MASK 0x3u
#define EQR_STATE_HALTED 0u
#define EQR_STATE_RUNNING 1u
#define EQR_STATE_ABORTED 2u
#define EQR_STATE_STOPPED 3u
#define EQR_STATUS_SWAP_PENDING (1u << 2)
#define EQR_STATUS_BUSY (1u << 3)
#define EQR_STATUS_CAUSE_SHIFT 4
#define EQR_STATUS_CAUSE_MASK 0xFu
#define EQR_STATUS_PC_SHIFT 8
#define EQR_STATUS_PC_MASK 0x3FFu
#define EQR_START_PC 0x0010u
#define EQR_NEXT_SHOT 0x0014u
#define EQR_IRQ_STATUS 0x0018u
#define EQR_IRQ_ENABLE 0x001Cu
#define EQR_IRQ_HALT (1u << 0)
#define EQR_IRQ_ABORT (1u << 1)
#define EQR_IRQ_SOFT (1u << 2)
#define EQR_IRQ_ERROR (1u << 3)
#define EQR_IRQ_SWAP (1u << 4)
#define EQR_IRQ_STOPPED (1u << 5)
#define EQR_IRQ_CODE 0x0020u
#define EQR_PEER_ENABLE 0x0024u
#define EQR_PEER_DELAY 0x0028u

/* Abort causes */
#define EQR_ABORT_NONE 0u
#define EQR_ABORT_LATE 1u
#define EQR_ABORT_ORDER 2u
#define EQR_ABORT_FLAGGED 3u
#define EQR_ABORT_TIMEBASE 4u
#define EQR_ABORT_PROGRAM 5u

/* Front calibration, shadow bank */
#define EQR_DC 0x0100u
#define EQR_IQ_M0 0x0104u
#define EQR_IQ_M1 0x0108u
#define EQR_DELAY 0x010Cu

/* Error counters */
#define EQR_ERR_BASE 0x0180u
#define EQR_ERR(i) (EQR_ERR_BASE + 4u * (unsigned)(i))
#define EQR_ERR_OVERRANGE 0
#define EQR_ERR_GAP 1
#define EQR_ERR_TIMEBASE 2
#define EQR_ERR_COLLISION 3
#define EQR_ERR_LATE 4
#define EQR_ERR_ORDER 5
#define EQR_ERR_ABORTED 6
#define EQR_ERR_CRC 7
#define EQR_ERR_LOST_FRAMES 8
#define EQR_ERR_QUEUE_OVERFLOW 9
#define EQR_ERR_CAPTURE_DROP 10
#define EQR_ERR_OUTLIER 11
#define EQR_ERR_GUARD 12
#define EQR_NUM_ERR 13

/* Per-tone calibration, shadow bank */
#define EQR_TONE_BASE(t) (0x0400u + 0x80u * (unsigned)(t))
#define EQR_NCO_FREQ(t) (EQR_TONE_BASE(t) + 0x00u)
#define EQR_NCO_PHASE(t) (EQR_TONE_BASE(t) + 0x04u)
#define EQR_INTEG(t) (EQR_TONE_BASE(t) + 0x08u)
#define EQR_INTEG_MIN_LENGTH_SHIFT 0
#define EQR_INTEG_THR_SHIFT_SHIFT 10
#define EQR_INTEG_EARLY_EN (1u << 16)
#define EQR_DISC_SHIFT(t) (EQR_TONE_BASE(t) + 0x0Cu)
#define EQR_CENTRE_I(t) (EQR_TONE_BASE(t) + 0x10u)
#define EQR_CENTRE_Q(t) (EQR_TONE_BASE(t) + 0x14u)
#define EQR_ROT(t) (EQR_TONE_BASE(t) + 0x18u)
#define EQR_B01(t) (EQR_TONE_BASE(t) + 0x1Cu)
#define EQR_E01(t) (EQR_TONE_BASE(t) + 0x20u)
#define EQR_B02(t) (EQR_TONE_BASE(t) + 0x24u)
#define EQR_E02(t) (EQR_TONE_BASE(t) + 0x28u)
#define EQR_B12(t) (EQR_TONE_BASE(t) + 0x2Cu)
#define EQR_E12(t) (EQR_TONE_BASE(t) + 0x30u)
#define EQR_GUARD(t) (EQR_TONE_BASE(t) + 0x34u)
#define EQR_CONF_LO(t) (EQR_TONE_BASE(t) + 0x38u)
#define EQR_CONF_HI(t) (EQR_TONE_BASE(t) + 0x3Cu)
#define EQR_RADIUS2_LO(t) (EQR_TONE_BASE(t) + 0x40u)
#define EQR_RADIUS2_HI(t) (EQR_TONE_BASE(t) + 0x44u)

/* Program memory and tables, two 32-bit halves per 64-bit word */
#define EQR_PROG(i) (0x2000u + 8u * (unsigned)(i))
#define EQR_KERNEL(t, k) (0x8000u + 0x1000u * (unsigned)(t) + 8u * (unsigned)(k))

/* Instruction fields */
#define EQR_OP_HALT 0u
#define EQR_OP_TRIG 1u
#define EQR_OP_MEASURE 2u
#define EQR_OP_WAIT 3u
#define EQR_OP_BRANCH 4u
#define EQR_OP_SEND 5u
#define EQR_OP_SETREF 6u
#define EQR_OP_WAITUNTIL 7u
#define EQR_OP_JUMP 8u
#define EQR_OP_LOOP 9u
#define EQR_OP_SET 10u
#define EQR_OP_IRQ 11u

#define EQR_F_OP(x) ((unsigned long long)(x) << 59)
#define EQR_F_PEER_MODE(x) ((unsigned long long)(x) << 58)
#define EQR_F_BASE(x) ((unsigned long long)(x) << 56)
#define EQR_F_EARLIEST(x) ((unsigned long long)(x) << 46)
#define EQR_F_CHANNEL(x) ((unsigned long long)(x) << 52)
#define EQR_F_WAVEFORM(x) ((unsigned long long)(x) << 44)
#define EQR_F_OFFSET(x) ((unsigned long long)(x) << 42)
#define EQR_F_PEER(x) ((unsigned long long)(x) << 42)
#define EQR_F_REG(x) ((unsigned long long)(x) << 39)
#define EQR_F_CAPTURE(x) ((unsigned long long)(x) << 38)
#define EQR_F_TONES(x) ((unsigned long long)(x) << 30)
#define EQR_F_LENGTH(x) ((unsigned long long)(x) << 20)
#define EQR_F_TIMEOUT_TARGET(x) ((unsigned long long)(x) << 20)
#define EQR_F_T(x) ((unsigned long long)(x) & 0xFFFFFull)
#define EQR_F_TARGET(x) ((unsigned long long)(x) & 0x3FFull)
#define EQR_F_IMM(x) ((unsigned long long)(x) & 0xFFFFull)
#define EQR_F_CODE(x) ((unsigned long long)(x) & 0xFFull)

/* BRANCH fields */
#define EQR_F_VALUE(x) ((unsigned long long)(x) << 48)
#define EQR_F_MASK(x) ((unsigned long long)(x) << 40)
#define EQR_F_PARITY(x) ((unsigned long long)(x) << 39)
#define EQR_F_LEAK(x) ((unsigned long long)(x) << 38)
#define EQR_F_LIMIT(x) ((unsigned long long)(x) << 34)
#define EQR_F_COUNTER(x) ((unsigned long long)(x) << 32)
#define EQR_F_POLICY(x) ((unsigned long long)(x) << 30)
#define EQR_F_REPEAT_TARGET(x) ((unsigned long long)(x) << 20)
#define EQR_F_POLICY_TARGET(x) ((unsigned long long)(x) << 10)
#define EQR_F_TAKEN_TARGET(x) ((unsigned long long)(x))

#define EQR_POLICY_DEFAULT 0u
#define EQR_POLICY_ABORT 1u
#define EQR_POLICY_REPEAT_THEN_DEFAULT 2u
#define EQR_POLICY_REPEAT_THEN_ABORT 3u

/* SEND fields */
#define EQR_F_SEND_IMMEDIATE(x) ((unsigned long long)(x) << 8)
#define EQR_F_SEND_FLAGGED(x) ((unsigned long long)(x) << 6)
#define EQR_F_SEND_STATE(x) ((unsigned long long)(x) << 4)
#define EQR_F_SEND_TONE(x) ((unsigned long long)(x))

/* Record beat 0 fields */
#define EQR_REC_TYPE 0x1u
#define EQR_CAP_TYPE 0x2u
#define EQR_REC_TONE_SHIFT 4
#define EQR_REC_SHOT_SHIFT 8
#define EQR_REC_STATE_SHIFT 24
#define EQR_REC_CONF_SHIFT 26
#define EQR_REC_FLAGS_SHIFT 28
#define EQR_REC_INDEX_SHIFT 39

/* Result flags */
#define EQR_FLAG_OVERRANGE (1u << 0)
#define EQR_FLAG_GAP (1u << 1)
#define EQR_FLAG_TIMEBASE (1u << 2)
#define EQR_FLAG_SATURATED (1u << 3)
#define EQR_FLAG_OUTLIER (1u << 4)
#define EQR_FLAG_GUARD (1u << 5)
#define EQR_FLAG_COLLISION (1u << 6)
#define EQR_FLAG_ABORTED (1u << 7)
#define EQR_FLAG_LOST (1u << 8)
#define EQR_FLAG_LINK_CRC (1u << 9)
#define EQR_FLAG_EARLY (1u << 10)
#define EQR_FLAG_ERRORS 0x3FFu

#endif
