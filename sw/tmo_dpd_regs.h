#ifndef TMO_DPD_REGS_H
#define TMO_DPD_REGS_H

#include <stdint.h>

/* BUS */
#define TMO_AXIL_ADDR_W 12
#define TMO_AXIL_DATA_W 32
#define TMO_ID_VALUE 0x544D4F01u

/* OFFSETS */
#define TMO_REG_ID 0x000u
#define TMO_REG_FEATURES 0x004u
#define TMO_REG_CTRL 0x008u
#define TMO_REG_STATUS 0x00Cu
#define TMO_REG_IRQ_EN 0x010u
#define TMO_REG_TXON_DLY 0x014u
#define TMO_REG_OUT_GAIN 0x018u
#define TMO_REG_SHIFT 0x01Cu
#define TMO_REG_SYNC_LOAD_LO 0x020u
#define TMO_REG_SYNC_LOAD_HI 0x024u
#define TMO_REG_COUNT_LO 0x028u
#define TMO_REG_COUNT_HI 0x02Cu
#define TMO_REG_SAT_BFG 0x030u
#define TMO_REG_SAT_CNV 0x034u
#define TMO_REG_SAT_OUT 0x038u
#define TMO_REG_SWAP_IDX_LO 0x040u
#define TMO_REG_SWAP_IDX_HI 0x044u
#define TMO_REG_SWAP_PUSH 0x048u
#define TMO_REG_SWAP_CTRL 0x04Cu
#define TMO_REG_SWAP_STATUS 0x050u
#define TMO_REG_ADP_BASE 0x100u
#define TMO_REG_ADP_SIZE 0x100u
#define TMO_REG_COEF_BASE 0x400u
#define TMO_COEF_BANK_STRIDE 0x200u

/* COEFFICIENTS */
#define TMO_COEF_TERM_STRIDE 8u
#define TMO_COEF_IM_OFFSET 4u
#define TMO_COEF_TERMS_CROSS 47u
#define TMO_COEF_TERMS_ALIGNED 35u
#define TMO_COEF_MASK 0x0003FFFFu
#define TMO_COEF_RE(bank, term)                                         \
  (TMO_REG_COEF_BASE + (uint32_t)(bank) * TMO_COEF_BANK_STRIDE +       \
   (uint32_t)(term) * TMO_COEF_TERM_STRIDE)
#define TMO_COEF_IM(bank, term) (TMO_COEF_RE(bank, term) + TMO_COEF_IM_OFFSET)
/* Aligned term of tap m and order k, and cross term of order k and lag j */
#define TMO_COEF_ALIGNED_INDEX(m, k) (7u * (uint32_t)(m) + (uint32_t)(k))
#define TMO_COEF_CROSS_INDEX(k, j) \
  (35u + 4u * ((uint32_t)(k) - 1u) + (uint32_t)(j))
#define TMO_COEF_TO_WORD(value) ((uint32_t)(value) & TMO_COEF_MASK)

/* FEATURES */
#define TMO_FEAT_CROSS 0
#define TMO_FEAT_ADAPT 1
#define TMO_FEAT_NCOEF_LSB 8
#define TMO_FEAT_LAT_LSB 16
#define TMO_FEAT_CROSS_MASK (1u << TMO_FEAT_CROSS)
#define TMO_FEAT_ADAPT_MASK (1u << TMO_FEAT_ADAPT)
#define TMO_FEAT_NCOEF_MASK (0xFFu << TMO_FEAT_NCOEF_LSB)
#define TMO_FEAT_LAT_MASK (0xFFu << TMO_FEAT_LAT_LSB)

/* CTRL */
#define TMO_CTRL_TX_EN 0
#define TMO_CTRL_BYPASS 1
#define TMO_CTRL_RESET 0x00000001u
#define TMO_CTRL_TX_EN_MASK (1u << TMO_CTRL_TX_EN)
#define TMO_CTRL_BYPASS_MASK (1u << TMO_CTRL_BYPASS)

/* STATUS AND IRQ_EN, write one to clear a STATUS bit */
#define TMO_ST_SWAP_FIRED 0
#define TMO_ST_SWAP_REJECTED 1
#define TMO_ST_SWAP_LATE 2
#define TMO_ST_COEF_REFUSED 3
#define TMO_ST_SAT_BFG 4
#define TMO_ST_SAT_CNV 5
#define TMO_ST_SAT_OUT 6
#define TMO_ST_SYNC_MOVED 7
#define TMO_ST_ADP_DONE 8
#define TMO_ST_ADP_REFUSED 9
#define TMO_ST_ADP_HALTED 10
#define TMO_ST_BLK_REJECTED 11
#define TMO_ST_CAP_ERROR 12
#define TMO_STATUS_BITS 13
#define TMO_STATUS_MASK ((1u << TMO_STATUS_BITS) - 1u)
#define TMO_ST_MASK(bit) (1u << (bit))

