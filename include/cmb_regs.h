#ifndef CMB_REGS_H
#define CMB_REGS_H

#include <stdint.h>

/* REGISTER WORD ADDRESSES */
#define CMB_REG_ID                0x000u
#define CMB_REG_BUILD             0x001u
#define CMB_REG_CTRL              0x002u
#define CMB_REG_MODE              0x003u
#define CMB_REG_STATUS            0x004u
#define CMB_REG_INST_SEL          0x005u
#define CMB_REG_TOGGLE_BUDGET     0x006u
#define CMB_REG_STEP_BUDGET       0x007u
#define CMB_REG_RUN_CYCLES        0x008u
#define CMB_REG_INST_FAIL         0x009u
#define CMB_REG_UCODE_ADDR        0x00Au
#define CMB_REG_UCODE_LO          0x00Bu
#define CMB_REG_UCODE_HI          0x00Cu
#define CMB_REG_IRQ_EN            0x00Du
#define CMB_REG_IRQ_STATUS        0x00Eu
#define CMB_REG_GROUP             0x00Fu
#define CMB_REG_PC                0x010u
#define CMB_REG_STEPS             0x011u
#define CMB_REG_OVERWEIGHT        0x012u
#define CMB_REG_BYTE_MASK         0x013u
#define CMB_REG_START_ERR         0x014u
#define CMB_REG_FAIL_COUNT_BASE   0x020u
#define CMB_REG_FAIL_COUNT(i)     (CMB_REG_FAIL_COUNT_BASE + (uint32_t)(i))

/* Transparent run words, transparent option: 16 words per instance */
#define CMB_REG_TRANS_BASE        0x200u
#define CMB_TRANS_WORDS           16u
#define CMB_TSIG_LANES            5u
#define CMB_REG_SIG_PRED(i, k)    (CMB_REG_TRANS_BASE + CMB_TRANS_WORDS * (uint32_t)(i) + (uint32_t)(k))
#define CMB_REG_SIG_TEST(i, k)    (CMB_REG_TRANS_BASE + CMB_TRANS_WORDS * (uint32_t)(i) + 8u + (uint32_t)(k))
#define CMB_REG_TSTATE(i)         (CMB_REG_TRANS_BASE + CMB_TRANS_WORDS * (uint32_t)(i) + 15u)
#define CMB_TSTATE_CONTENT_LOST   (1u << 0)
#define CMB_TSIG_SEED             0xFFFFFFFFu
#define CMB_TSIG_POLY             0x04C11DB7u

/* Fail log, diagnostics option */
#define CMB_REG_LOG_BASE          0x040u
#define CMB_REG_LOG_COUNT         0x040u
#define CMB_REG_LOG_OVERFLOW      0x041u
#define CMB_REG_LOG_TOTAL         0x042u
#define CMB_REG_LOG_RECORDS       0x100u
#define CMB_LOG_RECORDS           16u
#define CMB_LOG_REC_WORDS         8u
#define CMB_REG_LOG_REC(r, w)     (CMB_REG_LOG_RECORDS + CMB_LOG_REC_WORDS * (uint32_t)(r) + (uint32_t)(w))

/* Redundancy analysis and repair chain, repair option */
#define CMB_REG_RA_BASE           0x060u
#define CMB_REG_RA_STATUS         0x060u
#define CMB_REG_RA_VERDICT_LO     0x061u
#define CMB_REG_RA_VERDICT_HI     0x062u
#define CMB_REG_RETEST_VERDICT_LO 0x063u
#define CMB_REG_RETEST_VERDICT_HI 0x064u
#define CMB_REG_CHAIN_CTRL        0x070u
#define CMB_REG_CHAIN_STATUS      0x071u
#define CMB_REG_CHAIN_INST        0x072u
#define CMB_REG_CHAIN_WORD0       0x074u
#define CMB_REG_CHAIN_WORD1       0x075u
#define CMB_REG_CHAIN_WORD2       0x076u

