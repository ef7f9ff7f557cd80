/* ===========================================================================
 * smb_regs.h : Smithers-MBIST register map for software
 * =========================================================================== */
#ifndef SMB_REGS_H
#define SMB_REGS_H

#include <stdint.h>

/* ---------------------------------------------------------------------------
 * Global registers
 * --------------------------------------------------------------------------- */
#define SMB_ID                  0x0000u
#define SMB_CMD                 0x0004u
#define SMB_HOLD                0x0008u
#define SMB_STATUS              0x000Cu
#define SMB_BUDGET              0x0010u
#define SMB_ACTIVE_WEIGHT       0x0014u
#define SMB_GROUP_ENABLE        0x0018u
#define SMB_GROUP_DONE          0x001Cu
#define SMB_GROUP_FAIL          0x0020u
#define SMB_GROUP_ERROR         0x0024u
#define SMB_GROUP_ABORTED       0x0028u
#define SMB_GROUP_STARTED       0x002Cu
#define SMB_INST_FAIL_LO        0x0030u
#define SMB_INST_FAIL_HI        0x0034u
#define SMB_SPARE_FAIL_LO       0x0038u
#define SMB_SPARE_FAIL_HI       0x003Cu
#define SMB_GROUP_CFG(g)        (0x0040u + 4u * (uint32_t)(g))
#define SMB_INST_CFG(i)         (0x0080u + 4u * (uint32_t)(i))
#define SMB_MARGIN_FAIL(w)      (0x0300u + 4u * (uint32_t)(w))
#define SMB_TOPO(s)             (0x0400u + 4u * (uint32_t)(s))
#define SMB_MARGIN(s)           (0x0410u + 4u * (uint32_t)(s))
#define SMB_MARGIN_GAP          0x0420u
#define SMB_UCODE(c, k)         (0x1000u + 0x100u * (uint32_t)(c) + 4u * (uint32_t)(k))

#define SMB_ID_VALUE            0x534D4201u

/* ---------------------------------------------------------------------------
 * Controller block
 * --------------------------------------------------------------------------- */
#define SMB_CTRL_BASE(c)        (0x0200u + 0x40u * (uint32_t)(c))
#define SMB_BG_COUNT(c)         (SMB_CTRL_BASE(c) + 0x00u)
#define SMB_LFSR_SEED(c)        (SMB_CTRL_BASE(c) + 0x04u)
#define SMB_BG_LIST(c)          (SMB_CTRL_BASE(c) + 0x08u)
#define SMB_CTRL_STATUS(c)      (SMB_CTRL_BASE(c) + 0x0Cu)

/* ---------------------------------------------------------------------------
 * CMD fields
 * --------------------------------------------------------------------------- */
#define SMB_CMD_INVOKE          (1u << 0)
#define SMB_CMD_ABORT           (1u << 1)
#define SMB_CMD_RELEASE(c)      (1u << (8 + (c)))
#define SMB_CMD_RESUME(c)       (1u << (12 + (c)))

/* ---------------------------------------------------------------------------
 * STATUS fields
 * --------------------------------------------------------------------------- */
#define SMB_ST_BUSY             (1u << 0)
#define SMB_ST_DONE             (1u << 1)
#define SMB_ST_FAIL             (1u << 2)
#define SMB_ST_ABORTED          (1u << 3)
#define SMB_ST_ERROR            (1u << 4)
#define SMB_ST_INVOKE_PENDING   (1u << 5)
#define SMB_ST_REPAIR_READY     (1u << 6)
#define SMB_ST_REPAIR_ERROR     (1u << 7)
#define SMB_ST_SPARE_FAIL       (1u << 8)
#define SMB_ST_PAUSED(c)        (1u << (12 + (c)))
#define SMB_ST_CTRL_BUSY(c)     (1u << (16 + (c)))

/* ---------------------------------------------------------------------------
 * Controller STATUS fields
 * --------------------------------------------------------------------------- */
#define SMB_CST_LANE_ACTIVE(s)  (1u << (s))
#define SMB_CST_LANE_DONE(s)    (1u << (4 + (s)))
#define SMB_CST_BUSY            (1u << 8)
#define SMB_CST_PAUSED          (1u << 9)
#define SMB_CST_FROZEN          (1u << 10)
#define SMB_CST_GROUP(v)        (((v) >> 12) & 0xFu)

