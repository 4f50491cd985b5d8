/* ============================================================================
 * gdc_tx_regs.h : register map of the channel synthesis transmitter
 * ============================================================================ */

#ifndef GDC_TX_REGS_H
#define GDC_TX_REGS_H

#include <stdint.h>

/* ============================================================================
 * Register offsets (bytes from the block base)
 * ============================================================================ */

#define GDC_TX_ID                       0x0000u
#define GDC_TX_CTRL                     0x0004u
#define GDC_TX_COMMIT                   0x0008u
#define GDC_TX_COMMIT_STATUS            0x000Cu
#define GDC_TX_IRQ_STATUS               0x0010u
#define GDC_TX_IRQ_ENABLE               0x0014u
#define GDC_TX_RECORD_DROP_COUNT        0x0020u
#define GDC_TX_UNDERRUN_COUNT           0x0024u
#define GDC_TX_SUBBAND_OVERRUN_COUNT    0x0028u
#define GDC_TX_CLIP_COUNT               0x002Cu
#define GDC_TX_UNDERFLOW_COUNT          0x0030u
#define GDC_TX_OUT_SCALE                0x0040u
#define GDC_TX_EVENT_DATA               0x0050u
#define GDC_TX_EVENT_STATUS             0x0054u
#define GDC_TX_CHAN_INDEX               0x0060u
#define GDC_TX_CHAN_DATA0               0x0064u
#define GDC_TX_CHAN_DATA1               0x0068u
#define GDC_TX_CHAN_DATA2               0x006Cu
#define GDC_TX_STATUS_INDEX             0x0070u
#define GDC_TX_STATUS_DATA0             0x0074u
#define GDC_TX_STATUS_DATA1             0x0078u
#define GDC_TX_PROFILE_INDEX            0x0080u
#define GDC_TX_PROFILE_DATA             0x0084u
#define GDC_TX_PFB_COEF_INDEX           0x0088u
#define GDC_TX_PFB_COEF_DATA            0x008Cu
#define GDC_TX_PULSE_INDEX              0x0090u
#define GDC_TX_PULSE_DATA               0x0094u

/* ============================================================================
 * Constants
 * ============================================================================ */

#define GDC_TX_ID_VALUE                 0x47540100u
#define GDC_TX_PROFILES                 8u
#define GDC_TX_PROFILE_BINS             128u
#define GDC_TX_PFB_TAPS                 3072u
#define GDC_TX_PULSE_TAPS               512u
#define GDC_TX_EVENT_QUEUE_DEPTH        64u
#define GDC_TX_REQUEST_FIFO_DEPTH       512u
#define GDC_TX_OUTPUT_FIFO_DEPTH        512u
#define GDC_TX_QUEUE_BLOCKS             8u
#define GDC_TX_BLOCK_SYMBOLS            16u
#define GDC_TX_SYMBOL_BITS              3u

#define GDC_TX_OUT_SCALE_UNITY          0x1000u
#define GDC_TX_PROFILE_UNITY            0x4000u
#define GDC_TX_GAIN_UNITY               0x4000u
#define GDC_TX_RATE_STEP_MIN            0x10000u
#define GDC_TX_RATE_STEP_MAX            0x40000u

/* Field helpers */
#define GDC_TX_FIELD_GET(reg, name)     (((reg) & name##_MASK) >> name##_SHIFT)
#define GDC_TX_FIELD_PUT(val, name)     ((((uint32_t)(val)) << name##_SHIFT) & name##_MASK)

/* ============================================================================
 * Control and commit
 * ============================================================================ */

#define GDC_TX_CTRL_RUN_SHIFT                0
#define GDC_TX_CTRL_RUN_MASK                 0x00000001u

#define GDC_TX_COMMIT_START_SHIFT            0
#define GDC_TX_COMMIT_START_MASK             0x00000001u
#define GDC_TX_COMMIT_PENDING_SHIFT          0
#define GDC_TX_COMMIT_PENDING_MASK           0x00000001u
#define GDC_TX_COMMIT_APPLIED_SHIFT          1
#define GDC_TX_COMMIT_APPLIED_MASK           0x00000002u
#define GDC_TX_COMMIT_REJECTED_SHIFT         2
#define GDC_TX_COMMIT_REJECTED_MASK          0x00000004u