/* Fuse controller, repair option */
#define CMB_REG_FUSE_BASE         0x0C0u
#define CMB_REG_FUSE_CMD          0x0C0u
#define CMB_REG_FUSE_STATUS       0x0C1u
#define CMB_REG_FUSE_RETRY        0x0C2u
#define CMB_REG_FUSE_SENSE        0x0C3u
#define CMB_REG_FUSE_PULSE        0x0C4u
#define CMB_REG_FUSE_ADDR         0x0C5u
#define CMB_REG_FUSE_RDATA        0x0C6u
#define CMB_REG_FUSE_RCHECK       0x0C7u
#define CMB_REG_FUSE_IMAGE        0x0C8u

/* ROM test, ROM option */
#define CMB_REG_ROM_BASE          0x0E0u
#define CMB_REG_ROM_STATUS        0x0E0u
#define CMB_REG_MISR_POLY         0x0E1u
#define CMB_REG_ROM_SEL           0x0E2u
#define CMB_REG_ROM_SIG_BASE      0x0E8u
#define CMB_REG_ROM_EXP_BASE      0x0ECu
#define CMB_REG_ROM_SIG(r)        (CMB_REG_ROM_SIG_BASE + (uint32_t)(r))
#define CMB_REG_ROM_EXP(r)        (CMB_REG_ROM_EXP_BASE + (uint32_t)(r))

/* APB BYTE ADDRESSES */
#define CMB_BYTE_ADDR(word)       ((uint32_t)(word) << 2)

#define CMB_ID_BYTE               0x000u
#define CMB_BUILD_BYTE            0x004u
#define CMB_CTRL_BYTE             0x008u
#define CMB_MODE_BYTE             0x00Cu
#define CMB_STATUS_BYTE           0x010u
#define CMB_INST_SEL_BYTE         0x014u
#define CMB_TOGGLE_BUDGET_BYTE    0x018u
#define CMB_STEP_BUDGET_BYTE      0x01Cu
#define CMB_RUN_CYCLES_BYTE       0x020u
#define CMB_INST_FAIL_BYTE        0x024u
#define CMB_UCODE_ADDR_BYTE       0x028u
#define CMB_UCODE_LO_BYTE         0x02Cu
#define CMB_UCODE_HI_BYTE         0x030u
#define CMB_IRQ_EN_BYTE           0x034u
#define CMB_IRQ_STATUS_BYTE       0x038u
#define CMB_GROUP_BYTE            0x03Cu
#define CMB_PC_BYTE               0x040u
#define CMB_STEPS_BYTE            0x044u
#define CMB_OVERWEIGHT_BYTE       0x048u
#define CMB_BYTE_MASK_BYTE        0x04Cu
#define CMB_START_ERR_BYTE        0x050u
#define CMB_FAIL_COUNT_BYTE(i)    CMB_BYTE_ADDR(CMB_REG_FAIL_COUNT(i))
#define CMB_LOG_COUNT_BYTE        0x100u
#define CMB_LOG_OVERFLOW_BYTE     0x104u
#define CMB_LOG_TOTAL_BYTE        0x108u
#define CMB_LOG_REC_BYTE(r, w)    CMB_BYTE_ADDR(CMB_REG_LOG_REC(r, w))
#define CMB_RA_STATUS_BYTE        0x180u
#define CMB_RA_VERDICT_LO_BYTE    0x184u
#define CMB_RA_VERDICT_HI_BYTE    0x188u
#define CMB_RETEST_VERDICT_LO_BYTE 0x18Cu
#define CMB_RETEST_VERDICT_HI_BYTE 0x190u
#define CMB_CHAIN_CTRL_BYTE       0x1C0u
#define CMB_CHAIN_STATUS_BYTE     0x1C4u
#define CMB_CHAIN_INST_BYTE       0x1C8u
#define CMB_CHAIN_WORD0_BYTE      0x1D0u
#define CMB_CHAIN_WORD1_BYTE      0x1D4u
#define CMB_CHAIN_WORD2_BYTE      0x1D8u
#define CMB_FUSE_CMD_BYTE         0x300u
#define CMB_FUSE_STATUS_BYTE      0x304u
#define CMB_FUSE_RETRY_BYTE       0x308u
#define CMB_FUSE_SENSE_BYTE       0x30Cu
#define CMB_FUSE_PULSE_BYTE       0x310u
#define CMB_FUSE_ADDR_BYTE        0x314u
#define CMB_FUSE_RDATA_BYTE       0x318u
#define CMB_FUSE_RCHECK_BYTE      0x31Cu
#define CMB_FUSE_IMAGE_BYTE       0x320u
#define CMB_ROM_STATUS_BYTE       0x380u
#define CMB_MISR_POLY_BYTE        0x384u
#define CMB_ROM_SEL_BYTE          0x388u
#define CMB_ROM_SIG_BYTE(r)       CMB_BYTE_ADDR(CMB_REG_ROM_SIG(r))
#define CMB_ROM_EXP_BYTE(r)       CMB_BYTE_ADDR(CMB_REG_ROM_EXP(r))

