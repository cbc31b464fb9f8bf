#ifndef AGD_REGS_H
#define AGD_REGS_H

#include <stdint.h>

/* Register offsets, bytes from the APB base */
#define AGD_ID                 0x000u
#define AGD_CTRL               0x004u
#define AGD_CMD                0x008u
#define AGD_STATUS             0x00Cu
#define AGD_IRQ_STATUS         0x010u
#define AGD_IRQ_ENABLE         0x014u
#define AGD_REPLAY_CFG         0x018u
#define AGD_TRAIN_CFG          0x01Cu
#define AGD_WRR                0x020u
#define AGD_FAST_CAP           0x024u
#define AGD_SB_CFG             0x028u
#define AGD_LANE_DISABLE_LO    0x02Cu
#define AGD_LANE_DISABLE_HI    0x030u
#define AGD_LANE_FAILED_LO     0x034u
#define AGD_LANE_FAILED_HI     0x038u
#define AGD_TX_MAP_LO          0x040u
#define AGD_TX_MAP_HI          0x044u
#define AGD_RX_MAP_LO          0x048u
#define AGD_RX_MAP_HI          0x04Cu
#define AGD_CRC_ERRORS         0x060u
#define AGD_NAKS               0x064u
#define AGD_REPLAYS            0x068u
#define AGD_DUPLICATES         0x06Cu
#define AGD_RETRAINS           0x070u
#define AGD_LOST_FLITS         0x074u
#define AGD_ACK_OUT_OF_WINDOW  0x078u
#define AGD_OVERRUNS           0x07Cu
#define AGD_CREDIT(vc)         (0x080u + 4u * (uint32_t)(vc))
#define AGD_LANE_ERR(lane)     (0x100u + 4u * (uint32_t)(lane))
#define AGD_ERRLOG_CODE(i)     (0x200u + 8u * (uint32_t)(i))
#define AGD_ERRLOG_TIME(i)     (0x204u + 8u * (uint32_t)(i))
#define AGD_ERRLOG_PTR         0x280u
#define AGD_SHADOW_CTRL        0x300u
#define AGD_COMMIT             0x304u
#define AGD_CFG_STATUS         0x308u
#define AGD_DRAIN_CFG          0x30Cu
#define AGD_REMOTE(offset)     (0x800u + (uint32_t)(offset))

/* Sizes */
#define AGD_NUM_VCS            8u
#define AGD_ERRLOG_ENTRIES     16u
#define AGD_PHYS_LANES         34u
#define AGD_PHYS_LANES_SMALL   9u

/* Field helpers */
#define AGD_FIELD_GET(value, name) (((uint32_t)(value) & name##_MASK) >> name##_SHIFT)
#define AGD_FIELD_SET(value, name) (((uint32_t)(value) << name##_SHIFT) & name##_MASK)

/* ID */
#define AGD_ID_VALUE                 0x41440001u

/* CTRL */
#define AGD_CTRL_STACK_ENABLE_SHIFT  0u
#define AGD_CTRL_STACK_ENABLE_MASK   0x00000007u
#define AGD_CTRL_MAX_WIDTH_SHIFT     4u
#define AGD_CTRL_MAX_WIDTH_MASK      0x00000030u
#define AGD_CTRL_LOOPBACK_SHIFT      8u
#define AGD_CTRL_LOOPBACK_MASK       0x00000100u
#define AGD_CTRL_RESET               0x00000027u
#define AGD_CTRL_RESET_SMALL         0x00000007u

/* Widths in CTRL, STATUS and the maps */
#define AGD_WIDTH_X8                 0u
#define AGD_WIDTH_X16                1u
#define AGD_WIDTH_X32                2u

/* Stacks in CTRL and SHADOW_CTRL */
#define AGD_STACK_AXI                0x1u
#define AGD_STACK_COH                0x2u
#define AGD_STACK_STREAM             0x4u

/* CMD */
#define AGD_CMD_RETRAIN              0x00000001u
#define AGD_CMD_POISON               0x00000002u
#define AGD_CMD_CLEAR_FAILED         0x00000004u

