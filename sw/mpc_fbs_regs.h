#ifndef MPC_FBS_REGS_H
#define MPC_FBS_REGS_H

/* global registers */
#define MPC_FBS_ID 0x000u
#define MPC_FBS_VERSION 0x004u
#define MPC_FBS_CTRL 0x008u
#define MPC_FBS_STATUS 0x00Cu
#define MPC_FBS_START_PC 0x010u
#define MPC_FBS_RECOVER_PC 0x014u
#define MPC_FBS_TIMEOUT 0x018u
#define MPC_FBS_IRQ_STATUS 0x01Cu
#define MPC_FBS_IRQ_ENABLE 0x020u
#define MPC_FBS_ERROR_PC 0x024u
#define MPC_FBS_ERROR_CAUSE 0x028u
#define MPC_FBS_PROG_ADDR 0x030u
#define MPC_FBS_PROG_DATA0 0x034u
#define MPC_FBS_PROG_DATA1 0x038u
#define MPC_FBS_PROG_DATA2 0x03Cu
#define MPC_FBS_CNT_SHOTS 0x040u
#define MPC_FBS_CNT_RECORDS 0x044u
#define MPC_FBS_CNT_LOST 0x048u
#define MPC_FBS_CNT_CANCELLED 0x04Cu
#define MPC_FBS_CNT_UNEXPECTED 0x050u
#define MPC_FBS_CNT_BRANCH_WAIT 0x054u
#define MPC_FBS_CNT_STREAM_STALL 0x058u
#define MPC_FBS_MASK_LO(m) (0x100u + 0x8u * (unsigned)(m))
#define MPC_FBS_MASK_HI(m) (0x104u + 0x8u * (unsigned)(m))
#define MPC_FBS_PATTERN_LO(m) (0x140u + 0x8u * (unsigned)(m))
#define MPC_FBS_PATTERN_HI(m) (0x144u + 0x8u * (unsigned)(m))
#define MPC_FBS_CAL_WEIGHT(q) (0x200u + 0x8u * (unsigned)(q))
#define MPC_FBS_CAL_THRESHOLD(q) (0x204u + 0x8u * (unsigned)(q))

#define MPC_FBS_ID_VALUE 0x4D464253u
#define MPC_FBS_VERSION_VALUE 0x00010000u

/* CTRL */
#define MPC_FBS_CTRL_START (1u << 0)
#define MPC_FBS_CTRL_STOP (1u << 1)
#define MPC_FBS_CTRL_ABANDON (1u << 2)

/* STATUS */
#define MPC_FBS_STATUS_IDLE (1u << 0)
#define MPC_FBS_STATUS_RUNNING (1u << 1)
#define MPC_FBS_STATUS_WAITING (1u << 2)
#define MPC_FBS_STATUS_ERROR (1u << 3)
#define MPC_FBS_STATUS_DONE (1u << 4)
#define MPC_FBS_STATUS_START_PENDING (1u << 5)
#define MPC_FBS_STATUS_PENDING(v) (((v) >> 8) & 0x7Fu)

/* IRQ_STATUS and IRQ_ENABLE */
#define MPC_FBS_IRQ_DONE (1u << 0)
#define MPC_FBS_IRQ_LOST (1u << 1)
#define MPC_FBS_IRQ_UNEXPECTED (1u << 2)
#define MPC_FBS_IRQ_ERROR (1u << 3)

/* ERROR_CAUSE */
#define MPC_FBS_ERR_RESERVED 1u
#define MPC_FBS_ERR_EMPTY_SLOT 2u
#define MPC_FBS_ERR_OPEN_WAIT 3u
#define MPC_FBS_ERR_STACK_OVERFLOW 4u
#define MPC_FBS_ERR_STACK_UNDERFLOW 5u
#define MPC_FBS_ERR_PC_OVERRUN 6u