#define GDC_TX_COMMIT_STATUS_REASON_SHIFT    0
#define GDC_TX_COMMIT_STATUS_REASON_MASK     0x0000000Fu
#define GDC_TX_COMMIT_STATUS_INDEX_SHIFT     16
#define GDC_TX_COMMIT_STATUS_INDEX_MASK      0x07FF0000u

#define GDC_TX_REJECT_NONE                   0u
#define GDC_TX_REJECT_SUBBAND                1u
#define GDC_TX_REJECT_PROFILE                2u
#define GDC_TX_REJECT_MOD                    4u
#define GDC_TX_REJECT_LOAD                   5u
#define GDC_TX_REJECT_RATE_STEP              6u

/* ============================================================================
 * Interrupts (IRQ_STATUS and IRQ_ENABLE share the bit positions)
 * ============================================================================ */

#define GDC_TX_IRQ_COMMIT_APPLIED            (1u << 0)
#define GDC_TX_IRQ_COMMIT_REJECTED           (1u << 1)
#define GDC_TX_IRQ_UNDERRUN                  (1u << 2)
#define GDC_TX_IRQ_RECORD_DROP               (1u << 3)
#define GDC_TX_IRQ_SUBBAND_OVERRUN           (1u << 4)
#define GDC_TX_IRQ_CLIP                      (1u << 5)
#define GDC_TX_IRQ_UNDERFLOW                 (1u << 6)
#define GDC_TX_IRQ_EVENT_PENDING             (1u << 7)
#define GDC_TX_IRQ_EVENT_LOST                (1u << 8)
#define GDC_TX_IRQ_BURST                     (1u << 9)
#define GDC_TX_IRQ_ALL                       0x000003FFu

/* ============================================================================
 * Output scale
 * ============================================================================ */

#define GDC_TX_OUT_SCALE_SHIFT               0
#define GDC_TX_OUT_SCALE_MASK                0x0000FFFFu

/* ============================================================================
 * Event queue
 * ============================================================================ */

#define GDC_TX_EVENT_KIND_SHIFT              28
#define GDC_TX_EVENT_KIND_MASK               0xF0000000u
#define GDC_TX_EVENT_INFO_SHIFT              0
#define GDC_TX_EVENT_INFO_MASK               0x0FFFFFFFu

#define GDC_TX_EVENT_NONE                    0u
#define GDC_TX_EVENT_BURST_START             1u
#define GDC_TX_EVENT_COMMIT_APPLIED          2u
#define GDC_TX_EVENT_COMMIT_REJECTED         3u
#define GDC_TX_EVENT_UNDERRUN                4u
#define GDC_TX_EVENT_BURST_END               5u
#define GDC_TX_EVENT_RECORD_DROP             6u
#define GDC_TX_EVENT_SUBBAND_OVERRUN         7u
#define GDC_TX_EVENT_CLIP                    8u
#define GDC_TX_EVENT_UNDERFLOW               9u