/* STATUS */
#define AGD_STATUS_TX_STATE_SHIFT    0u
#define AGD_STATUS_TX_STATE_MASK     0x00000007u
#define AGD_STATUS_RX_STATE_SHIFT    4u
#define AGD_STATUS_RX_STATE_MASK     0x00000070u
#define AGD_STATUS_LINK_UP_SHIFT     8u
#define AGD_STATUS_LINK_UP_MASK      0x00000100u
#define AGD_STATUS_DOWN_CAUSE_SHIFT  12u
#define AGD_STATUS_DOWN_CAUSE_MASK   0x0000F000u
#define AGD_STATUS_TX_WIDTH_SHIFT    16u
#define AGD_STATUS_TX_WIDTH_MASK     0x00030000u
#define AGD_STATUS_RX_WIDTH_SHIFT    18u
#define AGD_STATUS_RX_WIDTH_MASK     0x000C0000u
#define AGD_STATUS_TX_EPOCH_SHIFT    20u
#define AGD_STATUS_TX_EPOCH_MASK     0x00F00000u
#define AGD_STATUS_RX_EPOCH_SHIFT    24u
#define AGD_STATUS_RX_EPOCH_MASK     0x0F000000u
#define AGD_STATUS_CFG_EPOCH_SHIFT   28u
#define AGD_STATUS_CFG_EPOCH_MASK    0x30000000u
#define AGD_STATUS_RESET             0x00000000u

/* Link states in STATUS */
#define AGD_STATE_RESET              0u
#define AGD_STATE_PARAM              1u
#define AGD_STATE_TRAIN              2u
#define AGD_STATE_ALIGN              3u
#define AGD_STATE_ACTIVE             4u
#define AGD_STATE_RETRAIN            5u
#define AGD_STATE_LINK_DOWN          6u

/* LINK_DOWN causes in STATUS and in the error log */
#define AGD_DOWN_PARAM_MISMATCH      1u
#define AGD_DOWN_FEW_LANES           2u
#define AGD_DOWN_SIDEBAND            3u

/* IRQ_STATUS and IRQ_ENABLE */
#define AGD_IRQ_LINK_DOWN            0x00000001u
#define AGD_IRQ_RETRAIN              0x00000002u
#define AGD_IRQ_OVERRUN              0x00000004u
#define AGD_IRQ_DISABLED_DROP        0x00000008u
#define AGD_IRQ_LOST_FLITS           0x00000010u
#define AGD_IRQ_DRAIN_TIMEOUT        0x00000020u
#define AGD_IRQ_LANE_FAILED          0x00000040u
#define AGD_IRQ_REMOTE_TIMEOUT       0x00000080u
#define AGD_IRQ_ALL                  0x000000FFu
#define AGD_IRQ_STATUS_RESET         0x00000000u
#define AGD_IRQ_ENABLE_RESET         0x00000000u

/* REPLAY_CFG */
#define AGD_REPLAY_CFG_TIMEOUT_SHIFT           0u
#define AGD_REPLAY_CFG_TIMEOUT_MASK            0x0000FFFFu
#define AGD_REPLAY_CFG_ESCALATE_SHIFT          16u
#define AGD_REPLAY_CFG_ESCALATE_MASK           0x000F0000u
#define AGD_REPLAY_CFG_CRC_FAIL_RETRAIN_SHIFT  20u
#define AGD_REPLAY_CFG_CRC_FAIL_RETRAIN_MASK   0x00F00000u
#define AGD_REPLAY_CFG_RESET                   0x00840400u

/* TRAIN_CFG */
#define AGD_TRAIN_CFG_PRBS_CLOCKS_SHIFT     0u
#define AGD_TRAIN_CFG_PRBS_CLOCKS_MASK      0x0000FFFFu
#define AGD_TRAIN_CFG_LANE_THRESHOLD_SHIFT  16u
#define AGD_TRAIN_CFG_LANE_THRESHOLD_MASK   0xFFFF0000u
#define AGD_TRAIN_CFG_RESET                 0x00400200u

/* WRR, weight of VC v */
#define AGD_WRR_WEIGHT_SHIFT(vc)     (4u * (uint32_t)(vc))
#define AGD_WRR_WEIGHT_MASK(vc)      (0xFu << AGD_WRR_WEIGHT_SHIFT(vc))
#define AGD_WRR_RESET                0x55555555u

/* FAST_CAP */
#define AGD_FAST_CAP_SHIFT           0u
#define AGD_FAST_CAP_MASK            0x0000000Fu
#define AGD_FAST_CAP_RESET           0x00000004u

/* SB_CFG */
#define AGD_SB_CFG_TIMEOUT_SHIFT     0u
#define AGD_SB_CFG_TIMEOUT_MASK      0x0000FFFFu
#define AGD_SB_CFG_RETRY_MAX_SHIFT   16u
#define AGD_SB_CFG_RETRY_MAX_MASK    0x000F0000u
#define AGD_SB_CFG_RESET             0x00080640u

