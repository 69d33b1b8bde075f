#ifndef BZF_REGS_H
#define BZF_REGS_H

#include <stdint.h>

/* Global registers */
#define BZF_ID                      0x000u
#define BZF_BUILD                   0x004u
#define BZF_TIME                    0x008u
#define BZF_IRQ_STATUS              0x010u
#define BZF_IRQ_ENABLE              0x014u

#define BZF_ID_VALUE                0x425A0100u

#define BZF_BUILD_ANTENNAS_SHIFT    0u
#define BZF_BUILD_ANTENNAS_MASK     0x000000FFu
#define BZF_BUILD_LAYERS_SHIFT      8u
#define BZF_BUILD_LAYERS_MASK       0x0000FF00u
#define BZF_BUILD_CARRIERS_SHIFT    16u
#define BZF_BUILD_CARRIERS_MASK     0x000F0000u
#define BZF_BUILD_DW_WORDS_SHIFT    20u
#define BZF_BUILD_DW_WORDS_MASK     0x00F00000u
#define BZF_BUILD_LANES_SHIFT       24u
#define BZF_BUILD_LANES_MASK        0xFF000000u

/* IRQ_STATUS and IRQ_ENABLE */
#define BZF_IRQ_COMMIT(c)           (1u << (c))
#define BZF_IRQ_STALE(c)            (1u << (8u + (c)))
#define BZF_IRQ_ERROR(c)            (1u << (16u + (c)))

/* Per-carrier block */
#define BZF_CAR_BASE(c)             (0x200u + 0x200u * (uint32_t)(c))
#define BZF_CAR_REG(c, offset)      (BZF_CAR_BASE(c) + (offset))

#define BZF_CTRL                    0x000u
#define BZF_STATUS                  0x004u
#define BZF_ERROR                   0x008u
#define BZF_COMMIT                  0x00Cu
#define BZF_WIN_BASE                0x010u
#define BZF_WIN_LIMIT               0x014u
#define BZF_WIN_COMMIT              0x018u
#define BZF_BANK0_LO                0x020u
#define BZF_BANK0_HI                0x024u
#define BZF_BANK1_LO                0x028u
#define BZF_BANK1_HI                0x02Cu
#define BZF_NUM_SUB                 0x030u
#define BZF_SHARES                  0x034u
#define BZF_THRESH1                 0x038u
#define BZF_THRESH2                 0x03Cu
#define BZF_THRESH3                 0x040u
#define BZF_SIGMA2                  0x044u
#define BZF_TARGET                  0x048u
#define BZF_RING_HEAD               0x04Cu
#define BZF_RING_TAIL               0x050u
#define BZF_WIN_CUR_BASE            0x054u
#define BZF_WIN_CUR_LIM             0x058u
#define BZF_RING_ENTRY(e)           (0x080u + 0x20u * (uint32_t)(e))
#define BZF_JOB(j)                  (0x100u + 0x40u * (uint32_t)(j))

/* CTRL */
#define BZF_CTRL_ENABLE             0x00000001u

/* STATUS */
#define BZF_STATUS_ENABLED          0x00000001u
#define BZF_STATUS_IDLE             0x00000002u
#define BZF_STATUS_BUSY             0x00000004u
#define BZF_STATUS_COMMIT_PENDING   0x00000008u
#define BZF_STATUS_BANK             0x00000010u
#define BZF_STATUS_WIN_QUIESCENT    0x00000020u
#define BZF_STATUS_STALE            0x00000040u
#define BZF_STATUS_RESET            0x00000022u

/* ERROR, write one to clear */
#define BZF_ERROR_REJECTED          0x00000001u
#define BZF_ERROR_WINDOW            0x00000002u
#define BZF_ERROR_BUS               0x00000004u
#define BZF_ERROR_RING              0x00000008u
#define BZF_ERROR_DEADLINE          0x00000010u

/* COMMIT */
#define BZF_COMMIT_SLOT_SHIFT       0u
#define BZF_COMMIT_SLOT_MASK        0x0000FFFFu
#define BZF_COMMIT_TAG_SHIFT        16u
#define BZF_COMMIT_TAG_MASK         0xFFFF0000u

/* Windows, in 4 KiB pages */
#define BZF_PAGE_SHIFT              12u
#define BZF_WIN_PAGE_MASK           0x0FFFFFFFu
#define BZF_WIN_COMMIT_GO           0x00000001u

/* Bank bases, bits 39:32 in the HI word */
#define BZF_ADDR_HI_MASK            0x000000FFu

/* NUM_SUB */
#define BZF_NUM_SUB_MASK            0x0000007Fu
#define BZF_NUM_SUB_MAX             69u

/* SHARES */
#define BZF_SHARES_ARRAY_SHIFT      0u
#define BZF_SHARES_ARRAY_MASK       0x000000FFu
#define BZF_SHARES_EXACT_SHIFT      8u
#define BZF_SHARES_EXACT_MASK       0x0000FF00u

