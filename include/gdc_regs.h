/* ============================================================================
 * gdc_regs.h : register map of the channelizing receiver
 * ============================================================================ */

#ifndef GDC_REGS_H
#define GDC_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets (bytes from the block base)
 * ============================================================================ */

#define GDC_ID                    0x0000u
#define GDC_CTRL                  0x0004u
#define GDC_COMMIT                0x0008u
#define GDC_COMMIT_STATUS         0x000Cu
#define GDC_IRQ_STATUS            0x0010u
#define GDC_IRQ_ENABLE            0x0014u
#define GDC_INPUT_OVERFLOW_COUNT  0x0020u
#define GDC_RECORD_DROP_COUNT     0x0024u
#define GDC_SUBBAND_OVERRUN_COUNT 0x0028u
#define GDC_OVERLOAD_THRESHOLD    0x0030u
#define GDC_OVERLOAD_WINDOW       0x0034u
#define GDC_OVERLOAD_LIMIT        0x0038u
#define GDC_AGC_CONFIG            0x0040u
#define GDC_TIMING_GAIN           0x0044u
#define GDC_CARRIER_GAIN          0x0048u
#define GDC_LOCK_THRESHOLD        0x004Cu
#define GDC_EVENT_DATA            0x0050u
#define GDC_EVENT_STATUS          0x0054u
#define GDC_CHAN_INDEX            0x0060u
#define GDC_CHAN_DATA0            0x0064u
#define GDC_CHAN_DATA1            0x0068u
#define GDC_CHAN_DATA2            0x006Cu
#define GDC_STATUS_INDEX          0x0070u
#define GDC_STATUS_DATA0          0x0074u
#define GDC_STATUS_DATA1          0x0078u
#define GDC_PROFILE_INDEX         0x0080u
#define GDC_PROFILE_DATA          0x0084u
#define GDC_PFB_COEF_INDEX        0x0088u
#define GDC_PFB_COEF_DATA         0x008Cu

/* ============================================================================
 * Constants
 * ============================================================================ */

#define GDC_ID_VALUE              0x47440100u
#define GDC_CHANNELS              2048u
#define GDC_SUBBANDS              256u
#define GDC_PROFILES              8u
#define GDC_PROFILE_BINS          128u
#define GDC_PFB_TAPS              3072u
#define GDC_EVENT_QUEUE_DEPTH     64u
#define GDC_RECORD_FIFO_DEPTH     4096u

/* Field helpers */
#define GDC_FIELD_GET(reg, name)  (((reg) & name##_MASK) >> name##_SHIFT)
#define GDC_FIELD_PUT(val, name)  ((((uint32_t)(val)) << name##_SHIFT) & name##_MASK)

/* ============================================================================
 * Control and commit
 * ============================================================================ */

#define GDC_CTRL_RUN_SHIFT                 0
#define GDC_CTRL_RUN_MASK                  0x00000001u

#define GDC_COMMIT_START_SHIFT             0
#define GDC_COMMIT_START_MASK              0x00000001u
#define GDC_COMMIT_PENDING_SHIFT           0
#define GDC_COMMIT_PENDING_MASK            0x00000001u
#define GDC_COMMIT_APPLIED_SHIFT           1
#define GDC_COMMIT_APPLIED_MASK            0x00000002u
#define GDC_COMMIT_REJECTED_SHIFT          2
#define GDC_COMMIT_REJECTED_MASK           0x00000004u

#define GDC_COMMIT_STATUS_REASON_SHIFT     0
#define GDC_COMMIT_STATUS_REASON_MASK      0x0000000Fu
#define GDC_COMMIT_STATUS_INDEX_SHIFT      16
#define GDC_COMMIT_STATUS_INDEX_MASK       0x07FF0000u

#define GDC_REJECT_NONE                    0u
#define GDC_REJECT_SUBBAND                 1u
#define GDC_REJECT_PROFILE                 2u
#define GDC_REJECT_HALFBANDS               3u
#define GDC_REJECT_MOD                     4u
#define GDC_REJECT_LOAD                    5u

