#ifndef BNT_MSM_REGS_H
#define BNT_MSM_REGS_H

#include <assert.h>
#include <stddef.h>
#include <stdint.h>

/* register offsets */
#define BNT_MSM_ID                  0x000u
#define BNT_MSM_CAPS                0x004u
#define BNT_MSM_FIELD               0x008u
#define BNT_MSM_SCALAR              0x00Cu
#define BNT_MSM_CTRL                0x010u
#define BNT_MSM_STATUS              0x014u
#define BNT_MSM_RING_BASE_LO        0x020u
#define BNT_MSM_RING_BASE_HI        0x024u
#define BNT_MSM_RING_SIZE           0x028u
#define BNT_MSM_RING_HEAD           0x02Cu
#define BNT_MSM_RING_TAIL           0x030u
#define BNT_MSM_IRQ_STATUS          0x040u
#define BNT_MSM_IRQ_ENABLE          0x044u
#define BNT_MSM_LAST_STATUS         0x048u
#define BNT_MSM_LAST_INDEX          0x04Cu
#define BNT_MSM_QERR_INFO           0x050u
#define BNT_MSM_QERR_ADDR_LO        0x054u
#define BNT_MSM_QERR_ADDR_HI        0x058u
#define BNT_MSM_PERF_CYCLES_LO      0x060u
#define BNT_MSM_PERF_CYCLES_HI      0x064u
#define BNT_MSM_PERF_ADDS_LO        0x068u
#define BNT_MSM_PERF_ADDS_HI        0x06Cu
#define BNT_MSM_PERF_JOBS           0x070u
#define BNT_MSM_PERF_CTRL           0x074u
#define BNT_MSM_PERF_ACC_CYCLES_LO  0x078u
#define BNT_MSM_PERF_ACC_CYCLES_HI  0x07Cu
#define BNT_MSM_PERF_STALL_AR_LO    0x080u
#define BNT_MSM_PERF_STALL_AR_HI    0x084u
#define BNT_MSM_PERF_STALL_R_LO     0x088u
#define BNT_MSM_PERF_STALL_R_HI     0x08Cu
#define BNT_MSM_PERF_STALL_AW_LO    0x090u
#define BNT_MSM_PERF_STALL_AW_HI    0x094u
#define BNT_MSM_PERF_STALL_W_LO     0x098u
#define BNT_MSM_PERF_STALL_W_HI     0x09Cu
#define BNT_MSM_PERF_STALL_B_LO     0x0A0u
#define BNT_MSM_PERF_STALL_B_HI     0x0A4u
#define BNT_MSM_PERF_ACC_ADDS_LO    0x0A8u
#define BNT_MSM_PERF_ACC_ADDS_HI    0x0ACu
#define BNT_MSM_JERR_INFO           0x0B0u
#define BNT_MSM_JERR_ADDR_LO        0x0B4u
#define BNT_MSM_JERR_ADDR_HI        0x0B8u
#define BNT_MSM_PERF_RETRIES_LO     0x0C0u
#define BNT_MSM_PERF_RETRIES_HI     0x0C4u

/* ID */
#define BNT_MSM_ID_VALUE            0x424E4D01u

/* CAPS */
#define BNT_MSM_CAPS_WINDOW_BITS_SHIFT       0u
#define BNT_MSM_CAPS_WINDOW_BITS_MASK        0x000000FFu
#define BNT_MSM_CAPS_WINDOWS_PER_PASS_SHIFT  8u
#define BNT_MSM_CAPS_WINDOWS_PER_PASS_MASK   0x0000FF00u
#define BNT_MSM_CAPS_REDUCE_SEGMENTS_SHIFT   16u
#define BNT_MSM_CAPS_REDUCE_SEGMENTS_MASK    0x00FF0000u
#define BNT_MSM_CAPS_WINDOWS_SHIFT           24u
#define BNT_MSM_CAPS_WINDOWS_MASK            0xFF000000u

/* FIELD and SCALAR */
#define BNT_MSM_FIELD_WIDTH_SHIFT   0u
#define BNT_MSM_FIELD_WIDTH_MASK    0x0000FFFFu
#define BNT_MSM_FIELD_CURVE_B_SHIFT 16u
#define BNT_MSM_FIELD_CURVE_B_MASK  0x00FF0000u
#define BNT_MSM_SCALAR_BITS_MASK    0x000001FFu

