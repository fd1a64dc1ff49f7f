/* Forging-VRC register map, offsets relative to the block's base address */
#ifndef FG_REGS_H
#define FG_REGS_H

#include <stdint.h>

/* Global registers */
#define FG_ID                   0x000u
#define FG_CTRL                 0x004u
#define FG_COMMIT               0x008u
#define FG_STATUS               0x00Cu
#define FG_IRQ_EN               0x010u
#define FG_STATE                0x014u
#define FG_FAULT_LOG            0x018u
#define FG_LOG_STATUS           0x01Cu
#define FG_SHED                 0x020u
#define FG_DUTY                 0x024u

/* Shadowed settings, applied by a commit */
#define FG_PERIOD               0x040u
#define FG_DEADTIME             0x044u
#define FG_ON_LIMITS            0x048u
#define FG_MAX_ON               0x04Cu
#define FG_SENSE                0x050u
#define FG_PHASE_CFG            0x054u
#define FG_SAT_CFG              0x058u
#define FG_KNEE_MARGIN          0x05Cu
#define FG_BASE_BOUND           0x060u
#define FG_VREF_SCALE           0x064u
#define FG_VLOOP_CFG            0x068u
#define FG_NL_GAIN              0x06Cu
#define FG_DUTY_MAX             0x070u
#define FG_ADD_TH               0x074u
#define FG_DROP_TH              0x078u
#define FG_BALANCE              0x07Cu
#define FG_PHASE_TIMING         0x080u
#define FG_VREF_TARGET          0x084u
#define FG_SLEW                 0x088u
#define FG_VPROT                0x08Cu
#define FG_OCP                  0x090u
#define FG_HICCUP               0x094u
#define FG_PGOOD                0x098u
#define FG_SAT_MARGIN           0x09Cu
#define FG_DISCHARGE            0x0B8u
#define FG_PRECHECK             0x0BCu

/* Event counters; any write clears */
#define FG_CNT_SAMPLE_ERR       0x0A0u
#define FG_CNT_STALE            0x0A4u
#define FG_CNT_DEFER            0x0A8u
#define FG_CNT_START_DROP       0x0ACu
#define FG_CNT_LATE             0x0B0u
#define FG_CNT_VERR_EARLY       0x0B4u

/* Compensator coefficient sets, word k of B0 B1 B2 A1 A2 A3 */
#define FG_COEF_A(k)            (0x0C0u + 4u * (uint32_t)(k))
#define FG_COEF_B(k)            (0x0E0u + 4u * (uint32_t)(k))
#define FG_BAL_KI               0x0D8u
#define FG_COEF_B0              0u
#define FG_COEF_B1              1u
#define FG_COEF_B2              2u
#define FG_COEF_A1              3u
#define FG_COEF_A2              4u
#define FG_COEF_A3              5u
#define FG_COEF_MASK            0x00FFFFFFu

/* Per-phase block */
#define FG_PHASE_BASE(p)        (0x100u + 0x20u * (uint32_t)(p))
#define FG_PH_GAIN(p)           (FG_PHASE_BASE(p) + 0x00u)
#define FG_PH_OFFSET(p)         (FG_PHASE_BASE(p) + 0x04u)
#define FG_PH_INV_L(p)          (FG_PHASE_BASE(p) + 0x08u)
#define FG_PH_KNEE_INIT(p)      (FG_PHASE_BASE(p) + 0x0Cu)
#define FG_PH_KNEE(p)           (FG_PHASE_BASE(p) + 0x10u)
#define FG_PH_BASE(p)           (FG_PHASE_BASE(p) + 0x14u)
#define FG_PH_AVG_TRIM(p)       (FG_PHASE_BASE(p) + 0x18u)
#define FG_PH_COUNT(p)          (FG_PHASE_BASE(p) + 0x1Cu)

/* Field helpers */
#define FG_FIELD(v, shift, mask)  (((uint32_t)(v) >> (shift)) & (mask))
#define FG_PUT(v, shift, mask)    (((uint32_t)(v) & (mask)) << (shift))

