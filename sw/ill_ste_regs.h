/* Speckle-tracking engine registers */

#ifndef ILL_STE_REGS_H
#define ILL_STE_REGS_H

#include <stdint.h>

/* Control register offsets */
#define ILL_STE_ID 0x000u
#define ILL_STE_BUILD 0x004u
#define ILL_STE_CTRL 0x008u
#define ILL_STE_SUBMIT 0x00Cu
#define ILL_STE_STATUS 0x010u
#define ILL_STE_IRQ_STATUS 0x014u
#define ILL_STE_IRQ_ENABLE 0x018u
#define ILL_STE_COMPLETION 0x01Cu
#define ILL_STE_DONE_COUNT 0x020u
#define ILL_STE_ERR_ADDR_LO 0x024u
#define ILL_STE_ERR_ADDR_HI 0x028u
#define ILL_STE_JOB_CYCLES 0x030u
#define ILL_STE_BUSY_CYCLES 0x034u
#define ILL_STE_LEVEL_CYCLES(n) (0x038u + 0x4u * (uint32_t)(n))

/* Job register offsets */
#define ILL_STE_FRAME_A_LO 0x100u
#define ILL_STE_FRAME_A_HI 0x104u
#define ILL_STE_FRAME_B_LO 0x108u
#define ILL_STE_FRAME_B_HI 0x10Cu
#define ILL_STE_STRIDE 0x110u
#define ILL_STE_FRAME_SIZE 0x114u
#define ILL_STE_GRID_FIRST 0x118u
#define ILL_STE_GRID_STEP 0x11Cu
#define ILL_STE_GRID_COUNT 0x120u
#define ILL_STE_JOB_MODE 0x124u
#define ILL_STE_STRAIN 0x128u
#define ILL_STE_BMODE_OFFSET 0x12Cu
#define ILL_STE_RESULT_LO 0x130u
#define ILL_STE_RESULT_HI 0x134u
#define ILL_STE_TAG 0x138u
#define ILL_STE_LEVEL_KERNEL(n) (0x140u + 0x10u * (uint32_t)(n))
#define ILL_STE_LEVEL_SEARCH(n) (0x144u + 0x10u * (uint32_t)(n))

#define ILL_STE_ID_VALUE 0x53544531u
#define ILL_STE_LEVELS 3u

/* Extract or place a field */
#define ILL_STE_GET(field, value) (((uint32_t)(value) >> field##_SHIFT) & field##_MASK)
#define ILL_STE_PUT(field, value) (((uint32_t)(value) & field##_MASK) << field##_SHIFT)

/* BUILD */
#define ILL_STE_BUILD_BMODE_SHIFT 0
#define ILL_STE_BUILD_BMODE_MASK 0x1u
#define ILL_STE_BUILD_LEVELS_SHIFT 2
#define ILL_STE_BUILD_LEVELS_MASK 0x3u
#define ILL_STE_BUILD_LANES_SHIFT 4
#define ILL_STE_BUILD_LANES_MASK 0x1Fu

/* CTRL */
#define ILL_STE_CTRL_RESUME 0x1u
#define ILL_STE_CTRL_FLUSH 0x2u

/* SUBMIT read */
#define ILL_STE_SUBMIT_ENTRY_SHIFT 0
#define ILL_STE_SUBMIT_ENTRY_MASK 0xFu

/* STATUS */
#define ILL_STE_STATUS_BUSY 0x1u
#define ILL_STE_STATUS_HALTED 0x2u
#define ILL_STE_STATUS_CHECKING 0x4u
#define ILL_STE_STATUS_QUEUE_SHIFT 4
#define ILL_STE_STATUS_QUEUE_MASK 0xFu
#define ILL_STE_STATUS_ENTRY_SHIFT 8
#define ILL_STE_STATUS_ENTRY_MASK 0xFu

