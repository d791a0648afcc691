/* -----------------------------------------------------------------------------
 * pav_regs.h
 * Purchase-AVC register offsets, fields and reset values
 * -------------------------------------------------------------------------- */

#ifndef PAV_REGS_H
#define PAV_REGS_H

#include <stdint.h>

/* -----------------------------------------------------------------------------
 * Register offsets
 * -------------------------------------------------------------------------- */

#define PAV_ID                  0x000u
#define PAV_VERSION             0x004u
#define PAV_PARAMS              0x008u
#define PAV_CTRL                0x00Cu
#define PAV_STATUS              0x010u
#define PAV_IRQ_STATUS          0x014u
#define PAV_IRQ_ENABLE          0x018u
#define PAV_PIC_SIZE            0x040u
#define PAV_CODING              0x044u
#define PAV_QP                  0x048u
#define PAV_GOP                 0x04Cu
#define PAV_RC_MODE             0x050u
#define PAV_RC_BITRATE          0x054u
#define PAV_RC_CPB_SIZE         0x058u
#define PAV_SKIP_THRESHOLD      0x05Cu
#define PAV_EXIT_THRESHOLD      0x060u
#define PAV_IPCM_LIMIT          0x064u
#define PAV_SRC_LUMA            0x080u
#define PAV_SRC_CHROMA          0x084u
#define PAV_SRC_STRIDE          0x088u
#define PAV_REF_LUMA            0x08Cu
#define PAV_REF_CHROMA          0x090u
#define PAV_REC_LUMA            0x094u
#define PAV_REC_CHROMA          0x098u
#define PAV_PIC_STRIDE          0x09Cu
#define PAV_JOB_FLAGS           0x0A0u
#define PAV_JOB_PUSH            0x0A4u
#define PAV_RING_BASE           0x0C0u
#define PAV_RING_SIZE           0x0C4u
#define PAV_RING_RDPTR          0x0C8u
#define PAV_RING_WRPTR          0x0CCu
#define PAV_STAT_INFO           0x100u
#define PAV_STAT_OFFSET         0x104u
#define PAV_STAT_BYTES          0x108u
#define PAV_STAT_POP            0x10Cu
#define PAV_ERR_ADDR            0x110u
#define PAV_ERR_INFO            0x114u
#define PAV_FRAME_COUNT         0x118u

/* -----------------------------------------------------------------------------
 * Reset values
 * -------------------------------------------------------------------------- */

#define PAV_ID_RESET             0x50415643u
#define PAV_VERSION_RESET        0x00010000u
#define PAV_STATUS_RESET         0x00001000u
#define PAV_PIC_SIZE_RESET       0x04380780u
#define PAV_QP_RESET             0x33001C1Au
#define PAV_RC_MODE_RESET        0x00021E00u
#define PAV_SKIP_THRESHOLD_RESET 0x00800200u
#define PAV_IPCM_LIMIT_RESET     0x00000C80u

/* -----------------------------------------------------------------------------
 * Field shifts and masks
 * -------------------------------------------------------------------------- */

/* VERSION */
#define PAV_VERSION_MINOR_SHIFT          0u
#define PAV_VERSION_MINOR_MASK           0x0000FFFFu
#define PAV_VERSION_MAJOR_SHIFT          16u
#define PAV_VERSION_MAJOR_MASK           0xFFFF0000u

/* PARAMS */
#define PAV_PARAMS_MAX_WIDTH_SHIFT       0u
#define PAV_PARAMS_MAX_WIDTH_MASK        0x00000FFFu
#define PAV_PARAMS_SEARCH_RANGE_X_SHIFT  16u
#define PAV_PARAMS_SEARCH_RANGE_X_MASK   0x007F0000u
#define PAV_PARAMS_AXI_DATA_WIDTH_SHIFT  24u
#define PAV_PARAMS_AXI_DATA_WIDTH_MASK   0xFF000000u

/* CTRL */
#define PAV_CTRL_ENABLE_SHIFT            0u
#define PAV_CTRL_ENABLE_MASK             0x00000001u

