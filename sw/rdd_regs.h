/* Redondo-DCLS APB register map */
#ifndef RDD_REGS_H
#define RDD_REGS_H

#include <stdint.h>

#define RDD_REG(base, offset) (*(volatile uint32_t *)((uintptr_t)(base) + (offset)))

/* Offsets */
#define RDD_REG_ID 0x000u
#define RDD_REG_CTRL 0x004u
#define RDD_REG_IVL_LEN 0x008u
#define RDD_REG_RESERVE 0x00Cu
#define RDD_REG_IDLE_CLOSE 0x010u
#define RDD_REG_ESC_COUNT 0x014u
#define RDD_REG_ESC_WINDOW 0x018u
#define RDD_REG_IRQ_EN 0x01Cu
#define RDD_REG_STATUS 0x020u
#define RDD_REG_FAULT 0x024u
#define RDD_REG_ST_RESULT 0x028u
#define RDD_REG_FIRST_INFO 0x030u
#define RDD_REG_FIRST_ADDR_LO 0x034u
#define RDD_REG_FIRST_ADDR_HI 0x038u
#define RDD_REG_LAST_INFO 0x040u
#define RDD_REG_LAST_ADDR_LO 0x044u
#define RDD_REG_LAST_ADDR_HI 0x048u
#define RDD_REG_CNT_ROLLBACK 0x050u
#define RDD_REG_CNT_MISMATCH 0x054u
#define RDD_REG_CNT_AFTER 0x058u
#define RDD_REG_CNT_LATENT 0x05Cu
#define RDD_REG_CNT_WRERR 0x060u
#define RDD_REG_CNT_VICTIM 0x064u
#define RDD_REG_CNT_CLOSE 0x068u

/*
 * Triple build only. In the dual build these offsets are undefined addresses:
 * every access returns PSLVERR, and a read returns 0.
 */
#define RDD_REG_CNT_RESYNC 0x06Cu
#define RDD_REG_CORES 0x070u
#define RDD_REG_ST_VOTE 0x074u

/*
 * Split mode. The registers exist in both builds, but the triple build has no
 * split mode: there SPLIT_CFG takes only 0 and a MODE write of 1 fails.
 */
#define RDD_REG_SPLIT_CFG 0x078u
#define RDD_REG_SPLIT_PC_LO 0x07Cu
#define RDD_REG_SPLIT_PC_HI 0x080u
#define RDD_REG_MODE 0x084u
#define RDD_REG_CNT_SWITCH 0x088u

/* ID */
#define RDD_ID_VALUE 0x52444C01u

/* CTRL: the self-test bit reads 0, the lock bit stays set until reset */
#define RDD_CTRL_SELFTEST (1u << 0)
#define RDD_CTRL_LOCK (1u << 1)

/* Configuration fields, reset values and accepted ranges */
#define RDD_IVL_LEN_MASK 0x7FFu
#define RDD_IVL_LEN_MIN 32u
#define RDD_IVL_LEN_MAX 1024u
#define RDD_IVL_LEN_RESET 256u

/* RESERVE limit and reset value of the full build (2 and 1 in the reduced build) */
#define RDD_RESERVE_MASK 0xFFu
#define RDD_RESERVE_MAX 80u
#define RDD_RESERVE_RESET 16u

#define RDD_IDLE_CLOSE_MASK 0xFFFFu
#define RDD_IDLE_CLOSE_MIN 1u
#define RDD_IDLE_CLOSE_RESET 64u

#define RDD_ESC_COUNT_MASK 0xFFu
#define RDD_ESC_COUNT_MIN 1u
#define RDD_ESC_COUNT_RESET 4u

#define RDD_ESC_WINDOW_MIN 1u
#define RDD_ESC_WINDOW_RESET 0x00100000u

#define RDD_IRQ_EN_MASK 0x1Fu
#define RDD_IRQ_EN_RESET 0xFu

/* SPLIT_CFG (configuration): split mode may be requested */
#define RDD_SPLIT_CFG_ENABLE (1u << 0)

/* SPLIT_PC_LO and SPLIT_PC_HI (configuration): the checker's start address, bit 0 zero */
#define RDD_SPLIT_PC_LO_MASK 0xFFFFFFFEu

/*
 * MODE: the requested mode, writable after the lock. A write of 1 fails
 * without RDD_SPLIT_CFG_ENABLE or without a recovery target, and CTRL
 * self-test requests fail while it reads 1.
 */