/* RESET AND CONSTANT VALUES */
#define CMB_ID_VALUE              0x434D4210u
#define CMB_TOGGLE_BUDGET_RESET   0x0000FFFFu
#define CMB_STEP_BUDGET_RESET     0x00100000u
#define CMB_BYTE_MASK_RESET       0x0003FFFFu
#define CMB_FUSE_RETRY_RESET      0x00000303u
#define CMB_FUSE_SENSE_RESET      8u
#define CMB_FUSE_PULSE_RESET      450u
#define CMB_MISR_POLY_RESET       0x04C11DB7u
#define CMB_MISR_SEED             0xFFFFFFFFu
#define CMB_LFSR_SEED             0xACE12468u
#define CMB_LFSR_TAPS             0x00400007u

/* BUILD */
#define CMB_BUILD_NUM_INST_MASK   0x0000003Fu
#define CMB_BUILD_NUM_ROM_SHIFT   8u
#define CMB_BUILD_NUM_ROM_MASK    (0x7u << CMB_BUILD_NUM_ROM_SHIFT)
#define CMB_BUILD_HAS_REPAIR      (1u << 16)
#define CMB_BUILD_HAS_DIAG        (1u << 17)
#define CMB_BUILD_HAS_ROM         (1u << 18)
#define CMB_BUILD_HAS_APB         (1u << 19)
#define CMB_BUILD_HAS_TRANSPARENT (1u << 20)

/* CTRL, write one bit at a time */
#define CMB_CTRL_START            (1u << 0)
#define CMB_CTRL_ABORT            (1u << 1)
#define CMB_CTRL_RESUME           (1u << 2)

/* MODE */
#define CMB_MODE_SRC_SHIFT        0u
#define CMB_MODE_SRC_MASK         (0x3u << CMB_MODE_SRC_SHIFT)
#define CMB_MODE_ALG_SHIFT        2u
#define CMB_MODE_ALG_MASK         (0x7u << CMB_MODE_ALG_SHIFT)
#define CMB_MODE_STOP_EN          (1u << 11)
#define CMB_MODE_STOP_N_SHIFT     12u
#define CMB_MODE_STOP_N_MASK      (0xFu << CMB_MODE_STOP_N_SHIFT)
#define CMB_MODE_RETEST           (1u << 16)
#define CMB_MODE_TRANSPARENT      (1u << 17)
#define CMB_MODE(src, alg)        ((((uint32_t)(src) << CMB_MODE_SRC_SHIFT) & CMB_MODE_SRC_MASK) | \
                                   (((uint32_t)(alg) << CMB_MODE_ALG_SHIFT) & CMB_MODE_ALG_MASK))
#define CMB_MODE_STOP_AFTER(n)    (CMB_MODE_STOP_EN | ((((uint32_t)(n) - 1u) << CMB_MODE_STOP_N_SHIFT) & CMB_MODE_STOP_N_MASK))

#define CMB_SRC_BUILTIN_SET       0u
#define CMB_SRC_BUILTIN_ONE       1u
#define CMB_SRC_UCODE             2u
#define CMB_SRC_ROM_TEST          3u

#define CMB_ALG_MARCH_CM          0u
#define CMB_ALG_MARCH_RAW         1u
#define CMB_ALG_CHECKER           2u
#define CMB_ALG_ADDR_DEC          3u
#define CMB_ALG_TRANS_MARCH_CM    4u

