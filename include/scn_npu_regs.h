/* ============================================================================
 * scn_npu_regs.h
 * Scioto-NPU registers and descriptor layout
 * ============================================================================
 */
#ifndef SCN_NPU_REGS_H
#define SCN_NPU_REGS_H

#include <stdint.h>

/* ----------------------------------------------------------------------------
 * Address map
 * ----------------------------------------------------------------------------
 */
#define SCN_NUM_CTX                 8u
#define SCN_PAGE_BYTES              0x1000u
#define SCN_MGR_PAGE                0x0000u
#define SCN_CTX_PAGE(c)             (0x1000u + (uint32_t)(c) * 0x1000u)

/* ----------------------------------------------------------------------------
 * Manager page, global registers
 * ----------------------------------------------------------------------------
 */
#define SCN_MGR_ID                  0x000u
#define SCN_MGR_QUANTUM             0x004u
#define SCN_MGR_LP_TAGS             0x008u
#define SCN_MGR_HP_WINDOW           0x00Cu
#define SCN_MGR_CTX_STATUS          0x010u

#define SCN_ID_VALUE                0x5C100100u

#define SCN_LP_TAGS_READ_SHIFT      0u
#define SCN_LP_TAGS_READ_MASK       0x0000003Fu
#define SCN_LP_TAGS_WRITE_SHIFT     8u
#define SCN_LP_TAGS_WRITE_MASK      0x00001F00u

#define SCN_CTX_STATUS_BUSY(c)      (1u << (c))
#define SCN_CTX_STATUS_IRQ(c)       (1u << (8u + (c)))

/* ----------------------------------------------------------------------------
 * Manager page, isolation registers of context c
 * ----------------------------------------------------------------------------
 */
#define SCN_MGR_CTX_BASE(c)         (0x100u + (uint32_t)(c) * 0x80u)
#define SCN_MGR_CTX_CTRL            0x00u
#define SCN_MGR_GRANULE_MASK        0x04u
#define SCN_MGR_STREAM_ID           0x08u
#define SCN_MGR_WDOG_LIMIT          0x0Cu
#define SCN_MGR_TB_RATE             0x10u
#define SCN_MGR_TB_DEPTH            0x14u
#define SCN_MGR_HP_BUDGET           0x18u
#define SCN_MGR_WIN_BASE_LO(w)      (0x20u + (uint32_t)(w) * 0x10u)
#define SCN_MGR_WIN_BASE_HI(w)      (0x24u + (uint32_t)(w) * 0x10u)
#define SCN_MGR_WIN_LIMIT_LO(w)     (0x28u + (uint32_t)(w) * 0x10u)
#define SCN_MGR_WIN_LIMIT_HI(w)     (0x2Cu + (uint32_t)(w) * 0x10u)

#define SCN_CTX_CTRL_ENABLE         (1u << 0)
#define SCN_CTX_CTRL_HIGH_PRIO      (1u << 1)
#define SCN_CTX_CTRL_WEIGHT_SHIFT   8u
#define SCN_CTX_CTRL_WEIGHT_MASK    0x00000F00u
#define SCN_CTX_CTRL_RESET          (1u << 16)

#define SCN_WIN_READ                (1u << 0)
#define SCN_WIN_WRITE               (1u << 1)

/* Counters of context c as seen from the manager page */
#define SCN_MGR_CTR_BASE(c)         (0x800u + (uint32_t)(c) * 0x20u)

/* ----------------------------------------------------------------------------
 * Context page
 * ----------------------------------------------------------------------------
 */
#define SCN_CTX_DOORBELL            0x000u
#define SCN_CTX_TAIL                0x004u
#define SCN_CTX_HEAD                0x008u
#define SCN_CTX_RETIRE              0x00Cu
#define SCN_CTX_RING_BASE_LO        0x010u
#define SCN_CTX_RING_BASE_HI        0x014u
#define SCN_CTX_RING_SIZE           0x018u
#define SCN_CTX_SAVE_BASE           0x01Cu
#define SCN_CTX_STATUS              0x020u
#define SCN_CTX_CONTROL             0x024u
#define SCN_CTX_IRQ_STATUS          0x028u
#define SCN_CTX_IRQ_ENABLE          0x02Cu
#define SCN_CTX_FAULT_CAUSE         0x030u
#define SCN_CTX_FAULT_ADDR_LO       0x034u
#define SCN_CTX_FAULT_ADDR_HI       0x038u
#define SCN_CTX_BUSY_LO             0x040u
#define SCN_CTX_BUSY_HI             0x044u
#define SCN_CTX_STALL_LO            0x048u
#define SCN_CTX_STALL_HI            0x04Cu
#define SCN_CTX_RD_BYTES_LO         0x050u
#define SCN_CTX_RD_BYTES_HI         0x054u
#define SCN_CTX_WR_BYTES_LO         0x058u
#define SCN_CTX_WR_BYTES_HI         0x05Cu

