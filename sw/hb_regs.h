/* Hillsboro-MBIST register map for software on the APB side */
#ifndef HB_REGS_H
#define HB_REGS_H

#include <stdint.h>

/* Offsets from the block's APB base */
#define HB_ID 0x000u
#define HB_BUILD 0x004u
#define HB_CMD 0x008u
#define HB_RUN_CFG 0x00Cu
#define HB_GROUP_EN 0x010u
#define HB_MEM_EN 0x014u
#define HB_BUDGET 0x018u
#define HB_WDOG 0x01Cu
#define HB_STATUS 0x020u
#define HB_ERR 0x024u
#define HB_MEM_DONE 0x028u
#define HB_MEM_FAIL 0x02Cu
#define HB_MEM_SKIP 0x030u
#define HB_MEM_UNREP 0x034u
#define HB_MEM_REPAIRED 0x038u
#define HB_IRQ_EN 0x03Cu
#define HB_ERR_INFO 0x040u
#define HB_SCRATCH 0x044u
#define HB_MEM_PORTS 0x048u
#define HB_LOG_STATUS 0x050u
#define HB_LOG_FREE 0x054u
#define HB_FUSE_STATUS 0x060u
#define HB_SAFE_CTRL 0x070u
#define HB_SAFE_PERIOD 0x074u
#define HB_SAFE_MASK 0x078u
#define HB_SAFE_GNT_TO 0x07Cu
#define HB_SAFE_STATUS 0x080u
#define HB_SAFE_FAILED 0x084u
#define HB_SAFE_SKIPPED 0x088u
#define HB_MEM_STAT(i) (0x100u + 4u * (uint32_t)(i))
#define HB_REPAIR(i, s) (0x200u + 16u * (uint32_t)(i) + 4u * (uint32_t)(s))
#define HB_PROG_LO(e) (0x400u + 8u * (uint32_t)(e))
#define HB_PROG_HI(e) (0x404u + 8u * (uint32_t)(e))
#define HB_PARAM(k) (0x600u + 4u * (uint32_t)(k))
#define HB_LOG(e, w) (0x800u + 32u * (uint32_t)(e) + 4u * (uint32_t)(w))
#define HB_SPARE(i, s) (0xC00u + 16u * (uint32_t)(i) + 4u * (uint32_t)(s))

/* CMD */
#define HB_CMD_START (1u << 0)
#define HB_CMD_ABORT (1u << 1)
#define HB_CMD_FUSE_APPEND (1u << 4)
#define HB_CMD_REPAIR_APPLY (1u << 5)

/* RUN_CFG */
#define HB_RUN_ALG(a) ((uint32_t)(a) & 0x1Fu)
#define HB_RUN_USTART(e) (((uint32_t)(e) & 0x3Fu) << 8)
#define HB_RUN_LOG_EN (1u << 16)
#define HB_RUN_BIRA_EN (1u << 17)
#define HB_RUN_REPAIR_EN (1u << 18)

/* RUN_CFG.ALG values */
#define HB_ALG_MATS 0u
#define HB_ALG_MATS_PLUS 1u
#define HB_ALG_MATS_PLUS_PLUS 2u
#define HB_ALG_MARCH_X 3u
#define HB_ALG_MARCH_C_MINUS 4u
#define HB_ALG_MARCH_C 5u
#define HB_ALG_MARCH_A 6u
#define HB_ALG_MARCH_B 7u
#define HB_ALG_PROCEDURE_1 8u
#define HB_ALG_PROCEDURE_2 9u
#define HB_ALG_DISTURB 10u
#define HB_ALG_TRANSPARENT_MARCH_C_MINUS 11u
#define HB_ALG_TWO_PORT_MARCH 12u
#define HB_ALG_USER 31u

/* STATUS */
#define HB_STATUS_BUSY (1u << 0)
#define HB_STATUS_DONE (1u << 1)
#define HB_STATUS_PASS (1u << 2)
#define HB_STATUS_ABORTED (1u << 3)
#define HB_STATUS_READY (1u << 4)
#define HB_STATUS_READY_PASS (1u << 5)
#define HB_STATUS_POR_RAN (1u << 6)
#define HB_STATUS_LOG_WAIT (1u << 7)
#define HB_STATUS_OWNER(s) (((s) >> 8) & 0x3u)
#define HB_STATUS_ELEM(s) (((s) >> 16) & 0x3Fu)
#define HB_STATUS_GROUP(s) (((s) >> 24) & 0x3u)

/* ERR, write one to clear */
#define HB_ERR_PROG (1u << 0)
#define HB_ERR_WDOG (1u << 1)
#define HB_ERR_BUDGET (1u << 2)
#define HB_ERR_GNT (1u << 3)
#define HB_ERR_PORT (1u << 4)
#define HB_ERR_RELEASE (1u << 5)
#define HB_ERR_FUSE (1u << 6)
#define HB_ERR_REPAIR (1u << 7)
#define HB_ERR_UNREP (1u << 8)
#define HB_ERR_SAFE (1u << 9)
#define HB_ERR_LOG (1u << 10)

/* MEM_STAT */
#define HB_MEM_STAT_COUNT(s) ((s) & 0xFFFFu)
#define HB_MEM_STAT_FAIL (1u << 16)
#define HB_MEM_STAT_DONE (1u << 17)
#define HB_MEM_STAT_SKIP (1u << 18)
#define HB_MEM_STAT_UNREP (1u << 19)
#define HB_MEM_STAT_REPAIRED (1u << 20)

/* IRQ_EN */
#define HB_IRQ_DONE (1u << 0)
#define HB_IRQ_LOG (1u << 1)
#define HB_IRQ_SAFE (1u << 2)

