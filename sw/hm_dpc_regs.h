#ifndef HM_DPC_REGS_H
#define HM_DPC_REGS_H

/* REGISTER OFFSETS */
#define HM_DPC_ID_OFFSET                 0x000u
#define HM_DPC_CTRL_OFFSET               0x004u
#define HM_DPC_APPLY_OFFSET              0x008u
#define HM_DPC_STATUS_OFFSET             0x00Cu
#define HM_DPC_IRQ_STS_OFFSET            0x010u
#define HM_DPC_IRQ_EN_OFFSET             0x014u
#define HM_DPC_CNT_CLEAR_OFFSET          0x018u
#define HM_DPC_SENSE_RANGE_OFFSET        0x020u
#define HM_DPC_SENSE_MASK_OFFSET         0x024u
#define HM_DPC_SENSOR_FAULT_OFFSET       0x028u
#define HM_DPC_DROOP_THRESH_OFFSET       0x030u
#define HM_DPC_DROOP_TIME_OFFSET         0x034u
#define HM_DPC_DROOP_CAP_OFFSET          0x038u
#define HM_DPC_SENSOR_OFFSET_OFFSET(k)   (0x040u + 4u * (unsigned)(k))
#define HM_DPC_ENGINE_EN_OFFSET          0x060u
#define HM_DPC_RAMP_OFFSET               0x064u
#define HM_DPC_RAMP_FALL_OFFSET          0x068u
#define HM_DPC_WEIGHT_OFFSET             0x070u
#define HM_DPC_STATIC_OFFSET             0x074u
#define HM_DPC_SHIFT_OFFSET              0x078u
#define HM_DPC_LIMIT_OFFSET(w)           (0x080u + 4u * (unsigned)(w))
#define HM_DPC_PI_OFFSET(w)              (0x090u + 4u * (unsigned)(w))
#define HM_DPC_BUDGET_MAX_OFFSET         0x0A0u
#define HM_DPC_MARGIN_OFFSET             0x0A4u
#define HM_DPC_PSTATE_CTRL_OFFSET        0x0B0u
#define HM_DPC_PSTATE_POLICY_OFFSET      0x0B4u
#define HM_DPC_PSTATE_TIMEOUT_OFFSET     0x0B8u
#define HM_DPC_PSTATE_TABLE_OFFSET(p)    (0x0C0u + 4u * (unsigned)(p))
#define HM_DPC_MIN_CODE_OFFSET           0x100u
#define HM_DPC_MIN_HOLD_OFFSET(k)        (0x104u + 4u * (unsigned)(k))
#define HM_DPC_AVERAGE_OFFSET(w)         (0x120u + 4u * (unsigned)(w))
#define HM_DPC_BLOCK_ENERGY_OFFSET       0x12Cu
#define HM_DPC_BUDGET_OFFSET             0x130u
#define HM_DPC_RAMP_CAP_OFFSET           0x134u
#define HM_DPC_PI_OUT01_OFFSET           0x138u
#define HM_DPC_PI_OUT2_OFFSET            0x13Cu
#define HM_DPC_THROTTLE_OFFSET           0x140u
#define HM_DPC_PSTATE_OFFSET             0x144u
#define HM_DPC_POWER_BUDGET_OFFSET       0x148u
#define HM_DPC_CNT_OFFSET(i)             (0x180u + 4u * (unsigned)(i))
#define HM_DPC_CNT_EMERGENCY_OFFSET      0x180u
#define HM_DPC_CNT_WARNING_OFFSET        0x184u
#define HM_DPC_CNT_FAIL_SAFE_OFFSET      0x188u
#define HM_DPC_CNT_STRETCH_OFFSET        0x18Cu
#define HM_DPC_CNT_PSTATE_UP_OFFSET      0x190u
#define HM_DPC_CNT_PSTATE_DOWN_OFFSET    0x194u
#define HM_DPC_CNT_TIMEOUT_OFFSET        0x198u

/* SIZES */
#define HM_DPC_NUM_ENGINES               32u
#define HM_DPC_NUM_SENSORS               16u
#define HM_DPC_NUM_WINDOWS               3u
#define HM_DPC_NUM_PSTATES               8u
#define HM_DPC_NUM_CNT                   7u
#define HM_DPC_SENSORS_PER_WORD          4u
#define HM_DPC_BUDGET_MAX                512u
#define HM_DPC_SHIFT_MAX                 24u
#define HM_DPC_ID_VALUE                  0x44500001u

/* WINDOWS */
#define HM_DPC_WINDOW_FAST               0u
#define HM_DPC_WINDOW_MEDIUM             1u
#define HM_DPC_WINDOW_SLOW               2u