/* ---------------------------------------------------------------------------
 * Configuration fields
 * --------------------------------------------------------------------------- */
#define SMB_GCFG(ctrl, prog)    (((uint32_t)(ctrl) & 0x3u) | (((uint32_t)(prog) & 0x3u) << 4))
#define SMB_PROG_MARCH_CP       0u
#define SMB_PROG_ROM_READ       1u
#define SMB_PROG_USER           2u
#define SMB_PROG_TWO_PORT       3u
/* transparent in-field test, refused with SMB_PROG_TWO_PORT */
#define SMB_GCFG_TRANSPARENT    (1u << 8)
/* ECC-aware test of shapes A and B, ECC_CORRECT is refused without ECC */
#define SMB_GCFG_ECC            (1u << 9)
#define SMB_GCFG_ECC_CORRECT    (1u << 10)
/* timing-margin sweep, bit k runs step k, refused with SMB_GCFG_TRANSPARENT */
#define SMB_GCFG_MARGIN(mask)   (((uint32_t)(mask) & 0xFu) << 12)

#define SMB_ICFG(group, weight) (1u | (((uint32_t)(group) & 0xFu) << 4) | \
                                 (((uint32_t)(weight) & 0xFFu) << 8))

#define SMB_TOPO_FIELDS(row_bits, col_bits, twist, mirror, scr_row, scr_col)            \
    (((uint32_t)(row_bits) & 0xFu) | (((uint32_t)(col_bits) & 0xFu) << 4) |             \
     ((uint32_t)(twist) << 8) | ((uint32_t)(mirror) << 9) | ((uint32_t)(scr_row) << 10) | \
     ((uint32_t)(scr_col) << 11))

/* MARGIN[s]: setting of step k, MARGIN_GAP: idle cycles after a change */
#define SMB_MARGIN_STEP(k, v)   (((uint32_t)(v) & 0xFu) << (4 * (k)))
#define SMB_MARGIN_GAP_MIN      1u
#define SMB_MARGIN_GAP_MAX      4u
#define SMB_MARGIN_GAP_RESET    4u

/* MARGIN_FAIL[w]: step-fail bits of instance 8w+j */
#define SMB_MARGIN_FAIL_INST(v, j) (((v) >> (4 * (j))) & 0xFu)

#define SMB_SHAPE_A             0u
#define SMB_SHAPE_B             1u
#define SMB_SHAPE_C             2u
#define SMB_SHAPE_D             3u

/* ---------------------------------------------------------------------------
 * Backgrounds
 * --------------------------------------------------------------------------- */
#define SMB_BG_SOLID            0u
#define SMB_BG_CHECKER          1u
#define SMB_BG_ROW_STRIPE       2u
#define SMB_BG_COL_STRIPE       3u
#define SMB_BG_LFSR             4u
#define SMB_BG_ENTRY(k, kind)   (((uint32_t)(kind) & 0x7u) << (4 * (k)))

/* ---------------------------------------------------------------------------
 * Microcode
 * --------------------------------------------------------------------------- */
#define SMB_UC_ELEM             0u
#define SMB_UC_LOOP             1u
#define SMB_UC_PAUSE            2u
#define SMB_UC_WAIT             3u
#define SMB_UC_END              4u

#define SMB_ORDER_COL_FAST      0u
#define SMB_ORDER_ROW_FAST      1u
#define SMB_ORDER_ADDR_COMP     2u
#define SMB_DIR_UP              0u
#define SMB_DIR_DOWN            1u

#define SMB_OP_R0               0x0u
#define SMB_OP_W0               0x1u
#define SMB_OP_R1               0x2u
#define SMB_OP_W1               0x3u

#define SMB_UC_KIND(k)          ((uint32_t)(k) << 29)
#define SMB_UC_MARK             (1u << 28)
/* element: every write carries a concurrent read of the next word (shape C),
 * which expects the background, or its inverse with CPOL */
#define SMB_UC_CONC             (1u << 21)
#define SMB_UC_CPOL             (1u << 20)

/* element: ops[k] at bits 2k+1:2k, nops from 1 to 8 */
#define SMB_UC_ELEMENT(order, dir, nops, ops)                                   \
    (SMB_UC_KIND(SMB_UC_ELEM) | (((uint32_t)(order) & 0x3u) << 26) |            \
     (((uint32_t)(dir) & 0x1u) << 25) | ((((uint32_t)(nops) - 1u) & 0x7u) << 22) | \
     ((uint32_t)(ops) & 0xFFFFu))
