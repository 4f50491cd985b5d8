// =============================================================================
// gdc_formal_plans.sv : two plan buffers chosen by the solver
// =============================================================================

module gdc_formal_plans
  import gdc_pkg::*;
(
  input  logic                  clk,
  input  logic                  rst_n,

  // Reload of one buffer with a new plan
  input  logic                  load,
  input  logic                  load_buffer,
  input  logic [CHANNELS-1:0]   load_enable,
  input  logic [SUBBAND_W-1:0]  load_subband   [CHANNELS],
  input  logic [1:0]            load_signature [CHANNELS],

  output logic [CHANNELS-1:0]   enable    [2],
  output logic [SUBBAND_W-1:0]  subband   [2][CHANNELS],
  output logic [1:0]            signature [2][CHANNELS],

  // Walk reads, served with the latency of the plan memories
  input  logic                  index_read,
  input  logic                  index_buffer,
  input  logic [SUBBAND_W-1:0]  index_subband,
  output logic [CHANNEL_W-1:0]  range_start,
  output logic [JOB_LIST_W-1:0] range_count,
  input  logic                  list_read,
  input  logic                  list_buffer,
  input  logic [CHANNEL_W-1:0]  list_position,
  output logic [CHANNEL_W-1:0]  list_channel,
  input  logic                  entry_read,
  input  logic                  entry_buffer,
  input  logic [CHANNEL_W-1:0]  entry_channel,
  output chan_entry_t           entry
);

  localparam int LATENCY = RAM_READ_LATENCY + 1;

  // ===========================================================================
  // Plan contents
  // ===========================================================================

  always_ff @(posedge clk) begin
    for (int buffer = 0; buffer < 2; buffer++) begin
      if (!rst_n || (load && (load_buffer == 1'(buffer)))) begin
        enable[buffer] <= load_enable;
        for (int channel = 0; channel < CHANNELS; channel++) begin
          subband[buffer][channel]   <= load_subband[channel];
          signature[buffer][channel] <= load_signature[channel];
        end
      end
    end
  end

  // ===========================================================================
  // Job list and sub-band index
  // ===========================================================================

  // Position of each channel in the list sorted by sub-band, then channel
  function automatic logic [CHANNEL_W-1:0] position_of(logic buffer, int channel);
    logic [CHANNEL_W-1:0] count;
    count = '0;
    for (int other = 0; other < CHANNELS; other++) begin
      if (enable[buffer][other]
          && ((subband[buffer][other] < subband[buffer][channel])
              || ((subband[buffer][other] == subband[buffer][channel]) && (other < channel)))) begin
        count = count + 1'b1;
      end
    end
    return count;
  endfunction

  logic [CHANNEL_W-1:0]  range_start_now;
  logic [JOB_LIST_W-1:0] range_count_now;
  logic [CHANNEL_W-1:0]  list_channel_now;
  chan_entry_t           entry_now;

  always_comb begin
    range_start_now = '0;
    range_count_now = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (enable[index_buffer][channel]) begin
        if (subband[index_buffer][channel] < index_subband) begin
          range_start_now = range_start_now + 1'b1;
        end
        if (subband[index_buffer][channel] == index_subband) begin
          range_count_now = range_count_now + 1'b1;
        end
      end
    end
  end

  always_comb begin
    list_channel_now = '0;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (enable[list_buffer][channel] && (position_of(list_buffer, channel) == list_position)) begin
        list_channel_now = CHANNEL_W'(channel);
      end
    end
  end

  always_comb begin
    entry_now           = '0;
    entry_now.enable    = enable[entry_buffer][entry_channel];
    entry_now.subband   = SUBBAND_FIELD_W'(subband[entry_buffer][entry_channel]);
    entry_now.fine_freq = FINE_FREQ_W'(signature[entry_buffer][entry_channel]);
  end

  // ===========================================================================
  // Read latency
  // ===========================================================================

  logic [CHANNEL_W-1:0]  range_start_pipe  [LATENCY];
  logic [JOB_LIST_W-1:0] range_count_pipe  [LATENCY];
  logic [CHANNEL_W-1:0]  list_channel_pipe [LATENCY];
  chan_entry_t           entry_pipe        [LATENCY];

  always_ff @(posedge clk) begin
    range_start_pipe[0]  <= index_read ? range_start_now : '0;
    range_count_pipe[0]  <= index_read ? range_count_now : '0;
    list_channel_pipe[0] <= list_read ? list_channel_now : '0;
    entry_pipe[0]        <= entry_read ? entry_now : '0;
    for (int stage = 1; stage < LATENCY; stage++) begin
      range_start_pipe[stage]  <= range_start_pipe[stage-1];
      range_count_pipe[stage]  <= range_count_pipe[stage-1];
      list_channel_pipe[stage] <= list_channel_pipe[stage-1];
      entry_pipe[stage]        <= entry_pipe[stage-1];
    end
  end

  assign range_start  = range_start_pipe[LATENCY-1];
  assign range_count  = range_count_pipe[LATENCY-1];
  assign list_channel = list_channel_pipe[LATENCY-1];
  assign entry        = entry_pipe[LATENCY-1];

endmodule
