#ifndef HM_REGS_H
#define HM_REGS_H

/* REGISTER OFFSETS */
#define HM_ID_OFFSET            0x000u
#define HM_CTRL_OFFSET          0x004u
#define HM_APPLY_OFFSET         0x008u
#define HM_STATUS_OFFSET        0x00Cu
#define HM_PHASES_OFFSET        0x010u
#define HM_TIMING_OFFSET        0x014u
#define HM_LOADLINE_OFFSET      0x018u
#define HM_BALANCE_OFFSET       0x01Cu
#define HM_BANK_OFFSET          0x020u
#define HM_VADC_CENTER_OFFSET   0x030u
#define HM_VLIMIT_OFFSET        0x034u
#define HM_TARGET_OFFSET        0x038u
#define HM_RAMP_OFFSET          0x03Cu
#define HM_SENSE_CFG_OFFSET     0x040u
#define HM_KP0_OFFSET           0x050u
#define HM_KI0_OFFSET           0x054u
#define HM_KD0_OFFSET           0x058u
#define HM_DFILT0_OFFSET        0x05Cu
#define HM_KP1_OFFSET           0x060u
#define HM_KI1_OFFSET           0x064u
#define HM_KD1_OFFSET           0x068u
#define HM_DFILT1_OFFSET        0x06Cu
#define HM_BOOST_CFG_OFFSET     0x070u
#define HM_BOOST_TIME_OFFSET    0x074u
#define HM_MANUAL_DUTY_OFFSET   0x078u
#define HM_DUTY_OFFSET          0x07Cu
#define HM_COMP_DUTY_OFFSET     0x080u
#define HM_FAULT_EN_OFFSET      0x100u
#define HM_FAULT_ACT_OFFSET     0x104u
#define HM_FAULT_STS_OFFSET     0x108u
#define HM_FAULT_RAW_OFFSET     0x10Cu
#define HM_OVUV_OFFSET          0x110u
#define HM_OC_CFG_OFFSET        0x114u
#define HM_STAGE_PHASES_OFFSET  0x118u
#define HM_OC_PHASES_OFFSET     0x11Cu
#define HM_IRQ_STS_OFFSET       0x120u
#define HM_IRQ_EN_OFFSET        0x124u
#define HM_CAL_OFFSET(p)        (0x180u + 4u * (unsigned)(p))
#define HM_V_AVG_OFFSET         0x200u
#define HM_I_TOTAL_OFFSET       0x204u
#define HM_I_TOTAL_AVG_OFFSET   0x208u
#define HM_I_PHASE_AVG_OFFSET(p) (0x240u + 4u * (unsigned)(p))
#define HM_TRIM_OFFSET(p)       (0x280u + 4u * (unsigned)(p))
#define HM_CNT_OC_TRUNC_OFFSET  0x300u
#define HM_CNT_BOOST_OFFSET     0x304u
#define HM_CNT_RUNT_OFFSET      0x308u
#define HM_CNT_LIMIT_OFFSET     0x30Cu
#define HM_CNT_DROP_OFFSET      0x310u
#define HM_CNT_CLIP_OFFSET      0x314u
#define HM_CNT_CLEAR_OFFSET     0x33Cu

#define HM_NUM_PHASES           16u
#define HM_ID_VALUE             0x484D0101u

/* ID */
#define HM_ID_BLOCK_SHIFT       16u
#define HM_ID_BLOCK_MASK        0xFFFF0000u
#define HM_ID_MAJOR_SHIFT       8u
#define HM_ID_MAJOR_MASK        0x0000FF00u
#define HM_ID_MINOR_SHIFT       0u
#define HM_ID_MINOR_MASK        0x000000FFu

/* CTRL */
#define HM_CTRL_EN_MASK         0x00000001u
#define HM_CTRL_MANUAL_MASK     0x00000002u

/* APPLY */
#define HM_APPLY_MASK           0x00000001u