/* ============================================================================
 * Interrupts (IRQ_STATUS and IRQ_ENABLE share the bit positions)
 * ============================================================================ */

#define GDC_IRQ_COMMIT_APPLIED             (1u << 0)
#define GDC_IRQ_COMMIT_REJECTED            (1u << 1)
#define GDC_IRQ_INPUT_OVERFLOW             (1u << 2)
#define GDC_IRQ_ADC_OVERLOAD               (1u << 3)
#define GDC_IRQ_RECORD_DROP                (1u << 4)
#define GDC_IRQ_SUBBAND_OVERRUN            (1u << 5)
#define GDC_IRQ_EVENT_PENDING              (1u << 6)
#define GDC_IRQ_EVENT_LOST                 (1u << 7)
#define GDC_IRQ_LOCK_CHANGE                (1u << 8)
#define GDC_IRQ_ALL                        0x000001FFu

/* ============================================================================
 * Counters and overload detection
 * ============================================================================ */

#define GDC_INPUT_OVERFLOW_COUNT_SHIFT     0
#define GDC_INPUT_OVERFLOW_COUNT_MASK      0x0000FFFFu

#define GDC_OVERLOAD_THRESHOLD_SHIFT       0
#define GDC_OVERLOAD_THRESHOLD_MASK        0x0000FFFFu
#define GDC_OVERLOAD_WINDOW_SHIFT          0
#define GDC_OVERLOAD_WINDOW_MASK           0x0000FFFFu
#define GDC_OVERLOAD_LIMIT_SHIFT           0
#define GDC_OVERLOAD_LIMIT_MASK            0x0000FFFFu

/* ============================================================================
 * Loop gains and thresholds
 * ============================================================================ */

#define GDC_AGC_CONFIG_REFERENCE_SHIFT     0
#define GDC_AGC_CONFIG_REFERENCE_MASK      0x0000FFFFu
#define GDC_AGC_CONFIG_SHIFT_SHIFT         16
#define GDC_AGC_CONFIG_SHIFT_MASK          0x00FF0000u

#define GDC_TIMING_GAIN_KP_SHIFT_SHIFT     0
#define GDC_TIMING_GAIN_KP_SHIFT_MASK      0x000000FFu
#define GDC_TIMING_GAIN_KI_SHIFT_SHIFT     8
#define GDC_TIMING_GAIN_KI_SHIFT_MASK      0x0000FF00u

#define GDC_CARRIER_GAIN_PLL_KP_SHIFT_SHIFT 0
#define GDC_CARRIER_GAIN_PLL_KP_SHIFT_MASK  0x000000FFu
#define GDC_CARRIER_GAIN_PLL_KI_SHIFT_SHIFT 8
#define GDC_CARRIER_GAIN_PLL_KI_SHIFT_MASK  0x0000FF00u
#define GDC_CARRIER_GAIN_FLL_SHIFT_SHIFT    16
#define GDC_CARRIER_GAIN_FLL_SHIFT_MASK     0x00FF0000u

#define GDC_LOCK_THRESHOLD_TIMING_SHIFT    0
#define GDC_LOCK_THRESHOLD_TIMING_MASK     0x0000FFFFu
#define GDC_LOCK_THRESHOLD_CARRIER_SHIFT   16
#define GDC_LOCK_THRESHOLD_CARRIER_MASK    0xFFFF0000u

/* ============================================================================
 * Event queue
 * ============================================================================ */

#define GDC_EVENT_KIND_SHIFT               28
#define GDC_EVENT_KIND_MASK                0xF0000000u
#define GDC_EVENT_INFO_SHIFT               0
#define GDC_EVENT_INFO_MASK                0x0FFFFFFFu