/* IRQ_STATUS and IRQ_ENABLE */
#define ILL_STE_IRQ_DONE 0x1u
#define ILL_STE_IRQ_ABORT 0x2u
#define ILL_STE_IRQ_REJECT 0x4u
#define ILL_STE_IRQ_IDLE 0x8u
#define ILL_STE_IRQ_ALL 0xFu

/* COMPLETION */
#define ILL_STE_COMPLETION_TAG_SHIFT 0
#define ILL_STE_COMPLETION_TAG_MASK 0xFFFFu
#define ILL_STE_COMPLETION_OUTCOME_SHIFT 16
#define ILL_STE_COMPLETION_OUTCOME_MASK 0x3u
#define ILL_STE_COMPLETION_ERR_RESP_SHIFT 18
#define ILL_STE_COMPLETION_ERR_RESP_MASK 0x3u
#define ILL_STE_COMPLETION_ERR_WRITE_SHIFT 20
#define ILL_STE_COMPLETION_ERR_WRITE_MASK 0x1u

/* Completion outcomes */
#define ILL_STE_OUTCOME_NONE 0u
#define ILL_STE_OUTCOME_DONE 1u
#define ILL_STE_OUTCOME_ABORTED 2u

/* Address high words */
#define ILL_STE_ADDR_HI_SHIFT 0
#define ILL_STE_ADDR_HI_MASK 0xFFu

/* STRIDE */
#define ILL_STE_STRIDE_BYTES_SHIFT 0
#define ILL_STE_STRIDE_BYTES_MASK 0xFFFFFFu

/* FRAME_SIZE */
#define ILL_STE_FRAME_SAMPLES_SHIFT 0
#define ILL_STE_FRAME_SAMPLES_MASK 0x3FFFu
#define ILL_STE_FRAME_LINES_SHIFT 16
#define ILL_STE_FRAME_LINES_MASK 0x3FFu

/* GRID_FIRST and GRID_STEP */
#define ILL_STE_GRID_Z_SHIFT 0
#define ILL_STE_GRID_Z_MASK 0x3FFFu
#define ILL_STE_GRID_X_SHIFT 16
#define ILL_STE_GRID_X_MASK 0x1FFu

/* GRID_COUNT */
#define ILL_STE_GRID_NZ_SHIFT 0
#define ILL_STE_GRID_NZ_MASK 0x1FFu
#define ILL_STE_GRID_NX_SHIFT 16
#define ILL_STE_GRID_NX_MASK 0x1FFu

/* JOB_MODE */
#define ILL_STE_MODE_LEVELS_SHIFT 0
#define ILL_STE_MODE_LEVELS_MASK 0x3u
#define ILL_STE_MODE_FORMAT_SHIFT 8
#define ILL_STE_MODE_FORMAT_MASK 0x1u
#define ILL_STE_FORMAT_RF 0u
#define ILL_STE_FORMAT_BMODE 1u

/* STRAIN */
#define ILL_STE_STRAIN_WIN_SHIFT 0
#define ILL_STE_STRAIN_WIN_MASK 0x1Fu
#define ILL_STE_STRAIN_THRESHOLD_SHIFT 16
#define ILL_STE_STRAIN_THRESHOLD_MASK 0xFFFFu

/* BMODE_OFFSET and TAG */
#define ILL_STE_BMODE_OFFSET_LEVEL_SHIFT 0
#define ILL_STE_BMODE_OFFSET_LEVEL_MASK 0xFFu
#define ILL_STE_TAG_VALUE_SHIFT 0
#define ILL_STE_TAG_VALUE_MASK 0xFFFFu

/* LEVELn_KERNEL */
#define ILL_STE_LEVEL_KA_SHIFT 0
#define ILL_STE_LEVEL_KA_MASK 0x1FFu
#define ILL_STE_LEVEL_KL_SHIFT 16
#define ILL_STE_LEVEL_KL_MASK 0xFu
#define ILL_STE_LEVEL_DLOG_SHIFT 24
#define ILL_STE_LEVEL_DLOG_MASK 0x3u

