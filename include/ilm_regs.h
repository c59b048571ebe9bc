#ifndef ILM_REGS_H
#define ILM_REGS_H

#include <stdint.h>

#ifdef __cplusplus
extern "C" {
#endif

/* register offsets */

#define ILM_REG_ID            0x000u
#define ILM_REG_CONFIG        0x004u
#define ILM_REG_CTRL          0x008u
#define ILM_REG_STATUS        0x00Cu
#define ILM_REG_IRQ_STATUS    0x010u
#define ILM_REG_IRQ_ENABLE    0x014u
#define ILM_REG_DEADLINE      0x018u
#define ILM_REG_IDLE_TIMEOUT  0x01Cu
#define ILM_REG_MAL_INFO      0x020u
#define ILM_REG_LATE_TAG      0x024u
#define ILM_REG_LAST_TAG      0x028u
#define ILM_REG_FRAMING_INFO  0x02Cu
#define ILM_REG_SFA_SAT       0x030u
#define ILM_REG_LLR_CLIP      0x034u
#define ILM_REG_TX_CLIP       0x038u
#define ILM_REG_WEIGHT_SAT    0x03Cu
#define ILM_REG_PAGE_TAGS     0x040u
#define ILM_REG_DETECT_SAT    0x044u
#define ILM_REG_NEXT_TAG      0x048u

/* page registers, always the write page */

#define ILM_REG_SYMBOL_MAP    0x080u
#define ILM_REG_GROUP_SIZE    0x084u
#define ILM_REG_SIGMA         0x088u
#define ILM_REG_ALPHA         0x08Cu
#define ILM_REG_LLR_SCALE     0x090u
#define ILM_REG_DL_SCALE      0x094u
#define ILM_REG_POWER_LIMIT   0x098u
#define ILM_REG_DESC_BASE     0x100u
#define ILM_REG_DESC_STRIDE   0x008u
#define ILM_REG_DESC_LO(n)    (ILM_REG_DESC_BASE + ILM_REG_DESC_STRIDE * (uint32_t)(n))
#define ILM_REG_DESC_HI(n)    (ILM_REG_DESC_BASE + ILM_REG_DESC_STRIDE * (uint32_t)(n) + 4u)
#define ILM_REG_PAGE_FIRST    0x080u
#define ILM_REG_PAGE_LAST     0x17Cu

/* reset values */

#define ILM_ID_VALUE              ((ILM_ID_NAME << ILM_ID_NAME_SHIFT) | \
                                   (ILM_ID_MAJOR << ILM_ID_MAJOR_SHIFT) | \
                                   (ILM_ID_MINOR << ILM_ID_MINOR_SHIFT))
#define ILM_CTRL_RESET            0x00000000u
#define ILM_STATUS_RESET          0x00000100u
#define ILM_IRQ_STATUS_RESET      0x00000000u
#define ILM_IRQ_ENABLE_RESET      0x00000000u
#define ILM_DEADLINE_RESET        64000u
#define ILM_IDLE_TIMEOUT_RESET    368640u
#define ILM_MAL_INFO_RESET        0x00000000u
#define ILM_LATE_TAG_RESET        0x00000000u
#define ILM_LAST_TAG_RESET        0x00000000u
#define ILM_FRAMING_INFO_RESET    0x00000000u
#define ILM_COUNTER_RESET         0x00000000u
#define ILM_SFA_SAT_RESET         ILM_COUNTER_RESET
#define ILM_LLR_CLIP_RESET        ILM_COUNTER_RESET
#define ILM_TX_CLIP_RESET         ILM_COUNTER_RESET
#define ILM_WEIGHT_SAT_RESET      ILM_COUNTER_RESET
#define ILM_DETECT_SAT_RESET      ILM_COUNTER_RESET
#define ILM_PAGE_TAGS_RESET       0x00000000u
#define ILM_NEXT_TAG_RESET        0x00000000u
#define ILM_SYMBOL_MAP_RESET      0x00000000u
#define ILM_GROUP_SIZE_RESET      0x00000000u
#define ILM_SIGMA_RESET           0x00000000u
#define ILM_ALPHA_RESET           0x00000000u
#define ILM_LLR_SCALE_RESET       256u
#define ILM_DL_SCALE_RESET        32768u
#define ILM_POWER_LIMIT_RESET     65535u
#define ILM_DESC_RESET            0x00000000u
#define ILM_DESC_LO_RESET         ILM_DESC_RESET
#define ILM_DESC_HI_RESET         ILM_DESC_RESET