/* ID */
#define FG_ID_CODE_SHIFT        0
#define FG_ID_CODE_MASK         0xFFu
#define FG_ID_CODE              0x46u
#define FG_ID_PHASES_SHIFT      8
#define FG_ID_PHASES_MASK       0xFu
#define FG_ID_SAMPLE_W_SHIFT    12
#define FG_ID_SAMPLE_W_MASK     0xFu
#define FG_ID_WINDOW_SHIFT      16
#define FG_ID_WINDOW_MASK       0xFu
#define FG_ID_VERSION_SHIFT     24
#define FG_ID_VERSION_MASK      0xFFu
#define FG_ID_VERSION           0x01u

/* CTRL and COMMIT */
#define FG_CTRL_EN              (1u << 0)
#define FG_COMMIT_GO            (1u << 0)
#define FG_COMMIT_BUSY          (1u << 0)

/* STATUS and IRQ_EN bits */
#define FG_ST_CFG_ERR           (1u << 0)
#define FG_ST_SAMPLE_DROP       (1u << 1)
#define FG_ST_SAMPLE_ERR        (1u << 2)
#define FG_ST_VERR_EARLY        (1u << 3)
#define FG_ST_STALE             (1u << 4)
#define FG_ST_DEFER             (1u << 5)
#define FG_ST_START_DROP        (1u << 6)
#define FG_ST_LATE              (1u << 7)
#define FG_ST_TRUNC             (1u << 8)
#define FG_ST_SHED              (1u << 9)
#define FG_ST_OVP               (1u << 10)
#define FG_ST_UVP               (1u << 11)
#define FG_ST_OCP               (1u << 12)
#define FG_ST_SAT_FAULT         (1u << 13)
#define FG_ST_LOG_OVF           (1u << 14)
#define FG_ST_PGOOD_FALL        (1u << 15)
#define FG_ST_ALL               0xFFFFu

/* STATE */
#define FG_STATE_SEQ_SHIFT      0
#define FG_STATE_SEQ_MASK       0x7u
#define FG_STATE_BRAKE          (1u << 3)
#define FG_STATE_MASK_SHIFT     8
#define FG_STATE_MASK_MASK      0xFFu
#define FG_STATE_SHED_SHIFT     16
#define FG_STATE_SHED_MASK      0xFFu
#define FG_STATE_RETRY_SHIFT    24
#define FG_STATE_RETRY_MASK     0xFu
#define FG_STATE_PGOOD          (1u << 28)
#define FG_STATE_NL_ACTIVE      (1u << 29)
#define FG_STATE_VIN_SEEN       (1u << 30)
#define FG_STATE_COMMIT_BUSY    (1u << 31)

/* Sequencer states */
#define FG_SEQ_OFF              0u
#define FG_SEQ_PREBIAS          1u
#define FG_SEQ_SOFT_START       2u
#define FG_SEQ_RUN              3u
#define FG_SEQ_FAULT_WAIT       4u
#define FG_SEQ_LATCHED          5u

/* Fault log entry; zero means the log was empty */
#define FG_LOG_STAMP_SHIFT      0
#define FG_LOG_STAMP_MASK       0xFFFFFFu
#define FG_LOG_PHASE_SHIFT      24
#define FG_LOG_PHASE_MASK       0xFu
#define FG_LOG_NO_PHASE         0xFu
#define FG_LOG_CAUSE_SHIFT      28
#define FG_LOG_CAUSE_MASK       0xFu
#define FG_CAUSE_NONE           0u
#define FG_CAUSE_OVP            1u
#define FG_CAUSE_UVP            2u
#define FG_CAUSE_OCP            3u
#define FG_CAUSE_SAT_FAULT      4u
#define FG_CAUSE_SHED           5u
#define FG_LOG_DEPTH            8u
#define FG_LOG_COUNT_MASK       0xFu

/* DEADTIME */
#define FG_DT_LH_SHIFT          0
#define FG_DT_LH_MASK           0x3Fu
#define FG_DT_HL_SHIFT          8
#define FG_DT_HL_MASK           0x3Fu

/* ON_LIMITS */
#define FG_MIN_ON_SHIFT         0
#define FG_MIN_ON_MASK          0xFFu
#define FG_MIN_OFF_SHIFT        8
#define FG_MIN_OFF_MASK         0xFFu

