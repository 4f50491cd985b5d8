// =============================================================================
// tb_tx_top_pkg.sv : register map, vector files and symbol blocks
// =============================================================================

package tb_tx_top_pkg;

  // ===========================================================================
  // Build
  // ===========================================================================

`ifdef GDC_REDUCED
  localparam int CHANNELS = 256;
  localparam int SUBBANDS = 32;
`else
  localparam int CHANNELS = 2048;
  localparam int SUBBANDS = 256;
`endif

  localparam int PFB_FRAME_SAMPLES = 128;
  localparam int PFB_FRAME_CLOCKS  = 960;
  localparam int FRAME_PFB_FRAMES  = 512;
  localparam int FRAME_CLOCKS      = FRAME_PFB_FRAMES * PFB_FRAME_CLOCKS;
  localparam int PFB_TAPS          = 3072;
  localparam int PROFILE_ENTRIES   = 1024;
  localparam int PULSE_ENTRIES     = 512;
  localparam int EVENT_DEPTH       = 64;

  // ===========================================================================
  // Register offsets
  // ===========================================================================

  localparam int unsigned ID                    = 16'h0000;
  localparam int unsigned CTRL                  = 16'h0004;
  localparam int unsigned COMMIT                = 16'h0008;
  localparam int unsigned COMMIT_STATUS         = 16'h000C;
  localparam int unsigned IRQ_STATUS            = 16'h0010;
  localparam int unsigned IRQ_ENABLE            = 16'h0014;
  localparam int unsigned RECORD_DROP_COUNT     = 16'h0020;
  localparam int unsigned UNDERRUN_COUNT        = 16'h0024;
  localparam int unsigned SUBBAND_OVERRUN_COUNT = 16'h0028;
  localparam int unsigned CLIP_COUNT            = 16'h002C;
  localparam int unsigned UNDERFLOW_COUNT       = 16'h0030;
  localparam int unsigned OUT_SCALE             = 16'h0040;
  localparam int unsigned EVENT_DATA            = 16'h0050;
  localparam int unsigned EVENT_STATUS          = 16'h0054;
  localparam int unsigned CHAN_INDEX            = 16'h0060;
  localparam int unsigned CHAN_DATA0            = 16'h0064;
  localparam int unsigned CHAN_DATA1            = 16'h0068;
  localparam int unsigned CHAN_DATA2            = 16'h006C;
  localparam int unsigned STATUS_INDEX          = 16'h0070;
  localparam int unsigned STATUS_DATA0          = 16'h0074;
  localparam int unsigned STATUS_DATA1          = 16'h0078;
  localparam int unsigned PROFILE_INDEX         = 16'h0080;
  localparam int unsigned PROFILE_DATA          = 16'h0084;
  localparam int unsigned PFB_COEF_INDEX        = 16'h0088;
  localparam int unsigned PFB_COEF_DATA         = 16'h008C;
  localparam int unsigned PULSE_INDEX           = 16'h0090;
  localparam int unsigned PULSE_DATA            = 16'h0094;

  // ===========================================================================
  // Register fields
  // ===========================================================================

  localparam int unsigned ID_VALUE            = 32'h4754_0100;
  localparam int unsigned CTRL_RUN            = 32'h0000_0001;
  localparam int unsigned COMMIT_START        = 32'h0000_0001;
  localparam int unsigned COMMIT_PENDING      = 32'h0000_0001;
  localparam int unsigned COMMIT_APPLIED      = 32'h0000_0002;
  localparam int unsigned COMMIT_REJECTED     = 32'h0000_0004;
  localparam int unsigned OUT_SCALE_UNITY     = 32'h0000_1000;
  localparam int unsigned EVENT_COUNT_MASK    = 32'h0000_007F;
  localparam int unsigned EVENT_LOST          = 32'h8000_0000;

  localparam int IRQ_COMMIT_APPLIED  = 0;
  localparam int IRQ_COMMIT_REJECTED = 1;
  localparam int IRQ_UNDERRUN        = 2;
  localparam int IRQ_RECORD_DROP     = 3;
  localparam int IRQ_SUBBAND_OVERRUN = 4;
  localparam int IRQ_CLIP            = 5;
  localparam int IRQ_UNDERFLOW       = 6;
  localparam int IRQ_EVENT_PENDING   = 7;
  localparam int IRQ_EVENT_LOST      = 8;
  localparam int IRQ_BURST           = 9;
  localparam int unsigned IRQ_ALL    = 32'h0000_03FF;

  // Bits that each channel word keeps
  localparam int unsigned CHAN_DATA0_MASK = 32'h73FF_FF71;
  localparam int unsigned CHAN_DATA1_MASK = 32'hFFFF_FFFF;
  localparam int unsigned CHAN_DATA2_MASK = 32'h000F_FFFF;

  // Event kinds
  localparam int EVENT_BURST_START     = 1;
  localparam int EVENT_COMMIT_APPLIED  = 2;
  localparam int EVENT_COMMIT_REJECTED = 3;
  localparam int EVENT_UNDERRUN        = 4;
  localparam int EVENT_BURST_END       = 5;
  localparam int EVENT_RECORD_DROP     = 6;
  localparam int EVENT_OVERRUN         = 7;
  localparam int EVENT_CLIP            = 8;
  localparam int EVENT_UNDERFLOW       = 9;
  localparam int unsigned APPLIED_AT_ONCE = 32'h0000_0100;

  function automatic int unsigned event_word(int kind, int unsigned info);
    return (32'(kind) << 28) | (info & 32'h0FFF_FFFF);
  endfunction

  // ===========================================================================
  // Channel entries
  // ===========================================================================

  typedef struct {
    int channel;
    int enable;
    int modulation;
    int subband;
    int bin_offset;
    int fine_freq;
    int profile;
    int gain;
    int rate_step;
  } entry_t;

  function automatic int unsigned chan_word(entry_t entry, int word);
    case (word)
      0: return (32'(entry.enable) & 1) | (32'(entry.modulation) & 7) << 4
                | (32'(entry.subband) & 8'hFF) << 8
                | (32'(entry.bin_offset) & 10'h3FF) << 16
                | (32'(entry.profile) & 7) << 28;
      1: return (32'(entry.fine_freq) & 16'hFFFF) | (32'(entry.gain) & 16'hFFFF) << 16;
      default: return 32'(entry.rate_step) & 20'hF_FFFF;
    endcase
  endfunction

  // ===========================================================================
  // Records and requests
  // ===========================================================================

  function automatic logic [127:0] record_word(int channel, int generation, int sequence_number,
                                               logic [47:0] symbols, bit end_of_burst);
    logic [127:0] word = '0;
    word[47:0]   = symbols;
    word[48]     = end_of_burst;
    word[79:64]  = 16'(sequence_number);
    word[83:80]  = 4'(generation);
    word[106:96] = 11'(channel);
    return word;
  endfunction

  function automatic int request_channel(logic [31:0] request);
    return int'(request[10:0]);
  endfunction

  function automatic int request_generation(logic [31:0] request);
    return int'(request[15:12]);
  endfunction

  function automatic int request_sequence(logic [31:0] request);
    return int'(request[31:16]);
  endfunction

  // ===========================================================================
  // Symbol blocks
  // ===========================================================================

  // The same mix as vectors.py, so that both sides derive every block from
  // the seed, the channel and the sequence number alone
  function automatic int unsigned mix32(int unsigned value);
    int unsigned h = value;
    h = h ^ (h >> 16);
    h = h * 32'h85EB_CA6B;
    h = h ^ (h >> 13);
    h = h * 32'hC2B2_AE35;
    h = h ^ (h >> 16);
    return h;
  endfunction

  function automatic int unsigned block_part(int unsigned seed, int channel, int sequence_number,
                                             int part);
    int unsigned key = 32'(channel) * 32'h9E37_79B1
                     + 32'(sequence_number) * 32'h7FEB_352D + 32'(part);
    return mix32(seed ^ mix32(key));
  endfunction

  function automatic logic [47:0] block_symbols(int unsigned seed, int channel, int sequence_number);
    logic [31:0] low  = block_part(seed, channel, sequence_number, 1);
    logic [31:0] high = block_part(seed, channel, sequence_number, 2);
    return {high[15:0], low};
  endfunction

  // ===========================================================================
  // Vector files
  // ===========================================================================

  function automatic string vector_path(string file);
    string directory;
    string test;
    if (!$value$plusargs("vectors=%s", directory)) directory = "build/tx_top/vectors";
    if (!$value$plusargs("test=%s", test)) test = "basic";
    return {directory, "/", test, "/", file};
  endfunction

  function automatic int open_vector(string file);
    int fd;
    fd = $fopen(vector_path(file), "r");
    if (fd == 0) $fatal(1, "cannot open %s", vector_path(file));
    return fd;
  endfunction

  // ===========================================================================
  // Fetches of the symbol input
  // ===========================================================================

  // Channel and frame of each job fetched, from a monitor that only the RTL
  // bench binds, so the gate-level bench leaves it empty
  typedef struct packed {
    int channel;
    int frame;
  } fetched_job_t;

  fetched_job_t fetched_jobs[$];

endpackage
