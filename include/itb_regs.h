/* Itabuna-G2D register map, descriptor layout and codes */
#ifndef ITB_REGS_H
#define ITB_REGS_H

/* Pages */
#define ITB_QUEUES               16u
#define ITB_PAGE_SIZE            0x1000u
#define ITB_QUEUE_PAGE(q)        ((unsigned)(q) * ITB_PAGE_SIZE)
#define ITB_PAGE_SECURE          0x10000u
#define ITB_PAGE_INFO            0x11000u
#define ITB_MAP_END              0x12000u

/* Queue page offsets */
#define ITB_QR_RING_BASE_LO      0x000u
#define ITB_QR_RING_BASE_HI      0x004u
#define ITB_QR_RING_SIZE         0x008u
#define ITB_QR_HEAD              0x00Cu
#define ITB_QR_TAIL              0x010u
#define ITB_QR_WEIGHT            0x014u
#define ITB_QR_CLASS             0x018u
#define ITB_QR_CTRL              0x01Cu
#define ITB_QR_STATUS            0x020u
#define ITB_QR_IRQ_STATUS        0x024u
#define ITB_QR_IRQ_ENABLE        0x028u
#define ITB_QR_FAULT_SYN         0x02Cu
#define ITB_QR_FAULT_ADDR_LO     0x030u
#define ITB_QR_FAULT_ADDR_HI     0x034u
#define ITB_QR_FAULT_INDEX       0x038u
#define ITB_QR_RD_BYTES_LO       0x040u
#define ITB_QR_RD_BYTES_HI       0x044u
#define ITB_QR_WR_BYTES_LO       0x048u
#define ITB_QR_WR_BYTES_HI       0x04Cu

/* Queue page fields */
#define ITB_RING_BASE_LO_MASK    0xFFFFFF00u
#define ITB_RING_BASE_HI_MASK    0x000000FFu
#define ITB_RING_SIZE_MASK       0x0000000Fu
#define ITB_RING_SIZE_MAX        12u
#define ITB_INDEX_MASK           0x00000FFFu
#define ITB_WEIGHT_MASK          0x0000001Fu
#define ITB_WEIGHT_MIN           1u
#define ITB_WEIGHT_MAX           16u
#define ITB_CLASS_RT             0x00000001u

#define ITB_CTRL_ENABLE          (1u << 0)
#define ITB_CTRL_ABORT           (1u << 1)
#define ITB_CTRL_RESUME          (1u << 2)

#define ITB_STATUS_STATE_SHIFT   0
#define ITB_STATUS_STATE_MASK    0x0000000Fu
#define ITB_STATUS_HALTED        (1u << 8)
#define ITB_STATUS_BUSY          (1u << 9)

#define ITB_IRQ_DONE             (1u << 0)
#define ITB_IRQ_FAULT            (1u << 1)

#define ITB_FAULT_SYN_MASK       0x000000FFu
#define ITB_FAULT_ADDR_HI_MASK   0x000000FFu

/* Job states in STATUS */
#define ITB_JS_IDLE              0u
#define ITB_JS_FETCH             1u
#define ITB_JS_VALIDATE          2u
#define ITB_JS_LOAD              3u
#define ITB_JS_READY             4u
#define ITB_JS_RUN               5u
#define ITB_JS_DRAIN             6u
#define ITB_JS_RECORD            7u
#define ITB_JS_HALT              8u

/* Secure page, one block per queue */
#define ITB_SR_STRIDE            0x20u
#define ITB_SR_BLOCK(q)          (ITB_PAGE_SECURE + (unsigned)(q) * ITB_SR_STRIDE)
#define ITB_SR_STREAM_ID         0x00u
#define ITB_SR_PROT              0x04u
#define ITB_SR_TOK_RATE          0x08u
#define ITB_SR_TOK_DEPTH         0x0Cu
#define ITB_SR_RD_CAP            0x10u
#define ITB_SR_QOS               0x14u
#define ITB_SR_BW_RATE           0x18u
#define ITB_SR_BW_DEPTH          0x1Cu

#define ITB_STREAM_ID_MASK       0x0000FFFFu
#define ITB_PROT_MASK            0x00000007u
#define ITB_PROT_PRIVILEGED      (1u << 0)
#define ITB_PROT_NONSECURE       (1u << 1)
#define ITB_PROT_INSTRUCTION     (1u << 2)
#define ITB_PROT_RESET           0x2u
#define ITB_TOK_RATE_RESET       0x2000u
#define ITB_TOK_DEPTH_RESET      0x100000u
#define ITB_RD_CAP_MASK          0x0000007Fu
#define ITB_RD_CAP_MAX           88u