#define GDC_EVENT_NONE                     0u
#define GDC_EVENT_LOCK_CHANGE              1u
#define GDC_EVENT_COMMIT_APPLIED           2u
#define GDC_EVENT_COMMIT_REJECTED          3u
#define GDC_EVENT_INPUT_OVERFLOW           4u
#define GDC_EVENT_ADC_OVERLOAD             5u
#define GDC_EVENT_RECORD_DROP              6u
#define GDC_EVENT_SUBBAND_OVERRUN          7u

/* Info of lock-change and record-drop events */
#define GDC_EVENT_CHANNEL_SHIFT            0
#define GDC_EVENT_CHANNEL_MASK             0x000007FFu

/* Info of lock-change events */
#define GDC_EVENT_LOCK_CARRIER_SHIFT       12
#define GDC_EVENT_LOCK_CARRIER_MASK        0x00001000u
#define GDC_EVENT_LOCK_VALUE_SHIFT         13
#define GDC_EVENT_LOCK_VALUE_MASK          0x00002000u

/* Info of commit events */
#define GDC_EVENT_APPLIED_FRAME_SHIFT      0
#define GDC_EVENT_APPLIED_FRAME_MASK       0x000000FFu
#define GDC_EVENT_APPLIED_AT_ONCE_SHIFT    8
#define GDC_EVENT_APPLIED_AT_ONCE_MASK     0x00000100u
#define GDC_EVENT_REJECT_REASON_SHIFT      0
#define GDC_EVENT_REJECT_REASON_MASK       0x0000000Fu
#define GDC_EVENT_REJECT_INDEX_SHIFT       4
#define GDC_EVENT_REJECT_INDEX_MASK        0x00007FF0u

/* Info of input-overflow and ADC-overload events */
#define GDC_EVENT_COUNT_SHIFT              0
#define GDC_EVENT_COUNT_MASK               0x0000FFFFu

/* Info of sub-band overrun events */
#define GDC_EVENT_SUBBAND_SHIFT            0
#define GDC_EVENT_SUBBAND_MASK             0x000000FFu
#define GDC_EVENT_OVERRUN_FRAME_SHIFT      8
#define GDC_EVENT_OVERRUN_FRAME_MASK       0x0000FF00u

#define GDC_EVENT_STATUS_COUNT_SHIFT       0
#define GDC_EVENT_STATUS_COUNT_MASK        0x0000007Fu
#define GDC_EVENT_STATUS_LOST_SHIFT        31
#define GDC_EVENT_STATUS_LOST_MASK         0x80000000u

/* ============================================================================
 * Channel entry (CHAN_DATA0..2)
 * ============================================================================ */

#define GDC_CHAN_DATA0_ENABLE_SHIFT        0
#define GDC_CHAN_DATA0_ENABLE_MASK         0x00000001u
#define GDC_CHAN_DATA0_MOD_SHIFT           4
#define GDC_CHAN_DATA0_MOD_MASK            0x00000070u
#define GDC_CHAN_DATA0_SUBBAND_SHIFT       8
#define GDC_CHAN_DATA0_SUBBAND_MASK        0x0000FF00u
#define GDC_CHAN_DATA0_BIN_OFFSET_SHIFT    16
#define GDC_CHAN_DATA0_BIN_OFFSET_MASK     0x03FF0000u

#define GDC_CHAN_DATA1_FINE_FREQ_SHIFT     0
#define GDC_CHAN_DATA1_FINE_FREQ_MASK      0x0000FFFFu
#define GDC_CHAN_DATA1_PROFILE_SHIFT       16
#define GDC_CHAN_DATA1_PROFILE_MASK        0x00070000u
#define GDC_CHAN_DATA1_HALFBANDS_SHIFT     20
#define GDC_CHAN_DATA1_HALFBANDS_MASK      0x00300000u

#define GDC_CHAN_DATA2_RATE_STEP_SHIFT     0
#define GDC_CHAN_DATA2_RATE_STEP_MASK      0x000FFFFFu