/* ID */
#define HM_DPC_ID_BLOCK_SHIFT            16u
#define HM_DPC_ID_BLOCK_MASK             0xFFFF0000u
#define HM_DPC_ID_MAJOR_SHIFT            8u
#define HM_DPC_ID_MAJOR_MASK             0x0000FF00u
#define HM_DPC_ID_MINOR_SHIFT            0u
#define HM_DPC_ID_MINOR_MASK             0x000000FFu

/* CTRL */
#define HM_DPC_CTRL_DROOP_EN_MASK        0x00000001u
#define HM_DPC_CTRL_LIMIT_EN_MASK        0x00000002u
#define HM_DPC_CTRL_PSTATE_EN_MASK       0x00000004u

/* APPLY */
#define HM_DPC_APPLY_MASK                0x00000001u

/* STATUS */
#define HM_DPC_STATUS_APPLY_PENDING_MASK 0x00000001u
#define HM_DPC_STATUS_FAIL_SAFE_MASK     0x00000002u
#define HM_DPC_STATUS_STRETCH_MASK       0x00000004u
#define HM_DPC_STATUS_CAP_MASK           0x00000008u
#define HM_DPC_STATUS_PSTATE_BUSY_MASK   0x00000010u
#define HM_DPC_STATUS_PSTATE_ERROR_MASK  0x00000020u
#define HM_DPC_STATUS_ENTRY_DONE_MASK    0x00000040u

/* IRQ_STS AND IRQ_EN */
#define HM_DPC_IRQ_EMERGENCY             0x00000001u
#define HM_DPC_IRQ_WARNING               0x00000002u
#define HM_DPC_IRQ_FAIL_SAFE             0x00000004u
#define HM_DPC_IRQ_SENSOR_FAULT          0x00000008u
#define HM_DPC_IRQ_PSTATE_DONE           0x00000010u
#define HM_DPC_IRQ_PSTATE_ERROR          0x00000020u
#define HM_DPC_IRQ_APPLY_DONE            0x00000040u
#define HM_DPC_IRQ_MASK                  0x0000007Fu

/* CNT_CLEAR, BIT i CLEARS COUNTER i */
#define HM_DPC_CNT_EMERGENCY             0u
#define HM_DPC_CNT_WARNING               1u
#define HM_DPC_CNT_FAIL_SAFE             2u
#define HM_DPC_CNT_STRETCH               3u
#define HM_DPC_CNT_PSTATE_UP             4u
#define HM_DPC_CNT_PSTATE_DOWN           5u
#define HM_DPC_CNT_TIMEOUT               6u
#define HM_DPC_CNT_CLEAR_ALL             0x0000007Fu
#define HM_DPC_CNT_MASK                  0x0000FFFFu
#define HM_DPC_CNT_STRETCH_MASK          0xFFFFFFFFu

/* SENSE_RANGE */
#define HM_DPC_SENSE_RANGE_LOW_SHIFT     0u
#define HM_DPC_SENSE_RANGE_LOW_MASK      0x0000007Fu
#define HM_DPC_SENSE_RANGE_HIGH_SHIFT    8u
#define HM_DPC_SENSE_RANGE_HIGH_MASK     0x00007F00u

/* SENSE_MASK AND SENSOR_FAULT, BIT s FOR SENSOR s */
#define HM_DPC_SENSOR_MASK               0x0000FFFFu

/* DROOP_THRESH */
#define HM_DPC_THRESH_EMERGENCY_SHIFT          0u
#define HM_DPC_THRESH_EMERGENCY_MASK           0x0000007Fu
#define HM_DPC_THRESH_WARNING_SHIFT            8u
#define HM_DPC_THRESH_WARNING_MASK             0x00007F00u
#define HM_DPC_THRESH_EMERGENCY_RELEASE_SHIFT  16u
#define HM_DPC_THRESH_EMERGENCY_RELEASE_MASK   0x007F0000u
#define HM_DPC_THRESH_WARNING_RELEASE_SHIFT    24u
#define HM_DPC_THRESH_WARNING_RELEASE_MASK     0x7F000000u

/* DROOP_TIME */
#define HM_DPC_TIME_STRETCH_HOLD_SHIFT     0u
#define HM_DPC_TIME_STRETCH_HOLD_MASK      0x000000FFu
#define HM_DPC_TIME_STRETCH_RELEASE_SHIFT  8u
#define HM_DPC_TIME_STRETCH_RELEASE_MASK   0x0000FF00u
#define HM_DPC_TIME_CAP_HOLD_SHIFT         16u
#define HM_DPC_TIME_CAP_HOLD_MASK          0x00FF0000u
#define HM_DPC_TIME_CAP_RELEASE_SHIFT      24u
#define HM_DPC_TIME_CAP_RELEASE_MASK       0xFF000000u