#define ILM_COUNTER_MAX           0xFFFFFFFFu

/* ID */

#define ILM_ID_MINOR_SHIFT  0
#define ILM_ID_MINOR_MASK   0x0000000Fu
#define ILM_ID_MAJOR_SHIFT  4
#define ILM_ID_MAJOR_MASK   0x000000F0u
#define ILM_ID_NAME_SHIFT   8
#define ILM_ID_NAME_MASK    0xFFFFFF00u

#define ILM_ID_NAME   0x494C4Du
#define ILM_ID_MAJOR  1u
#define ILM_ID_MINOR  0u

/* CONFIG */

#define ILM_CONFIG_PORTS_SHIFT     0
#define ILM_CONFIG_PORTS_MASK      0x000000FFu
#define ILM_CONFIG_LAYERS_SHIFT    8
#define ILM_CONFIG_LAYERS_MASK     0x00001F00u
#define ILM_CONFIG_PRBS_SHIFT      13
#define ILM_CONFIG_PRBS_MASK       0x003FE000u
#define ILM_CONFIG_UES_SHIFT       22
#define ILM_CONFIG_UES_MASK        0x07C00000u
#define ILM_CONFIG_QR_LANES_SHIFT  27
#define ILM_CONFIG_QR_LANES_MASK   0x38000000u

/* CTRL */

#define ILM_CTRL_COMMIT_SHIFT      0
#define ILM_CTRL_COMMIT            0x00000001u

/* STATUS */

#define ILM_STATUS_PAGE_STATE_SHIFT(p)     (2 * (p))
#define ILM_STATUS_PAGE_STATE_MASK(p)      (0x3u << (2 * (p)))
#define ILM_STATUS_WRITE_PAGE_SHIFT        6
#define ILM_STATUS_WRITE_PAGE_MASK         0x000000C0u
#define ILM_STATUS_WRITE_PAGE_VALID_SHIFT  8
#define ILM_STATUS_WRITE_PAGE_VALID        0x00000100u
#define ILM_STATUS_ACTIVE_VALID_SHIFT      9
#define ILM_STATUS_ACTIVE_VALID            0x00000200u
#define ILM_STATUS_PENDING_VALID_SHIFT     10
#define ILM_STATUS_PENDING_VALID           0x00000400u
#define ILM_STATUS_ACTIVE_TAG_SHIFT        16
#define ILM_STATUS_ACTIVE_TAG_MASK         0x00FF0000u
#define ILM_STATUS_PENDING_TAG_SHIFT       24
#define ILM_STATUS_PENDING_TAG_MASK        0xFF000000u

#define ILM_PAGE_FREE     0u
#define ILM_PAGE_QUEUED   1u
#define ILM_PAGE_PENDING  2u
#define ILM_PAGE_ACTIVE   3u
#define ILM_NUM_PAGES     3u

/* IRQ_STATUS and IRQ_ENABLE */

#define ILM_IRQ_LATE_JOB   0x00000001u
#define ILM_IRQ_OVERFLOW   0x00000002u
#define ILM_IRQ_MALFORMED  0x00000004u
#define ILM_IRQ_FRAMING    0x00000008u
#define ILM_IRQ_ALL        0x0000000Fu

/* DEADLINE and IDLE_TIMEOUT */