/* PERIOD and MAX_ON, in clocks */
#define FG_PERIOD_MASK          0x7FFu
#define FG_PERIOD_MIN           112u
#define FG_PERIOD_MAX           1500u
#define FG_MAX_ON_MASK          0x7FFu

/* SENSE */
#define FG_BLANK_SHIFT          0
#define FG_BLANK_MASK           0x7Fu
#define FG_ADC_LAT_SHIFT        8
#define FG_ADC_LAT_MASK         0x1Fu

/* PHASE_CFG */
#define FG_PHASE_EN_SHIFT       0
#define FG_PHASE_EN_MASK        0xFFu
#define FG_MIN_PHASES_SHIFT     8
#define FG_MIN_PHASES_MASK      0xFu
#define FG_AUTO_PHASE           (1u << 12)
#define FG_BAL_EN               (1u << 13)

/* SAT_CFG */
#define FG_RATIO_SHIFT          0
#define FG_RATIO_MASK           0xFFu
#define FG_CURV_MIN_SHIFT       8
#define FG_CURV_MIN_MASK        0xFFu
#define FG_PERSIST_SHIFT        16
#define FG_PERSIST_MASK         0x7u
#define FG_PEAK_BACKSTOP        (1u << 19)
#define FG_KNEE_SHIFT_SHIFT     20
#define FG_KNEE_SHIFT_MASK      0x7u
#define FG_BASE_SHIFT_SHIFT     24
#define FG_BASE_SHIFT_MASK      0x7u

/* SAT_MARGIN: margin in LSB per sample at a four-sample fit (Q4.4), longest fit in samples */
#define FG_SLOPE_MARGIN_SHIFT   0
#define FG_SLOPE_MARGIN_MASK    0xFFu
#define FG_FIT_SHIFT            8
#define FG_FIT_MASK             0xFu

/* PRECHECK: body-diode drop through DT_LH, Vin codes */
#define FG_DIODE_SHIFT          0
#define FG_DIODE_MASK           0xFFFu
#define FG_ERR_SCALE_SHIFT      16
#define FG_ERR_SCALE_MASK       0xFFu

/* DISCHARGE: negative current that ends the OVP discharge */
#define FG_NEG_LIMIT_SHIFT      0
#define FG_NEG_LIMIT_MASK       0x3FFFu

/* Currents are 14-bit fields, sign-extended from the trimmed-current width */
#define FG_CURRENT_MASK         0x3FFFu

/* BASE_BOUND, VREF_SCALE */
#define FG_BASE_BOUND_MASK      0xFFFFu
#define FG_VREF_SCALE_MASK      0xFFFu

/* VLOOP_CFG */
#define FG_COEF_SEL             (1u << 0)
#define FG_NL_EN                (1u << 1)
#define FG_NL_USE_B             (1u << 2)
#define FG_FF_EN                (1u << 3)
#define FG_LEAD_EN              (1u << 4)
#define FG_ERR_AVG_SHIFT        5
#define FG_ERR_AVG_MASK         0x7u
#define FG_NL_THRESH_SHIFT      8
#define FG_NL_THRESH_MASK       0xFFu
#define FG_AW_SHIFT_SHIFT       16
#define FG_AW_SHIFT_MASK        0x7u
#define FG_LIFT_EN              (1u << 24)

/* NL_GAIN, DUTY_MAX, DUTY: Q0.16 */
#define FG_DUTY_MASK            0xFFFFu

/* BALANCE */
#define FG_BAL_GAIN_SHIFT       0
#define FG_BAL_GAIN_MASK        0xFFu
#define FG_AVG_SHIFT_SHIFT      8
#define FG_AVG_SHIFT_MASK       0x7u
#define FG_BAL_SHIFT_SHIFT      11
#define FG_BAL_SHIFT_MASK       0x3u
#define FG_TRIM_MAX_SHIFT       16
#define FG_TRIM_MAX_MASK        0x7FFu

/* BAL_KI */
#define FG_BAL_KI_MASK          0xFFu

/* PHASE_TIMING */
#define FG_DWELL_SHIFT          0
#define FG_DWELL_MASK           0xFFu
#define FG_SHED_COUNT_SHIFT     8
#define FG_SHED_COUNT_MASK      0xFFu

