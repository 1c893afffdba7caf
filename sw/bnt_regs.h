#ifndef BNT_REGS_H
#define BNT_REGS_H

#include <assert.h>
#include <stddef.h>
#include <stdint.h>

/* register offsets */
#define BNT_ID                0x000u
#define BNT_CAPS              0x004u
#define BNT_FIELD             0x008u
#define BNT_CTRL              0x010u
#define BNT_STATUS            0x014u
#define BNT_RING_BASE_LO      0x020u
#define BNT_RING_BASE_HI      0x024u
#define BNT_RING_SIZE         0x028u
#define BNT_RING_HEAD         0x02Cu
#define BNT_RING_TAIL         0x030u
#define BNT_IRQ_STATUS        0x040u
#define BNT_IRQ_ENABLE        0x044u
#define BNT_LAST_STATUS       0x048u
#define BNT_LAST_INDEX        0x04Cu
#define BNT_QERR_INFO         0x050u
#define BNT_QERR_ADDR_LO      0x054u
#define BNT_QERR_ADDR_HI      0x058u
#define BNT_PERF_CYCLES_LO    0x060u
#define BNT_PERF_CYCLES_HI    0x064u
#define BNT_PERF_LANE_OPS_LO  0x068u
#define BNT_PERF_LANE_OPS_HI  0x06Cu
#define BNT_PERF_JOBS         0x070u
#define BNT_PERF_CTRL         0x074u
#define BNT_PERF_SCALE_OPS_LO 0x078u
#define BNT_PERF_SCALE_OPS_HI 0x07Cu
#define BNT_PERF_STALL_AR_LO  0x080u
#define BNT_PERF_STALL_AR_HI  0x084u
#define BNT_PERF_STALL_R_LO   0x088u
#define BNT_PERF_STALL_R_HI   0x08Cu
#define BNT_PERF_STALL_AW_LO  0x090u
#define BNT_PERF_STALL_AW_HI  0x094u
#define BNT_PERF_STALL_W_LO   0x098u
#define BNT_PERF_STALL_W_HI   0x09Cu
#define BNT_PERF_STALL_B_LO   0x0A0u
#define BNT_PERF_STALL_B_HI   0x0A4u

/* ID */
#define BNT_ID_VALUE          0x424E5401u

/* CAPS */
#define BNT_CAPS_LANES_SHIFT       0u
#define BNT_CAPS_LANES_MASK        0x000000FFu
#define BNT_CAPS_LOG_ONCHIP_SHIFT  8u
#define BNT_CAPS_LOG_ONCHIP_MASK   0x0000FF00u
#define BNT_CAPS_MAX_LOG_N_SHIFT   16u
#define BNT_CAPS_MAX_LOG_N_MASK    0x00FF0000u

/* FIELD */
#define BNT_FIELD_WIDTH_SHIFT      0u
#define BNT_FIELD_WIDTH_MASK       0x0000FFFFu

/* CTRL */
#define BNT_CTRL_ENABLE            0x00000001u
#define BNT_CTRL_ABORT             0x00000002u

/* STATUS */
#define BNT_STATUS_BUSY            0x00000001u
#define BNT_STATUS_QUEUE_ERROR     0x00000002u
#define BNT_STATUS_JOBS_SHIFT      4u
#define BNT_STATUS_JOBS_MASK       0x00000070u

/* ring registers */
#define BNT_RING_BASE_LO_MASK      0xFFFFFF80u
#define BNT_RING_INDEX_MASK        0x0000FFFFu

/* IRQ_STATUS and IRQ_ENABLE */
#define BNT_IRQ_JOB_DONE           0x00000001u
#define BNT_IRQ_JOB_ERROR          0x00000002u
#define BNT_IRQ_QUEUE_ERROR        0x00000004u
#define BNT_IRQ_ALL                0x00000007u

/* QERR_INFO */
#define BNT_QERR_CHANNEL           0x00000001u
#define BNT_QERR_CHANNEL_FETCH     0u
#define BNT_QERR_CHANNEL_STATUS    1u
#define BNT_QERR_RESP_SHIFT        1u
#define BNT_QERR_RESP_MASK         0x00000006u
#define BNT_QERR_INDEX_SHIFT       16u
#define BNT_QERR_INDEX_MASK        0xFFFF0000u

/* PERF_CTRL */
#define BNT_PERF_CTRL_CLEAR        0x00000001u

/* AXI responses in status words and QERR_INFO */
#define BNT_RESP_SLVERR            2u
#define BNT_RESP_DECERR            3u

/* descriptor CTRL word */
#define BNT_DESC_OPCODE_SHIFT      0u
#define BNT_DESC_OPCODE_MASK       0x00000003u
#define BNT_DESC_COSET             0x00000004u
#define BNT_DESC_LAYOUT_BITREV     0x00000008u
#define BNT_DESC_LOG_N_SHIFT       4u
#define BNT_DESC_LOG_N_MASK        0x000001F0u
#define BNT_DESC_IRQ               0x00000200u

#define BNT_OP_FORWARD             0u
#define BNT_OP_INVERSE             1u
#define BNT_OP_POINTWISE           2u

/* status word */
#define BNT_JOB_CODE_SHIFT         0u
#define BNT_JOB_CODE_MASK          0x0000000Fu
#define BNT_JOB_CHANNEL            0x00000010u
#define BNT_JOB_CHANNEL_READ       0u
#define BNT_JOB_CHANNEL_WRITE      1u
#define BNT_JOB_RESP_SHIFT         5u
#define BNT_JOB_RESP_MASK          0x00000060u
#define BNT_JOB_INDEX_SHIFT        8u
#define BNT_JOB_INDEX_MASK         0xFFFFFF00u

#define BNT_JOB_DONE               1u
#define BNT_JOB_BAD_ROOT           2u
#define BNT_JOB_NON_CANONICAL      3u
#define BNT_JOB_AXI_ERROR          4u
#define BNT_JOB_ABORTED            5u
#define BNT_JOB_BAD_DESC           6u

/* memory layout */
#define BNT_DESC_BYTES             128u
#define BNT_RING_ALIGN             128u
#define BNT_ELEMENT_BYTES          32u
#define BNT_DATA_ALIGN             64u
#define BNT_FOUR_STEP_ALIGN        256u

/* Every field is little-endian, so the struct matches memory only on a
   little-endian host. Wide values are held least significant word first. */
struct bnt_desc {
  uint32_t ctrl;
  uint32_t status;
  uint64_t err_addr;
  uint64_t src;
  uint64_t dst;
  uint64_t src2;
  uint64_t reserved[3];
  uint64_t root[4];
  uint64_t coset_gen[4];
};

static_assert(sizeof(struct bnt_desc) == BNT_DESC_BYTES, "descriptor size");
static_assert(offsetof(struct bnt_desc, status) == 4, "STATUS at byte 4");
static_assert(offsetof(struct bnt_desc, err_addr) == 8, "ERR_ADDR at byte 8");
static_assert(offsetof(struct bnt_desc, src) == 16, "SRC at byte 16");
static_assert(offsetof(struct bnt_desc, dst) == 24, "DST at byte 24");
static_assert(offsetof(struct bnt_desc, src2) == 32, "SRC2 at byte 32");
static_assert(offsetof(struct bnt_desc, root) == 64, "ROOT at byte 64");
static_assert(offsetof(struct bnt_desc, coset_gen) == 96, "COSET_GEN at byte 96");

#endif