/* DROOP_CAP, BUDGET_MAX AND EVERY BUDGET FIELD, 1/16 OPERATION PER CYCLE */
#define HM_DPC_BUDGET_FIELD_MASK         0x000003FFu
#define HM_DPC_DROOP_CAP_SHIFT           0u
#define HM_DPC_DROOP_CAP_MASK            0x000003FFu

/* SENSOR_OFFSETk AND MIN_HOLDk, BYTE j FOR SENSOR 4k+j */
#define HM_DPC_SENSOR_BYTE_SHIFT(j)      (8u * (unsigned)(j))
#define HM_DPC_SENSOR_OFFSET_MASK        0x000000FFu
#define HM_DPC_MIN_HOLD_MASK             0x0000007Fu

/* ENGINE_EN, BIT e FOR ENGINE e */
#define HM_DPC_ENGINE_MASK               0xFFFFFFFFu

/* RAMP AND RAMP_FALL */
#define HM_DPC_RAMP_STEP_SHIFT           0u
#define HM_DPC_RAMP_STEP_MASK            0x000003FFu
#define HM_DPC_RAMP_HEADROOM_SHIFT       16u
#define HM_DPC_RAMP_HEADROOM_MASK        0x03FF0000u
#define HM_DPC_RAMP_FALL_SHIFT           0u
#define HM_DPC_RAMP_FALL_MASK            0x0000FFFFu

/* WEIGHT, BYTE c FOR CLASS c, AND STATIC */
#define HM_DPC_WEIGHT_SHIFT(c)           (8u * (unsigned)(c))
#define HM_DPC_WEIGHT_MASK               0x000000FFu
#define HM_DPC_STATIC_SHIFT              0u
#define HM_DPC_STATIC_MASK               0x00000FFFu

/* SHIFT */
#define HM_DPC_SHIFT_FAST_SHIFT          0u
#define HM_DPC_SHIFT_FAST_MASK           0x0000001Fu
#define HM_DPC_SHIFT_MEDIUM_SHIFT        8u
#define HM_DPC_SHIFT_MEDIUM_MASK         0x00001F00u
#define HM_DPC_SHIFT_SLOW_SHIFT          16u
#define HM_DPC_SHIFT_SLOW_MASK           0x001F0000u

/* LIMITw, AVERAGEw AND BLOCK_ENERGY */
#define HM_DPC_ENERGY_MASK               0x00FFFFFFu

/* PIw */
#define HM_DPC_PI_KP_SHIFT               0u
#define HM_DPC_PI_KP_MASK                0x0000FFFFu
#define HM_DPC_PI_KI_SHIFT               16u
#define HM_DPC_PI_KI_MASK                0xFFFF0000u

/* MARGIN */
#define HM_DPC_MARGIN_WINDUP_SHIFT       0u
#define HM_DPC_MARGIN_WINDUP_MASK        0x000003FFu
#define HM_DPC_MARGIN_UP_SHIFT           16u
#define HM_DPC_MARGIN_UP_MASK            0x03FF0000u

/* PSTATE_CTRL */
#define HM_DPC_PSTATE_CTRL_MAX_SHIFT     0u
#define HM_DPC_PSTATE_CTRL_MAX_MASK      0x00000007u
#define HM_DPC_PSTATE_CTRL_SLEW_SHIFT    4u
#define HM_DPC_PSTATE_CTRL_SLEW_MASK     0x00000070u
#define HM_DPC_PSTATE_CTRL_ERROR_CLEAR   0x80000000u

/* PSTATE_POLICY */
#define HM_DPC_POLICY_DOWN_SHIFT         0u
#define HM_DPC_POLICY_DOWN_MASK          0x000000FFu
#define HM_DPC_POLICY_UP_SHIFT           8u
#define HM_DPC_POLICY_UP_MASK            0x0000FF00u
#define HM_DPC_POLICY_SETTLE_SHIFT       16u
#define HM_DPC_POLICY_SETTLE_MASK        0x00FF0000u

/* PSTATE_TIMEOUT */
#define HM_DPC_TIMEOUT_READY_SHIFT       0u
#define HM_DPC_TIMEOUT_READY_MASK        0x0000FFFFu
#define HM_DPC_TIMEOUT_LOCK_SHIFT        16u
#define HM_DPC_TIMEOUT_LOCK_MASK         0xFFFF0000u

/* PSTATE_TABLEp */
#define HM_DPC_ENTRY_VCODE_SHIFT         0u
#define HM_DPC_ENTRY_VCODE_MASK          0x00000FFFu
#define HM_DPC_ENTRY_RATIO_SHIFT         12u
#define HM_DPC_ENTRY_RATIO_MASK          0x000FF000u
#define HM_DPC_ENTRY_SCALE_SHIFT         20u
#define HM_DPC_ENTRY_SCALE_MASK          0x3FF00000u

