// =============================================================================
// gdc_tx_pkg.sv : widths, layouts and parameters of the transmitter
// =============================================================================

package gdc_tx_pkg;

  import gdc_pkg::SUBBANDS;
  import gdc_pkg::CHANNELS;
  import gdc_pkg::SUBBAND_W;
  import gdc_pkg::CHANNEL_W;
  import gdc_pkg::SUBBAND_FIELD_W;
  import gdc_pkg::CHANNEL_FIELD_W;
  import gdc_pkg::FRAME_NUMBER_W;
  import gdc_pkg::PROFILE_W;
  import gdc_pkg::BIN_OFFSET_W;
  import gdc_pkg::FINE_FREQ_W;
  import gdc_pkg::RATE_STEP_W;
  import gdc_pkg::mod_e;

  // ===========================================================================
  // Time structure
  // ===========================================================================

  // Bank output: one PFB frame of 128 samples, 256 sub-band inputs
  localparam int TX_BANK_BRANCHES   = 256;
  localparam int TX_BANK_OUTPUTS    = 128;
  localparam int TX_BANK_TAPS       = 3072;
  localparam int TX_BANK_PRODUCTS   = TX_BANK_TAPS / TX_BANK_OUTPUTS;
  localparam int TX_BANK_LANES      = 4;
  localparam int TX_BANK_HISTORY    = TX_BANK_PRODUCTS;

  // The formal build has slots of 2 PFB frames, so that a proof depth holds
  // several frames
`ifdef GDC_FORMAL
  localparam int TX_FRAME_PFB_FRAMES = 2 * SUBBANDS;
`else
  localparam int TX_FRAME_PFB_FRAMES = 512;
`endif
  localparam int TX_SLOT_PFB_FRAMES  = TX_FRAME_PFB_FRAMES / SUBBANDS;
  localparam int TX_SLOTS            = SUBBANDS;
  localparam int TX_PFB_FRAME_W      = $clog2(TX_FRAME_PFB_FRAMES);

  // Issue lead in slots. Jobs of a sub-band's block issue this many slots
  // ahead of the bank's first read of the block, 32 PFB frames in the full and
  // reduced builds.
`ifdef GDC_FORMAL
  localparam int TX_LEAD = 2;
`else
  localparam int TX_LEAD_PFB_FRAMES = 32;
  localparam int TX_LEAD            = TX_LEAD_PFB_FRAMES / TX_SLOT_PFB_FRAMES;
`endif

  // Bank pace for the load check: a PFB frame at the consumer's fastest
  // sustained rate (128 samples at 7.485 clocks), and how far earlier ticks
  // can crowd together through the FIFO and the consumer's bursts
  localparam int TX_CONSUMER_PFB_CLOCKS = 958;
  localparam int TX_BANK_AHEAD_CLOCKS   = 2935;

  // Slots waiting for their walk and inverse jobs waiting for the engine,
  // enough for the backlog that the lead allows
  localparam int TX_SLOT_QUEUE_DEPTH    = 32;
  localparam int TX_INVERSE_QUEUE_DEPTH = 32;

  // Formal build time base: the bank makes a PFB frame in this many clocks
  // at the most, in place of the 768 of its MAC schedule. 64 clocks let a
  // block of 8 channels meet the deadline at a walk step of 11 clocks.
`ifdef GDC_FORMAL
  localparam bit TX_TIME_SCALED        = 1'b1;
  localparam int TX_PFB_FRAME_CLOCKS   = 64;
  localparam int TX_CHANNEL_JOB_CLOCKS = 2;
  localparam int TX_INVERSE_JOB_CLOCKS = 12;
`else
  localparam bit TX_TIME_SCALED        = 1'b0;
  localparam int TX_PFB_FRAME_CLOCKS   = 768;
  localparam int TX_CHANNEL_JOB_CLOCKS = 128;
  localparam int TX_INVERSE_JOB_CLOCKS = 1024;
