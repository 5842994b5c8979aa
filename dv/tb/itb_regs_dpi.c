/* Register header values exported to the testbench by name */
#include <string.h>

#if defined(__has_include)
#if __has_include("../../include/itb_regs.h")
#include "../../include/itb_regs.h"
#define HAVE_HEADER 1
#endif
#endif

/* Verilator compiles this file as C++ */
#ifdef __cplusplus
extern "C" {
#endif

int itb_regs_header_present(void)
{
#ifdef HAVE_HEADER
    return 1;
#else
    return 0;
#endif
}

#ifdef HAVE_HEADER
struct named_value {
    const char *name;
    unsigned value;
};

static const struct named_value header_values[] = {
    {"QUEUE_PAGE", ITB_PAGE_SIZE},
    {"RING_BASE_LO", ITB_QR_RING_BASE_LO},
    {"RING_BASE_HI", ITB_QR_RING_BASE_HI},
    {"RING_SIZE", ITB_QR_RING_SIZE},
    {"HEAD", ITB_QR_HEAD},
    {"TAIL", ITB_QR_TAIL},
    {"WEIGHT", ITB_QR_WEIGHT},
    {"CLASS", ITB_QR_CLASS},
    {"CTRL", ITB_QR_CTRL},
    {"STATUS", ITB_QR_STATUS},
    {"IRQ_STATUS", ITB_QR_IRQ_STATUS},
    {"IRQ_ENABLE", ITB_QR_IRQ_ENABLE},
    {"FAULT_SYN", ITB_QR_FAULT_SYN},
    {"FAULT_ADDR_LO", ITB_QR_FAULT_ADDR_LO},
    {"FAULT_ADDR_HI", ITB_QR_FAULT_ADDR_HI},
    {"FAULT_INDEX", ITB_QR_FAULT_INDEX},
    {"RD_BYTES_LO", ITB_QR_RD_BYTES_LO},
    {"RD_BYTES_HI", ITB_QR_RD_BYTES_HI},
    {"WR_BYTES_LO", ITB_QR_WR_BYTES_LO},
    {"WR_BYTES_HI", ITB_QR_WR_BYTES_HI},
    {"SECURE_PAGE", ITB_PAGE_SECURE},
    {"SECURE_STRIDE", ITB_SR_STRIDE},
    {"STREAM_ID", ITB_SR_STREAM_ID},
    {"PROT", ITB_SR_PROT},
    {"TOK_RATE", ITB_SR_TOK_RATE},
    {"TOK_DEPTH", ITB_SR_TOK_DEPTH},
    {"RD_CAP", ITB_SR_RD_CAP},
    {"QOS", ITB_SR_QOS},
    {"BW_RATE", ITB_SR_BW_RATE},
    {"BW_DEPTH", ITB_SR_BW_DEPTH},
    {"QOS_MODE_SHIFT", ITB_QOS_MODE_SHIFT},
    {"QOS_WR_CAP_SHIFT", ITB_QOS_WR_CAP_SHIFT},
    {"WR_CAP_MAX", ITB_WR_CAP_MAX},
    {"QOS_RESET", ITB_QOS_RESET},
    {"BW_RATE_RESET", ITB_BW_RATE_RESET},
    {"BW_DEPTH_MAX", ITB_BW_DEPTH_MAX},
    {"INFO_PAGE", ITB_PAGE_INFO},
    {"MAP_END", ITB_MAP_END},
    {"ID", ITB_IR_ID},
    {"VERSION", ITB_IR_VERSION},
    {"CONFIG", ITB_IR_CONFIG},
    {"ID_VALUE", ITB_INFO_ID},
    {"VERSION_VALUE", ITB_INFO_VERSION},
    {"CTRL_ENABLE", ITB_CTRL_ENABLE},
    {"CTRL_ABORT", ITB_CTRL_ABORT},
    {"CTRL_RESUME", ITB_CTRL_RESUME},
    {"STATUS_HALTED", ITB_STATUS_HALTED},
    {"STATUS_BUSY", ITB_STATUS_BUSY},
    {"IRQ_DONE", ITB_IRQ_DONE},
    {"IRQ_FAULT", ITB_IRQ_FAULT},
    {"JS_HALT", ITB_JS_HALT},
    {"PROT_RESET", ITB_PROT_RESET},
    {"TOK_RATE_RESET", ITB_TOK_RATE_RESET},
    {"TOK_DEPTH_RESET", ITB_TOK_DEPTH_RESET},
    {"RD_CAP_MAX", ITB_RD_CAP_MAX},
    {"RING_SIZE_MAX", ITB_RING_SIZE_MAX},
    {"WEIGHT_MAX", ITB_WEIGHT_MAX},
    {"SYN_RD_SLVERR", ITB_SYN_RD_SLVERR},
    {"SYN_RD_DECERR", ITB_SYN_RD_DECERR},
    {"SYN_WR_SLVERR", ITB_SYN_WR_SLVERR},
    {"SYN_WR_DECERR", ITB_SYN_WR_DECERR},
    {"SYN_ABORT", ITB_SYN_ABORT},
    {"SYN_BAD_FORMAT", ITB_SYN_BAD_FORMAT},
    {"SYN_BAD_DST_FMT", ITB_SYN_BAD_DST_FMT},
    {"SYN_BAD_OP", ITB_SYN_BAD_OP},
    {"SYN_BAD_STEP", ITB_SYN_BAD_STEP},
    {"SYN_BAD_POLYPHASE", ITB_SYN_BAD_POLYPHASE},
    {"SYN_ODD_EDGE", ITB_SYN_ODD_EDGE},
    {"SYN_BAD_GEOMETRY", ITB_SYN_BAD_GEOMETRY},
    {"SYN_BAD_SWIZZLE", ITB_SYN_BAD_SWIZZLE},
    {"SYN_BAD_SOURCES", ITB_SYN_BAD_SOURCES},
    {"SYN_BAD_MASK", ITB_SYN_BAD_MASK},
    {"DESC_BYTES", ITB_DESC_BYTES},
    {"D_CTRL", ITB_D_CTRL},
    {"D_PARAM", ITB_D_PARAM},
    {"D_TABLES", ITB_D_TABLES},
    {"D_CLIP_TL3", ITB_D_CLIP_TL(3)},
    {"D_S2_VINV", ITB_D_S2_VINV},
    {"D_RECORD", ITB_D_RECORD},
    {"ATTR_PREMULT", ITB_ATTR_PREMULT},
    {"ATTR_SOLID", ITB_ATTR_SOLID},
    {"CTRL_SRC2_IS_DST", ITB_CTRL_SRC2_IS_DST},
    {"CTRL_IRQ_DONE", ITB_CTRL_IRQ_DONE},
    {"PARAM_CLIP_EN_SHIFT", ITB_PARAM_CLIP_EN_SHIFT},
    {"FMT_A8", ITB_FMT_A8},
    {"FMT_YUV420_2P", ITB_FMT_YUV420_2P},
    {"PD_PLUS", ITB_PD_PLUS},
    {"Q3_WEIGHT", ITB_QUEUE_PAGE(3) + ITB_QR_WEIGHT},
    {"Q3_STATUS", ITB_QUEUE_PAGE(3) + ITB_QR_STATUS},
    {"Q3_STREAM_ID", ITB_SR_BLOCK(3) + ITB_SR_STREAM_ID},
};
#endif

/* A name the header does not define returns -1, which no table entry expects */
int itb_regs_header_value(const char *name)
{
#ifdef HAVE_HEADER
    for (unsigned i = 0; i < sizeof(header_values) / sizeof(header_values[0]); i++)
        if (strcmp(header_values[i].name, name) == 0)
            return (int)header_values[i].value;
#endif
    (void)name;
    return -1;
}

#ifdef __cplusplus
}
#endif