#define ILM_DEADLINE_MASK      0x00FFFFFFu
#define ILM_IDLE_TIMEOUT_MASK  0x00FFFFFFu

/* MAL_INFO */

#define ILM_MAL_INFO_INDEX_SHIFT   0
#define ILM_MAL_INFO_INDEX_MASK    0x0000000Fu
#define ILM_MAL_INFO_REASON_SHIFT  4
#define ILM_MAL_INFO_REASON_MASK   0x000000F0u
#define ILM_MAL_INFO_DROPPED_SHIFT 16
#define ILM_MAL_INFO_DROPPED_MASK  0xFFFF0000u

#define ILM_MAL_NONE       0u
#define ILM_MAL_LAYERS     1u
#define ILM_MAL_MOD        2u
#define ILM_MAL_MODE       3u
#define ILM_MAL_LIST       4u
#define ILM_MAL_RANGE      5u
#define ILM_MAL_ALIGN      6u
#define ILM_MAL_OVERLAP    7u
#define ILM_MAL_COSCHED    8u
#define ILM_MAL_LAYER_SUM  9u
#define ILM_MAL_SYMMAP     14u
#define ILM_MAL_GROUP      15u

/* LATE_TAG, LAST_TAG, PAGE_TAGS and NEXT_TAG */

#define ILM_LATE_TAG_MASK        0x000000FFu
#define ILM_LAST_TAG_TAG_SHIFT   0
#define ILM_LAST_TAG_TAG_MASK    0x000000FFu
#define ILM_LAST_TAG_VALID_SHIFT 8
#define ILM_LAST_TAG_VALID       0x00000100u
#define ILM_PAGE_TAGS_SHIFT(p)   (8 * (p))
#define ILM_PAGE_TAGS_MASK(p)    (0xFFu << (8 * (p)))
#define ILM_NEXT_TAG_MASK        0x000000FFu

/* FRAMING_INFO */

#define ILM_FRAMING_INFO_MASK    0x0000000Fu

#define ILM_FRM_NONE          0u
#define ILM_FRM_CE_UNMATCHED  1u
#define ILM_FRM_CE_STALE      2u
#define ILM_FRM_CE_MISSING    3u
#define ILM_FRM_CE_LENGTH     4u
#define ILM_FRM_RX_NO_SOS     5u
#define ILM_FRM_RX_EARLY_SOS  6u
#define ILM_FRM_RX_INDEX      7u
#define ILM_FRM_RX_SHORT      8u
#define ILM_FRM_RX_LONG       9u
#define ILM_FRM_RX_TIMEOUT    10u
#define ILM_FRM_DL_NO_SOS     11u
#define ILM_FRM_DL_EARLY_SOS  12u
#define ILM_FRM_DL_INDEX      13u
#define ILM_FRM_DL_LENGTH     14u
#define ILM_FRM_DL_TIMEOUT    15u

/* SYMBOL_MAP */

#define ILM_NUM_SYMBOLS            14u
#define ILM_SYMBOL_MAP_SHIFT(s)    (2 * (s))
#define ILM_SYMBOL_MAP_MASK(s)     (0x3u << (2 * (s)))
#define ILM_SYMBOL_MAP_MASK_ALL    0x0FFFFFFFu

#define ILM_SYM_NONE  0u
#define ILM_SYM_DL    1u
#define ILM_SYM_UL    2u

/* GROUP_SIZE */

#define ILM_GROUP_SIZE_MASK  0x00000003u
#define ILM_GROUP_SIZE_1     0u
#define ILM_GROUP_SIZE_2     1u
#define ILM_GROUP_SIZE_4     2u

/* SIGMA and ALPHA */

#define ILM_SIGMA_MANT_SHIFT  0
#define ILM_SIGMA_MANT_MASK   0x0000FFFFu
#define ILM_SIGMA_EXP_SHIFT   16
#define ILM_SIGMA_EXP_MASK    0x003F0000u
#define ILM_ALPHA_MANT_SHIFT  0
#define ILM_ALPHA_MANT_MASK   0x0000FFFFu
#define ILM_ALPHA_EXP_SHIFT   16
#define ILM_ALPHA_EXP_MASK    0x003F0000u