/* STATUS */
#define CMB_STATUS_CORE_READY     (1u << 0)
#define CMB_STATUS_BUSY           (1u << 1)
#define CMB_STATUS_DONE           (1u << 2)
#define CMB_STATUS_FAIL           (1u << 3)
#define CMB_STATUS_ERROR          (1u << 4)
#define CMB_STATUS_ABORTED        (1u << 5)
#define CMB_STATUS_STOPPED        (1u << 6)
#define CMB_STATUS_ERR_CODE_SHIFT 8u
#define CMB_STATUS_ERR_CODE_MASK  (0xFu << CMB_STATUS_ERR_CODE_SHIFT)
#define CMB_STATUS_ERR_CODE(s)    (((uint32_t)(s) & CMB_STATUS_ERR_CODE_MASK) >> CMB_STATUS_ERR_CODE_SHIFT)
#define CMB_STATUS_OVERWEIGHT     (1u << 16)
#define CMB_STATUS_RA_VALID       (1u << 17)
#define CMB_STATUS_FUSE_BUSY      (1u << 18)
#define CMB_STATUS_REPAIR_VALID   (1u << 19)

/* ERROR CODES */
#define CMB_ERR_NONE              0u
#define CMB_ERR_ILLEGAL_OPCODE    1u
#define CMB_ERR_STACK_OVERFLOW    2u
#define CMB_ERR_STACK_UNDERFLOW   3u
#define CMB_ERR_PC_RANGE          4u
#define CMB_ERR_STEP_BUDGET       5u
#define CMB_ERR_NO_INSTANCE       6u
#define CMB_ERR_T_FIRST_OP        7u  /* transparent: element does not begin with a read */
#define CMB_ERR_T_READ_POL        8u  /* transparent: read polarity differs from the state */
#define CMB_ERR_T_STATE           9u  /* transparent: state not 0 at a loop boundary or END */
#define CMB_ERR_T_STOP            0xAu /* START_ERR: transparent with stop mode */
#define CMB_ERR_T_RETEST          0xBu /* START_ERR: transparent with repair and retest */
#define CMB_ERR_T_ROM             0xCu /* START_ERR: transparent with a ROM run */

/* IRQ_EN and IRQ_STATUS */
#define CMB_IRQ_DONE              (1u << 0)
#define CMB_IRQ_ERROR             (1u << 1)
#define CMB_IRQ_STOPPED           (1u << 2)
#define CMB_IRQ_FUSE              (1u << 3)

/* PC */
#define CMB_PC_PC_MASK            0x0000003Fu
#define CMB_PC_DEPTH_SHIFT        8u
#define CMB_PC_DEPTH_MASK         (0x7u << CMB_PC_DEPTH_SHIFT)

/* MICROCODE */
#define CMB_UCODE_DEPTH           64u
#define CMB_UCODE_HI_MASK         0x0000FFFFu
#define CMB_UCODE_LO(instr)       ((uint32_t)((uint64_t)(instr) & 0xFFFFFFFFu))
#define CMB_UCODE_HI(instr)       ((uint32_t)(((uint64_t)(instr) >> 32) & CMB_UCODE_HI_MASK))

#define CMB_OPC_END               0x0u
#define CMB_OPC_ELEMENT           0x1u
#define CMB_OPC_BG_BEGIN          0x2u
#define CMB_OPC_BG_END            0x3u
#define CMB_OPC_REP_BEGIN         0x4u
#define CMB_OPC_REP_END           0x5u
#define CMB_OPC_PAUSE             0x6u
#define CMB_OPC_SHIFT             44u

#define CMB_KIND_WRITE            0u
#define CMB_KIND_READ             1u
#define CMB_KIND_READ_NCMP        2u
#define CMB_KIND_IDLE             3u

#define CMB_DIR_UP                0u
#define CMB_DIR_DOWN              1u
#define CMB_ORDER_COL_FAST        0u
#define CMB_ORDER_ROW_FAST        1u
#define CMB_AM_LINEAR             0u
#define CMB_AM_COMPLEMENT         1u
#define CMB_AM_POW2               2u

