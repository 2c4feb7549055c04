/* Plane-wave beamformer registers and descriptor */

#ifndef ILL_PWB_REGS_H
#define ILL_PWB_REGS_H

#include <stdint.h>

/* Register offsets */
#define ILL_PWB_ID 0x000u
#define ILL_PWB_VERSION 0x004u
#define ILL_PWB_CTRL 0x008u
#define ILL_PWB_SUBMIT_LO 0x00Cu
#define ILL_PWB_SUBMIT_HI 0x010u
#define ILL_PWB_STATUS 0x014u
#define ILL_PWB_IRQ_STATUS 0x018u
#define ILL_PWB_IRQ_ENABLE 0x01Cu
#define ILL_PWB_COMP_TAG 0x020u
#define ILL_PWB_COMP_STATUS 0x024u
#define ILL_PWB_COMP_SATURATED 0x028u
#define ILL_PWB_COMP_CYCLES 0x02Cu
#define ILL_PWB_COMP_BUSY 0x030u
#define ILL_PWB_DONE_COUNT 0x034u
#define ILL_PWB_ERR_ADDR_LO 0x038u
#define ILL_PWB_ERR_ADDR_HI 0x03Cu
#define ILL_PWB_FILL_CYCLES 0x040u
#define ILL_PWB_START_CYCLES 0x044u
#define ILL_PWB_STALL_CYCLES 0x048u
#define ILL_PWB_BANDS 0x04Cu

#define ILL_PWB_ID_VALUE 0x50574231u
#define ILL_PWB_VERSION_VALUE 0x00000010u

/* Register fields */
#define ILL_PWB_CTRL_RESUME (1u << 0)
#define ILL_PWB_CTRL_FLUSH (1u << 1)
#define ILL_PWB_CTRL_POP (1u << 2)
#define ILL_PWB_STATUS_BUSY (1u << 0)
#define ILL_PWB_STATUS_HALTED (1u << 1)
#define ILL_PWB_STATUS_CHECKING (1u << 2)
#define ILL_PWB_STATUS_QUEUE(v) (((v) >> 4) & 0xFu)
#define ILL_PWB_STATUS_COMP(v) (((v) >> 8) & 0xFu)
#define ILL_PWB_STATUS_SUBMIT(v) (((v) >> 12) & 0x3u)
#define ILL_PWB_IRQ_DONE (1u << 0)
#define ILL_PWB_IRQ_ABORT (1u << 1)
#define ILL_PWB_IRQ_REFUSED (1u << 2)
#define ILL_PWB_IRQ_IDLE (1u << 3)
#define ILL_PWB_COMP_CODE(v) ((v) & 0xFu)
#define ILL_PWB_COMP_ERR_RESP(v) (((v) >> 4) & 0x3u)
#define ILL_PWB_COMP_ERR_WRITE (1u << 6)
#define ILL_PWB_COMP_VALID (1u << 31)
#define ILL_PWB_BANDS_ROWS(v) ((v) & 0x1FFFu)
#define ILL_PWB_BANDS_COUNT(v) (((v) >> 16) & 0x1FFFu)

/* Submit codes */
#define ILL_PWB_SUBMIT_OK 0u
#define ILL_PWB_SUBMIT_FULL 1u
#define ILL_PWB_SUBMIT_ALIGN 2u

/* Completion codes */
#define ILL_PWB_CODE_DONE 0u
#define ILL_PWB_CODE_ANGLES 1u
#define ILL_PWB_CODE_SAMPLES 2u
#define ILL_PWB_CODE_ALIGN 3u
#define ILL_PWB_CODE_PITCH 4u
#define ILL_PWB_CODE_COLUMNS 5u
#define ILL_PWB_CODE_ROWS 6u
#define ILL_PWB_CODE_APERTURE 7u
#define ILL_PWB_CODE_OUT_STRIDE 8u
#define ILL_PWB_CODE_ADDRESS 9u
#define ILL_PWB_CODE_ROW_A 10u
#define ILL_PWB_CODE_COL_A 11u
#define ILL_PWB_CODE_ROW_FIT 12u
#define ILL_PWB_CODE_ABORTED 15u

/* Descriptor byte offsets */
#define ILL_PWB_DESC_BYTES 384u
#define ILL_PWB_DESC_TAG 0x000u
#define ILL_PWB_DESC_MODE 0x004u
#define ILL_PWB_DESC_CH_BASE_LO 0x008u
#define ILL_PWB_DESC_CH_BASE_HI 0x00Cu
#define ILL_PWB_DESC_CH_LINE_STRIDE 0x010u
#define ILL_PWB_DESC_CH_ANGLE_STRIDE 0x014u
#define ILL_PWB_DESC_SAMPLES 0x018u
#define ILL_PWB_DESC_T0 0x01Cu
#define ILL_PWB_DESC_PITCH 0x020u
#define ILL_PWB_DESC_X_FIRST 0x024u
#define ILL_PWB_DESC_COLUMNS 0x028u
#define ILL_PWB_DESC_ROWS 0x02Cu
#define ILL_PWB_DESC_APERTURE 0x030u
#define ILL_PWB_DESC_OUT_BASE_LO 0x040u
#define ILL_PWB_DESC_OUT_BASE_HI 0x044u
#define ILL_PWB_DESC_OUT_STRIDE 0x048u
#define ILL_PWB_DESC_APOD 0x060u
#define ILL_PWB_DESC_ORIGIN(a) (0x080u + 16u * (uint32_t)(a))
#define ILL_PWB_DESC_ROW_A(a) (0x084u + 16u * (uint32_t)(a))
#define ILL_PWB_DESC_COL_A(a) (0x088u + 16u * (uint32_t)(a))

/* Descriptor word fields */
#define ILL_PWB_MODE(angles, q2, shift) \
  (((uint32_t)(angles) & 0x1Fu) | (((uint32_t)(q2) & 1u) << 8) | (((uint32_t)(shift) & 0xFu) << 16))
#define ILL_PWB_ROWS(first, count) (((uint32_t)(first) & 0x1FFFu) | (((uint32_t)(count) & 0x1FFFu) << 16))
#define ILL_PWB_APERTURE(fnum16, amin) (((uint32_t)(fnum16) & 0x7Fu) | (((uint32_t)(amin) & 0x7Fu) << 16))

#endif