#define RDD_MODE_SPLIT (1u << 0)
#define RDD_MODE_LOCKSTEP 0u

/* STATUS */
#define RDD_STATUS_RUNNING (1u << 0)
#define RDD_STATUS_ROLLBACK (1u << 1)
#define RDD_STATUS_SELFTEST (1u << 2)
#define RDD_STATUS_UNCORR (1u << 3)
#define RDD_STATUS_TARGET (1u << 4)
#define RDD_STATUS_PENDING_SHIFT 5u
#define RDD_STATUS_PENDING_MASK (0x7u << RDD_STATUS_PENDING_SHIFT)
#define RDD_STATUS_FABRIC_IDLE (1u << 8)
#define RDD_STATUS_ST_DONE (1u << 9)
#define RDD_STATUS_ST_PASS (1u << 10)
#define RDD_STATUS_LOCK (1u << 11)
#define RDD_STATUS_SPLIT (1u << 12)
#define RDD_STATUS_SWITCH (1u << 13)

/* FAULT (write 1 to clear) and IRQ_EN share these bits */
#define RDD_FAULT_RECOVERED (1u << 0)
#define RDD_FAULT_UNCORR (1u << 1)
#define RDD_FAULT_LATENT (1u << 2)
#define RDD_FAULT_WRERR (1u << 3)
#define RDD_FAULT_SWITCH (1u << 4)

/* ST_RESULT: one bit per compare group, and the signature path */
#define RDD_ST_RESULT_AR (1u << 0)
#define RDD_ST_RESULT_AW (1u << 1)
#define RDD_ST_RESULT_W (1u << 2)
#define RDD_ST_RESULT_RESP (1u << 3)
#define RDD_ST_RESULT_RET (1u << 4)
#define RDD_ST_RESULT_ACK (1u << 5)
#define RDD_ST_RESULT_INV (1u << 6)
#define RDD_ST_RESULT_CMP_MASK 0x7Fu
#define RDD_ST_RESULT_SIG (1u << 8)
#define RDD_ST_RESULT_ALL (RDD_ST_RESULT_CMP_MASK | RDD_ST_RESULT_SIG)

/*
 * FIRST_INFO and LAST_INFO: core of a vote event in the triple build, and in
 * the dual build RDD_INFO_CORE_CHK for a write error on a checker store in
 * split mode (otherwise 0)
 */
#define RDD_INFO_CORE_SHIFT 24u
#define RDD_INFO_CORE_MASK (0x3u << RDD_INFO_CORE_SHIFT)
#define RDD_INFO_CORE_MAIN 0u
#define RDD_INFO_CORE_CHK 1u
#define RDD_INFO_CORE_THIRD 2u
#define RDD_INFO_CORE_SPLIT 3u

/* CORES, triple build only: the masked core reads 0 while no core is masked */
#define RDD_CORES_COUNT_MASK 0x3u
#define RDD_CORES_MASKED (1u << 8)
#define RDD_CORES_MASK_CORE_SHIFT 9u
#define RDD_CORES_MASK_CORE_MASK (0x3u << RDD_CORES_MASK_CORE_SHIFT)
#define RDD_CORE_MAIN 0u
#define RDD_CORE_CHK 1u
#define RDD_CORE_THIRD 2u

/*
 * ST_VOTE, triple build only: one bit per compare group and one for the
 * accumulator, for the main core's copy (low byte) and the third core's copy
 * (high byte). ST_RESULT keeps the checker's bits.
 */
#define RDD_ST_VOTE_MAIN_SHIFT 0u
#define RDD_ST_VOTE_THIRD_SHIFT 8u
#define RDD_ST_VOTE_CMP_MASK 0x7Fu
#define RDD_ST_VOTE_SIG (1u << 7)
#define RDD_ST_VOTE_MAIN_ALL ((RDD_ST_VOTE_CMP_MASK | RDD_ST_VOTE_SIG) << RDD_ST_VOTE_MAIN_SHIFT)
#define RDD_ST_VOTE_THIRD_ALL ((RDD_ST_VOTE_CMP_MASK | RDD_ST_VOTE_SIG) << RDD_ST_VOTE_THIRD_SHIFT)
#define RDD_ST_VOTE_ALL (RDD_ST_VOTE_MAIN_ALL | RDD_ST_VOTE_THIRD_ALL)

/* FIRST_ADDR_HI and LAST_ADDR_HI hold address bits [39:32] */
#define RDD_ADDR_HI_MASK 0xFFu

#endif /* RDD_REGS_H */