#define CMB_PAT_SOLID             0u
#define CMB_PAT_CHECKER           1u
#define CMB_PAT_ROW_STRIPE        2u
#define CMB_PAT_COL_STRIPE        3u
#define CMB_PAT_WALK_ONES         4u
#define CMB_PAT_WALK_ZEROS        5u
#define CMB_PAT_ADDR_UNIQUE       6u
#define CMB_PAT_LFSR              7u
#define CMB_PAT_BIT(p)            (1u << (p))

/* One operation, three bits, and its place in an element */
#define CMB_OP(kind, pol)         ((((uint32_t)(kind) & 0x3u) << 1) | ((uint32_t)(pol) & 0x1u))
#define CMB_W0                    CMB_OP(CMB_KIND_WRITE, 0u)
#define CMB_W1                    CMB_OP(CMB_KIND_WRITE, 1u)
#define CMB_R0                    CMB_OP(CMB_KIND_READ, 0u)
#define CMB_R1                    CMB_OP(CMB_KIND_READ, 1u)
#define CMB_N0                    CMB_OP(CMB_KIND_READ_NCMP, 0u)
#define CMB_N1                    CMB_OP(CMB_KIND_READ_NCMP, 1u)
#define CMB_NOP                   CMB_OP(CMB_KIND_IDLE, 0u)
#define CMB_OPS_AT(j, op)         ((uint64_t)((uint32_t)(op) & 0x7u) << (3u * (uint32_t)(j)))
#define CMB_OPS1(a)               CMB_OPS_AT(0, a)
#define CMB_OPS2(a, b)            (CMB_OPS1(a) | CMB_OPS_AT(1, b))
#define CMB_OPS3(a, b, c)         (CMB_OPS2(a, b) | CMB_OPS_AT(2, c))
#define CMB_OPS4(a, b, c, d)      (CMB_OPS3(a, b, c) | CMB_OPS_AT(3, d))
#define CMB_OPS5(a, b, c, d, e)   (CMB_OPS4(a, b, c, d) | CMB_OPS_AT(4, e))
#define CMB_OPS6(a, b, c, d, e, f) (CMB_OPS5(a, b, c, d, e) | CMB_OPS_AT(5, f))
#define CMB_OPS7(a, b, c, d, e, f, g) (CMB_OPS6(a, b, c, d, e, f) | CMB_OPS_AT(6, g))
#define CMB_OPS8(a, b, c, d, e, f, g, h) (CMB_OPS7(a, b, c, d, e, f, g) | CMB_OPS_AT(7, h))

/* Instruction words, 48 bits in a uint64_t */
#define CMB_ELEM(dir, order, mode, pow_bit, nops, hammer, ops)          \
  (((uint64_t)CMB_OPC_ELEMENT << CMB_OPC_SHIFT) |                       \
   ((uint64_t)((uint32_t)(dir) & 0x1u) << 43) |                         \
   ((uint64_t)((uint32_t)(order) & 0x1u) << 42) |                       \
   ((uint64_t)((uint32_t)(mode) & 0x3u) << 40) |                        \
   ((uint64_t)((uint32_t)(pow_bit) & 0xFu) << 36) |                     \
   ((uint64_t)(((uint32_t)(nops) - 1u) & 0x7u) << 33) |                 \
   ((uint64_t)((uint32_t)(hammer) & 0xFFu) << 25) |                     \
   ((uint64_t)(ops) & 0xFFFFFFu))
#define CMB_ELEM_UP(nops, ops)    CMB_ELEM(CMB_DIR_UP, CMB_ORDER_COL_FAST, CMB_AM_LINEAR, 0u, nops, 0u, ops)
#define CMB_ELEM_DOWN(nops, ops)  CMB_ELEM(CMB_DIR_DOWN, CMB_ORDER_COL_FAST, CMB_AM_LINEAR, 0u, nops, 0u, ops)
#define CMB_BG_BEGIN(pat_mask, walk_last)                               \
  (((uint64_t)CMB_OPC_BG_BEGIN << CMB_OPC_SHIFT) |                      \
   ((uint64_t)((uint32_t)(pat_mask) & 0xFFu) << 36) |                   \
   ((uint64_t)((uint32_t)(walk_last) & 0xFFu) << 28))