#define SCN_PTR_MASK                0x00001FFFu

#define SCN_STATUS_STATE_MASK       0x00000007u
#define SCN_STATUS_BUSY             (1u << 3)
#define SCN_STATE_DISABLED          0u
#define SCN_STATE_SCRUBBING         1u
#define SCN_STATE_ACTIVE            2u
#define SCN_STATE_FAULTED           3u
#define SCN_STATE_RESETTING         4u

#define SCN_CONTROL_RESET           (1u << 0)

#define SCN_IRQ_DONE                (1u << 0)
#define SCN_IRQ_FAULT               (1u << 1)

#define SCN_FAULT_CAUSE_MASK        0x0000000Fu
#define SCN_FAULT_UNIT_SHIFT        4u
#define SCN_FAULT_UNIT_MASK         0x000000F0u
#define SCN_FAULT_OVERFLOW          (1u << 8)
#define SCN_FAULT_DESC_SHIFT        16u
#define SCN_FAULT_DESC_MASK         0x0FFF0000u

#define SCN_CAUSE_WINDOW            1u
#define SCN_CAUSE_PARTITION         2u
#define SCN_CAUSE_MALFORMED         3u
#define SCN_CAUSE_WATCHDOG          4u
#define SCN_CAUSE_SLVERR            5u
#define SCN_CAUSE_DECERR            6u

#define SCN_UNIT_CMD                2u
#define SCN_UNIT_SCHED              3u
#define SCN_UNIT_DMA                4u
#define SCN_UNIT_SPAD               5u

#define SCN_MAL_OPCODE              1u
#define SCN_MAL_RESERVED            2u
#define SCN_MAL_DIMENSION           3u
#define SCN_MAL_FORMAT              4u
#define SCN_MAL_ALIGN               5u
#define SCN_MAL_EVENT               6u
#define SCN_MAL_PARTITION           7u
#define SCN_MAL_SCALE_PITCH         8u
#define SCN_MAL_OVERRUN             9u
#define SCN_MAL_EVENT_OVF           10u

/* ----------------------------------------------------------------------------
 * Descriptor header (word 0)
 * ----------------------------------------------------------------------------
 */
#define SCN_OP_NOP                  0u
#define SCN_OP_DMA_LOAD             1u
#define SCN_OP_DMA_STORE            2u
#define SCN_OP_GEMM                 3u
#define SCN_OP_CONV                 4u
#define SCN_OP_ATTN                 5u
#define SCN_OP_VECTOR               6u

#define SCN_HDR_FENCE               (1u << 4)
#define SCN_HDR_IRQ                 (1u << 5)
#define SCN_HDR_WAIT_EN             (1u << 6)
#define SCN_HDR_SIGNAL_EN           (1u << 7)
#define SCN_HDR_WAIT_EVENT(e)       (((uint32_t)(e) & 0xFu) << 8)
#define SCN_HDR_SIGNAL_EVENT(e)     (((uint32_t)(e) & 0xFu) << 12)
#define SCN_HDR_SUBOP(s)            (((uint32_t)(s) & 0xFFu) << 24)

/* ----------------------------------------------------------------------------
 * Formats (GEMM word 1)
 * ----------------------------------------------------------------------------
 */
#define SCN_ELEM_INT8               0u
#define SCN_ELEM_E4M3               1u
#define SCN_ELEM_E5M2               2u
#define SCN_ELEM_E2M1               3u

#define SCN_SCALE_NONE              0u
#define SCN_SCALE_E8M0_32           1u
#define SCN_SCALE_E4M3_16           2u

#define SCN_OUT_FP32                0u
#define SCN_OUT_INT8                1u
#define SCN_OUT_MXFP8_E4M3          2u
#define SCN_OUT_MXFP8_E5M2          3u
#define SCN_OUT_MXFP4               4u
#define SCN_OUT_E2M1_E4M3_16        5u

