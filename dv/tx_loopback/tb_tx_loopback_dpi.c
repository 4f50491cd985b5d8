/* ============================================================================
 * tb_tx_loopback_dpi.c : both register headers for the loopback testbench
 * ============================================================================ */

#include <stdint.h>
#include <string.h>

#include "../../include/gdc_regs.h"
#include "../../include/gdc_tx_regs.h"

/* The simulator may build this file as C++, and DPI needs C linkage */
#ifdef __cplusplus
extern "C" {
#endif

/* ============================================================================
 * Offsets and constants by name
 * ============================================================================ */

struct named_value {
  const char *name;
  uint32_t    value;
};

#define RX_ENTRY(name) {#name, GDC_##name}
#define TX_ENTRY(name) {#name, GDC_TX_##name}

static const struct named_value receiver[] = {
  RX_ENTRY(ID),
  RX_ENTRY(CTRL),
  RX_ENTRY(COMMIT),
  RX_ENTRY(COMMIT_STATUS),
  RX_ENTRY(IRQ_STATUS),
  RX_ENTRY(INPUT_OVERFLOW_COUNT),
  RX_ENTRY(RECORD_DROP_COUNT),
  RX_ENTRY(SUBBAND_OVERRUN_COUNT),
  RX_ENTRY(AGC_CONFIG),
  RX_ENTRY(TIMING_GAIN),
  RX_ENTRY(CARRIER_GAIN),
  RX_ENTRY(LOCK_THRESHOLD),
  RX_ENTRY(EVENT_DATA),
  RX_ENTRY(EVENT_STATUS),
  RX_ENTRY(CHAN_INDEX),
  RX_ENTRY(CHAN_DATA0),
  RX_ENTRY(CHAN_DATA1),
  RX_ENTRY(CHAN_DATA2),
  RX_ENTRY(STATUS_INDEX),
  RX_ENTRY(STATUS_DATA0),
  RX_ENTRY(STATUS_DATA1),
  RX_ENTRY(PROFILE_INDEX),
  RX_ENTRY(PROFILE_DATA),
  RX_ENTRY(PFB_COEF_INDEX),
  RX_ENTRY(PFB_COEF_DATA),
  RX_ENTRY(ID_VALUE),
  RX_ENTRY(CTRL_RUN_MASK),
  RX_ENTRY(COMMIT_START_MASK),
  RX_ENTRY(COMMIT_PENDING_MASK),
  RX_ENTRY(COMMIT_APPLIED_MASK),
  RX_ENTRY(EVENT_KIND_SHIFT),
  RX_ENTRY(EVENT_INFO_MASK),
  RX_ENTRY(EVENT_COMMIT_APPLIED),
  RX_ENTRY(EVENT_APPLIED_AT_ONCE_MASK),
  RX_ENTRY(STATUS_DATA0_TIMING_LOCK_MASK),
  RX_ENTRY(STATUS_DATA0_CARRIER_LOCK_MASK),
  RX_ENTRY(PFB_COEF_DATA_MASK),
  RX_ENTRY(PROFILE_DATA_MASK),
};

static const struct named_value transmitter[] = {
  TX_ENTRY(ID),
  TX_ENTRY(CTRL),
  TX_ENTRY(COMMIT),
  TX_ENTRY(COMMIT_STATUS),
  TX_ENTRY(IRQ_STATUS),
  TX_ENTRY(RECORD_DROP_COUNT),
  TX_ENTRY(UNDERRUN_COUNT),
  TX_ENTRY(SUBBAND_OVERRUN_COUNT),
  TX_ENTRY(CLIP_COUNT),
  TX_ENTRY(UNDERFLOW_COUNT),
  TX_ENTRY(OUT_SCALE),
  TX_ENTRY(EVENT_DATA),
  TX_ENTRY(EVENT_STATUS),
  TX_ENTRY(CHAN_INDEX),
  TX_ENTRY(CHAN_DATA0),
  TX_ENTRY(CHAN_DATA1),
  TX_ENTRY(CHAN_DATA2),
  TX_ENTRY(STATUS_INDEX),
  TX_ENTRY(STATUS_DATA0),
  TX_ENTRY(STATUS_DATA1),
  TX_ENTRY(PROFILE_INDEX),
  TX_ENTRY(PROFILE_DATA),
  TX_ENTRY(PFB_COEF_INDEX),
  TX_ENTRY(PFB_COEF_DATA),
  TX_ENTRY(PULSE_INDEX),
  TX_ENTRY(PULSE_DATA),
  TX_ENTRY(ID_VALUE),
  TX_ENTRY(CTRL_RUN_MASK),
  TX_ENTRY(COMMIT_START_MASK),
  TX_ENTRY(COMMIT_PENDING_MASK),
  TX_ENTRY(COMMIT_APPLIED_MASK),
  TX_ENTRY(EVENT_KIND_SHIFT),
  TX_ENTRY(EVENT_INFO_MASK),
  TX_ENTRY(EVENT_COMMIT_APPLIED),
  TX_ENTRY(EVENT_COMMIT_APPLIED_AT_ONCE_MASK),
  TX_ENTRY(STATUS_DATA0_RUNNING_MASK),
  TX_ENTRY(PROFILE_DATA_MASK),
  TX_ENTRY(PFB_COEF_DATA_MASK),
  TX_ENTRY(PULSE_DATA_MASK),
  TX_ENTRY(OUT_SCALE_UNITY),
  TX_ENTRY(GAIN_UNITY),
};

static uint32_t find(const struct named_value *table, size_t count, const char *name) {
  for (size_t i = 0; i < count; i++) {
    if (strcmp(table[i].name, name) == 0) return table[i].value;
  }
  return 0xFFFFFFFFu;
}

/* Offset or constant, or 0xFFFFFFFF for a name the table lacks */
uint32_t tb_rx_reg(const char *name) {
  return find(receiver, sizeof(receiver) / sizeof(receiver[0]), name);
}

uint32_t tb_tx_reg(const char *name) {
  return find(transmitter, sizeof(transmitter) / sizeof(transmitter[0]), name);
}

/* ============================================================================
 * Channel entry words
 * ============================================================================ */

uint32_t tb_rx_chan_word(int word, int enable, int mod, int subband, int bin_offset,
                         int fine_freq, int profile, int halfbands, int rate_step) {
  switch (word) {
    case 0:
      return GDC_FIELD_PUT(enable, GDC_CHAN_DATA0_ENABLE) | GDC_FIELD_PUT(mod, GDC_CHAN_DATA0_MOD) |
             GDC_FIELD_PUT(subband, GDC_CHAN_DATA0_SUBBAND) |
             GDC_FIELD_PUT(bin_offset, GDC_CHAN_DATA0_BIN_OFFSET);
    case 1:
      return GDC_FIELD_PUT(fine_freq, GDC_CHAN_DATA1_FINE_FREQ) |
             GDC_FIELD_PUT(profile, GDC_CHAN_DATA1_PROFILE) |
             GDC_FIELD_PUT(halfbands, GDC_CHAN_DATA1_HALFBANDS);
    default:
      return GDC_FIELD_PUT(rate_step, GDC_CHAN_DATA2_RATE_STEP);
  }
}

uint32_t tb_tx_chan_word(int word, int enable, int mod, int subband, int bin_offset,
                         int fine_freq, int profile, int gain, int rate_step) {
  switch (word) {
    case 0:
      return GDC_TX_FIELD_PUT(enable, GDC_TX_CHAN_DATA0_ENABLE) |
             GDC_TX_FIELD_PUT(mod, GDC_TX_CHAN_DATA0_MOD) |
             GDC_TX_FIELD_PUT(subband, GDC_TX_CHAN_DATA0_SUBBAND) |
             GDC_TX_FIELD_PUT(bin_offset, GDC_TX_CHAN_DATA0_BIN_OFFSET) |
             GDC_TX_FIELD_PUT(profile, GDC_TX_CHAN_DATA0_PROFILE);
    case 1:
      return GDC_TX_FIELD_PUT(fine_freq, GDC_TX_CHAN_DATA1_FINE_FREQ) |
             GDC_TX_FIELD_PUT(gain, GDC_TX_CHAN_DATA1_GAIN);
    default:
      return GDC_TX_FIELD_PUT(rate_step, GDC_TX_CHAN_DATA2_RATE_STEP);
  }
}

/* ============================================================================
 * Receiver records
 * ============================================================================ */

uint32_t tb_rx_record_field(uint64_t record, const char *name) {
  if (strcmp(name, "CHANNEL") == 0) return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_CHANNEL);
  if (strcmp(name, "SEQUENCE") == 0) return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_SEQUENCE);
  if (strcmp(name, "TIMING_LOCK") == 0) return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_TIMING_LOCK);
  if (strcmp(name, "CARRIER_LOCK") == 0) return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_CARRIER_LOCK);
  if (strcmp(name, "RESTART") == 0) return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_RESTART);
  if (strcmp(name, "OVERLOAD") == 0) return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_OVERLOAD);
  if (strcmp(name, "SOFT_I") == 0) return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_SOFT_I);
  if (strcmp(name, "SOFT_Q") == 0) return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_SOFT_Q);
  return 0xFFFFFFFFu;
}