#define SMB_UC_PAUSE_CYCLES(c)  (SMB_UC_KIND(SMB_UC_PAUSE) | ((uint32_t)(c) & 0xFFFFFFu))
#define SMB_UC_LOOP_INSTR       SMB_UC_KIND(SMB_UC_LOOP)
#define SMB_UC_WAIT_INSTR       SMB_UC_KIND(SMB_UC_WAIT)
#define SMB_UC_END_INSTR        SMB_UC_KIND(SMB_UC_END)

/* ---------------------------------------------------------------------------
 * Log block
 * --------------------------------------------------------------------------- */
#define SMB_LOG_MODE            0x0800u
#define SMB_DIAG_INST           0x0804u
#define SMB_STOP_COUNT          0x0808u
#define SMB_LOG_STATUS          0x080Cu
#define SMB_OVERFLOW            0x0810u
#define SMB_LOG_CMD             0x0814u
#define SMB_LOG_ENTRY(k)        (0x0820u + 4u * (uint32_t)(k))

/* step of a margin sweep, beat 2 bits 53:52 of a record */
#define SMB_LOG_ENTRY5_STEP(v)  (((v) >> 20) & 0x3u)

#define SMB_LOG_MODE_COUNT      0u
#define SMB_LOG_MODE_STOP       1u
#define SMB_LOG_MODE_STREAM     2u

#define SMB_LST_COUNT(v)        ((v) & 0x3Fu)
#define SMB_LST_EMPTY           (1u << 8)
#define SMB_LST_FULL            (1u << 9)
#define SMB_LST_OVF_SAT         (1u << 10)
#define SMB_LST_STOPPED(c)      (1u << (12 + (c)))
#define SMB_LST_HOLD(c)         (1u << (16 + (c)))

#define SMB_LOG_CMD_POP         (1u << 0)
#define SMB_LOG_CMD_CLEAR       (1u << 1)

/* ---------------------------------------------------------------------------
 * Repair block
 * --------------------------------------------------------------------------- */
#define SMB_RA_CMD              0x0A00u
#define SMB_RA_REPAIRED_LO      0x0A04u
#define SMB_RA_REPAIRED_HI      0x0A08u
#define SMB_RA_UNREP_LO         0x0A0Cu
#define SMB_RA_UNREP_HI         0x0A10u
#define SMB_RA_SEL              0x0A14u
#define SMB_RA_RESULT           0x0A18u
#define SMB_RA_ROWS             0x0A1Cu
#define SMB_RA_COLS             0x0A20u
#define SMB_FUSE_CMD            0x0A30u
#define SMB_FUSE_STATUS         0x0A34u
#define SMB_FUSE_PULSE          0x0A38u
#define SMB_FUSE_RETRY          0x0A3Cu
#define SMB_FUSE_TILES          0x0A40u
#define SMB_FUSE_LINK           0x0A44u

#define SMB_RA_CMD_CLEAR        (1u << 0)
#define SMB_RA_CMD_APPLY        (1u << 1)
#define SMB_FUSE_CMD_PROGRAM    (1u << 0)

#define SMB_RAR_STATE(v)        ((v) & 0x3u)
#define SMB_RAR_BUSY            (1u << 4)
#define SMB_RAR_ROW_EN(v)       (((v) >> 8) & 0x3u)
#define SMB_RAR_COL_EN(v)       (((v) >> 12) & 0x3u)
#define SMB_RAR_ROW_BAD(v)      (((v) >> 16) & 0x3u)
#define SMB_RAR_COL_BAD(v)      (((v) >> 20) & 0x3u)
#define SMB_RAR_ROW_USED(v)     (((v) >> 24) & 0x3u)
#define SMB_RAR_COL_USED(v)     (((v) >> 28) & 0x3u)

#define SMB_RA_CLEAN            0u
#define SMB_RA_REPAIRED         1u
#define SMB_RA_UNREPAIRABLE     2u
#define SMB_RA_INCOMPLETE       3u