/* SAFE_CTRL, SAFE_STATUS */
#define HB_SAFE_CTRL_EN (1u << 0)
#define HB_SAFE_CTRL_SELFCHECK_EN (1u << 1)
#define HB_SAFE_CTRL_BIT(b) (((uint32_t)(b) & 0x7Fu) << 8)
#define HB_SAFE_STATUS_LAST(s) ((s) & 0x1Fu)
#define HB_SAFE_STATUS_CODE(s) (((s) >> 8) & 0xFu)
#define HB_SAFE_STATUS_ACTIVE (1u << 16)
#define HB_SAFE_STATUS_AMEM(s) (((s) >> 24) & 0x1Fu)
#define HB_ALARM_SIGNATURE 1u
#define HB_ALARM_CMP_CHECK 2u
#define HB_ALARM_SIG_CHECK 3u

/* LOG_STATUS, LOG_FREE and the words of a LOG slot */
#define HB_LOG_STATUS_COUNT(s) ((s) & 0x3Fu)
#define HB_LOG_STATUS_NEXT(s) (((s) >> 8) & 0xFFu)
#define HB_LOG_W0_SEQ(w) ((w) & 0xFFu)
#define HB_LOG_W0_MEM(w) (((w) >> 8) & 0x1Fu)
#define HB_LOG_W0_ELEM(w) (((w) >> 16) & 0x3Fu)
#define HB_LOG_W0_OP(w) (((w) >> 24) & 0x7u)
#define HB_LOG_W0_VALID (1u << 31)
#define HB_LOG_W1_ADDR(w) ((w) & 0x1FFFu)
#define HB_LOG_W1_ITER(w) (((w) >> 16) & 0xFFFFu)

/* REPAIR[i][s] */
#define HB_REPAIR_TARGET(r) ((r) & 0x1FFFu)
#define HB_REPAIR_VALID (1u << 16)
#define HB_REPAIR_FUSED (1u << 17)

/* SPARE[i][s], positions are bit indices for a spare row and row indices for a spare column */
#define HB_SPARE_POS0(r) ((r) & 0x1FFFu)
#define HB_SPARE_TESTED (1u << 13)
#define HB_SPARE_POS1(r) (((r) >> 16) & 0x1FFFu)
#define HB_SPARE_COUNT(r) (((r) >> 29) & 0x3u)
#define HB_SPARE_MORE (1u << 31)

/* FUSE_STATUS */
#define HB_FUSE_STATUS_BUSY (1u << 0)
#define HB_FUSE_STATUS_LOADED (1u << 1)
#define HB_FUSE_STATUS_USED(s) (((s) >> 8) & 0xFFu)
#define HB_FUSE_STATUS_BAD(s) (((s) >> 16) & 0xFFu)

/* ERR_INFO */
#define HB_ERR_INFO_PORT_MEM(i) ((i) & 0x1Fu)
#define HB_ERR_INFO_REPAIR_MEM(i) (((i) >> 8) & 0x1Fu)

/* Element fields */
#define HB_OP_W 0u
#define HB_OP_R 1u
#define HB_OP_RWC 2u
#define HB_OP_PAIR 3u
/* For a pair, inv gives the form: 0 reads here and writes the partner, 1 the reverse */
#define HB_OP(kind, inv) ((((uint64_t)(kind) & 3u) << 1) | ((uint64_t)(inv) & 1u))
#define HB_EL_OP(k, op) ((uint64_t)(op) << (3u * (k)))
#define HB_EL_NOPS(n) ((uint64_t)((n) - 1u) << 24)
#define HB_EL_DOWN (1ull << 27)
#define HB_EL_COLUMN_FAST (1ull << 28)
#define HB_EL_AMODE(m) ((uint64_t)(m) << 29)
#define HB_EL_END (1ull << 31)
#define HB_EL_BG(b) ((uint64_t)(b) << 32)
#define HB_EL_ISEL_INNER (1ull << 36)
#define HB_EL_LOOP (1ull << 37)
#define HB_EL_LOOP_INNER (1ull << 38)
#define HB_EL_LSTART(e) ((uint64_t)(e) << 39)
#define HB_EL_LCOUNT(k) ((uint64_t)(k) << 45)
#define HB_EL_PAUSE(k) ((uint64_t)(k) << 49)
#define HB_EL_HAMMER(k) ((uint64_t)(k) << 53)
#define HB_EL_PROW(r) ((uint64_t)(r) << 57)
#define HB_EL_PCOL (1ull << 59)
#define HB_EL_PPOL (1ull << 60)
#define HB_EL_SPOL (1ull << 61)
#define HB_EL_PARITY (1ull << 63)

#define HB_AMODE_ALL 0u
#define HB_AMODE_WORDLINE 1u
#define HB_AMODE_NEIGHBORS 2u
#define HB_LCOUNT_ROWS 14u
#define HB_LCOUNT_WORD_BACKGROUNDS 15u

#define HB_BG_SOLID 0u
#define HB_BG_CHECKERBOARD 1u
#define HB_BG_ROW_STRIPE 2u
#define HB_BG_COLUMN_STRIPE 3u
#define HB_BG_WORD 4u

/* Sets the parity bit so that the element has even parity */
static inline uint64_t hb_element_seal(uint64_t element) {
  uint64_t folded = element & ~HB_EL_PARITY;
  folded ^= folded >> 32;
  folded ^= folded >> 16;
  folded ^= folded >> 8;
  folded ^= folded >> 4;
  folded ^= folded >> 2;
  folded ^= folded >> 1;
  return (element & ~HB_EL_PARITY) | ((folded & 1u) ? HB_EL_PARITY : 0u);
}

#endif
