// =============================================================================
// tb_event_bind.sv : event monitor bound into the scheduler
// =============================================================================

bind gdc_scheduler tb_event_monitor u_event_monitor (
  .clk         (clk),
  .slot_start  (slot.start),
  .slot_number (slot.slot),
  .slot_frame  (slot.frame),
  .event_valid (events.valid),
  .event_entry (events.entry)
);