#define SCN_FMT_A(f)                (((uint32_t)(f) & 0x7u) << 0)
#define SCN_FMT_B(f)                (((uint32_t)(f) & 0x7u) << 3)
#define SCN_FMT_SCALE_MODE(m)       (((uint32_t)(m) & 0x3u) << 6)
#define SCN_FMT_OUT(o)              (((uint32_t)(o) & 0xFu) << 8)
#define SCN_FMT_B_KN                (1u << 12)
#define SCN_FMT_BIAS_EN             (1u << 13)
#define SCN_FMT_COL_SCALE_EN        (1u << 14)
#define SCN_FMT_RELU                (1u << 15)
#define SCN_FMT_GELU                (1u << 16)

/* ----------------------------------------------------------------------------
 * Scratchpad fields of CONV, ATTN and VECTOR (16-bit, 16-byte units)
 * ----------------------------------------------------------------------------
 */
#define SCN_SPAD_UNITS(a)           (((uint32_t)(a) >> 4) & 0xFFFFu)
#define SCN_PACK16(lo, hi)          (((uint32_t)(lo) & 0xFFFFu) | (((uint32_t)(hi) & 0xFFFFu) << 16))
#define SCN_ADDR_PITCH(a, p)        SCN_PACK16(SCN_SPAD_UNITS(a), (p))

/* ----------------------------------------------------------------------------
 * CONV fields (word 1 uses the GEMM format macros, without B_KN)
 * ----------------------------------------------------------------------------
 */
#define SCN_CONV_IH_IW(h, w)        SCN_PACK16((h), (w))
#define SCN_CONV_OC_GROUPS(n, g)    SCN_PACK16((n), (g))
#define SCN_CONV_KERNEL(kh, kw, sh, sw, dh, dw) \
  (((uint32_t)(kh) & 0xFFu) | (((uint32_t)(kw) & 0xFFu) << 8) | \
   (((uint32_t)(sh) & 0xFu) << 16) | (((uint32_t)(sw) & 0xFu) << 20) | \
   (((uint32_t)(dh) & 0xFu) << 24) | (((uint32_t)(dw) & 0xFu) << 28))
#define SCN_CONV_PAD(t, b, l, r) \
  (((uint32_t)(t) & 0xFFu) | (((uint32_t)(b) & 0xFFu) << 8) | \
   (((uint32_t)(l) & 0xFFu) << 16) | (((uint32_t)(r) & 0xFFu) << 24))
#define SCN_CONV_CH_PITCH_ALIGN     32u

/* Output size along one axis of CONV and DWCONV */
#define SCN_CONV_OUT_DIM(in, pad_lo, pad_hi, k, stride, dil) \
  (((uint32_t)(in) + (uint32_t)(pad_lo) + (uint32_t)(pad_hi) - \
    (uint32_t)(dil) * ((uint32_t)(k) - 1u) - 1u) / (uint32_t)(stride) + 1u)

/* ----------------------------------------------------------------------------
 * ATTN fields
 * ----------------------------------------------------------------------------
 */
#define SCN_ATTN_V_FMT(f)           (((uint32_t)(f) & 0x7u) << 12)
#define SCN_ATTN_LQ_LK(q, k)        SCN_PACK16((q), (k))
#define SCN_ATTN_TILE               32u

#define SCN_ATTN_SCRATCH_P          0x000u
#define SCN_ATTN_SCRATCH_P_SCALE    0x400u
#define SCN_ATTN_SCRATCH_ROWS       0x600u
#define SCN_ATTN_SCRATCH_OUT        0x800u
#define SCN_ATTN_SCRATCH_BYTES(d)   (0x800u + 128u * (uint32_t)(d))

/* ----------------------------------------------------------------------------
 * VECTOR fields (BIAS_EN, RELU and GELU as in GEMM word 1)
 * ----------------------------------------------------------------------------
 */
#define SCN_VEC_ELEMENTWISE         1u
#define SCN_VEC_SOFTMAX             2u
#define SCN_VEC_LAYERNORM           3u
#define SCN_VEC_DWCONV              4u

#define SCN_VEC_IN_FMT(f)           (((uint32_t)(f) & 0xFu) << 0)
#define SCN_VEC_SCALE_EN            (1u << 14)
#define SCN_VEC_ROWS_COLS(r, c)     SCN_PACK16((r), (c))
#define SCN_VEC_ROW_LANES_MAX       32u

/* ----------------------------------------------------------------------------
 * Descriptor images
 * ----------------------------------------------------------------------------
 */
typedef struct {
  uint32_t hdr;
  uint32_t mem_addr_lo;
  uint32_t mem_addr_hi;
  uint32_t spad_addr;
  uint32_t row_bytes;
  uint32_t rows_planes;        /* [15:0] rows, [31:16] planes */
  uint32_t mem_row_stride;
  uint32_t mem_plane_stride;
  uint32_t spad_row_stride;
  uint32_t spad_plane_stride;
  uint32_t reserved[6];
} scn_desc_dma_t;