#define CMB_BG_END()              ((uint64_t)CMB_OPC_BG_END << CMB_OPC_SHIFT)
#define CMB_REP_BEGIN(count)                                            \
  (((uint64_t)CMB_OPC_REP_BEGIN << CMB_OPC_SHIFT) |                     \
   ((uint64_t)((uint32_t)(count) & 0xFFFFu) << 28))
#define CMB_REP_END()             ((uint64_t)CMB_OPC_REP_END << CMB_OPC_SHIFT)
#define CMB_PAUSE(cycles)                                               \
  (((uint64_t)CMB_OPC_PAUSE << CMB_OPC_SHIFT) | ((uint64_t)(cycles) & 0xFFFFFFFFu))
#define CMB_END()                 ((uint64_t)CMB_OPC_END << CMB_OPC_SHIFT)

/* Built-in program entry points in the algorithm ROM */
#define CMB_ROM_ENTRY_MARCH_CM    0u
#define CMB_ROM_ENTRY_MARCH_RAW   7u
#define CMB_ROM_ENTRY_CHECKER     14u
#define CMB_ROM_ENTRY_ADDR_DEC    21u
#define CMB_ROM_LENGTH            55u

/* FAIL LOG RECORD WORDS */
#define CMB_REC_ADDR              0u
#define CMB_REC_TAG               1u
#define CMB_REC_LFSR              2u
#define CMB_REC_BITS0             3u
#define CMB_REC_COL_MASK          0x0000000Fu
#define CMB_REC_ROW_SHIFT         4u
#define CMB_REC_ROW_MASK          (0xFFFFu << CMB_REC_ROW_SHIFT)
#define CMB_REC_BANK_SHIFT        20u
#define CMB_REC_BANK_MASK         (0x3u << CMB_REC_BANK_SHIFT)
#define CMB_REC_INST_SHIFT        24u
#define CMB_REC_INST_MASK         (0x1Fu << CMB_REC_INST_SHIFT)
#define CMB_REC_VALID             (1u << 31)
#define CMB_REC_ITER_MASK         0x000000FFu
#define CMB_REC_OP_SHIFT          8u
#define CMB_REC_OP_MASK           (0x7u << CMB_REC_OP_SHIFT)
#define CMB_REC_PC_SHIFT          11u
#define CMB_REC_PC_MASK           (0x3Fu << CMB_REC_PC_SHIFT)
#define CMB_REC_WALK_SHIFT        17u
#define CMB_REC_WALK_MASK         (0xFFu << CMB_REC_WALK_SHIFT)
#define CMB_REC_PATTERN_SHIFT     25u
#define CMB_REC_PATTERN_MASK      (0x7u << CMB_REC_PATTERN_SHIFT)

/* REDUNDANCY ANALYSIS */
#define CMB_RA_STATUS_VALID       (1u << 0)
#define CMB_RA_STATUS_SEARCHING   (1u << 1)
#define CMB_RA_STATUS_RETEST      (1u << 2)
#define CMB_RA_CLEAN              0u
#define CMB_RA_REPAIRABLE         1u
#define CMB_RA_UNREPAIRABLE       2u
#define CMB_RA_NOT_RUN            3u
#define CMB_RA_VERDICT_REG(i)     (((uint32_t)(i) < 16u) ? CMB_REG_RA_VERDICT_LO : CMB_REG_RA_VERDICT_HI)
#define CMB_RA_VERDICT_GET(word, i) (((uint32_t)(word) >> (2u * ((uint32_t)(i) & 0xFu))) & 0x3u)