/* LLR_SCALE, DL_SCALE and POWER_LIMIT */

#define ILM_LLR_SCALE_MASK    0x00000FFFu
#define ILM_DL_SCALE_MASK     0x0000FFFFu
#define ILM_POWER_LIMIT_MASK  0x0000FFFFu

/* DESC_LO */

#define ILM_NUM_DESC                 16u
#define ILM_DESC_PRB_START_SHIFT     0
#define ILM_DESC_PRB_START_MASK      0x000001FFu
#define ILM_DESC_PRB_COUNT_SHIFT     9
#define ILM_DESC_PRB_COUNT_MASK      0x0003FE00u
#define ILM_DESC_LAYERS_SHIFT        18
#define ILM_DESC_LAYERS_MASK         0x003C0000u
#define ILM_DESC_MODE_SHIFT          22
#define ILM_DESC_MODE_MASK           0x00C00000u
#define ILM_DESC_LIST_SIZE_SHIFT     24
#define ILM_DESC_LIST_SIZE_MASK      0x0F000000u
#define ILM_DESC_DIR_SHIFT           28
#define ILM_DESC_DIR_MASK            0x10000000u
#define ILM_DESC_VALID_SHIFT         31
#define ILM_DESC_VALID               0x80000000u
#define ILM_DESC_LO_MASK             0x9FFFFFFFu

#define ILM_MODE_LMMSE  0u
#define ILM_MODE_DF     1u
#define ILM_MODE_CHASE  2u

#define ILM_DIR_UL  0u
#define ILM_DIR_DL  1u

/* DESC_HI */

#define ILM_DESC_CODE_SHIFT(k)  (4 * (k))
#define ILM_DESC_CODE_MASK(k)   (0xFu << (4 * (k)))

#define ILM_MOD_QPSK    1u
#define ILM_MOD_QAM16   2u
#define ILM_MOD_QAM64   3u
#define ILM_MOD_QAM256  4u

/* helpers */

static inline uint32_t ilm_desc_lo(uint32_t prb_start, uint32_t prb_count, uint32_t layers,
                                   uint32_t mode, uint32_t list_size, uint32_t dir, int valid)
{
    return ((prb_start << ILM_DESC_PRB_START_SHIFT) & ILM_DESC_PRB_START_MASK) |
           ((prb_count << ILM_DESC_PRB_COUNT_SHIFT) & ILM_DESC_PRB_COUNT_MASK) |
           ((layers << ILM_DESC_LAYERS_SHIFT) & ILM_DESC_LAYERS_MASK) |
           ((mode << ILM_DESC_MODE_SHIFT) & ILM_DESC_MODE_MASK) |
           ((list_size << ILM_DESC_LIST_SIZE_SHIFT) & ILM_DESC_LIST_SIZE_MASK) |
           ((dir << ILM_DESC_DIR_SHIFT) & ILM_DESC_DIR_MASK) |
           (valid ? ILM_DESC_VALID : 0u);
}

static inline uint32_t ilm_desc_hi(const uint8_t *codes, uint32_t count)
{
    uint32_t word = 0u;
    uint32_t k;

    for (k = 0u; k < count && k < 8u; k++) {
        word |= ((uint32_t)codes[k] & 0xFu) << ILM_DESC_CODE_SHIFT(k);
    }
    return word;
}

static inline uint32_t ilm_desc_hi_uniform(uint32_t code, uint32_t layers)
{
    uint32_t word = 0u;
    uint32_t k;

    for (k = 0u; k < layers && k < 8u; k++) {
        word |= (code & 0xFu) << ILM_DESC_CODE_SHIFT(k);
    }
    return word;
}