/* QOS fields and bandwidth contract */
#define ITB_QOS_IN_SHIFT         0
#define ITB_QOS_IN_MASK          0x0000000Fu
#define ITB_QOS_OVER_SHIFT       4
#define ITB_QOS_OVER_MASK        0x000000F0u
#define ITB_QOS_MODE_SHIFT       8
#define ITB_QOS_MODE_MASK        0x00000300u
#define ITB_QOS_MODE_OFF         0u
#define ITB_QOS_MODE_MARK        1u
#define ITB_QOS_MODE_CAP         2u
#define ITB_QOS_WR_CAP_SHIFT     16
#define ITB_QOS_WR_CAP_MASK      0x003F0000u
#define ITB_WR_CAP_MAX           28u
#define ITB_QOS_RESET            0x001C0000u
#define ITB_BW_RATE_MASK         0x0000FFFFu
#define ITB_BW_RATE_RESET        0x2000u
#define ITB_BW_DEPTH_MASK        0x001FFFFFu
#define ITB_BW_DEPTH_MAX         0x100000u
#define ITB_BW_DEPTH_RESET       0x100000u

/* Info page */
#define ITB_IR_ID                0x000u
#define ITB_IR_VERSION           0x004u
#define ITB_IR_CONFIG            0x008u
#define ITB_INFO_ID              0x47324442u
#define ITB_INFO_VERSION         0x00010000u
#define ITB_CONFIG_RD_SHIFT      24
#define ITB_CONFIG_WR_SHIFT      16
#define ITB_CONFIG_QUEUES_SHIFT  0
#define ITB_CONFIG_FIELD_MASK    0xFFu

/* Fault syndromes */
#define ITB_SYN_NONE             0x00u
#define ITB_SYN_RD_SLVERR        0x01u
#define ITB_SYN_RD_DECERR        0x02u
#define ITB_SYN_WR_SLVERR        0x03u
#define ITB_SYN_WR_DECERR        0x04u
#define ITB_SYN_ABORT            0x05u
#define ITB_SYN_PRIOR_FAULT      0x06u
#define ITB_SYN_BAD_FORMAT       0x10u
#define ITB_SYN_BAD_DST_FMT      0x11u
#define ITB_SYN_BAD_OP           0x12u
#define ITB_SYN_BAD_STEP         0x13u
#define ITB_SYN_BAD_POLYPHASE    0x14u
#define ITB_SYN_ODD_EDGE         0x15u
#define ITB_SYN_BAD_GEOMETRY     0x16u
#define ITB_SYN_BAD_SWIZZLE      0x17u
#define ITB_SYN_BAD_SOURCES      0x18u
#define ITB_SYN_BAD_MASK         0x19u

/* Descriptor */
#define ITB_DESC_BYTES           256u
#define ITB_D_SRC1               0x00u
#define ITB_D_SRC2               0x20u
#define ITB_D_MASK               0x40u
#define ITB_D_DST                0x60u
#define ITB_D_CTRL               0x80u
#define ITB_D_FILL               0x84u
#define ITB_D_PARAM              0x88u
#define ITB_D_BRUSH_FG           0x8Cu
#define ITB_D_BRUSH_BG           0x90u
#define ITB_D_BRUSH_LO           0x94u
#define ITB_D_BRUSH_HI           0x98u
#define ITB_D_TABLES             0x9Cu
#define ITB_D_CLIP_TL(k)         (0xA0u + 8u * (unsigned)(k))
#define ITB_D_CLIP_BR(k)         (0xA4u + 8u * (unsigned)(k))
#define ITB_D_S1_HSTEP           0xC0u
#define ITB_D_S1_VSTEP           0xC4u
#define ITB_D_S2_HSTEP           0xC8u
#define ITB_D_S2_VSTEP           0xCCu
#define ITB_D_S1_HINV            0xD0u
#define ITB_D_S1_VINV            0xD4u
#define ITB_D_S2_HINV            0xD8u
#define ITB_D_S2_VINV            0xDCu
#define ITB_D_RECORD             0xE0u

/* Surface block, offsets inside a 32-byte block */
#define ITB_SURF_BASE_LO         0x00u
#define ITB_SURF_ATTR            0x04u
#define ITB_SURF_STRIDE          0x08u
#define ITB_SURF_SIZE            0x0Cu
#define ITB_SURF_RECT_XY         0x10u
#define ITB_SURF_RECT_WH         0x14u
#define ITB_SURF_BASE1_LO        0x18u
#define ITB_SURF_BASE1_HI        0x1Cu