/* REPAIR WORD, 94 bits over words 0 to 2 */
#define CMB_REPAIR_W              94u
#define CMB_SPARE_ROW_W           19u
#define CMB_SPARE_COL_W           9u
#define CMB_SPARE_ROW_LSB(k)      (CMB_SPARE_ROW_W * (uint32_t)(k))
#define CMB_SPARE_COL_LSB(k)      (76u + CMB_SPARE_COL_W * (uint32_t)(k))
#define CMB_SPARE_ROW_EN          (1u << 18)
#define CMB_SPARE_ROW_ADDR_MASK   0x0003FFFFu
#define CMB_SPARE_ROW_BANK_SHIFT  16u
#define CMB_SPARE_COL_EN          (1u << 8)
#define CMB_SPARE_COL_BIT_MASK    0x000000FFu

/* REPAIR CHAIN */
#define CMB_CHAIN_CAPTURE         (1u << 0)
#define CMB_CHAIN_SHIFT           (1u << 1)
#define CMB_CHAIN_UPDATE          (1u << 2)
#define CMB_CHAIN_REPLACE         (1u << 3)
#define CMB_CHAIN_STATUS_BUSY     (1u << 0)
#define CMB_CHAIN_STATUS_WINDOW   (1u << 1)
#define CMB_CHAIN_STATUS_CAPTURED (1u << 2)
#define CMB_CHAIN_STATUS_VALID    (1u << 3)

/* FUSE CONTROLLER */
#define CMB_FUSE_CMD_LOAD         (1u << 0)
#define CMB_FUSE_CMD_PROGRAM      (1u << 1)
#define CMB_FUSE_CMD_RECOVER      (1u << 2)
#define CMB_FUSE_CMD_READ         (1u << 3)

#define CMB_FUSE_STATUS_BUSY      (1u << 0)
#define CMB_FUSE_STATUS_PENDING   (1u << 1)
#define CMB_FUSE_STATUS_BLANK     (1u << 2)
#define CMB_FUSE_STATUS_CORRUPT   (1u << 3)
#define CMB_FUSE_STATUS_INTERRUPTED (1u << 4)
#define CMB_FUSE_STATUS_APPLIED   (1u << 5)
#define CMB_FUSE_STATUS_VOID      (1u << 6)
#define CMB_FUSE_STATUS_ATTEMPTS_SHIFT 8u
#define CMB_FUSE_STATUS_ATTEMPTS_MASK  (0xFu << CMB_FUSE_STATUS_ATTEMPTS_SHIFT)
#define CMB_FUSE_STATUS_RESULT_SHIFT   12u
#define CMB_FUSE_STATUS_RESULT_MASK    (0x7u << CMB_FUSE_STATUS_RESULT_SHIFT)
#define CMB_FUSE_RESULT(s)        (((uint32_t)(s) & CMB_FUSE_STATUS_RESULT_MASK) >> CMB_FUSE_STATUS_RESULT_SHIFT)

#define CMB_FUSE_RES_NONE         0u
#define CMB_FUSE_RES_OK           1u
#define CMB_FUSE_RES_NOTHING      2u
#define CMB_FUSE_RES_NO_ROOM      3u
#define CMB_FUSE_RES_VERIFY_FAIL  4u
#define CMB_FUSE_RES_CORRUPT      5u

#define CMB_FUSE_RETRY_LOAD_MASK  0x0000000Fu
#define CMB_FUSE_RETRY_PGM_SHIFT  8u
#define CMB_FUSE_RETRY_PGM_MASK   (0xFu << CMB_FUSE_RETRY_PGM_SHIFT)

#define CMB_FUSE_RCHECK_CHECK_MASK 0x0000007Fu
#define CMB_FUSE_RCHECK_CORRECTED (1u << 8)
#define CMB_FUSE_RCHECK_UNCORRECTABLE (1u << 9)
#define CMB_FUSE_RCHECK_BLANK     (1u << 10)
#define CMB_FUSE_RCHECK_VOID      (1u << 11)

#define CMB_FUSE_IMAGE_END_MASK   0x000001FFu
#define CMB_FUSE_IMAGE_SEGS_SHIFT 16u
#define CMB_FUSE_IMAGE_SEGS_MASK  (0xFFu << CMB_FUSE_IMAGE_SEGS_SHIFT)
#define CMB_FUSE_IMAGE_RECS_SHIFT 24u
#define CMB_FUSE_IMAGE_RECS_MASK  (0xFFu << CMB_FUSE_IMAGE_RECS_SHIFT)