/* CTRL and STATUS */
#define BNT_MSM_CTRL_ENABLE         0x00000001u
#define BNT_MSM_CTRL_ABORT          0x00000002u
#define BNT_MSM_STATUS_BUSY         0x00000001u
#define BNT_MSM_STATUS_QUEUE_ERROR  0x00000002u

/* ring registers */
#define BNT_MSM_RING_BASE_LO_MASK   0xFFFFFFC0u
#define BNT_MSM_RING_INDEX_MASK     0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define BNT_MSM_IRQ_JOB_DONE        0x00000001u
#define BNT_MSM_IRQ_JOB_ERROR       0x00000002u
#define BNT_MSM_IRQ_QUEUE_ERROR     0x00000004u
#define BNT_MSM_IRQ_ALL             0x00000007u

/* QERR_INFO and JERR_INFO */
#define BNT_MSM_ERR_INFO_CHANNEL     0x00000001u
#define BNT_MSM_ERR_INFO_RESP_SHIFT  1u
#define BNT_MSM_ERR_INFO_RESP_MASK   0x00000006u
#define BNT_MSM_ERR_INFO_INDEX_SHIFT 16u
#define BNT_MSM_ERR_INFO_INDEX_MASK  0xFFFF0000u

/* PERF_CTRL */
#define BNT_MSM_PERF_CTRL_CLEAR     0x00000001u

/* descriptor CTRL word */
#define BNT_MSM_DESC_OPCODE_MASK    0x000000FFu
#define BNT_MSM_DESC_IRQ            0x00000100u
#define BNT_MSM_OP_MSM              1u

/* status word */
#define BNT_MSM_JOB_CODE_MASK       0x0000000Fu
#define BNT_MSM_JOB_CHANNEL         0x00000010u
#define BNT_MSM_JOB_RESP_SHIFT      5u
#define BNT_MSM_JOB_RESP_MASK       0x00000060u

#define BNT_MSM_JOB_DONE            1u
#define BNT_MSM_JOB_NON_CANONICAL   3u
#define BNT_MSM_JOB_AXI_ERROR       4u
#define BNT_MSM_JOB_ABORTED         5u
#define BNT_MSM_JOB_BAD_DESC        6u

/* ERR_INDEX word */
#define BNT_MSM_DESC_INDEX_MASK     0x03FFFFFFu
#define BNT_MSM_DESC_INDEX_SCALAR   0x40000000u
#define BNT_MSM_DESC_INDEX_POINT    0x80000000u

/* memory layout */
#define BNT_MSM_DESC_BYTES          64u
#define BNT_MSM_RING_ALIGN          64u
#define BNT_MSM_POINT_BYTES         128u
#define BNT_MSM_POINT_ALIGN         128u
#define BNT_MSM_POINT_INF_BIT       384u
#define BNT_MSM_SCALAR_BYTES        32u
#define BNT_MSM_SCALAR_ALIGN        64u
#define BNT_MSM_RESULT_BYTES        192u
#define BNT_MSM_RESULT_ALIGN        256u
#define BNT_MSM_MAX_N               (1u << 26)

/* Every field is little-endian, so the struct matches memory only on a
   little-endian host. */
struct bnt_msm_desc {
  uint32_t ctrl;
  uint32_t status;
  uint64_t err_addr;
  uint32_t err_index;
  uint32_t n;
  uint64_t points;
  uint64_t scalars;
  uint64_t result;
  uint64_t reserved[2];
};

static_assert(sizeof(struct bnt_msm_desc) == BNT_MSM_DESC_BYTES, "descriptor size");
static_assert(offsetof(struct bnt_msm_desc, status) == 4, "STATUS at byte 4");
static_assert(offsetof(struct bnt_msm_desc, err_addr) == 8, "ERR_ADDR at byte 8");
static_assert(offsetof(struct bnt_msm_desc, err_index) == 16, "ERR_INDEX at byte 16");
static_assert(offsetof(struct bnt_msm_desc, n) == 20, "N at byte 20");
static_assert(offsetof(struct bnt_msm_desc, points) == 24, "POINTS at byte 24");
static_assert(offsetof(struct bnt_msm_desc, scalars) == 32, "SCALARS at byte 32");
static_assert(offsetof(struct bnt_msm_desc, result) == 40, "RESULT at byte 40");

#endif