`endif

  // ===========================================================================
  // Symbols, records and requests
  // ===========================================================================

  localparam int TX_SYMBOL_W        = 3;
  localparam int TX_BLOCK_SYMBOLS   = 16;
  localparam int TX_BLOCK_BITS      = TX_BLOCK_SYMBOLS * TX_SYMBOL_W;
  localparam int TX_QUEUE_BLOCKS    = 8;
  localparam int TX_QUEUE_BLOCK_W   = $clog2(TX_QUEUE_BLOCKS);
  localparam int TX_FETCH_BLOCKS    = 4;
  localparam int TX_SEQUENCE_W      = 16;
  localparam int TX_GENERATION_W    = 4;
  localparam int TX_SYMBOL_INDEX_W  = TX_SEQUENCE_W + $clog2(TX_BLOCK_SYMBOLS);

  // Queue word: 16 symbols and the end-of-burst flag
  typedef struct packed {
    logic                     end_of_burst;
    logic [TX_BLOCK_BITS-1:0] symbols;
  } tx_block_t;

  localparam int TX_BLOCK_W = $bits(tx_block_t);

  // 128-bit symbol record on s_axis
  typedef struct packed {
    logic [20:0]                reserved_127;
    logic [CHANNEL_FIELD_W-1:0] channel;
    logic [11:0]                reserved_95;
    logic [TX_GENERATION_W-1:0] generation;
    logic [TX_SEQUENCE_W-1:0]   sequence_number;
    logic [14:0]                reserved_63;
    logic                       end_of_burst;
    logic [TX_BLOCK_BITS-1:0]   symbols;
  } tx_record_t;

  localparam int TX_RECORD_W = $bits(tx_record_t);

  // 32-bit block request on m_req
  typedef struct packed {
    logic [TX_SEQUENCE_W-1:0]   sequence_number;
    logic [TX_GENERATION_W-1:0] generation;
    logic                       reserved_11;
    logic [CHANNEL_FIELD_W-1:0] channel;
  } tx_request_t;

  localparam int TX_REQUEST_W          = $bits(tx_request_t);
  localparam int TX_REQUEST_FIFO_DEPTH = 512;

  // Reasons of a dropped record
  typedef enum logic [1:0] {
    TX_DROP_DISABLED   = 2'd0,
    TX_DROP_GENERATION = 2'd1,
    TX_DROP_WINDOW     = 2'd2,
    TX_DROP_DUPLICATE  = 2'd3
  } tx_drop_reason_e;

  // ===========================================================================
  // Datapath word lengths (from the word-length study)
  // ===========================================================================

  // Constellation points and pulse table
  localparam int TX_POINT_W        = 13;
  localparam int TX_PULSE_W        = 16;
  localparam int TX_PULSE_PHASES   = 64;
  localparam int TX_PULSE_SPAN     = 8;
  localparam int TX_PULSE_TAPS     = TX_PULSE_PHASES * TX_PULSE_SPAN;
  localparam int TX_PULSE_FRAC_W   = 12;

  // Symbol timing: symbol index and 19 fraction bits, as rate_step
  localparam int TX_TIMING_FRAC_W  = gdc_pkg::RATE_STEP_FRAC;
  localparam int TX_TIMING_W       = TX_SYMBOL_INDEX_W + TX_TIMING_FRAC_W;

  // Shaper, gain and mix
  localparam int TX_SHAPE_SHIFT    = 11;
  localparam int TX_MOD_W          = 18;
  localparam int TX_GAIN_W         = 16;
  localparam int TX_GAIN_SHIFT     = 14;
  localparam int TX_MIX_SHIFT      = gdc_pkg::SINCOS_W - 1;

  // Clocks from phase to sine and cosine in the modulator, one more than the
  // receiver's SINCOS_LATENCY for the split slope products
  localparam int TX_SINCOS_LATENCY = gdc_pkg::SINCOS_LATENCY + 1;

  // Modulator job: samples at positions 32 to 95 of a 128-point block
  localparam int TX_JOB_SAMPLES    = 64;
  localparam int TX_JOB_FIRST      = 32;
  localparam int TX_JOB_POINTS     = 128;
  localparam int TX_MOD_LANES      = 4;

  // Ties to even in all three transforms. Rounding half up leaves a fixed
  // offset that shows as a spur at the sub-band centres.
  localparam bit TX_FFT_EVEN       = 1'b1;

  // 128-point forward transform
  localparam int TX_FFT128_W       = 24;
  localparam logic [6:0] TX_FFT128_SHIFTS = 7'b000_0000;
  localparam int TX_CHAN_BIN_W     = 24;
  localparam int TX_CHAN_BIN_SHIFT = 0;

  // Placement and accumulation pool
  localparam int TX_PROFILE_COEF_W = 16;
  localparam int TX_PLACE_SHIFT    = 12;
  localparam int TX_POOL_W         = 26;
  localparam int TX_POOL           = 4;
  localparam int TX_POOL_BUF_W     = $clog2(TX_POOL);
  localparam int TX_SPEC_BINS      = 1024;
  localparam int TX_BIN_W          = $clog2(TX_SPEC_BINS);

  // 1,024-point inverse transform
  localparam int TX_FFT1024_W      = 28;
  localparam logic [9:0] TX_FFT1024_SHIFTS = 10'b00_0111_1111;
  localparam int TX_SUB_W          = 19;
  localparam int TX_SUB_SHIFT      = 3;
  localparam int TX_SUB_HALF       = 512;

  // 256-point inverse transform and synthesis history. Only the last three
  // stages halve, so the history LSB is 8 times the sub-band LSB. A sub-band
  // at a multiple of 64 takes the same rounding error in every branch, and a
  // coarser history puts that error close in to the channel.
  localparam int TX_FFT256_W       = 24;
  localparam logic [7:0] TX_FFT256_SHIFTS = 8'b1110_0000;
  localparam int TX_HIST_W         = 20;
  localparam int TX_HIST_SHIFT     = 0;

  // Prototype and bank output
  localparam int TX_PFB_COEF_W     = 14;
  localparam int TX_BANK_ACC_W     = TX_HIST_W + TX_PFB_COEF_W + $clog2(TX_BANK_PRODUCTS) + 1;
  localparam int TX_BANK_SHIFT     = 10;
  localparam int TX_BANK_W         = 27;
  localparam int TX_SCALE_W        = 16;
  localparam int TX_SCALE_SHIFT    = 15;
  localparam int TX_SCALE_UNITY_W  = 12;
  localparam int TX_OUT_W          = 16;
  localparam int TX_OUT_FIFO_DEPTH = 512;

  // ===========================================================================
  // Channel entry (shadow table, plans, descriptors)
  // ===========================================================================

  typedef struct packed {
    logic                           enable;
    mod_e                           mod;
    logic [SUBBAND_FIELD_W-1:0]     subband;
    logic signed [BIN_OFFSET_W-1:0] bin_offset;
    logic [PROFILE_W-1:0]           profile;
    logic [FINE_FREQ_W-1:0]         fine_freq;
    logic [TX_GAIN_W-1:0]           gain;
    logic [RATE_STEP_W-1:0]         rate_step;
  } tx_chan_entry_t;

  localparam int TX_CHAN_ENTRY_W = $bits(tx_chan_entry_t);

  // rate_step range accepted by admission, 0.125 to 0.5 symbols per sample
  localparam logic [RATE_STEP_W-1:0] TX_RATE_STEP_MIN = RATE_STEP_W'(1 << (TX_TIMING_FRAC_W - 3));
  localparam logic [RATE_STEP_W-1:0] TX_RATE_STEP_MAX = RATE_STEP_W'(1 << (TX_TIMING_FRAC_W - 1));

  // ===========================================================================
  // Job descriptors
  // ===========================================================================

  // Channel job
  typedef struct packed {
    logic [CHANNEL_W-1:0]           channel;
    logic [FRAME_NUMBER_W-1:0]      frame;
    logic [SUBBAND_W-1:0]           subband;
    logic [TX_POOL_BUF_W-1:0]       spectrum;
    logic signed [BIN_OFFSET_W-1:0] bin_offset;
    logic [PROFILE_W-1:0]           profile;
    logic [FINE_FREQ_W-1:0]         fine_freq;
    logic [TX_GAIN_W-1:0]           gain;
    logic [RATE_STEP_W-1:0]         rate_step;
    mod_e                           mod;
    logic                           restart;
  } tx_job_desc_t;

  localparam int TX_JOB_DESC_W = $bits(tx_job_desc_t);

  // Inverse job of one sub-band block. An empty job has no channel job and
  // sends the kept tail alone.
  typedef struct packed {
    logic [SUBBAND_W-1:0]      subband;
    logic [FRAME_NUMBER_W-1:0] frame;
    logic [TX_POOL_BUF_W-1:0]  spectrum;
    logic                      empty;
  } tx_inverse_desc_t;

  localparam int TX_INVERSE_DESC_W = $bits(tx_inverse_desc_t);

  // Tag carried by the 1,024-point inverse transform
  typedef struct packed {
    logic [SUBBAND_W-1:0]      subband;
    logic [FRAME_NUMBER_W-1:0] frame;
    logic                      empty;
  } tx_block_tag_t;

  localparam int TX_BLOCK_TAG_W = $bits(tx_block_tag_t);

  // Tag carried by the 128-point forward transform with each job block
  typedef struct packed {
    logic [TX_POOL_BUF_W-1:0]       spectrum;
    logic signed [BIN_OFFSET_W-1:0] bin_offset;
    logic [PROFILE_W-1:0]           profile;
    logic [FRAME_NUMBER_W-1:0]      frame;
    logic [CHANNEL_W-1:0]           channel;
  } tx_chan_tag_t;

  localparam int TX_CHAN_TAG_W = $bits(tx_chan_tag_t);

  // ===========================================================================
  // Channel status
  // ===========================================================================

  localparam int TX_COUNT_W = 16;

  typedef struct packed {
    logic [3:0]                 reserved_63;
    logic [TX_GENERATION_W-1:0] generation;
    logic [FRAME_NUMBER_W-1:0]  start_frame;
    logic [TX_COUNT_W-1:0]      drop_count;
    logic [TX_COUNT_W-1:0]      underrun_count;
    logic [3:0]                 reserved_15;
    logic [3:0]                 level;
    logic [6:0]                 reserved_7;
    logic                       running;
  } tx_status_t;

  localparam int TX_STATUS_W = $bits(tx_status_t);

  // ===========================================================================
  // Events
  // ===========================================================================

  localparam logic [3:0] TX_EVENT_BURST_START      = 4'd1;
  localparam logic [3:0] TX_EVENT_COMMIT_APPLIED   = 4'd2;
  localparam logic [3:0] TX_EVENT_COMMIT_REJECTED  = 4'd3;
  localparam logic [3:0] TX_EVENT_UNDERRUN         = 4'd4;
  localparam logic [3:0] TX_EVENT_BURST_END        = 4'd5;
  localparam logic [3:0] TX_EVENT_RECORD_DROP      = 4'd6;
  localparam logic [3:0] TX_EVENT_SUBBAND_OVERRUN  = 4'd7;
  localparam logic [3:0] TX_EVENT_CLIP             = 4'd8;
  localparam logic [3:0] TX_EVENT_UNDERFLOW        = 4'd9;

  localparam int TX_EVENT_QUEUE_DEPTH = 64;

  // Commit rejection: reasons 1, 2, 4 and 5 as in the receiver
  localparam logic [3:0] TX_REJECT_RATE = 4'd6;

  // ===========================================================================
  // Register file
  // ===========================================================================

  localparam logic [31:0] TX_REG_ID_VALUE   = 32'h4754_0100;
  localparam int          TX_CHAN_WORDS     = 3;
  localparam int          TX_STATUS_WORDS   = 2;
  localparam int          TX_PROFILE_INDEX_W = PROFILE_W + $clog2(gdc_pkg::PROFILE_BINS);
  localparam int          TX_PFB_COEF_INDEX_W = $clog2(TX_BANK_TAPS);
  localparam int          TX_PULSE_INDEX_W  = $clog2(TX_PULSE_TAPS);
  localparam logic [TX_SCALE_W-1:0] TX_SCALE_RESET = TX_SCALE_W'(1 << TX_SCALE_UNITY_W);

endpackage