/* FUSE IMAGE FORMAT */
#define CMB_FUSE_WORDS            256u
#define CMB_FUSE_DATA_W           32u
#define CMB_FUSE_CHECK_W          7u
#define CMB_FUSE_COMMIT           0xF3CF3CF3u
#define CMB_FUSE_HEADER_TAG       0xC5B0u
#define CMB_FUSE_HEADER_CHECK_SHIFT 8u
#define CMB_FUSE_HEADER_CHECK_MASK (0xFFu << CMB_FUSE_HEADER_CHECK_SHIFT)
#define CMB_FUSE_HEADER_LEN(hdr)  ((uint32_t)(hdr) & 0xFFu)
#define CMB_CRC8_POLY             0x07u /* CRC-8/SMBUS */

/* Length check of a header, CRC-8/SMBUS of the length byte */
static inline uint32_t cmb_fuse_length_check(uint32_t len) {
  uint32_t crc = len & 0xFFu;
  for (int bit = 0; bit < 8; ++bit) {
    crc = ((crc << 1) ^ ((crc & 0x80u) ? CMB_CRC8_POLY : 0u)) & 0xFFu;
  }
  return crc;
}

#define CMB_FUSE_HEADER(len)                                            \
  (((uint32_t)CMB_FUSE_HEADER_TAG << 16) |                              \
   (cmb_fuse_length_check(len) << CMB_FUSE_HEADER_CHECK_SHIFT) | ((uint32_t)(len) & 0xFFu))
#define CMB_FUSE_REC_WORDS        4u
#define CMB_FUSE_SEG_LEN(records) (CMB_FUSE_REC_WORDS * (uint32_t)(records) + 3u)
#define CMB_CRC32C_POLY           0x1EDC6F41u
#define CMB_CRC32C_POLY_REFLECTED 0x82F63B78u
/* Check bit c of a fuse word is the parity of the data bits j with bit c set in column j */
#define CMB_FUSE_HSIAO_COLUMNS                                          \
  { 0x07u, 0x0Bu, 0x0Du, 0x0Eu, 0x13u, 0x15u, 0x16u, 0x19u,             \
    0x1Au, 0x1Cu, 0x23u, 0x25u, 0x26u, 0x29u, 0x2Au, 0x2Cu,             \
    0x31u, 0x32u, 0x34u, 0x38u, 0x43u, 0x45u, 0x46u, 0x49u,             \
    0x4Au, 0x4Cu, 0x51u, 0x52u, 0x54u, 0x58u, 0x61u, 0x62u }

/* ROM TEST */
#define CMB_ROM_STATUS_TESTED_MASK 0x0000000Fu
#define CMB_ROM_STATUS_FAIL_SHIFT 8u
#define CMB_ROM_STATUS_FAIL_MASK  (0xFu << CMB_ROM_STATUS_FAIL_SHIFT)

/* TAP */
#define CMB_IR_W                  4u
#define CMB_IR_IDCODE             0x1u
#define CMB_IR_REGACC             0x8u
#define CMB_IR_BYPASS             0xFu
#define CMB_IR_CAPTURE            0x5u
#define CMB_IDCODE_RESET          0x0C3B5001u
#define CMB_REGACC_DR_W           44u
#define CMB_REGACC_CMD(write, addr, wdata)                              \
  ((1ull << 43) | ((uint64_t)((uint32_t)(write) & 0x1u) << 42) |        \
   ((uint64_t)((uint32_t)(addr) & 0x3FFu) << 32) | (uint64_t)(uint32_t)(wdata))
#define CMB_REGACC_POLL           0ull
#define CMB_RSP_RDATA(rsp)        ((uint32_t)((uint64_t)(rsp) & 0xFFFFFFFFu))
#define CMB_RSP_DONE              (1ull << 32)
#define CMB_RSP_ERROR             (1ull << 33)
#define CMB_RSP_CORE_RESET        (1ull << 34)
#define CMB_RSP_MET_RESET         (1ull << 35)
#define CMB_RSP_PENDING           (1ull << 36)

#endif