/* STATUS */
#define HM_STATUS_NPH_SHIFT           0u
#define HM_STATUS_NPH_MASK            0x00000007u
#define HM_STATUS_APPLY_PENDING_MASK  0x00000008u
#define HM_STATUS_APPLY_ARMED_MASK    0x00000010u
#define HM_STATUS_RUN_MASK            0x00000020u
#define HM_STATUS_BOOST_MASK          0x00000040u
#define HM_STATUS_FAULT_MASK          0x00000080u
#define HM_STATUS_BANK_MASK           0x00000100u

/* PHASES */
#define HM_PHASES_NPH_SHIFT     0u
#define HM_PHASES_NPH_MASK      0x00000007u
#define HM_PHASES_NPH_MAX       4u

/* TIMING */
#define HM_TIMING_MIN_ON_SHIFT  0u
#define HM_TIMING_MIN_ON_MASK   0x0000001Fu
#define HM_TIMING_MIN_OFF_SHIFT 8u
#define HM_TIMING_MIN_OFF_MASK  0x00001F00u
#define HM_TIMING_MAX_ON_SHIFT  16u
#define HM_TIMING_MAX_ON_MASK   0x03FF0000u
#define HM_TIMING_MAX_ON_MAX    512u

/* LOADLINE */
#define HM_LOADLINE_R_LL_SHIFT  0u
#define HM_LOADLINE_R_LL_MASK   0x0000FFFFu

/* BALANCE */
#define HM_BALANCE_EN_MASK      0x00000001u
#define HM_BALANCE_SHIFT_SHIFT  4u
#define HM_BALANCE_SHIFT_MASK   0x000000F0u
#define HM_BALANCE_LIMIT_SHIFT  8u
#define HM_BALANCE_LIMIT_MASK   0x00003F00u

/* BANK */
#define HM_BANK_SEL_MASK        0x00000001u

/* VADC_CENTER */
#define HM_VADC_CENTER_SHIFT    0u
#define HM_VADC_CENTER_MASK     0x00000FFFu

/* VLIMIT */
#define HM_VLIMIT_MIN_SHIFT     0u
#define HM_VLIMIT_MIN_MASK      0x00000FFFu
#define HM_VLIMIT_MAX_SHIFT     16u
#define HM_VLIMIT_MAX_MASK      0x0FFF0000u

/* TARGET AND RAMP */
#define HM_TARGET_MASK          0x00000FFFu
#define HM_RAMP_VALUE_MASK      0x0FFFFFFFu
#define HM_RAMP_BUSY_MASK       0x80000000u

/* SENSE_CFG */
#define HM_SENSE_V_SHIFT_SHIFT  0u
#define HM_SENSE_V_SHIFT_MASK   0x0000000Fu
#define HM_SENSE_I_SHIFT_SHIFT  4u
#define HM_SENSE_I_SHIFT_MASK   0x000000F0u
#define HM_SENSE_VMISS_SHIFT    8u
#define HM_SENSE_VMISS_MASK     0x0000FF00u

/* COEFFICIENTS */
#define HM_COEF_MASK            0x0000FFFFu

/* DFILT0 AND DFILT1, 0 TURNS THE FILTER OFF */
#define HM_DFILT_SHIFT_SHIFT    0u
#define HM_DFILT_SHIFT_MASK     0x00000007u
#define HM_DFILT_SHIFT_MAX      4u

/* BOOST */
#define HM_BOOST_THR_SHIFT      0u
#define HM_BOOST_THR_MASK       0x00000FFFu
#define HM_BOOST_CYCLES_SHIFT   0u
#define HM_BOOST_CYCLES_MASK    0x000003FFu
#define HM_BOOST_HOLDOFF_SHIFT  16u
#define HM_BOOST_HOLDOFF_MASK   0x03FF0000u

/* DUTY */
#define HM_MANUAL_DUTY_MASK     0x0003FFFFu
#define HM_DUTY_MASK            0x00003FFFu
#define HM_COMP_DUTY_MASK       0x0003FFFFu