#define ITB_ATTR_BASE_HI_SHIFT   0
#define ITB_ATTR_BASE_HI_MASK    0x000000FFu
#define ITB_ATTR_FMT_SHIFT       8
#define ITB_ATTR_FMT_MASK        0x00001F00u
#define ITB_ATTR_PREMULT         (1u << 13)
#define ITB_ATTR_SOLID           (1u << 14)
#define ITB_ATTR_SWIZZLE_SHIFT   16
#define ITB_ATTR_SWIZZLE_MASK    0x00FF0000u
#define ITB_BASE1_HI_MASK        0x000000FFu

#define ITB_STRIDE0_SHIFT        0
#define ITB_STRIDE0_MASK         0x0000FFFFu
#define ITB_STRIDE1_SHIFT        16
#define ITB_STRIDE1_MASK         0xFFFF0000u

/* Coordinate pairs: surface size, rect origin, rect size, clip corners */
#define ITB_COORD_X_SHIFT        0
#define ITB_COORD_X_MASK         0x00003FFFu
#define ITB_COORD_Y_SHIFT        16
#define ITB_COORD_Y_MASK         0x3FFF0000u
#define ITB_COORD_MAX            0x3FFFu
#define ITB_COORD(x, y)          ((((unsigned)(y) & ITB_COORD_MAX) << 16) | ((unsigned)(x) & ITB_COORD_MAX))

/* Swizzle: byte position of each component */
#define ITB_SWZ_A_SHIFT          6
#define ITB_SWZ_R_SHIFT          4
#define ITB_SWZ_G_SHIFT          2
#define ITB_SWZ_B_SHIFT          0
#define ITB_SWZ_ARGB             0xE4u
#define ITB_SWZ_ABGR             0xC6u
#define ITB_SWZ_BGRA             0x1Bu
#define ITB_SWZ_YUYV             0x1Bu
#define ITB_SWZ_UYVY             0x4Eu
#define ITB_SWZ_NV12             0x00u
#define ITB_SWZ_NV21             0x01u

/* Descriptor CTRL word */
#define ITB_CTRL_OPKIND_SHIFT    0
#define ITB_CTRL_OPKIND_MASK     0x00000003u
#define ITB_CTRL_PD_SHIFT        4
#define ITB_CTRL_PD_MASK         0x000000F0u
#define ITB_CTRL_ROP3_SHIFT      8
#define ITB_CTRL_ROP3_MASK       0x0000FF00u
#define ITB_CTRL_MODE_SHIFT      16
#define ITB_CTRL_MODE_MASK       0x00070000u
#define ITB_CTRL_SRC2_IS_DST     (1u << 19)
#define ITB_CTRL_SRC1_EN         (1u << 20)
#define ITB_CTRL_SRC2_EN         (1u << 21)
#define ITB_CTRL_MASK_EN         (1u << 22)
#define ITB_CTRL_REPEAT          (1u << 23)
#define ITB_CTRL_FENCE_WAIVE     (1u << 24)
#define ITB_CTRL_IRQ_DONE        (1u << 25)
#define ITB_CTRL_DITHER          (1u << 26)
#define ITB_CTRL_LOAD_CLUT       (1u << 27)
#define ITB_CTRL_LOAD_COEF       (1u << 28)
#define ITB_CTRL_BRUSH_Y_SHIFT   29
#define ITB_CTRL_BRUSH_Y_MASK    0xE0000000u

/* Descriptor PARAM word */
#define ITB_PARAM_GALPHA_SHIFT   0
#define ITB_PARAM_GALPHA_MASK    0x000000FFu
#define ITB_PARAM_CSC1_SHIFT     8
#define ITB_PARAM_CSC1_MASK      0x00000F00u
#define ITB_PARAM_CSC2_SHIFT     12
#define ITB_PARAM_CSC2_MASK      0x0000F000u
#define ITB_PARAM_CSCD_SHIFT     16
#define ITB_PARAM_CSCD_MASK      0x000F0000u
#define ITB_PARAM_CLIP_EN_SHIFT  20
#define ITB_PARAM_CLIP_EN_MASK   0x00F00000u
#define ITB_PARAM_S1_HPOLY       (1u << 24)
#define ITB_PARAM_S1_VPOLY       (1u << 25)
#define ITB_PARAM_S2_HPOLY       (1u << 26)
#define ITB_PARAM_S2_VPOLY       (1u << 27)
#define ITB_PARAM_BRUSH_X_SHIFT  28
#define ITB_PARAM_BRUSH_X_MASK   0x70000000u