#define GDC_MOD_BPSK                       0u
#define GDC_MOD_QPSK                       1u
#define GDC_MOD_8PSK                       2u
#define GDC_MOD_PI4QPSK                    3u
#define GDC_MOD_DQPSK                      4u

/* ============================================================================
 * Channel status (STATUS_DATA0..1)
 * ============================================================================ */

#define GDC_STATUS_DATA0_TIMING_LOCK_SHIFT   0
#define GDC_STATUS_DATA0_TIMING_LOCK_MASK    0x00000001u
#define GDC_STATUS_DATA0_CARRIER_LOCK_SHIFT  1
#define GDC_STATUS_DATA0_CARRIER_LOCK_MASK   0x00000002u
#define GDC_STATUS_DATA0_AGC_GAIN_SHIFT      16
#define GDC_STATUS_DATA0_AGC_GAIN_MASK       0xFFFF0000u

#define GDC_STATUS_DATA1_FREQ_ERROR_SHIFT    0
#define GDC_STATUS_DATA1_FREQ_ERROR_MASK     0x0000FFFFu
#define GDC_STATUS_DATA1_DROP_COUNT_SHIFT    16
#define GDC_STATUS_DATA1_DROP_COUNT_MASK     0xFFFF0000u

/* ============================================================================
 * Indirect tables
 * ============================================================================ */

#define GDC_PROFILE_INDEX_SHIFT            0
#define GDC_PROFILE_INDEX_MASK             0x000003FFu
#define GDC_PROFILE_DATA_SHIFT             0
#define GDC_PROFILE_DATA_MASK              0x00001FFFu
#define GDC_PROFILE_INDEX_OF(p, b)         (((uint32_t)(p) << 7) | ((uint32_t)(b) & 0x7Fu))

#define GDC_PFB_COEF_INDEX_SHIFT           0
#define GDC_PFB_COEF_INDEX_MASK            0x00000FFFu
#define GDC_PFB_COEF_DATA_SHIFT            0
#define GDC_PFB_COEF_DATA_MASK             0x00003FFFu

#define GDC_CHAN_INDEX_SHIFT               0
#define GDC_CHAN_INDEX_MASK                0x000007FFu
#define GDC_STATUS_INDEX_SHIFT             0
#define GDC_STATUS_INDEX_MASK              0x000007FFu

/* ============================================================================
 * Record (64-bit output word)
 * ============================================================================ */

#define GDC_RECORD_SOFT_I_SHIFT            0
#define GDC_RECORD_SOFT_I_MASK             0x000000000000FFFFull
#define GDC_RECORD_SOFT_Q_SHIFT            16
#define GDC_RECORD_SOFT_Q_MASK             0x00000000FFFF0000ull
#define GDC_RECORD_OVERLOAD_SHIFT          34
#define GDC_RECORD_OVERLOAD_MASK           0x0000000400000000ull
#define GDC_RECORD_STUFF_SHIFT             35
#define GDC_RECORD_STUFF_MASK              0x0000000800000000ull
#define GDC_RECORD_SKIP_SHIFT              36
#define GDC_RECORD_SKIP_MASK               0x0000001000000000ull
#define GDC_RECORD_RESTART_SHIFT           37
#define GDC_RECORD_RESTART_MASK            0x0000002000000000ull
#define GDC_RECORD_CARRIER_LOCK_SHIFT      38
#define GDC_RECORD_CARRIER_LOCK_MASK       0x0000004000000000ull
#define GDC_RECORD_TIMING_LOCK_SHIFT       39
#define GDC_RECORD_TIMING_LOCK_MASK        0x0000008000000000ull
#define GDC_RECORD_SEQUENCE_SHIFT          40
#define GDC_RECORD_SEQUENCE_MASK           0x000FFF0000000000ull
#define GDC_RECORD_CHANNEL_SHIFT           52
#define GDC_RECORD_CHANNEL_MASK            0x7FF0000000000000ull

#endif