/* THRESH1 to THRESH3, UQ1.16 */
#define BZF_THRESH_MASK             0x0001FFFFu
#define BZF_THRESH_ONE              0x00010000u

/* SIGMA2 and TARGET, mant * 2^exp */
#define BZF_MANT_SHIFT              0u
#define BZF_MANT_MASK               0x0000FFFFu
#define BZF_EXP_SHIFT               16u
#define BZF_EXP_MASK                0x00FF0000u

/* RING_HEAD and RING_TAIL */
#define BZF_RING_PTR_MASK           0x00000007u
#define BZF_RING_DEPTH              4u

/* Descriptor ring entry */
#define BZF_DESC_H_BASE_LO          0x00u
#define BZF_DESC_H_BASE_HI          0x04u
#define BZF_DESC_EXP_BASE_LO        0x08u
#define BZF_DESC_EXP_BASE_HI        0x0Cu
#define BZF_DESC_STAT_BASE_LO       0x10u
#define BZF_DESC_STAT_BASE_HI       0x14u
#define BZF_DESC_DEADLINE           0x18u
#define BZF_DESC_TAG                0x1Cu

struct bzf_desc {
    uint32_t h_base_lo;
    uint32_t h_base_hi;
    uint32_t exp_base_lo;
    uint32_t exp_base_hi;
    uint32_t stat_base_lo;
    uint32_t stat_base_hi;
    uint32_t deadline;
    uint32_t tag;
};

/* Job slot record */
#define BZF_JOB_SUMMARY             0x00u
#define BZF_JOB_TAG                 0x04u
#define BZF_JOB_RESULT(n)           (0x08u + 4u * (uint32_t)(n))
#define BZF_JOB_RESULT_WORDS        5u
#define BZF_JOB_SLOTS               2u

#define BZF_SUMMARY_STATE_SHIFT     0u
#define BZF_SUMMARY_STATE_MASK      0x00000003u
#define BZF_SUMMARY_CAUSE_SHIFT     2u
#define BZF_SUMMARY_CAUSE_MASK      0x0000001Cu
#define BZF_SUMMARY_FIRST_FAIL_SHIFT 8u
#define BZF_SUMMARY_FIRST_FAIL_MASK 0x00007F00u
#define BZF_SUMMARY_COUNT_SHIFT     16u
#define BZF_SUMMARY_COUNT_MASK      0x007F0000u

#define BZF_JOB_FREE                0u
#define BZF_JOB_RUNNING             1u
#define BZF_JOB_COMMITTED           2u
#define BZF_JOB_STALE               3u

/* Two result bits per subband s, in RESULT(s / 16) */
#define BZF_RESULT_WORD(s)          ((uint32_t)(s) / 16u)
#define BZF_RESULT_SHIFT(s)         (2u * ((uint32_t)(s) % 16u))
#define BZF_RESULT_MASK             0x3u

#define BZF_RESULT_NONE             0u
#define BZF_RESULT_WEIGHTS          1u
#define BZF_RESULT_SINGULAR         2u
#define BZF_RESULT_STALE            3u

#define BZF_CAUSE_NONE              0u
#define BZF_CAUSE_DEADLINE          1u
#define BZF_CAUSE_WINDOW            2u
#define BZF_CAUSE_BUS               3u
#define BZF_CAUSE_DISABLE           4u

/* Status record in memory, 16 bytes per subband at STAT_BASE + 16 * s */
#define BZF_REC_BYTES               16u

#define BZF_REC0_RESULT_SHIFT       0u
#define BZF_REC0_RESULT_MASK        0x00000003u
#define BZF_REC0_PATH_SHIFT         2u
#define BZF_REC0_PATH_MASK          0x00000004u
#define BZF_REC0_TERMS_SHIFT        3u
#define BZF_REC0_TERMS_MASK         0x00000038u
#define BZF_REC0_CAUSE_SHIFT        8u
#define BZF_REC0_CAUSE_MASK         0x00000700u
#define BZF_REC0_RATIO_SHIFT        16u
#define BZF_REC0_RATIO_MASK         0xFFFF0000u

#define BZF_REC1_EOUT_SHIFT         0u
#define BZF_REC1_EOUT_MASK          0x000000FFu
#define BZF_REC1_SUB_SHIFT          8u
#define BZF_REC1_SUB_MASK           0x00007F00u
#define BZF_REC1_TAG_SHIFT          16u
#define BZF_REC1_TAG_MASK           0xFFFF0000u

#define BZF_PATH_SERIES             0u
#define BZF_PATH_EXACT              1u

struct bzf_status_record {
    uint32_t word0;
    uint32_t word1;
    uint32_t reserved[2];
};

/* Weight bank layout */
#define BZF_BANK_EXP_BYTES          128u
#define BZF_BANK_W_OFFSET           4096u

#endif