/* VREF_TARGET */
#define FG_VREF_TARGET_MASK     0xFFFu

/* SLEW */
#define FG_SS_INTERVAL_SHIFT    0
#define FG_SS_INTERVAL_MASK     0xFFFFu
#define FG_DVFS_INTERVAL_SHIFT  16
#define FG_DVFS_INTERVAL_MASK   0xFFFFu

/* VPROT */
#define FG_OVP_TH_SHIFT         0
#define FG_OVP_TH_MASK          0xFFu
#define FG_UVP_TH_SHIFT         8
#define FG_UVP_TH_MASK          0xFFu
#define FG_VDEB_SHIFT           16
#define FG_VDEB_MASK            0xFu
#define FG_RELEASE_TH_SHIFT     20
#define FG_RELEASE_TH_MASK      0xFFu
#define FG_SS_TAPER             (1u << 28)
#define FG_PRE_TRACK            (1u << 29)

/* OCP */
#define FG_OCP_LIMIT_SHIFT      0
#define FG_OCP_LIMIT_MASK       0x3FFFu
#define FG_OCP_DEB_SHIFT        16
#define FG_OCP_DEB_MASK         0xFu

/* HICCUP */
#define FG_HICCUP_TIME_SHIFT    0
#define FG_HICCUP_TIME_MASK     0xFFFFu
#define FG_RETRY_MAX_SHIFT      16
#define FG_RETRY_MAX_MASK       0xFu

/* PGOOD */
#define FG_PG_WIN_SHIFT         0
#define FG_PG_WIN_MASK          0xFFu
#define FG_PG_DEB_SHIFT         8
#define FG_PG_DEB_MASK          0xFFu

/* Per-phase fields */
#define FG_GAIN_MASK            0xFFFu
#define FG_OFFSET_MASK          0x1FFFu
#define FG_INV_L_MASK           0xFFFFu
#define FG_AVG_SHIFT            0
#define FG_AVG_MASK             0x3FFFu
#define FG_TRIM_SHIFT           16
#define FG_TRIM_MASK            0xFFFu
#define FG_COUNT_TRUNC_SHIFT    0
#define FG_COUNT_TRUNC_MASK     0xFFFFu
#define FG_COUNT_DROP_SHIFT     16
#define FG_COUNT_DROP_MASK      0xFFu

/* Reset values */
#define FG_PERIOD_RESET         450u
#define FG_DEADTIME_RESET       0x00000808u
#define FG_ON_LIMITS_RESET      0x00000804u
#define FG_MAX_ON_RESET         1500u
#define FG_SENSE_RESET          0x0000040Cu
#define FG_PHASE_CFG_RESET(n)   (0x00000100u | ((1u << (n)) - 1u))
#define FG_SAT_CFG_RESET        0x03220418u
#define FG_KNEE_MARGIN_RESET    0x00000000u
#define FG_BASE_BOUND_RESET     0x00000100u
#define FG_VREF_SCALE_RESET     0x00000400u
#define FG_VLOOP_CFG_RESET      0x00034000u
#define FG_NL_GAIN_RESET        0x00000000u
#define FG_DUTY_MAX_RESET       0x0000E000u
#define FG_ADD_TH_RESET         0x00001FFFu
#define FG_DROP_TH_RESET        0x00000000u
#define FG_BALANCE_RESET        0x01000400u
#define FG_PHASE_TIMING_RESET   0x00000008u
#define FG_VREF_TARGET_RESET    0x00000000u
#define FG_SLEW_RESET           0x00400040u
#define FG_VPROT_RESET          0x00044040u
#define FG_OCP_RESET            0x00041FFFu
#define FG_BAL_KI_RESET         0x00000000u
#define FG_HICCUP_RESET         0x00030400u
#define FG_PGOOD_RESET          0x00001010u
#define FG_SAT_MARGIN_RESET     0x00000018u
#define FG_DISCHARGE_RESET      0x00000000u
#define FG_PRECHECK_RESET       0x00000000u
#define FG_GAIN_RESET           0x00000800u
#define FG_OFFSET_RESET         0x00000000u
#define FG_INV_L_RESET          0x00000000u
#define FG_KNEE_INIT_RESET      0x00001FFFu

#endif /* FG_REGS_H */
