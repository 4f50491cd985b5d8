// =============================================================================
// gdc_scheduler_builder.sv : plan builder walking the shadow table
// =============================================================================

module gdc_scheduler_builder
  import gdc_pkg::*;
#(
  parameter type                    ENTRY_T       = chan_entry_t,
  parameter bit                     RATE_CHECK    = 1'b0,
  parameter logic [RATE_STEP_W-1:0] RATE_STEP_MIN = '0,
  parameter logic [RATE_STEP_W-1:0] RATE_STEP_MAX = '1,
  parameter logic [3:0]             RATE_REASON   = 4'd6,
  parameter bit                     MARK_RESTARTS = 1'b0
) (
  input  logic                  clk,
  input  logic                  rst_n,
  input  logic                  start,
  input  logic                  compare_valid,
  output logic                  busy,
  output logic                  done,
  output logic                  rejected,
  output reject_reason_e        reason,
  output logic [CHANNEL_W-1:0]  offending,

  output logic                  admit_start,
  output logic                  admit_moved,
  input  logic                  admit_done,
  input  logic                  admit_rejected,
  input  logic [SUBBAND_W-1:0]  admit_offending,
  input  logic [SUBBAND_W-1:0]  admit_subband,
  output logic [JOB_LIST_W-1:0] admit_count,

  output logic                  shadow_read,
  output logic [CHANNEL_W-1:0]  shadow_channel,
  input  logic                  shadow_grant,
  input  ENTRY_T                shadow_entry,

  output logic                  compare_read,
  output logic [CHANNEL_W-1:0]  compare_channel,
  input  logic                  compare_grant,
  input  ENTRY_T                compare_entry,

  output logic                  entry_write,
  output logic [CHANNEL_W-1:0]  entry_channel,
  output ENTRY_T                entry_data,
  output logic                  list_write,
  output logic [CHANNEL_W-1:0]  list_position,
  output logic [CHANNEL_W-1:0]  list_channel,
  output logic                  index_write,
  output logic [SUBBAND_W-1:0]  index_subband,
  output logic [CHANNEL_W-1:0]  index_start,
  output logic [JOB_LIST_W-1:0] index_count,

  output logic [SUBBANDS-1:0]   has_channels,
  output logic [CHANNELS-1:0]   changed,
  output logic [CHANNELS-1:0]   enabled
);

  localparam int PLAN_READ_LATENCY = RAM_READ_LATENCY + 1;

  typedef enum logic [2:0] {
    BUILD_IDLE,
    BUILD_COUNT,
    BUILD_COUNT_DRAIN,
    BUILD_ADMIT,
    BUILD_PREFIX,
    BUILD_FILL,
    BUILD_FILL_DRAIN
  } build_state_e;

  function automatic ENTRY_T normalize(ENTRY_T entry);
    return entry.enable ? entry : '0;
  endfunction

  build_state_e              state;
  logic [CHANNEL_W-1:0]      channel;
  logic                      last_channel;
  logic                      issue;
  logic                      compare_enable;
  logic [SUBBAND_W-1:0]      subband;
  logic [JOB_LIST_W-1:0]     running;
  logic [JOB_LIST_W-1:0]     count [SUBBANDS];
  logic                      error_seen;
  logic                      load_failed;
  logic                      load_found;
  logic [SUBBAND_W-1:0]      load_subband;

  // Read returns, both walks at the plan read latency
  logic [PLAN_READ_LATENCY-1:0] read_valid;
  logic [CHANNEL_W-1:0]         read_tag [PLAN_READ_LATENCY];
  ENTRY_T                       shadow_hold;
  logic                         counting;
  logic                         count_return;
  logic                         fill_return;
  ENTRY_T                       returned;
  ENTRY_T                       compared;
  logic [SUBBAND_W-1:0]         returned_subband;
  reject_reason_e               returned_reason;
  logic                         returned_moved;
  logic                         returned_restarts;

  assign last_channel = (channel == CHANNEL_W'(CHANNELS - 1));
  assign busy         = (state != BUILD_IDLE);

  // ===========================================================================
  // Read issue
  // ===========================================================================

  assign shadow_read     = (state == BUILD_COUNT) || (state == BUILD_FILL);
  assign shadow_channel  = channel;
  assign compare_read    = ((state == BUILD_COUNT) || (state == BUILD_FILL)) && compare_enable;
  assign compare_channel = channel;

  always_comb begin
    issue = 1'b0;
    if ((state == BUILD_COUNT) || (state == BUILD_FILL)) begin
      issue = shadow_grant && (compare_grant || !compare_enable);
    end
  end

  // The shadow word arrives one clock before the plan entry, so it is held
  always_ff @(posedge clk) begin
    shadow_hold <= shadow_entry;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_valid <= '0;
      for (int stage = 0; stage < PLAN_READ_LATENCY; stage++) begin
        read_tag[stage] <= '0;
      end
    end else begin
      read_valid  <= {read_valid[PLAN_READ_LATENCY-2:0], issue};
      read_tag[0] <= channel;
      for (int stage = 1; stage < PLAN_READ_LATENCY; stage++) begin
        read_tag[stage] <= read_tag[stage-1];
      end
    end
  end

  // The walks are apart by a drain, so the state tells their returns apart
  assign counting         = (state == BUILD_COUNT) || (state == BUILD_COUNT_DRAIN);
  assign count_return     = read_valid[PLAN_READ_LATENCY-1] && counting;
  assign fill_return      = read_valid[PLAN_READ_LATENCY-1] && !counting;
  assign returned         = shadow_hold;
  assign compared         = compare_enable ? compare_entry : '0;
  assign returned_subband = SUBBAND_W'(returned.subband);
  assign returned_moved   = returned.enable && compared.enable
                         && (returned.subband != compared.subband);

  // With MARK_RESTARTS set, changed marks only the channels that the commit
  // restarts: newly enabled, or with a new modulation or rate step
  assign returned_restarts = returned.enable
                          && (!compared.enable || (returned.mod != compared.mod)
                              || (returned.rate_step != compared.rate_step));

  // Range check, first failing field. The transmit entry has a rate-step
  // range in place of the half-band stages.
  if (RATE_CHECK) begin : g_rate_check
    always_comb begin
      if (!returned.enable) begin
        returned_reason = REJECT_NONE;
      end else if (32'(returned.subband) >= SUBBANDS) begin
        returned_reason = REJECT_SUBBAND;
      end else if (32'(returned.profile) >= PROFILES) begin
        returned_reason = REJECT_PROFILE;
      end else if (returned.mod > MOD_DQPSK) begin
        returned_reason = REJECT_MOD;
      end else if ((returned.rate_step < RATE_STEP_MIN) || (returned.rate_step > RATE_STEP_MAX)) begin
        returned_reason = reject_reason_e'(RATE_REASON);
      end else begin
        returned_reason = REJECT_NONE;
      end
    end
  end else begin : g_halfband_check
    always_comb begin
      if (!returned.enable) begin
        returned_reason = REJECT_NONE;
      end else if (32'(returned.subband) >= SUBBANDS) begin
        returned_reason = REJECT_SUBBAND;
      end else if (32'(returned.profile) >= PROFILES) begin
        returned_reason = REJECT_PROFILE;
      end else if (32'(returned.halfbands) > HALFBAND_STAGES) begin
        returned_reason = REJECT_HALFBANDS;
      end else if (returned.mod > MOD_DQPSK) begin
        returned_reason = REJECT_MOD;
      end else begin
        returned_reason = REJECT_NONE;
      end
    end
  end

  // ===========================================================================
  // Walks
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state          <= BUILD_IDLE;
      channel        <= '0;
      subband        <= '0;
      running        <= '0;
      compare_enable <= 1'b0;
      error_seen     <= 1'b0;
      load_failed    <= 1'b0;
      load_found     <= 1'b0;
      load_subband   <= '0;
      admit_start    <= 1'b0;
      admit_moved    <= 1'b0;
      done           <= 1'b0;
      rejected       <= 1'b0;
      reason         <= REJECT_NONE;
      offending      <= '0;
      has_channels   <= '0;
      changed        <= '0;
      enabled        <= '0;
      for (int band = 0; band < SUBBANDS; band++) begin
        count[band] <= '0;
      end
    end else begin
      done        <= 1'b0;
      admit_start <= 1'b0;

      case (state)
        BUILD_IDLE: begin
          if (start) begin
            state          <= BUILD_COUNT;
            channel        <= '0;
            compare_enable <= compare_valid;
            error_seen     <= 1'b0;
            load_failed    <= 1'b0;
            load_found     <= 1'b0;
            admit_moved    <= 1'b0;
            rejected       <= 1'b0;
            reason         <= REJECT_NONE;
            offending      <= '0;
            for (int band = 0; band < SUBBANDS; band++) begin
              count[band] <= '0;
            end
          end
        end

        BUILD_COUNT: begin
          if (issue) begin
            channel <= channel + 1'b1;
            if (last_channel) begin
              state <= BUILD_COUNT_DRAIN;
            end
          end
        end

        BUILD_COUNT_DRAIN: begin
          if (read_valid == '0) begin
            if (error_seen) begin
              state    <= BUILD_IDLE;
              done     <= 1'b1;
              rejected <= 1'b1;
            end else begin
              state       <= BUILD_ADMIT;
              admit_start <= 1'b1;
            end
          end
        end

        // A load failure still builds the lists, because the fill walk
        // finds the first channel of the offending sub-band
        BUILD_ADMIT: begin
          if (admit_done) begin
            state   <= BUILD_PREFIX;
            subband <= '0;
            running <= '0;
            if (admit_rejected) begin
              load_failed  <= 1'b1;
              load_subband <= admit_offending;
              reason       <= REJECT_LOAD;
            end
          end
        end

        // Counts turn into fill positions as the prefix sums pass
        BUILD_PREFIX: begin
          count[subband]        <= running;
          has_channels[subband] <= (count[subband] != '0);
          running               <= running + count[subband];
          subband               <= subband + 1'b1;
          if (subband == SUBBAND_W'(SUBBANDS - 1)) begin
            state   <= BUILD_FILL;
            channel <= '0;
          end
        end

        BUILD_FILL: begin
          if (issue) begin
            channel <= channel + 1'b1;
            if (last_channel) begin
              state <= BUILD_FILL_DRAIN;
            end
          end
        end

        default: begin
          if (read_valid == '0) begin
            state    <= BUILD_IDLE;
            done     <= 1'b1;
            rejected <= load_failed;
          end
        end
      endcase

      // Count walk returns
      if (count_return) begin
        if (returned_reason != REJECT_NONE) begin
          if (!error_seen) begin
            error_seen <= 1'b1;
            reason     <= returned_reason;
            offending  <= read_tag[PLAN_READ_LATENCY-1];
          end
        end else if (returned.enable) begin
          count[returned_subband] <= count[returned_subband] + 1'b1;
        end
        if (returned_moved) begin
          admit_moved <= 1'b1;
        end
      end

      // Fill walk returns
      if (fill_return) begin
        changed[read_tag[PLAN_READ_LATENCY-1]] <= MARK_RESTARTS ? returned_restarts
                                                                : (normalize(returned) != normalize(compared));
        enabled[read_tag[PLAN_READ_LATENCY-1]] <= returned.enable;
        if (returned.enable) begin
          count[returned_subband] <= count[returned_subband] + 1'b1;
        end
        if (load_failed && !load_found && returned.enable && (returned_subband == load_subband)) begin
          load_found <= 1'b1;
          offending  <= read_tag[PLAN_READ_LATENCY-1];
        end
      end
    end
  end

  // ===========================================================================
  // Plan writes
  // ===========================================================================

  assign entry_write   = fill_return;
  assign entry_channel = read_tag[PLAN_READ_LATENCY-1];
  assign entry_data    = returned;
  assign list_write    = fill_return && returned.enable;
  assign list_position = CHANNEL_W'(count[returned_subband]);
  assign list_channel  = read_tag[PLAN_READ_LATENCY-1];
  assign index_write   = (state == BUILD_PREFIX);
  assign index_subband = subband;
  assign index_start   = CHANNEL_W'(running);
  assign index_count   = count[subband];

  // Count read for the load check, registered after the sub-band mux
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      admit_count <= '0;
    end else begin
      admit_count <= count[admit_subband];
    end
  end

endmodule
