// =============================================================================
// gdc_pkg.sv : widths, layouts and parameters of the receiver
// =============================================================================

package gdc_pkg;

  // ===========================================================================
  // Build sizes
  // ===========================================================================

`ifdef GDC_FORMAL
  localparam int SUBBANDS = 4;
  localparam int CHANNELS = 8;
`elsif GDC_REDUCED
  localparam int SUBBANDS = 32;
  localparam int CHANNELS = 256;
`else
  localparam int SUBBANDS = 256;
  localparam int CHANNELS = 2048;
`endif

  localparam int SUBBAND_W = $clog2(SUBBANDS);
  localparam int CHANNEL_W = $clog2(CHANNELS);

  // Field widths that software sees stay at full size in every build
  localparam int SUBBAND_FIELD_W = 8;
  localparam int CHANNEL_FIELD_W = 11;

  // ===========================================================================
  // Time structure
  // ===========================================================================

  localparam int PFB_BRANCHES        = 256;
  localparam int PFB_DECIMATION      = 128;
  localparam int PFB_TAPS_PER_BRANCH = 12;
  localparam int PFB_TAPS            = PFB_BRANCHES * PFB_TAPS_PER_BRANCH;
  localparam int PFB_LANES           = 4;
  localparam int PFB_FRAME_CLOCKS    = 960;
  localparam int PFB_MAC_BUDGET      = 768;

  localparam int FRAME_PFB_FRAMES = 512;
  localparam int SLOT_PFB_FRAMES  = FRAME_PFB_FRAMES / SUBBANDS;
  localparam int SLOTS            = SUBBANDS;
  localparam int PFB_FRAME_W      = $clog2(FRAME_PFB_FRAMES);
  localparam int BRANCH_INDEX_W   = $clog2(PFB_BRANCHES);

  // Frame numbers carried by jobs wrap at this width
  localparam int FRAME_NUMBER_W = 8;

  // Priming lengths in PFB frames
  localparam int PRIME_DELAY_FRAMES   = PFB_TAPS / PFB_DECIMATION;
  localparam int PRIME_SUBBAND_FRAMES = 1024;

  // Formal build time base, in clocks, in the full build's ratios
`ifdef GDC_FORMAL
  localparam bit TIME_SCALED         = 1'b1;
  localparam int SLOT_CLOCKS         = 22;
  localparam int FWD_JOB_CLOCKS      = 12;
  localparam int FWD_SPECTRUM_CLOCKS = 24;
  localparam int CHANNEL_JOB_CLOCKS  = 2;
  localparam int SYMBOL_JOB_CLOCKS   = 6;
`else
  localparam bit TIME_SCALED         = 1'b0;
  localparam int SLOT_CLOCKS         = SLOT_PFB_FRAMES * PFB_FRAME_CLOCKS;
  localparam int FWD_JOB_CLOCKS      = 1024;
  localparam int FWD_SPECTRUM_CLOCKS = 2078;
  localparam int CHANNEL_JOB_CLOCKS  = 128;
  localparam int SYMBOL_JOB_CLOCKS   = 300;