/* STATUS */
#define PAV_STATUS_FRAME_ACTIVE_SHIFT    0u
#define PAV_STATUS_FRAME_ACTIVE_MASK     0x00000001u
#define PAV_STATUS_RING_STALLED_SHIFT    1u
#define PAV_STATUS_RING_STALLED_MASK     0x00000002u
#define PAV_STATUS_JOB_LEVEL_SHIFT       4u
#define PAV_STATUS_JOB_LEVEL_MASK        0x00000070u
#define PAV_STATUS_STATUS_LEVEL_SHIFT    8u
#define PAV_STATUS_STATUS_LEVEL_MASK     0x00000700u
#define PAV_STATUS_IDLE_SHIFT            12u
#define PAV_STATUS_IDLE_MASK             0x00001000u

/* IRQ_STATUS and IRQ_ENABLE */
#define PAV_IRQ_FRAME_DONE_SHIFT         0u
#define PAV_IRQ_FRAME_DONE_MASK          0x00000001u
#define PAV_IRQ_FRAME_ERROR_SHIFT        1u
#define PAV_IRQ_FRAME_ERROR_MASK         0x00000002u
#define PAV_IRQ_RING_STALL_SHIFT         2u
#define PAV_IRQ_RING_STALL_MASK          0x00000004u

/* PIC_SIZE */
#define PAV_PIC_SIZE_WIDTH_SHIFT         0u
#define PAV_PIC_SIZE_WIDTH_MASK          0x00000FFFu
#define PAV_PIC_SIZE_HEIGHT_SHIFT        16u
#define PAV_PIC_SIZE_HEIGHT_MASK         0x0FFF0000u

/* CODING, offsets in two's complement */
#define PAV_CODING_ENTROPY_MODE_SHIFT      0u
#define PAV_CODING_ENTROPY_MODE_MASK       0x00000001u
#define PAV_CODING_DEBLOCK_IDC_SHIFT       1u
#define PAV_CODING_DEBLOCK_IDC_MASK        0x00000006u
#define PAV_CODING_ALPHA_OFFSET_DIV2_SHIFT 4u
#define PAV_CODING_ALPHA_OFFSET_DIV2_MASK  0x000000F0u
#define PAV_CODING_BETA_OFFSET_DIV2_SHIFT  8u
#define PAV_CODING_BETA_OFFSET_DIV2_MASK   0x00000F00u
#define PAV_CODING_CHROMA_QP_OFFSET_SHIFT  16u
#define PAV_CODING_CHROMA_QP_OFFSET_MASK   0x001F0000u
#define PAV_ENTROPY_CAVLC                  0u
#define PAV_ENTROPY_CABAC                  1u

/* QP */
#define PAV_QP_I_SHIFT                   0u
#define PAV_QP_I_MASK                    0x0000003Fu
#define PAV_QP_P_SHIFT                   8u
#define PAV_QP_P_MASK                    0x00003F00u
#define PAV_QP_MIN_SHIFT                 16u
#define PAV_QP_MIN_MASK                  0x003F0000u
#define PAV_QP_MAX_SHIFT                 24u
#define PAV_QP_MAX_MASK                  0x3F000000u

/* GOP */
#define PAV_GOP_IDR_PERIOD_SHIFT         0u
#define PAV_GOP_IDR_PERIOD_MASK          0x0000FFFFu
#define PAV_GOP_REFRESH_ENABLE_SHIFT     16u
#define PAV_GOP_REFRESH_ENABLE_MASK      0x00010000u

/* RC_MODE */
#define PAV_RC_MODE_MODE_SHIFT           0u
#define PAV_RC_MODE_MODE_MASK            0x00000003u
#define PAV_RC_MODE_FRAME_RATE_SHIFT     8u
#define PAV_RC_MODE_FRAME_RATE_MASK      0x0000FF00u
#define PAV_RC_MODE_MB_QP_BOUND_SHIFT    16u
#define PAV_RC_MODE_MB_QP_BOUND_MASK     0x000F0000u
#define PAV_RC_FIXED_QP                  0u
#define PAV_RC_CBR                       1u
#define PAV_RC_VBR                       2u

/* SKIP_THRESHOLD */
#define PAV_SKIP_THRESHOLD_LUMA_SHIFT    0u
#define PAV_SKIP_THRESHOLD_LUMA_MASK     0x0000FFFFu
#define PAV_SKIP_THRESHOLD_CHROMA_SHIFT  16u
#define PAV_SKIP_THRESHOLD_CHROMA_MASK   0xFFFF0000u