/* LEVELn_SEARCH */
#define ILL_STE_LEVEL_SA_SHIFT 0
#define ILL_STE_LEVEL_SA_MASK 0x7Fu
#define ILL_STE_LEVEL_SL_SHIFT 16
#define ILL_STE_LEVEL_SL_MASK 0xFu

/* Entry codes, lowest failing rule reported */
#define ILL_STE_ENTRY_OK 0u
#define ILL_STE_ENTRY_QUEUE_FULL 1u
#define ILL_STE_ENTRY_FORMAT 2u
#define ILL_STE_ENTRY_FRAME_SIZE 3u
#define ILL_STE_ENTRY_ALIGN 4u
#define ILL_STE_ENTRY_STRIDE 5u
#define ILL_STE_ENTRY_ADDRESS 6u
#define ILL_STE_ENTRY_GRID_COUNT 7u
#define ILL_STE_ENTRY_GRID_RANGE 8u
#define ILL_STE_ENTRY_LEVEL_COUNT 9u
#define ILL_STE_ENTRY_KERNEL 10u
#define ILL_STE_ENTRY_SEARCH 11u
#define ILL_STE_ENTRY_STRAIN 12u

/* Job limits */
#define ILL_STE_QUEUE_DEPTH 8u
#define ILL_STE_MAX_LINES 512u
#define ILL_STE_MIN_SAMPLES 8u
#define ILL_STE_MAX_SAMPLES 8192u
#define ILL_STE_MAX_GRID_N 256u
#define ILL_STE_MAX_KERNELS 8192u
#define ILL_STE_MIN_KA 8u
#define ILL_STE_MAX_KA 256u
#define ILL_STE_MIN_KL 1u
#define ILL_STE_MAX_KL 15u
#define ILL_STE_MAX_SA 64u
#define ILL_STE_MAX_SL 8u
#define ILL_STE_MIN_STRAIN_WIN 3u
#define ILL_STE_MAX_STRAIN_WIN 31u
#define ILL_STE_MAX_LEVELS_RF 3u
#define ILL_STE_MAX_LEVELS_BMODE 2u

/* Records, one 64-bit word per kernel at result base + 8 k */
#define ILL_STE_RECORD_BYTES 8u
#define ILL_STE_REC_DISP_A_SHIFT 44
#define ILL_STE_REC_DISP_A_BITS 20
#define ILL_STE_REC_DISP_L_SHIFT 30
#define ILL_STE_REC_DISP_L_BITS 14
#define ILL_STE_REC_NCC_SHIFT 14
#define ILL_STE_REC_NCC_BITS 16
#define ILL_STE_REC_STRAIN_SHIFT 3
#define ILL_STE_REC_STRAIN_BITS 11
#define ILL_STE_REC_FLAG_ZERO 0x4u
#define ILL_STE_REC_FLAG_EDGE 0x2u
#define ILL_STE_REC_FLAG_MASKED 0x1u

/* Sign-extend a record field */
#define ILL_STE_REC_FIELD(record, field)                                                        \
  ((int32_t)((int64_t)((uint64_t)(record) << (64 - field##_SHIFT - field##_BITS)) >>            \
             (64 - field##_BITS)))

/* Axial displacement in 1/256 full-rate samples */
#define ILL_STE_REC_DISP_A(record) ILL_STE_REC_FIELD(record, ILL_STE_REC_DISP_A)
/* Lateral displacement in 1/256 lines */
#define ILL_STE_REC_DISP_L(record) ILL_STE_REC_FIELD(record, ILL_STE_REC_DISP_L)
/* Peak NCC, Q1.15 */
#define ILL_STE_REC_NCC(record) ILL_STE_REC_FIELD(record, ILL_STE_REC_NCC)
/* Axial strain, 2^-12 per LSB */
#define ILL_STE_REC_STRAIN(record) ILL_STE_REC_FIELD(record, ILL_STE_REC_STRAIN)
#define ILL_STE_REC_FLAGS(record) ((uint32_t)(record) & 0x7u)

#endif