/* program word: payload in bits 63:0, LAST in bit 64 (PROG_DATA2 bit 0) */
#define MPC_FBS_KIND_PULSE 0u
#define MPC_FBS_KIND_LAYER 1u
#define MPC_FBS_KIND_SHOT 2u
#define MPC_FBS_KIND_CONTROL 3u
#define MPC_FBS_OP_MEASURE 1u
#define MPC_FBS_OP_BRANCH 2u
#define MPC_FBS_OP_JUMP 3u
#define MPC_FBS_OP_CALL 4u
#define MPC_FBS_OP_RET 5u
#define MPC_FBS_OP_SETCNT 6u
#define MPC_FBS_OP_LOOP 7u
#define MPC_FBS_OP_WAIT 8u
#define MPC_FBS_OP_HALT 9u
#define MPC_FBS_MODE_BIT 0u
#define MPC_FBS_MODE_PARITY 1u
#define MPC_FBS_MODE_MATCH 2u

#define MPC_FBS_CONTROL(op) ((3ull << 62) | ((unsigned long long)(op) << 58))
#define MPC_FBS_MEASURE(q, s) \
  (MPC_FBS_CONTROL(MPC_FBS_OP_MEASURE) | ((unsigned long long)(s) << 40) | \
   ((unsigned long long)(q) << 32))
#define MPC_FBS_BRANCH_BIT(s, v, target) \
  (MPC_FBS_CONTROL(MPC_FBS_OP_BRANCH) | ((unsigned long long)(v) << 55) | \
   ((unsigned long long)(s) << 40) | (unsigned long long)(target))
#define MPC_FBS_BRANCH_PARITY(m, v, target) \
  (MPC_FBS_CONTROL(MPC_FBS_OP_BRANCH) | (1ull << 56) | ((unsigned long long)(v) << 55) | \
   ((unsigned long long)(m) << 48) | (unsigned long long)(target))
#define MPC_FBS_BRANCH_MATCH(m, target) \
  (MPC_FBS_CONTROL(MPC_FBS_OP_BRANCH) | (2ull << 56) | ((unsigned long long)(m) << 48) | \
   (unsigned long long)(target))
#define MPC_FBS_JUMP(target) (MPC_FBS_CONTROL(MPC_FBS_OP_JUMP) | (unsigned long long)(target))
#define MPC_FBS_CALL(target) (MPC_FBS_CONTROL(MPC_FBS_OP_CALL) | (unsigned long long)(target))
#define MPC_FBS_RET MPC_FBS_CONTROL(MPC_FBS_OP_RET)
#define MPC_FBS_SETCNT(c, n) \
  (MPC_FBS_CONTROL(MPC_FBS_OP_SETCNT) | ((unsigned long long)(c) << 52) | (unsigned long long)(n))
#define MPC_FBS_LOOP(c, target) \
  (MPC_FBS_CONTROL(MPC_FBS_OP_LOOP) | ((unsigned long long)(c) << 52) | \
   (unsigned long long)(target))
#define MPC_FBS_WAIT MPC_FBS_CONTROL(MPC_FBS_OP_WAIT)
#define MPC_FBS_HALT MPC_FBS_CONTROL(MPC_FBS_OP_HALT)

/* result record */
#define MPC_FBS_REC_LOST(r) (((r) >> 63) & 1u)
#define MPC_FBS_REC_CANCELLED(r) (((r) >> 62) & 1u)
#define MPC_FBS_REC_STATE(r) (((r) >> 61) & 1u)
#define MPC_FBS_REC_QUBIT(r) (((r) >> 56) & 0x1Fu)
#define MPC_FBS_REC_SLOT(r) (((r) >> 50) & 0x3Fu)
#define MPC_FBS_REC_SHOT(r) (((r) >> 32) & 0xFFFFu)
#define MPC_FBS_REC_I(r) ((short)(((r) >> 16) & 0xFFFFu))
#define MPC_FBS_REC_Q(r) ((short)((r)&0xFFFFu))

#endif