/* Information of each kind */
#define GDC_TX_EVENT_BURST_START_CHANNEL_SHIFT       0
#define GDC_TX_EVENT_BURST_START_CHANNEL_MASK        0x000007FFu
#define GDC_TX_EVENT_BURST_START_FRAME_SHIFT         16
#define GDC_TX_EVENT_BURST_START_FRAME_MASK          0x00FF0000u
#define GDC_TX_EVENT_COMMIT_APPLIED_FRAME_SHIFT      0
#define GDC_TX_EVENT_COMMIT_APPLIED_FRAME_MASK       0x000000FFu
#define GDC_TX_EVENT_COMMIT_APPLIED_AT_ONCE_SHIFT    8
#define GDC_TX_EVENT_COMMIT_APPLIED_AT_ONCE_MASK     0x00000100u
#define GDC_TX_EVENT_COMMIT_REJECTED_REASON_SHIFT    0
#define GDC_TX_EVENT_COMMIT_REJECTED_REASON_MASK     0x0000000Fu
#define GDC_TX_EVENT_COMMIT_REJECTED_CHANNEL_SHIFT   4
#define GDC_TX_EVENT_COMMIT_REJECTED_CHANNEL_MASK    0x00007FF0u
#define GDC_TX_EVENT_UNDERRUN_CHANNEL_SHIFT          0
#define GDC_TX_EVENT_UNDERRUN_CHANNEL_MASK           0x000007FFu
#define GDC_TX_EVENT_BURST_END_CHANNEL_SHIFT         0
#define GDC_TX_EVENT_BURST_END_CHANNEL_MASK          0x000007FFu
#define GDC_TX_EVENT_BURST_END_FRAME_SHIFT           16
#define GDC_TX_EVENT_BURST_END_FRAME_MASK            0x00FF0000u
#define GDC_TX_EVENT_RECORD_DROP_CHANNEL_SHIFT       0
#define GDC_TX_EVENT_RECORD_DROP_CHANNEL_MASK        0x000007FFu
#define GDC_TX_EVENT_RECORD_DROP_REASON_SHIFT        12
#define GDC_TX_EVENT_RECORD_DROP_REASON_MASK         0x00003000u
#define GDC_TX_EVENT_SUBBAND_OVERRUN_SUBBAND_SHIFT   0
#define GDC_TX_EVENT_SUBBAND_OVERRUN_SUBBAND_MASK    0x000000FFu
#define GDC_TX_EVENT_SUBBAND_OVERRUN_FRAME_SHIFT     8
#define GDC_TX_EVENT_SUBBAND_OVERRUN_FRAME_MASK      0x0000FF00u

#define GDC_TX_EVENT_STATUS_COUNT_SHIFT      0
#define GDC_TX_EVENT_STATUS_COUNT_MASK       0x0000007Fu
#define GDC_TX_EVENT_STATUS_LOST_SHIFT       31
#define GDC_TX_EVENT_STATUS_LOST_MASK        0x80000000u

/* ============================================================================
 * Channel entry (CHAN_DATA0..2)
 * ============================================================================ */

#define GDC_TX_CHAN_INDEX_SHIFT              0
#define GDC_TX_CHAN_INDEX_MASK               0x000007FFu

#define GDC_TX_CHAN_DATA0_ENABLE_SHIFT       0
#define GDC_TX_CHAN_DATA0_ENABLE_MASK        0x00000001u
#define GDC_TX_CHAN_DATA0_MOD_SHIFT          4
#define GDC_TX_CHAN_DATA0_MOD_MASK           0x00000070u
#define GDC_TX_CHAN_DATA0_SUBBAND_SHIFT      8
#define GDC_TX_CHAN_DATA0_SUBBAND_MASK       0x0000FF00u
#define GDC_TX_CHAN_DATA0_BIN_OFFSET_SHIFT   16
#define GDC_TX_CHAN_DATA0_BIN_OFFSET_MASK    0x03FF0000u
#define GDC_TX_CHAN_DATA0_PROFILE_SHIFT      28
#define GDC_TX_CHAN_DATA0_PROFILE_MASK       0x70000000u

#define GDC_TX_CHAN_DATA1_FINE_FREQ_SHIFT    0
#define GDC_TX_CHAN_DATA1_FINE_FREQ_MASK     0x0000FFFFu
#define GDC_TX_CHAN_DATA1_GAIN_SHIFT         16
#define GDC_TX_CHAN_DATA1_GAIN_MASK          0xFFFF0000u

#define GDC_TX_CHAN_DATA2_RATE_STEP_SHIFT    0
#define GDC_TX_CHAN_DATA2_RATE_STEP_MASK     0x000FFFFFu

#define GDC_TX_MOD_BPSK                      0u
#define GDC_TX_MOD_QPSK                      1u
#define GDC_TX_MOD_8PSK                      2u
#define GDC_TX_MOD_PI4QPSK                   3u
#define GDC_TX_MOD_DQPSK                     4u

/* ============================================================================
 * Channel status (STATUS_DATA0..1)
 * ============================================================================ */

#define GDC_TX_STATUS_INDEX_SHIFT                0
#define GDC_TX_STATUS_INDEX_MASK                 0x000007FFu