`endif

  // ===========================================================================
  // Datapath word lengths (from the word-length study)
  // ===========================================================================

  // Input
  localparam int IN_W = 16;

  // Polyphase fold
  localparam int PFB_COEF_W     = 14;
  localparam int PFB_ACC_W      = 34;
  localparam int FOLD_W         = 22;
  localparam int FOLD_SHIFT     = 9;
  localparam int PFB_LINE_DEPTH = 3200;

  // Polyphase front end structure
  localparam int PFB_LINE_BANKS   = 8;
  localparam int PFB_FIFO_DEPTH   = 4;
  localparam int OVERFLOW_COUNT_W = 16;
  localparam int OVERLOAD_COUNT_W = 16;

  // PFB frames whose overload bit is tracked at once
  localparam int OVERLOAD_SLOTS   = 4;
  localparam int OVERLOAD_SLOT_W  = $clog2(OVERLOAD_SLOTS);

  // Bit s of an FFT shift mask halves the output of butterfly stage s
  localparam int TWIDDLE_W = 15;

  localparam int FFT256_POINTS = 256;
  localparam int FFT256_W      = 23;
  localparam logic [7:0] FFT256_SHIFTS = 8'b1111_1110;

  localparam int FFT1024_POINTS = 1024;
  localparam int FFT1024_W      = 24;
  localparam logic [9:0] FFT1024_SHIFTS = 10'b11111_00000;

  localparam int FFT128_POINTS = 128;
  localparam int FFT128_W      = 30;
  localparam logic [6:0] FFT128_SHIFTS = 7'b111_0000;

  // Sub-band buffer samples
  localparam int SUB_W       = 18;
  localparam int SUB_SHIFT   = 3;
  localparam int SUB_DEPTH   = 1024;
  localparam int SUB_INDEX_W = $clog2(SUB_DEPTH);

  // Sub-band buffer structure, F0 is the first primed PFB frame
  localparam int SUB_BANKS       = 2;
  localparam int SUB_QUEUE_DEPTH = 2;
  localparam int FIRST_PRIMED_PFB_FRAME = PRIME_DELAY_FRAMES + PRIME_SUBBAND_FRAMES;

  // PFB frames of input behind one forward job, which its overload bit covers
  localparam int JOB_INPUT_PFB_FRAMES = SUB_DEPTH + PRIME_DELAY_FRAMES - 1;

  // Spectrum bins, forward transform scaled by 1/32
  localparam int SPEC_W      = 23;
  localparam int SPEC_SHIFT  = 0;
  localparam int SPEC_POOL   = 4;
  localparam int SPEC_BINS   = 1024;
  localparam int SPEC_BUF_W  = $clog2(SPEC_POOL);
  localparam int BIN_W       = $clog2(SPEC_BINS);

  // Matched-filter profiles and windowed bins
  localparam int PROFILES       = 8;
  localparam int PROFILE_W      = $clog2(PROFILES);
  localparam int PROFILE_BINS   = 128;
  localparam int PROFILE_COEF_W = 13;
  localparam int WINDOW_W       = 26;
  localparam int WINDOW_SHIFT   = 9;
  localparam int WINDOW_INDEX_W = $clog2(PROFILE_BINS);

  // Matched-filter output (observation point)
  localparam int MF_W           = 26;
  localparam int MF_SHIFT       = 0;
  localparam int MF_FIRST       = 32;
  localparam int MF_SAMPLES     = 64;
  localparam int SAMPLE_INDEX_W = $clog2(MF_SAMPLES);

  // Conditioning
  localparam int NCO_PHASE_W      = 24;
  localparam int FINE_FREQ_W      = 16;
  localparam int FINE_FREQ_SHIFT  = 2;
  localparam int SINCOS_W         = 18;
  localparam int HALFBAND_TAPS    = 23;
  localparam int HALFBAND_COEF_W  = 18;
  localparam int HALFBAND_STAGES  = 2;
  localparam int COND_W           = 24;
  localparam int MIX_SHIFT        = SINCOS_W - 1;
  localparam int HALFBAND_SHIFT   = 17;
  localparam int SINCOS_TABLE     = 512;
  localparam int SINCOS_LATENCY   = 6;
  localparam int COND_LOAD_LATENCY_MAX = 20;

  // Symbol engine
  localparam int ENGINE_SLOTS   = 16;
  localparam int ENGINE_SLOT_W  = $clog2(ENGINE_SLOTS);
  localparam int ENGINE_BUF_DEPTH = 64;
  localparam int SOFT_W         = 16;
  localparam int RATE_STEP_W    = 20;
  localparam int RATE_STEP_FRAC = 19;
  localparam int AGC_W          = 18;
  localparam int GAIN_W         = 22;
  localparam int LOG_W          = 16;
  localparam int ETA_W          = 26;
  localparam int MU_W           = 19;
  localparam int TIMING_W       = 22;
  localparam int CARRIER_W      = 24;

  // Carrier loop angle, gear shift and lock dwell
  localparam int ANGLE_W           = 16;
  localparam int CORDIC_STEPS      = 12;
  localparam int LOCK_METRIC_SHIFT = 5;
  localparam int LOCK_DWELL        = 64;

  // ===========================================================================
  // Scheduling
  // ===========================================================================

  // Admission load check time base, in clocks after the slot start
`ifdef GDC_FORMAL
  localparam int ADMIT_SLOT_CLOCKS  = SLOT_CLOCKS;
  localparam int ADMIT_CLAIM_CLOCKS = FWD_SPECTRUM_CLOCKS - FWD_JOB_CLOCKS;
  localparam int ADMIT_READY_CLOCKS = FWD_SPECTRUM_CLOCKS + 8;
  localparam int ADMIT_JOB_CLOCKS   = CHANNEL_JOB_CLOCKS;
  localparam int ADMIT_WALK_CLOCKS  = 16;
  localparam int RETRY_MARGIN_H     = 11;