/* Steps: 5.24 source pixels per destination pixel, inverse 8.24 */
#define ITB_STEP_MASK            0x1FFFFFFFu
#define ITB_STEP_ONE             0x01000000u
#define ITB_STEP_MIN             0x00100000u
#define ITB_STEP_MAX             0x10000000u
#define ITB_STEP_POLY_MAX        0x02000000u

/* Completion record, offsets from ITB_D_RECORD */
#define ITB_REC_BYTES            32u
#define ITB_REC_STATUS           0x00u
#define ITB_REC_INDEX            0x04u
#define ITB_REC_WR_BYTES         0x08u
#define ITB_REC_DONE             0x00000001u

/* Table block */
#define ITB_TBL_ALIGN            256u
#define ITB_TBL_CLUT             0x000u
#define ITB_TBL_HCOEF            0x400u
#define ITB_TBL_VCOEF            0x800u
#define ITB_TBL_CSC_MATRIX       0xA00u
#define ITB_TBL_CSC_IN_OFFSET    0xA12u
#define ITB_TBL_CSC_OUT_OFFSET   0xA18u
#define ITB_TBL_BYTES            0xA20u
#define ITB_CLUT_ENTRIES         256u
#define ITB_PHASES               64u
#define ITB_HTAPS                8u
#define ITB_VTAPS                4u
#define ITB_COEF_ONE             256
#define ITB_CSC_ONE              8192

/* Pixel formats */
#define ITB_FMT_ARGB8888         0u
#define ITB_FMT_RGB888           1u
#define ITB_FMT_RGB565           2u
#define ITB_FMT_ARGB1555         3u
#define ITB_FMT_ARGB4444         4u
#define ITB_FMT_A8               5u
#define ITB_FMT_A1               6u
#define ITB_FMT_MONO1            7u
#define ITB_FMT_MONO2            8u
#define ITB_FMT_MONO4            9u
#define ITB_FMT_MONO8            10u
#define ITB_FMT_CLUT8            11u
#define ITB_FMT_YUV444           12u
#define ITB_FMT_YUV422           13u
#define ITB_FMT_YUV420_2P        14u

/* Rotate and mirror modes */
#define ITB_MODE_IDENTITY        0u
#define ITB_MODE_ROT90           1u
#define ITB_MODE_ROT180          2u
#define ITB_MODE_ROT270          3u
#define ITB_MODE_VFLIP           4u
#define ITB_MODE_HMIRROR         5u
#define ITB_MODE_ROT90_MX        6u
#define ITB_MODE_ROT90_MY        7u

/* Operation kinds */
#define ITB_OP_FILL              0u
#define ITB_OP_BLEND             1u
#define ITB_OP_ROP               2u

/* Porter-Duff rules */
#define ITB_PD_CLEAR             0x0u
#define ITB_PD_SRC               0x1u
#define ITB_PD_DST               0x2u
#define ITB_PD_SRC_OVER          0x3u
#define ITB_PD_DST_OVER          0x4u
#define ITB_PD_SRC_IN            0x5u
#define ITB_PD_DST_IN            0x6u
#define ITB_PD_SRC_OUT           0x7u
#define ITB_PD_DST_OUT           0x8u
#define ITB_PD_SRC_ATOP          0x9u
#define ITB_PD_DST_ATOP          0xAu
#define ITB_PD_XOR               0xBu
#define ITB_PD_PLUS              0xCu

/* Common ROP3 codes; a ROP2 code r is written as (r << 4) | r */
#define ITB_ROP3_BLACK           0x00u
#define ITB_ROP3_SRCCOPY         0xCCu
#define ITB_ROP3_DSTCOPY         0xAAu
#define ITB_ROP3_SRCINVERT       0x66u
#define ITB_ROP3_PATCOPY         0xF0u
#define ITB_ROP3_WHITE           0xFFu
#define ITB_ROP2_TO_ROP3(r)      ((((unsigned)(r) & 0xFu) << 4) | ((unsigned)(r) & 0xFu))

/* Color space conversions */
#define ITB_CSC_NONE             0u
#define ITB_CSC_BT601_FULL       1u
#define ITB_CSC_BT601_LIMIT      2u
#define ITB_CSC_BT709_FULL       3u
#define ITB_CSC_BT709_LIMIT      4u
#define ITB_CSC_BT2020_FULL      5u
#define ITB_CSC_BT2020_LIMIT     6u
#define ITB_CSC_CUSTOM           7u

/* AXI read IDs */
#define ITB_ARID_DESC            0u
#define ITB_ARID_SRC1_PLANE0     1u
#define ITB_ARID_SRC1_PLANE1     2u
#define ITB_ARID_SRC2_PLANE0     3u
#define ITB_ARID_SRC2_PLANE1     4u
#define ITB_ARID_MASK            5u

#endif