typedef struct {
  uint32_t hdr;
  uint32_t fmt;
  uint32_t m_n;                /* [15:0] M, [31:16] N */
  uint32_t k;
  uint32_t a_addr;
  uint32_t b_addr;
  uint32_t out_addr;
  uint32_t a_b_pitch;          /* [15:0] A, [31:16] B, 16-byte units */
  uint32_t out_pitch;          /* [15:0], 16-byte units */
  uint32_t a_scale_addr;
  uint32_t b_scale_addr;
  uint32_t out_scale_addr;
  uint32_t scale_pitch;        /* [15:0] A and C, [31:16] B, 16-byte units */
  uint32_t bias_addr;
  uint32_t col_scale_or_tsa;   /* column scales (INT8) or tensor scale A */
  uint32_t tensor_scale_b;
} scn_desc_gemm_t;

typedef struct {
  uint32_t hdr;
  uint32_t fmt;
  uint32_t ih_iw;              /* [15:0] IH, [31:16] IW */
  uint32_t oc_groups;          /* [15:0] OC per group, [31:16] GROUPS */
  uint32_t kernel;             /* KH, KW, strides, dilations */
  uint32_t pad;                /* top, bottom, left, right */
  uint32_t ch_pixel_pitch;     /* [15:0] CH_PITCH, [31:16] input pixel pitch */
  uint32_t in;                 /* [15:0] address, [31:16] row pitch */
  uint32_t w;                  /* [15:0] address, [31:16] row pitch */
  uint32_t out;                /* [15:0] address, [31:16] pixel pitch */
  uint32_t in_scale;           /* [15:0] address, [31:16] plane pitch */
  uint32_t w_scale;            /* [15:0] address, [31:16] block pitch */
  uint32_t out_scale;          /* [15:0] address, [31:16] plane pitch */
  uint32_t bias_col_scale;     /* [15:0] bias, [31:16] column scales */
  uint32_t tensor_scale_in;
  uint32_t tensor_scale_w;
} scn_desc_conv_t;

typedef struct {
  uint32_t hdr;
  uint32_t fmt;
  uint32_t lq_lk;              /* [15:0] LQ, [31:16] LK */
  uint32_t d;                  /* [15:0] head dimension */
  uint32_t q;                  /* [15:0] address, [31:16] row pitch */
  uint32_t k;
  uint32_t v;
  uint32_t out;
  uint32_t q_scale;            /* [15:0] address, [31:16] block pitch */
  uint32_t k_scale;
  uint32_t v_scale;
  uint32_t out_scale;
  uint32_t softmax_scale;      /* FP32 */
  uint32_t scratch;            /* [15:0] address */
  uint32_t reserved[2];
} scn_desc_attn_t;

typedef struct {
  uint32_t hdr;                /* SUBOP in [31:24] */
  uint32_t fmt;
  uint32_t rows_cols;          /* [15:0] ROWS or IH, [31:16] COLS or IW */
  uint32_t channels;           /* [15:0] DWCONV channels */
  uint32_t kernel;             /* DWCONV, as CONV */
  uint32_t pad;                /* DWCONV, as CONV */
  uint32_t in;                 /* [15:0] address, [31:16] row pitch */
  uint32_t out;                /* [15:0] address, [31:16] row pitch */
  uint32_t in_scale;           /* [15:0] address, [31:16] block pitch */
  uint32_t out_scale;          /* [15:0] address, [31:16] block pitch */
  uint32_t param;              /* [15:0] scale or gamma, [31:16] bias or beta */
  uint32_t w_pixel_pitch;      /* [15:0] DWCONV kernels, [31:16] pixel pitch */
  uint32_t eps;                /* FP32 */
  uint32_t reserved[3];
} scn_desc_vector_t;

#if defined(__STDC_VERSION__) && __STDC_VERSION__ >= 201112L
_Static_assert(sizeof(scn_desc_dma_t) == 64, "DMA descriptor is 64 bytes");
_Static_assert(sizeof(scn_desc_gemm_t) == 64, "GEMM descriptor is 64 bytes");
_Static_assert(sizeof(scn_desc_conv_t) == 64, "CONV descriptor is 64 bytes");
_Static_assert(sizeof(scn_desc_attn_t) == 64, "ATTN descriptor is 64 bytes");
_Static_assert(sizeof(scn_desc_vector_t) == 64, "VECTOR descriptor is 64 bytes");
#endif

#endif /* SCN_NPU_REGS_H */