`elsif GDC_REDUCED
  localparam int ADMIT_SLOT_CLOCKS  = 15328;
  localparam int ADMIT_CLAIM_CLOCKS = 1046;
  localparam int ADMIT_READY_CLOCKS = 2126;
  localparam int ADMIT_JOB_CLOCKS   = CHANNEL_JOB_CLOCKS + 1;
  localparam int ADMIT_WALK_CLOCKS  = 0;
  localparam int RETRY_MARGIN_H     = 21;
`else
  localparam int ADMIT_SLOT_CLOCKS  = 1916;
  localparam int ADMIT_CLAIM_CLOCKS = 1046;
  localparam int ADMIT_READY_CLOCKS = 2126;
  localparam int ADMIT_JOB_CLOCKS   = CHANNEL_JOB_CLOCKS + 1;
  localparam int ADMIT_WALK_CLOCKS  = 0;
  localparam int RETRY_MARGIN_H     = 48;
`endif

  localparam int JOB_LIST_W = CHANNEL_W + 1;

  // Register windows of the scheduler
  localparam int CHAN_WORDS        = 3;
  localparam int CHAN_WORD_STRIDE  = 4;
  localparam int STATUS_WORDS      = 2;

  // Scheduler queues
  localparam int FWD_QUEUE_DEPTH   = 4;
  localparam int ISSUE_QUEUE_DEPTH = 8;

  typedef enum logic [3:0] {
    REJECT_NONE      = 4'd0,
    REJECT_SUBBAND   = 4'd1,
    REJECT_PROFILE   = 4'd2,
    REJECT_HALFBANDS = 4'd3,
    REJECT_MOD       = 4'd4,
    REJECT_LOAD      = 4'd5
  } reject_reason_e;

  // ===========================================================================
  // Channel entry (shadow table, plans, descriptors)
  // ===========================================================================

  typedef enum logic [2:0] {
    MOD_BPSK   = 3'd0,
    MOD_QPSK   = 3'd1,
    MOD_8PSK   = 3'd2,
    MOD_PI4QPSK = 3'd3,
    MOD_DQPSK  = 3'd4
  } mod_e;

  localparam int BIN_OFFSET_W = 10;
  localparam int HALFBANDS_W  = 2;

  typedef struct packed {
    logic                        enable;
    mod_e                        mod;
    logic [SUBBAND_FIELD_W-1:0]  subband;
    logic signed [BIN_OFFSET_W-1:0] bin_offset;
    logic [FINE_FREQ_W-1:0]      fine_freq;
    logic [PROFILE_W-1:0]        profile;
    logic [HALFBANDS_W-1:0]      halfbands;
    logic [RATE_STEP_W-1:0]      rate_step;
  } chan_entry_t;

  localparam int CHAN_ENTRY_W = $bits(chan_entry_t);

  // ===========================================================================
  // Job tags and descriptors
  // ===========================================================================

  // Tag of one PFB frame
  typedef struct packed {
    logic [PFB_FRAME_W-1:0] pfb_frame;
    logic                   overload;
    logic                   run_start;
  } fold_tag_t;

  // Tag of one forward job
  typedef struct packed {
    logic [SUBBAND_W-1:0]      subband;
    logic [FRAME_NUMBER_W-1:0] frame;
    logic                      overload;
  } fwd_tag_t;

  // Channel job descriptor
  typedef struct packed {
    logic [CHANNEL_W-1:0]           channel;
    logic [FRAME_NUMBER_W-1:0]      frame;
    logic [SPEC_BUF_W-1:0]          spectrum;
    logic signed [BIN_OFFSET_W-1:0] bin_offset;
    logic [PROFILE_W-1:0]           profile;
    logic [FINE_FREQ_W-1:0]         fine_freq;
    logic [HALFBANDS_W-1:0]         halfbands;
    logic [RATE_STEP_W-1:0]         rate_step;
    mod_e                           mod;
    logic                           restart;
    logic                           overload;
    logic                           last_of_spectrum;
  } job_desc_t;

  localparam int JOB_DESC_W = $bits(job_desc_t);

  // ===========================================================================
  // Output record
  // ===========================================================================

  typedef struct packed {
    logic                       timing_lock;
    logic                       carrier_lock;
    logic                       restart;
    logic                       skip;
    logic                       stuff;
    logic                       overload;
    logic [1:0]                 reserved;
  } record_flags_t;

  localparam int SEQUENCE_W = 12;

  typedef struct packed {
    logic                        reserved;
    logic [CHANNEL_FIELD_W-1:0]  channel;
    logic [SEQUENCE_W-1:0]       sequence_number;
    record_flags_t               flags;
    logic signed [SOFT_W-1:0]    soft_q;
    logic signed [SOFT_W-1:0]    soft_i;
  } record_t;

  localparam int RECORD_W          = $bits(record_t);
  localparam int RECORD_FIFO_DEPTH = 4096;

  // ===========================================================================
  // Events
  // ===========================================================================

  typedef enum logic [3:0] {
    EVENT_LOCK_CHANGE    = 4'd1,
    EVENT_COMMIT_APPLIED = 4'd2,
    EVENT_COMMIT_REJECTED = 4'd3,
    EVENT_INPUT_OVERFLOW = 4'd4,
    EVENT_ADC_OVERLOAD   = 4'd5,
    EVENT_RECORD_DROP    = 4'd6,
    EVENT_SUBBAND_OVERRUN = 4'd7
  } event_type_e;

  typedef struct packed {
    event_type_e  kind;
    logic [27:0]  info;
  } event_t;

  localparam int EVENT_QUEUE_DEPTH = 64;

  // ===========================================================================
  // Contexts
  // ===========================================================================

  localparam int CTX_BEAT_W      = 64;
  localparam int COND_CTX_BEATS  = 26;
  localparam int SYM_CTX_BEATS   = 8;
  localparam int STATUS_W        = 64;
  localparam int CTX_BEAT_INDEX_W = 5;

  // ===========================================================================
  // RAM wrapper
  // ===========================================================================

  localparam int RAM_FLOP_MAX_BITS = 4096;
  localparam int RAM_READ_LATENCY  = 3;

  // Distribution registers the requests into copies of at most
  // RAM_GROUP_MACROS macros each and adds a group stage to the read
  localparam int RAM_GROUP_MACROS        = 8;
  localparam int RAM_DISTRIBUTION_STAGES = 2;

  function automatic int ram_read_latency(input bit distributed);
    return RAM_READ_LATENCY + (distributed ? RAM_DISTRIBUTION_STAGES : 0);
  endfunction

  // ===========================================================================
  // Global configuration from the register file
  // ===========================================================================

  typedef struct packed {
    logic [15:0] threshold;
    logic [15:0] window;
    logic [15:0] limit;
  } overload_cfg_t;

  // Loop gains and thresholds of the symbol engine
  typedef struct packed {
    logic [15:0] agc_reference;
    logic [7:0]  agc_shift;
    logic [7:0]  timing_kp_shift;
    logic [7:0]  timing_ki_shift;
    logic [7:0]  pll_kp_shift;
    logic [7:0]  pll_ki_shift;
    logic [7:0]  fll_shift;
    logic [15:0] timing_lock_threshold;
    logic [15:0] carrier_lock_threshold;
  } loop_cfg_t;

  // ===========================================================================
  // Register file and indirect access
  // ===========================================================================

  localparam logic [31:0] REG_ID_VALUE = 32'h4744_0100;

  localparam int REG_W            = 32;
  localparam int CHAN_INDEX_W     = CHANNEL_W + $clog2(CHAN_WORD_STRIDE);
  localparam int STATUS_INDEX_W   = CHANNEL_W + $clog2(STATUS_WORDS);
  localparam int PROFILE_INDEX_W  = PROFILE_W + $clog2(PROFILE_BINS);
  localparam int PFB_COEF_INDEX_W = $clog2(PFB_TAPS);
  localparam int EVENT_INDEX_W    = 1;

endpackage