/* TXON_DLY, OUT_GAIN, SHIFT */
#define TMO_TXON_DLY_MASK 0x000000FFu
#define TMO_OUT_GAIN_MASK 0x0000FFFFu
#define TMO_GAIN_RESET 0x00004000u
#define TMO_SHIFT_ORDERS 6u
#define TMO_SHIFT_FIELD_W 4u
#define TMO_SHIFT_LSB(order) (TMO_SHIFT_FIELD_W * ((uint32_t)(order) - 1u))
#define TMO_SHIFT_MASK(order) (0xFu << TMO_SHIFT_LSB(order))

/* SWAP_PUSH, SWAP_CTRL, SWAP_STATUS */
#define TMO_SWP_PUSH_BANK 0
#define TMO_SWP_CTRL_FLUSH 0
#define TMO_SWS_COUNT_LSB 0
#define TMO_SWS_ACTIVE 4
#define TMO_SWS_LOCK0 5
#define TMO_SWS_LOCK1 6
#define TMO_SWS_DRAINING 7
#define TMO_SWS_PUSH_BUSY 8
#define TMO_SWS_SYNC_BUSY 9
#define TMO_SWS_REJ_LSB 10
#define TMO_SWS_ENG_LSB 13
#define TMO_SWS_COUNT_MASK (0x7u << TMO_SWS_COUNT_LSB)
#define TMO_SWS_REJ_MASK (0x7u << TMO_SWS_REJ_LSB)
#define TMO_SWS_ENG_MASK (0x7u << TMO_SWS_ENG_LSB)
#define TMO_SWS_REJ_FULL 1u
#define TMO_SWS_REJ_LEAD 2u
#define TMO_SWS_REJ_ORDER 3u
#define TMO_SWS_REJ_BUSY 4u
#define TMO_SWS_REJ_FAR 5u
#define TMO_SWS_REJ_SYNC 6u

/* ADAPTATION WINDOW, byte offsets from TMO_REG_ADP_BASE */
#define TMO_ADP_REG_CTRL 0x00u
#define TMO_ADP_REG_STATUS 0x04u
#define TMO_ADP_REG_CAP_START_LO 0x08u
#define TMO_ADP_REG_CAP_START_HI 0x0Cu
#define TMO_ADP_REG_CAP_LEAD 0x10u
#define TMO_ADP_REG_SWAP_LEAD 0x14u
#define TMO_ADP_REG_POWER_FLOOR 0x18u
#define TMO_ADP_REG_PEAK_FRAC 0x1Cu
#define TMO_ADP_REG_ALN_CFG 0x20u
#define TMO_ADP_REG_LMS_CFG 0x24u
#define TMO_ADP_REG_STEP_LO 0x28u
#define TMO_ADP_REG_STEP_HI 0x2Cu
#define TMO_ADP_REG_ERR_BOUND 0x30u
#define TMO_ADP_REG_NORM_BOUND 0x34u
#define TMO_ADP_REG_BLOCKS 0x40u
#define TMO_ADP_REG_COARSE_LAG 0x44u
#define TMO_ADP_REG_DELAY 0x48u
#define TMO_ADP_REG_GINV_RE 0x4Cu
#define TMO_ADP_REG_GINV_IM 0x50u
#define TMO_ADP_REG_PWR 0x54u
#define TMO_ADP_REG_BLK_ERR 0x58u
#define TMO_ADP_REG_COEF_NORM 0x5Cu
#define TMO_ADP_REG_LAST_START_LO 0x60u
#define TMO_ADP_REG_LAST_START_HI 0x64u
#define TMO_ADP_REG_LAST_SWAP_LO 0x68u
#define TMO_ADP_REG_LAST_SWAP_HI 0x6Cu
#define TMO_ADP_REG_REJ_BASE 0x80u
#define TMO_ADP_ADDR(off) (TMO_REG_ADP_BASE + (off))

/* RESPONSES */
#define TMO_RESP_OKAY 0u
#define TMO_RESP_SLVERR 2u

#endif
