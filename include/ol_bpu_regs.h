/* Olifants-BPU registers */

#ifndef OL_BPU_REGS_H
#define OL_BPU_REGS_H

/* Register offsets, 64-bit registers at 8-byte aligned byte addresses */
#define OL_BPU_CTRL           0x000u
#define OL_BPU_FLUSH          0x008u
#define OL_BPU_STATUS         0x010u
#define OL_BPU_COUNT_CLEAR    0x018u

/* Counter offsets */
#define OL_BPU_UBTB_READS     0x100u
#define OL_BPU_UBTB_WRITES    0x108u
#define OL_BPU_BTB_READS      0x110u
#define OL_BPU_BTB_WRITES     0x118u
#define OL_BPU_BIM_READS      0x120u
#define OL_BPU_BIM_WRITES     0x128u
#define OL_BPU_TAGE_READS     0x130u
#define OL_BPU_TAGE_WRITES    0x138u
#define OL_BPU_SC_READS       0x140u
#define OL_BPU_SC_WRITES      0x148u
#define OL_BPU_LOOP_READS     0x150u
#define OL_BPU_LOOP_WRITES    0x158u
#define OL_BPU_ITTAGE_READS   0x160u
#define OL_BPU_ITTAGE_WRITES  0x168u
#define OL_BPU_FETCH_REQS     0x170u
#define OL_BPU_LPBUF_INSNS    0x178u
#define OL_BPU_OVERRIDE_S3    0x180u
#define OL_BPU_OVERRIDE_S4    0x188u
#define OL_BPU_MISP_DECODE    0x190u
#define OL_BPU_MISP_COND      0x198u
#define OL_BPU_MISP_INDIRECT  0x1A0u
#define OL_BPU_MISP_RETURN    0x1A8u
#define OL_BPU_MISP_OTHER     0x1B0u
#define OL_BPU_UPDATE_DROPS   0x1B8u
#define OL_BPU_COMMIT_INSNS   0x1C0u
#define OL_BPU_CYCLES         0x1C8u

/* CTRL enable bits, also the FLUSH bits for bits 0 to 7 */
#define OL_BPU_UBTB           (1u << 0)
#define OL_BPU_BTB            (1u << 1)
#define OL_BPU_TAGE           (1u << 2)
#define OL_BPU_SC             (1u << 3)
#define OL_BPU_LOOP           (1u << 4)
#define OL_BPU_ITTAGE         (1u << 5)
#define OL_BPU_RAS            (1u << 6)
#define OL_BPU_LPBUF          (1u << 7)
#define OL_BPU_FILTER         (1u << 8)
#define OL_BPU_WAYPRED        (1u << 9)
#define OL_BPU_CTRL_RESET     0x3FFu
#define OL_BPU_FLUSH_ALL      0xFFu

/* STATUS fields */
#define OL_BPU_STATUS_BUSY       (1u << 0)
#define OL_BPU_STATUS_CTX_SHIFT  4
#define OL_BPU_STATUS_CTX_MASK   (0xFu << OL_BPU_STATUS_CTX_SHIFT)

/* COUNT_CLEAR */
#define OL_BPU_COUNT_CLEAR_ALL   (1u << 0)

#endif