/* EXIT_THRESHOLD, IPCM_LIMIT, SRC_STRIDE, PIC_STRIDE */
#define PAV_EXIT_THRESHOLD_MASK          0x0000FFFFu
#define PAV_IPCM_LIMIT_MASK              0x0000FFFFu
#define PAV_STRIDE_MASK                  0x0000FFFFu

/* JOB_FLAGS */
#define PAV_JOB_FLAGS_FORCE_IDR_SHIFT    0u
#define PAV_JOB_FLAGS_FORCE_IDR_MASK     0x00000001u

/* STAT_INFO, VALID reads 1 on every read that succeeds */
#define PAV_STAT_INFO_VALID_SHIFT        0u
#define PAV_STAT_INFO_VALID_MASK         0x00000001u
#define PAV_STAT_INFO_FRAME_TYPE_SHIFT   1u
#define PAV_STAT_INFO_FRAME_TYPE_MASK    0x00000006u
#define PAV_STAT_INFO_FRAME_NUM_SHIFT    4u
#define PAV_STAT_INFO_FRAME_NUM_MASK     0x000000F0u
#define PAV_STAT_INFO_QP_SHIFT           8u
#define PAV_STAT_INFO_QP_MASK            0x00003F00u
#define PAV_STAT_INFO_AXI_ERROR_SHIFT    16u
#define PAV_STAT_INFO_AXI_ERROR_MASK     0x00010000u
#define PAV_STAT_INFO_RING_STALLED_SHIFT 17u
#define PAV_STAT_INFO_RING_STALLED_MASK  0x00020000u
#define PAV_STAT_INFO_ABORTED_SHIFT      18u
#define PAV_STAT_INFO_ABORTED_MASK       0x00040000u
#define PAV_FRAME_TYPE_IDR               0u
#define PAV_FRAME_TYPE_I                 1u  /* not produced */
#define PAV_FRAME_TYPE_P                 2u

/* ERR_INFO */
#define PAV_ERR_INFO_CHANNEL_SHIFT       0u
#define PAV_ERR_INFO_CHANNEL_MASK        0x00000003u
#define PAV_ERR_INFO_RESP_SHIFT          4u
#define PAV_ERR_INFO_RESP_MASK           0x00000030u
#define PAV_ERR_INFO_ID_SHIFT            8u
#define PAV_ERR_INFO_ID_MASK             0x00000F00u
#define PAV_ERR_CHANNEL_READ             1u
#define PAV_ERR_CHANNEL_WRITE            2u
#define PAV_ERR_RESP_SLVERR              2u
#define PAV_ERR_RESP_DECERR              3u

/* -----------------------------------------------------------------------------
 * Limits
 * -------------------------------------------------------------------------- */

#define PAV_JOB_DEPTH                    4u
#define PAV_STATUS_DEPTH                 4u
#define PAV_ADDRESS_ALIGN                64u
#define PAV_RING_MIN_SIZE                256u
#define PAV_RESET_MIN_CYCLES             16u
#define PAV_MIN_DIMENSION                16u
#define PAV_MAX_HEIGHT                   2048u
#define PAV_NARROW_MAX_WIDTH             1280u  /* AXI_DATA_WIDTH 64 */
#define PAV_NARROW_MAX_HEIGHT            720u   /* AXI_DATA_WIDTH 64 */
#define PAV_QP_MAX_VALUE                 51u
#define PAV_MB_QP_BOUND_MAX              6u
#define PAV_DEBLOCK_IDC_MAX              2u
#define PAV_DBK_OFFSET_MIN               (-6)
#define PAV_DBK_OFFSET_MAX               6
#define PAV_CHROMA_QP_OFFSET_MIN         (-12)
#define PAV_CHROMA_QP_OFFSET_MAX         12

/* Field helpers */
#define PAV_FIELD_GET(value, name) (((value) & name##_MASK) >> name##_SHIFT)
#define PAV_FIELD_SET(field, name) (((uint32_t)(field) << name##_SHIFT) & name##_MASK)

#endif /* PAV_REGS_H */