/* LANE_DISABLE and LANE_FAILED, lanes 31:0 in _LO and 39:32 in _HI */
#define AGD_LANE_LO_MASK             0xFFFFFFFFu
#define AGD_LANE_HI_MASK             0x00000003u
#define AGD_LANE_LO_MASK_SMALL       0x000001FFu
#define AGD_LANE_HI_MASK_SMALL       0x00000000u

/* TX_MAP_HI and RX_MAP_HI; mask 31:0 is all of _LO */
#define AGD_MAP_HI_MASK_SHIFT        0u
#define AGD_MAP_HI_MASK_MASK         0x000000FFu
#define AGD_MAP_HI_WIDTH_SHIFT       16u
#define AGD_MAP_HI_WIDTH_MASK        0x00030000u
#define AGD_MAP_HI_EPOCH_SHIFT       20u
#define AGD_MAP_HI_EPOCH_MASK        0x00F00000u

/* Counters */
#define AGD_COUNTER_MAX              0xFFFFFFFFu
#define AGD_LANE_ERR_MAX             0x0000FFFFu

/* CREDIT[v] */
#define AGD_CREDIT_ADVERTISED_SHIFT  0u
#define AGD_CREDIT_ADVERTISED_MASK   0x00000FFFu
#define AGD_CREDIT_LIMIT_SHIFT       16u
#define AGD_CREDIT_LIMIT_MASK        0x0FFF0000u
#define AGD_CREDIT_RESET             0x00000100u
#define AGD_CREDIT_RESET_SMALL       0x00000040u

/* ERRLOG word 0 */
#define AGD_ERRLOG_CODE_SHIFT        0u
#define AGD_ERRLOG_CODE_MASK         0x000000FFu
#define AGD_ERRLOG_VC_SHIFT          8u
#define AGD_ERRLOG_VC_MASK           0x00000700u
#define AGD_ERRLOG_LANE_SHIFT        16u
#define AGD_ERRLOG_LANE_MASK         0x003F0000u
#define AGD_ERRLOG_DETAIL_SHIFT      24u
#define AGD_ERRLOG_DETAIL_MASK       0xFF000000u

/* Error log codes */
#define AGD_ERR_NONE                 0u
#define AGD_ERR_OVERRUN              1u
#define AGD_ERR_DISABLED_DROP        2u
#define AGD_ERR_LINK_DOWN            3u
#define AGD_ERR_RETRAIN              4u
#define AGD_ERR_LOST_FLITS           5u
#define AGD_ERR_DRAIN_TIMEOUT        6u
#define AGD_ERR_LANE_FAILED          7u
#define AGD_ERR_REMOTE_TIMEOUT       8u

/* ERRLOG_PTR */
#define AGD_ERRLOG_PTR_NEXT_SHIFT    0u
#define AGD_ERRLOG_PTR_NEXT_MASK     0x0000000Fu
#define AGD_ERRLOG_PTR_WRAPPED_SHIFT 8u
#define AGD_ERRLOG_PTR_WRAPPED_MASK  0x00000100u

/* SHADOW_CTRL */
#define AGD_SHADOW_CTRL_STACK_ENABLE_SHIFT 0u
#define AGD_SHADOW_CTRL_STACK_ENABLE_MASK  0x00000007u
#define AGD_SHADOW_CTRL_RESET              0x00000007u

/* COMMIT */
#define AGD_COMMIT_GO                0x00000001u

/* CFG_STATUS */
#define AGD_CFG_STATUS_PENDING_SHIFT     0u
#define AGD_CFG_STATUS_PENDING_MASK      0x00000001u
#define AGD_CFG_STATUS_EPOCH_SHIFT       4u
#define AGD_CFG_STATUS_EPOCH_MASK        0x00000030u
#define AGD_CFG_STATUS_SWITCH_SEQ_SHIFT  16u
#define AGD_CFG_STATUS_SWITCH_SEQ_MASK   0x03FF0000u

/* DRAIN_CFG */
#define AGD_DRAIN_CFG_TIMEOUT_SHIFT  0u
#define AGD_DRAIN_CFG_TIMEOUT_MASK   0x00FFFFFFu
#define AGD_DRAIN_CFG_RESET          0x00010000u

#endif