/* ============================================================================
 * Transmitter records and requests
 * ============================================================================ */

/* One 64-bit half of a symbol record, word 0 holding bits 63:0 */
uint64_t tb_tx_record_word(int word, uint64_t symbols, int end_of_burst, int sequence,
                           int generation, int channel) {
  uint64_t value = 0;
  if (word == GDC_TX_RECORD_SYMBOLS_WORD)
    value |= (symbols << GDC_TX_RECORD_SYMBOLS_SHIFT) & GDC_TX_RECORD_SYMBOLS_MASK;
  if (word == GDC_TX_RECORD_EOB_WORD)
    value |= ((uint64_t)end_of_burst << GDC_TX_RECORD_EOB_SHIFT) & GDC_TX_RECORD_EOB_MASK;
  if (word == GDC_TX_RECORD_SEQUENCE_WORD)
    value |= ((uint64_t)(uint32_t)sequence << GDC_TX_RECORD_SEQUENCE_SHIFT) & GDC_TX_RECORD_SEQUENCE_MASK;
  if (word == GDC_TX_RECORD_GENERATION_WORD)
    value |= ((uint64_t)(uint32_t)generation << GDC_TX_RECORD_GENERATION_SHIFT) &
             GDC_TX_RECORD_GENERATION_MASK;
  if (word == GDC_TX_RECORD_CHANNEL_WORD)
    value |= ((uint64_t)(uint32_t)channel << GDC_TX_RECORD_CHANNEL_SHIFT) & GDC_TX_RECORD_CHANNEL_MASK;
  return value;
}

uint32_t tb_tx_request_field(uint32_t request, const char *name) {
  if (strcmp(name, "CHANNEL") == 0) return GDC_TX_FIELD_GET(request, GDC_TX_REQUEST_CHANNEL);
  if (strcmp(name, "GENERATION") == 0) return GDC_TX_FIELD_GET(request, GDC_TX_REQUEST_GENERATION);
  if (strcmp(name, "SEQUENCE") == 0) return GDC_TX_FIELD_GET(request, GDC_TX_REQUEST_SEQUENCE);
  return 0xFFFFFFFFu;
}

#ifdef __cplusplus
}
#endif