#define GDC_TX_STATUS_DATA0_RUNNING_SHIFT        0
#define GDC_TX_STATUS_DATA0_RUNNING_MASK         0x00000001u
#define GDC_TX_STATUS_DATA0_LEVEL_SHIFT          8
#define GDC_TX_STATUS_DATA0_LEVEL_MASK           0x00000F00u
#define GDC_TX_STATUS_DATA0_UNDERRUN_COUNT_SHIFT 16
#define GDC_TX_STATUS_DATA0_UNDERRUN_COUNT_MASK  0xFFFF0000u

#define GDC_TX_STATUS_DATA1_DROP_COUNT_SHIFT     0
#define GDC_TX_STATUS_DATA1_DROP_COUNT_MASK      0x0000FFFFu
#define GDC_TX_STATUS_DATA1_START_FRAME_SHIFT    16
#define GDC_TX_STATUS_DATA1_START_FRAME_MASK     0x00FF0000u
#define GDC_TX_STATUS_DATA1_GENERATION_SHIFT     24
#define GDC_TX_STATUS_DATA1_GENERATION_MASK      0x0F000000u

/* ============================================================================
 * Indirect tables
 * ============================================================================ */

#define GDC_TX_PROFILE_INDEX_SHIFT           0
#define GDC_TX_PROFILE_INDEX_MASK            0x000003FFu
#define GDC_TX_PROFILE_DATA_SHIFT            0
#define GDC_TX_PROFILE_DATA_MASK             0x0000FFFFu
#define GDC_TX_PROFILE_INDEX_OF(p, b)        (((uint32_t)(p) << 7) | ((uint32_t)(b) & 0x7Fu))

#define GDC_TX_PFB_COEF_INDEX_SHIFT          0
#define GDC_TX_PFB_COEF_INDEX_MASK           0x00000FFFu
#define GDC_TX_PFB_COEF_DATA_SHIFT           0
#define GDC_TX_PFB_COEF_DATA_MASK            0x00003FFFu

#define GDC_TX_PULSE_INDEX_SHIFT             0
#define GDC_TX_PULSE_INDEX_MASK              0x000001FFu
#define GDC_TX_PULSE_DATA_SHIFT              0
#define GDC_TX_PULSE_DATA_MASK               0x0000FFFFu

/* ============================================================================
 * Symbol record (128 bits, as two 64-bit words, word 0 holding bits 63:0)
 * ============================================================================ */

#define GDC_TX_RECORD_SYMBOLS_WORD           0
#define GDC_TX_RECORD_SYMBOLS_SHIFT          0
#define GDC_TX_RECORD_SYMBOLS_MASK           0x0000FFFFFFFFFFFFull
#define GDC_TX_RECORD_EOB_WORD               0
#define GDC_TX_RECORD_EOB_SHIFT              48
#define GDC_TX_RECORD_EOB_MASK               0x0001000000000000ull
#define GDC_TX_RECORD_SEQUENCE_WORD          1
#define GDC_TX_RECORD_SEQUENCE_SHIFT         0
#define GDC_TX_RECORD_SEQUENCE_MASK          0x000000000000FFFFull
#define GDC_TX_RECORD_GENERATION_WORD        1
#define GDC_TX_RECORD_GENERATION_SHIFT       16
#define GDC_TX_RECORD_GENERATION_MASK        0x00000000000F0000ull
#define GDC_TX_RECORD_CHANNEL_WORD           1
#define GDC_TX_RECORD_CHANNEL_SHIFT          32
#define GDC_TX_RECORD_CHANNEL_MASK           0x000007FF00000000ull

/* Reasons of a dropped record */
#define GDC_TX_DROP_DISABLED                 0u
#define GDC_TX_DROP_GENERATION               1u
#define GDC_TX_DROP_WINDOW                   2u
#define GDC_TX_DROP_DUPLICATE                3u

/* ============================================================================
 * Block request (32 bits)
 * ============================================================================ */

#define GDC_TX_REQUEST_CHANNEL_SHIFT         0
#define GDC_TX_REQUEST_CHANNEL_MASK          0x000007FFu
#define GDC_TX_REQUEST_GENERATION_SHIFT      12
#define GDC_TX_REQUEST_GENERATION_MASK       0x0000F000u
#define GDC_TX_REQUEST_SEQUENCE_SHIFT        16
#define GDC_TX_REQUEST_SEQUENCE_MASK         0xFFFF0000u

#endif