#define SMB_FST_BUSY            (1u << 0)
#define SMB_FST_IMAGE           (1u << 1)
#define SMB_FST_BOOT_ERR        (1u << 2)
#define SMB_FST_LINK_ERR        (1u << 3)
#define SMB_FST_PROG_DONE       (1u << 8)
#define SMB_FST_VERIFY_ERR      (1u << 9)
#define SMB_FST_PROG_ERR(v)     (((v) >> 10) & 0x7u)
#define SMB_FST_WORDS(v)        ((((v) >> 16) & 0xFFu) | ((((v) >> 13) & 0x7u) << 8))

#define SMB_PERR_NONE           0u
#define SMB_PERR_TILES          1u
#define SMB_PERR_NOT_READY      2u
#define SMB_PERR_TOO_LARGE      3u
#define SMB_PERR_ABORT          4u
#define SMB_PERR_COUNT          5u
#define SMB_PERR_TIMEOUT        6u

#define SMB_FLK_FRAMES(v)       ((v) & 0xFFu)
#define SMB_FLK_ATTEMPTS(v)     (((v) >> 8) & 0x7u)
#define SMB_FLK_WAITING         (1u << 16)
#define SMB_FLK_LOCKED          (1u << 17)
#define SMB_FLK_PENDING         (1u << 18)
#define SMB_FST_RECORDS(v)      (((v) >> 24) & 0xFFu)

/* ---------------------------------------------------------------------------
 * ROM signature block, r = ROM index
 * --------------------------------------------------------------------------- */
#define SMB_EXP_SIG_LO(r)       (0x0C00u + 0x10u * (uint32_t)(r))
#define SMB_EXP_SIG_HI(r)       (0x0C04u + 0x10u * (uint32_t)(r))
#define SMB_SIG_LO(r)           (0x0C08u + 0x10u * (uint32_t)(r))
#define SMB_SIG_HI(r)           (0x0C0Cu + 0x10u * (uint32_t)(r))

/* ---------------------------------------------------------------------------
 * ECC block, i = instance number, read-only
 * --------------------------------------------------------------------------- */
#define SMB_ECC_BASE(i)         (0x0500u + 0x10u * (uint32_t)(i))
#define SMB_ECC_COUNT(i)        (SMB_ECC_BASE(i) + 0x00u)
#define SMB_ECC_CAPTURE(i)      (SMB_ECC_BASE(i) + 0x04u)
#define SMB_ECC_SYNDROME(i)     (SMB_ECC_BASE(i) + 0x08u)
#define SMB_ECC_TOLERATED(i)    (SMB_ECC_BASE(i) + 0x0Cu)

#define SMB_ECC_CORR(v)         ((v) & 0xFFFFu)
#define SMB_ECC_UNCORR(v)       (((v) >> 16) & 0xFFFFu)

#define SMB_ECC_CAPT_ADDR(v)    ((v) & 0x1FFFu)
#define SMB_ECC_CAPT_PASS       (1u << 13)
#define SMB_ECC_CAPT_CLASS(v, w) (((v) >> (16 + 2 * (w))) & 0x3u)
#define SMB_ECC_CAPT_VALID      (1u << 31)

#define SMB_ECC_SYN(v, w)       (((v) >> (8 * (w))) & 0xFFu)
#define SMB_ECC_TOL_COUNT(v)    ((v) & 0x7u)

#define SMB_ECC_CLEAN           0u
#define SMB_ECC_CORRECTABLE     1u
#define SMB_ECC_UNCORRECTABLE   2u

/* ---------------------------------------------------------------------------
 * Fuse image
 * --------------------------------------------------------------------------- */
#define SMB_FUSE_MAGIC          0x5342u
#define SMB_FUSE_CHECK_SEED     0x5A5A5A5Au
#define SMB_FREC_TILE(v)        (((v) >> 26) & 0xFu)

#define SMB_ROLE_STANDALONE     0u
#define SMB_ROLE_PRIMARY        1u
#define SMB_ROLE_SECONDARY      2u

#define SMB_LINK_FRAME          0u
#define SMB_LINK_START          1u
#define SMB_LINK_CTRL           2u
#define SMB_LINK_RECORD         3u
#define SMB_LOP_REQUEST         1u
#define SMB_LOP_INVALID         2u
#define SMB_LOP_POLL            3u
#define SMB_LOP_STATUS          4u
#define SMB_LOP_COLLECT         5u
#define SMB_LOP_ABORT           6u
#define SMB_LOP_RELEASE         7u

#endif