/* FAULT SOURCES, FAULT_EN, FAULT_ACT, FAULT_STS AND FAULT_RAW */
#define HM_FAULT_OV             0x00000001u
#define HM_FAULT_UV             0x00000002u
#define HM_FAULT_OC             0x00000004u
#define HM_FAULT_STAGE          0x00000008u
#define HM_FAULT_VMISS          0x00000010u
#define HM_FAULT_ISTALE         0x00000020u
#define HM_FAULT_MASK           0x0000003Fu

/* OVUV */
#define HM_OVUV_UV_SHIFT        0u
#define HM_OVUV_UV_MASK         0x00000FFFu
#define HM_OVUV_OV_SHIFT        16u
#define HM_OVUV_OV_MASK         0x0FFF0000u

/* OC_CFG */
#define HM_OC_THR_SHIFT         0u
#define HM_OC_THR_MASK          0x000007FFu
#define HM_OC_PERIODS_SHIFT     16u
#define HM_OC_PERIODS_MASK      0x00FF0000u

/* STAGE_PHASES AND OC_PHASES */
#define HM_PHASE_MASK           0x0000FFFFu

/* IRQ_STS AND IRQ_EN */
#define HM_IRQ_FAULT            0x00000001u
#define HM_IRQ_RAMP_DONE        0x00000002u
#define HM_IRQ_BOOST            0x00000004u
#define HM_IRQ_APPLY_DONE       0x00000008u
#define HM_IRQ_TGT_CLAMP        0x00000010u
#define HM_IRQ_VFULL            0x00000020u
#define HM_IRQ_VDROP            0x00000040u
#define HM_IRQ_CMD_LIMIT        0x00000080u
#define HM_IRQ_MASK             0x000000FFu

/* CALp */
#define HM_CAL_OFFSET_SHIFT     0u
#define HM_CAL_OFFSET_MASK      0x000000FFu
#define HM_CAL_GAIN_SHIFT       16u
#define HM_CAL_GAIN_MASK        0x03FF0000u

/* COUNTERS AND CNT_CLEAR */
#define HM_CNT_MASK             0x0000FFFFu
#define HM_CNT_CLEAR_OC_TRUNC   0x00000001u
#define HM_CNT_CLEAR_BOOST      0x00000002u
#define HM_CNT_CLEAR_RUNT       0x00000004u
#define HM_CNT_CLEAR_LIMIT      0x00000008u
#define HM_CNT_CLEAR_DROP       0x00000010u
#define HM_CNT_CLEAR_CLIP       0x00000020u
#define HM_CNT_CLEAR_ALL        0x0000003Fu

/* RESET VALUES */
#define HM_CTRL_RESET           0x00000000u
#define HM_STATUS_RESET         0x00000004u
#define HM_PHASES_RESET         0x00000004u
#define HM_TIMING_RESET         0x02000202u
#define HM_LOADLINE_RESET       0x00000000u
#define HM_BALANCE_RESET        0x00001060u
#define HM_BANK_RESET           0x00000000u
#define HM_VADC_CENTER_RESET    0x00000BB8u
#define HM_VLIMIT_RESET         0x0FA00000u
#define HM_SENSE_CFG_RESET      0x00000044u
#define HM_COEF_RESET           0x00000000u
#define HM_DFILT_RESET          0x00000000u
#define HM_BOOST_CFG_RESET      0x00000FFFu
#define HM_BOOST_TIME_RESET     0x02000040u
#define HM_MANUAL_DUTY_RESET    0x00000000u
#define HM_FAULT_EN_RESET       0x0000000Du
#define HM_FAULT_ACT_RESET      0x00000000u
#define HM_OVUV_RESET           0x0E100000u
#define HM_OC_CFG_RESET         0x000403FFu
#define HM_IRQ_EN_RESET         0x00000000u
#define HM_CAL_RESET            0x01000000u

#endif