static inline uint32_t ilm_desc_prb_start(uint32_t lo)
{
    return (lo & ILM_DESC_PRB_START_MASK) >> ILM_DESC_PRB_START_SHIFT;
}

static inline uint32_t ilm_desc_prb_count(uint32_t lo)
{
    return (lo & ILM_DESC_PRB_COUNT_MASK) >> ILM_DESC_PRB_COUNT_SHIFT;
}

static inline uint32_t ilm_desc_layers(uint32_t lo)
{
    return (lo & ILM_DESC_LAYERS_MASK) >> ILM_DESC_LAYERS_SHIFT;
}

static inline uint32_t ilm_desc_mode(uint32_t lo)
{
    return (lo & ILM_DESC_MODE_MASK) >> ILM_DESC_MODE_SHIFT;
}

static inline uint32_t ilm_desc_list_size(uint32_t lo)
{
    return (lo & ILM_DESC_LIST_SIZE_MASK) >> ILM_DESC_LIST_SIZE_SHIFT;
}

static inline uint32_t ilm_desc_dir(uint32_t lo)
{
    return (lo & ILM_DESC_DIR_MASK) >> ILM_DESC_DIR_SHIFT;
}

static inline uint32_t ilm_desc_code(uint32_t hi, uint32_t k)
{
    return (hi & ILM_DESC_CODE_MASK(k)) >> ILM_DESC_CODE_SHIFT(k);
}

static inline uint32_t ilm_mod_bits(uint32_t code)
{
    return (code >= ILM_MOD_QPSK && code <= ILM_MOD_QAM256) ? 2u * code : 0u;
}

static inline uint32_t ilm_symbol_map(const uint8_t *kinds)
{
    uint32_t word = 0u;
    uint32_t s;

    for (s = 0u; s < ILM_NUM_SYMBOLS; s++) {
        word |= ((uint32_t)kinds[s] & 0x3u) << ILM_SYMBOL_MAP_SHIFT(s);
    }
    return word;
}

static inline uint32_t ilm_symbol_kind(uint32_t map, uint32_t s)
{
    return (map >> ILM_SYMBOL_MAP_SHIFT(s)) & 0x3u;
}

static inline uint32_t ilm_group_size_code(uint32_t prbs_per_group)
{
    return prbs_per_group == 4u ? ILM_GROUP_SIZE_4 : prbs_per_group == 2u ? ILM_GROUP_SIZE_2 : ILM_GROUP_SIZE_1;
}

static inline uint32_t ilm_sigma(uint32_t mantissa, int32_t exponent)
{
    return ((mantissa << ILM_SIGMA_MANT_SHIFT) & ILM_SIGMA_MANT_MASK) |
           (((uint32_t)exponent << ILM_SIGMA_EXP_SHIFT) & ILM_SIGMA_EXP_MASK);
}

static inline uint32_t ilm_page_state(uint32_t status, uint32_t page)
{
    return (status & ILM_STATUS_PAGE_STATE_MASK(page)) >> ILM_STATUS_PAGE_STATE_SHIFT(page);
}

static inline uint32_t ilm_config(uint32_t ports, uint32_t layers, uint32_t prbs, uint32_t ues,
                                  uint32_t qr_lanes)
{
    return ((ports << ILM_CONFIG_PORTS_SHIFT) & ILM_CONFIG_PORTS_MASK) |
           ((layers << ILM_CONFIG_LAYERS_SHIFT) & ILM_CONFIG_LAYERS_MASK) |
           ((prbs << ILM_CONFIG_PRBS_SHIFT) & ILM_CONFIG_PRBS_MASK) |
           ((ues << ILM_CONFIG_UES_SHIFT) & ILM_CONFIG_UES_MASK) |
           ((qr_lanes << ILM_CONFIG_QR_LANES_SHIFT) & ILM_CONFIG_QR_LANES_MASK);
}

#ifdef __cplusplus
}
#endif

#endif