/* MIN_CODE */
#define HM_DPC_MIN_CODE_SHIFT            0u
#define HM_DPC_MIN_CODE_MASK             0x0000007Fu
#define HM_DPC_MIN_CODE_VALID_MASK       0x00000100u

/* BUDGET AND POWER_BUDGET */
#define HM_DPC_BUDGET_SHIFT              0u
#define HM_DPC_BUDGET_MASK               0x000003FFu
#define HM_DPC_BUDGET_ALLOWANCE_SHIFT    16u
#define HM_DPC_BUDGET_ALLOWANCE_MASK     0x003F0000u

/* RAMP_CAP, 10 INTEGER AND 6 FRACTION BITS OF BUDGET */
#define HM_DPC_RAMP_CAP_MASK             0x0000FFFFu

/* PI_OUT01 AND PI_OUT2 */
#define HM_DPC_PI_OUT_FAST_SHIFT         0u
#define HM_DPC_PI_OUT_FAST_MASK          0x000003FFu
#define HM_DPC_PI_OUT_MEDIUM_SHIFT       16u
#define HM_DPC_PI_OUT_MEDIUM_MASK        0x03FF0000u
#define HM_DPC_PI_OUT_SLOW_SHIFT         0u
#define HM_DPC_PI_OUT_SLOW_MASK          0x000003FFu

/* THROTTLE */
#define HM_DPC_THROTTLE_LEVEL_SHIFT      0u
#define HM_DPC_THROTTLE_LEVEL_MASK       0x000000FFu
#define HM_DPC_THROTTLE_SELECTED_SHIFT   8u
#define HM_DPC_THROTTLE_SELECTED_MASK    0x00000300u
#define HM_DPC_THROTTLE_REQUESTED_SHIFT  16u
#define HM_DPC_THROTTLE_REQUESTED_MASK   0x03FF0000u

/* PSTATE */
#define HM_DPC_PSTATE_IN_FORCE_SHIFT     0u
#define HM_DPC_PSTATE_IN_FORCE_MASK      0x00000007u
#define HM_DPC_PSTATE_TARGET_SHIFT       4u
#define HM_DPC_PSTATE_TARGET_MASK        0x00000070u
#define HM_DPC_PSTATE_BUSY_MASK          0x00000100u
#define HM_DPC_PSTATE_ERROR_MASK         0x00000200u
#define HM_DPC_PSTATE_ENTRY_DONE_MASK    0x00000400u
#define HM_DPC_PSTATE_SCALE_SHIFT        16u
#define HM_DPC_PSTATE_SCALE_MASK         0x03FF0000u

/* RESET VALUES */
#define HM_DPC_CTRL_RESET                0x00000001u
#define HM_DPC_STATUS_RESET              0x00000000u
#define HM_DPC_IRQ_EN_RESET              0x00000000u
#define HM_DPC_SENSE_RANGE_RESET         0x00007F00u
#define HM_DPC_SENSE_MASK_RESET          0x00000000u
#define HM_DPC_DROOP_THRESH_RESET        0x00000000u
#define HM_DPC_DROOP_TIME_RESET          0x10101010u
#define HM_DPC_DROOP_CAP_RESET           0x00000040u
#define HM_DPC_SENSOR_OFFSET_RESET       0x00000000u
#define HM_DPC_ENGINE_EN_RESET           0xFFFFFFFFu
#define HM_DPC_RAMP_RESET                0x00200010u
#define HM_DPC_RAMP_FALL_RESET           0x00000040u
#define HM_DPC_WEIGHT_RESET              0x00000000u
#define HM_DPC_STATIC_RESET              0x00000000u
#define HM_DPC_SHIFT_RESET               0x000A0602u
#define HM_DPC_LIMIT_RESET               0x00FFFFFFu
#define HM_DPC_PI_RESET                  0x00000000u
#define HM_DPC_BUDGET_MAX_RESET          0x00000200u
#define HM_DPC_MARGIN_RESET              0x00000000u
#define HM_DPC_PSTATE_CTRL_RESET         0x00000000u
#define HM_DPC_PSTATE_POLICY_RESET       0x00FF0808u
#define HM_DPC_PSTATE_TIMEOUT_RESET      0xFFFFFFFFu
#define HM_DPC_PSTATE_TABLE_RESET        0x10000000u
#define HM_DPC_MIN_CODE_RESET            0x0000007Fu
#define HM_DPC_MIN_HOLD_RESET            0x7F7F7F7Fu

#endif
