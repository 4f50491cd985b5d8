/* ============================================================================
 * tb_regs_dpi.c : register header access for the top-level testbenches
 * ============================================================================ */

#include <stdint.h>
#include <string.h>

#include "../../include/gdc_regs.h"

#ifdef VERILATOR
#include "verilated.h"
#endif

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

#define ENTRY(name) {#name, GDC_##name}

static const struct named_value registers[] = {
  ENTRY(ID),
  ENTRY(CTRL),
  ENTRY(COMMIT),
  ENTRY(COMMIT_STATUS),
  ENTRY(IRQ_STATUS),
  ENTRY(IRQ_ENABLE),
  ENTRY(INPUT_OVERFLOW_COUNT),
  ENTRY(RECORD_DROP_COUNT),
  ENTRY(SUBBAND_OVERRUN_COUNT),
  ENTRY(OVERLOAD_THRESHOLD),
  ENTRY(OVERLOAD_WINDOW),
  ENTRY(OVERLOAD_LIMIT),
  ENTRY(AGC_CONFIG),
  ENTRY(TIMING_GAIN),
  ENTRY(CARRIER_GAIN),
  ENTRY(LOCK_THRESHOLD),
  ENTRY(EVENT_DATA),
  ENTRY(EVENT_STATUS),
  ENTRY(CHAN_INDEX),
  ENTRY(CHAN_DATA0),
  ENTRY(CHAN_DATA1),
  ENTRY(CHAN_DATA2),
  ENTRY(STATUS_INDEX),
  ENTRY(STATUS_DATA0),
  ENTRY(STATUS_DATA1),
  ENTRY(PROFILE_INDEX),
  ENTRY(PROFILE_DATA),
  ENTRY(PFB_COEF_INDEX),
  ENTRY(PFB_COEF_DATA),
  ENTRY(ID_VALUE),
  ENTRY(CTRL_RUN_MASK),
  ENTRY(COMMIT_START_MASK),
  ENTRY(COMMIT_PENDING_MASK),
  ENTRY(COMMIT_APPLIED_MASK),
  ENTRY(COMMIT_REJECTED_MASK),
  ENTRY(COMMIT_STATUS_REASON_SHIFT),
  ENTRY(COMMIT_STATUS_REASON_MASK),
  ENTRY(COMMIT_STATUS_INDEX_SHIFT),
  ENTRY(COMMIT_STATUS_INDEX_MASK),
  ENTRY(IRQ_COMMIT_APPLIED),
  ENTRY(IRQ_COMMIT_REJECTED),
  ENTRY(IRQ_ALL),
  ENTRY(IRQ_INPUT_OVERFLOW),
  ENTRY(IRQ_ADC_OVERLOAD),
  ENTRY(IRQ_RECORD_DROP),
  ENTRY(IRQ_SUBBAND_OVERRUN),
  ENTRY(IRQ_EVENT_LOST),
  ENTRY(EVENT_STATUS_LOST_MASK),
  ENTRY(EVENT_KIND_SHIFT),
  ENTRY(EVENT_INFO_MASK),
  ENTRY(EVENT_APPLIED_FRAME_SHIFT),
  ENTRY(EVENT_APPLIED_FRAME_MASK),
  ENTRY(EVENT_APPLIED_AT_ONCE_MASK),
  ENTRY(EVENT_STATUS_COUNT_MASK),
  ENTRY(EVENT_QUEUE_DEPTH),
  ENTRY(EVENT_COMMIT_APPLIED),
  ENTRY(EVENT_COMMIT_REJECTED),
  ENTRY(EVENT_LOCK_CHANGE),
  ENTRY(RECORD_TIMING_LOCK_SHIFT),
  ENTRY(RECORD_CARRIER_LOCK_SHIFT),
  ENTRY(CHAN_DATA0_ENABLE_MASK),
  ENTRY(PFB_COEF_DATA_MASK),
  ENTRY(PROFILE_DATA_MASK),
  ENTRY(PFB_TAPS),
  ENTRY(PROFILES),
  ENTRY(PROFILE_BINS),
};

/* Offset or constant of the header, or 0xFFFFFFFF for an unknown name */
uint32_t tb_reg(const char *name) {
  size_t count = sizeof(registers) / sizeof(registers[0]);
  for (size_t i = 0; i < count; i++) {
    if (strcmp(registers[i].name, name) == 0) return registers[i].value;
  }
  return 0xFFFFFFFFu;
}

/* ============================================================================
 * Channel entry words
 * ============================================================================ */

uint32_t tb_chan_word(int word, int enable, int mod, int subband, int bin_offset,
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

uint32_t tb_profile_index(int profile, int bin) { return GDC_PROFILE_INDEX_OF(profile, bin); }

/* ============================================================================
 * Record fields
 * ============================================================================ */

uint32_t tb_record_channel(uint64_t record) {
  return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_CHANNEL);
}

uint32_t tb_record_sequence(uint64_t record) {
  return (uint32_t)GDC_FIELD_GET(record, GDC_RECORD_SEQUENCE);
}

/* ============================================================================
 * Simulator error count
 * ============================================================================ */

/* Assertion failures are counted here when the error limit lets a run go on */
uint32_t tb_error_count(void) {
#ifdef VERILATOR
  return (uint32_t)Verilated::threadContextp()->errorCount();
#else
  return 0;
#endif
}

#ifdef __cplusplus
}
#endif
