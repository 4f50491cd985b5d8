// =============================================================================
// gdc_tx_modulator.sv : symbol mapping, pulse shaper, gain and NCO
// =============================================================================

module gdc_tx_modulator
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input  logic                                clk,
  input  logic                                rst_n,

  gdc_tx_fetch_if.sink                        fetch,
  gdc_stream_if.source                        out,
  gdc_tx_retire_if.source                     retire,
  gdc_access_if.completer                     pulse,
  gdc_event_if.source                         event_out,

  output logic                                underrun_valid,
  output logic [$clog2(TX_JOB_SAMPLES+1)-1:0] underrun_symbols
);

  localparam int    UNDERRUN_SYMBOLS_W = $clog2(TX_JOB_SAMPLES + 1);

  // Slot s holds symbol index 16 qb + s - 7, which covers every symbol that
  // a job with rate_step up to 0.5 reaches
  localparam int    SYMBOL_SLOTS       = 64;
  localparam int    SLOT_BIAS          = 7;
  localparam int    SLOTS_CLOCK        = 4;
  localparam int    WALK_CLOCKS        = SYMBOL_SLOTS / SLOTS_CLOCK;
  localparam int    WALK_W             = $clog2(WALK_CLOCKS);
  localparam int    CODE_W             = 4;
  localparam int    WHOLE_W            = TX_SYMBOL_INDEX_W;
  localparam int    FRAC_W             = TX_TIMING_FRAC_W;
  localparam int    LATENCY            = ram_read_latency(1'b0);
  localparam int    WAIT_W             = $clog2(LATENCY + 1);
  localparam int    ADVANCE_W          = TX_QUEUE_BLOCK_W + 1;
  localparam int    ENTRY_W            = $clog2(TX_FETCH_BLOCKS);
  localparam int    JOB_SAMPLES_W      = $clog2(TX_JOB_SAMPLES);
  localparam string CONTEXT_MACRO      = (CHANNELS > 256) ? "2048x39" : "256x32";

  // ===========================================================================
  // Channel context
  // ===========================================================================

  typedef struct packed {
    logic [TX_COUNT_W-1:0]     underruns;
    logic [FRAME_NUMBER_W-1:0] start_frame;
    logic [2:0]                octant;
    logic [NCO_PHASE_W-1:0]    theta;
    logic [TX_TIMING_W-1:0]    timing;
    logic                      running;
  } context_t;

  localparam int CONTEXT_W = $bits(context_t);

  typedef enum logic [3:0] {
    FRONT_IDLE,
    FRONT_LOAD,
    FRONT_SETUP_1,
    FRONT_SETUP_2,
    FRONT_SETUP_3,
    FRONT_SETUP_4,
    FRONT_WALK,
    FRONT_FINAL,
    FRONT_WRITE,
    FRONT_HANDOVER
  } front_state_e;

  function automatic logic differential(mod_e mod);
    return (mod == MOD_PI4QPSK) || (mod == MOD_DQPSK);
  endfunction

  function automatic logic [2:0] initial_octant(mod_e mod);
    return (mod == MOD_DQPSK) ? 3'd1 : 3'd0;
  endfunction

  // Gray-coded octant of the absolute modes, 8PSK for any other code
  function automatic logic [2:0] absolute_octant(mod_e mod, logic [TX_SYMBOL_W-1:0] value);
    logic [2:0] octant;
    case (mod)
      MOD_BPSK: octant = {value[0], 2'b00};
      MOD_QPSK: begin
        case (value[1:0])
          2'd0:    octant = 3'd1;
          2'd1:    octant = 3'd3;
          2'd2:    octant = 3'd7;
          default: octant = 3'd5;
        endcase
      end
      default: octant = {value[2], value[2] ^ value[1], value[2] ^ value[1] ^ value[0]};
    endcase
    return octant;
  endfunction

  function automatic logic [2:0] octant_step(mod_e mod, logic [1:0] value);
    logic [2:0] step;
    if (mod == MOD_PI4QPSK) begin
      case (value)
        2'd0:    step = 3'd1;
        2'd1:    step = 3'd3;
        2'd2:    step = 3'd7;
        default: step = 3'd5;
      endcase
    end else begin
      case (value)
        2'd0:    step = 3'd0;
        2'd1:    step = 3'd2;
        2'd2:    step = 3'd6;
        default: step = 3'd4;
      endcase
    end
    return step;
  endfunction

  // ===========================================================================
  // Job intake
  // ===========================================================================

  front_state_e                 state;
  logic [WAIT_W-1:0]            wait_count;
  tx_job_desc_t                 job;
  logic [TX_SEQUENCE_W-1:0]     base;
  tx_block_t                    blocks [TX_FETCH_BLOCKS];
  logic [TX_FETCH_BLOCKS-1:0]   present;
  logic                         accept;

  assign fetch.ready = (state == FRONT_IDLE);
  assign accept      = fetch.valid && fetch.ready;

  always_ff @(posedge clk) begin
    if (accept) begin
      job     <= fetch.desc;
      base    <= fetch.base_sequence;
      blocks  <= fetch.blocks;
      present <= fetch.present;
    end
  end

  // Context RAM
  logic                  context_write;
  logic [CONTEXT_W-1:0]  context_read_data;
  context_t              context_new;

  gdc_ram_sp #(
    .DEPTH (CHANNELS),
    .WIDTH (CONTEXT_W),
    .MACRO (CONTEXT_MACRO)
  ) u_context (
    .clk        (clk),
    .enable     ((accept && !fetch.desc.restart) || context_write),
    .write      (context_write),
    .address    (context_write ? job.channel : fetch.desc.channel),
    .write_data (context_new),
    .read_data  (context_read_data)
  );

  // ===========================================================================
  // Burst start and job times
  // ===========================================================================

  context_t                     loaded;
  logic                         run;
  logic                         burst_start;
  logic [TX_TIMING_W-1:0]       start_timing;
  logic [2:0]                   start_octant;
  logic [FRAME_NUMBER_W-1:0]    start_frame;
  logic [TX_TIMING_W-1:0]       base_timing;
  logic [TX_TIMING_W-1:0]       job_rate;
  logic [NCO_PHASE_W-1:0]       increment;
  logic [TX_TIMING_W-1:0]       relative_start;
  logic [TX_TIMING_W-1:0]       relative_end;
  logic [TX_TIMING_W-1:0]       end_timing;
  logic [NCO_PHASE_W-1:0]       start_theta;
  logic [NCO_PHASE_W-1:0]       theta_next;
  logic signed [WHOLE_W-1:0]    first_due;
  logic signed [WHOLE_W-1:0]    last_due;
  logic signed [WHOLE_W-1:0]    end_whole;
  logic signed [WHOLE_W-1:0]    chain_slot;
  logic signed [WHOLE_W-1:0]    final_slot;
  logic                         burst_end;
  logic [ADVANCE_W-1:0]         advance;
  logic [2:0]                   chain_sum;
  logic [2:0]                   final_sum;
  logic [UNDERRUN_SYMBOLS_W-1:0] underruns;
  logic [2:0]                    octant_offset;
  logic signed [WHOLE_W-1:0]     advance_symbol;

  assign base_timing = {WHOLE_W'({base, 4'b0000}), FRAC_W'(0)};
  assign job_rate    = TX_TIMING_W'(job.rate_step);
  assign increment   = NCO_PHASE_W'($signed(job.fine_freq)) << FINE_FREQ_SHIFT;

  // End of burst within the fetched blocks
  logic                         has_end;
  logic [ENTRY_W-1:0]           end_entry;
  logic signed [WHOLE_W-1:0]    end_symbol;

  always_comb begin
    has_end   = 1'b0;
    end_entry = '0;
    for (int entry = TX_FETCH_BLOCKS - 1; entry >= 0; entry--) begin
      if (present[entry] && blocks[entry].end_of_burst) begin
        has_end   = 1'b1;
        end_entry = ENTRY_W'(entry);
      end
    end
  end

  assign end_symbol = WHOLE_W'({end_entry, 4'b1111});

  function automatic logic signed [WHOLE_W-1:0] ceiling(logic [TX_TIMING_W-1:0] timing);
    return $signed(timing[TX_TIMING_W-1:FRAC_W]) + WHOLE_W'(timing[FRAC_W-1:0] != '0);
  endfunction

  // A restart job starts from the reset state without the RAM read
  always_comb begin
    loaded = context_t'(context_read_data);
    if (job.restart) begin
      loaded        = '0;
      loaded.octant = initial_octant(job.mod);
    end
  end

  always_ff @(posedge clk) begin
    case (state)
      FRONT_LOAD: begin
        if (wait_count == '0) begin
          burst_start  <= !loaded.running && present[0];
          run          <= loaded.running || present[0];
          start_timing <= loaded.timing;
          start_octant <= loaded.octant;
          start_frame  <= loaded.start_frame;
          if (!loaded.running && present[0]) begin
            start_timing <= base_timing - TX_TIMING_W'(4 << FRAC_W);
            start_octant <= initial_octant(job.mod);
            start_frame  <= job.frame;
          end
          start_theta  <= loaded.theta;
          theta_next   <= loaded.theta + (increment << JOB_SAMPLES_W);
          context_new  <= loaded;
        end
      end
      FRONT_SETUP_2: begin
        first_due <= ceiling(relative_start);
      end
      FRONT_SETUP_3: begin
        last_due  <= ceiling(relative_end) - 1'b1;
        end_whole <= $signed(relative_end[TX_TIMING_W-1:FRAC_W]);
      end
      FRONT_SETUP_4: begin
        chain_slot <= first_due + WHOLE_W'(SLOT_BIAS - 1);
        final_slot <= last_due + WHOLE_W'(SLOT_BIAS);
      end
      FRONT_FINAL: begin
        logic [TX_COUNT_W:0] count;
        logic                ended;
        ended = run && has_end && (end_whole >= end_symbol + WHOLE_W'(4));
        count = (TX_COUNT_W + 1)'(context_new.underruns) + (TX_COUNT_W + 1)'(underruns);
        burst_end         <= ended;
        octant_offset     <= differential(job.mod) ? start_octant - chain_sum : 3'd0;
        context_new.theta <= theta_next;
        if (run) begin
          context_new.running     <= !ended;
          context_new.timing      <= end_timing;
          context_new.start_frame <= start_frame;
          context_new.octant      <= differential(job.mod) ? start_octant - chain_sum + final_sum
                                                           : start_octant;
          context_new.underruns   <= count[TX_COUNT_W] ? {TX_COUNT_W{1'b1}} : count[TX_COUNT_W-1:0];
        end
        if (ended) begin
          advance <= ADVANCE_W'(end_entry) + 1'b1;
        end else if (run) begin
          advance <= ADVANCE_W'(advance_symbol >>> 4);
        end else begin
          advance <= '0;
        end
      end
      default: begin
      end
    endcase
  end

  // Job end times load on every clock, since their inputs hold from the load
  // state to the final state. The state decode as their enable made the
  // latest path of the front end.
  always_ff @(posedge clk) begin
    relative_start <= start_timing - base_timing;
    end_timing     <= start_timing + (job_rate << JOB_SAMPLES_W);
    relative_end   <= relative_start + (job_rate << JOB_SAMPLES_W);
  end

  // ===========================================================================
  // Symbol walk
  // ===========================================================================

  // Four slots per clock. For the differential modes a slot keeps the sum of
  // the octant steps up to it, and the chain octant is added once the sums
  // at the chain and final slots are known.
  logic [WALK_W-1:0]             walk;
  logic [2:0]                    prefix;
  logic [CODE_W-1:0]             codes [SYMBOL_SLOTS];

  always_ff @(posedge clk) begin
    if (state == FRONT_SETUP_4) begin
      walk      <= '0;
      prefix    <= '0;
      chain_sum <= '0;
      final_sum <= '0;
      underruns <= '0;
    end else if (state == FRONT_WALK) begin
      logic [2:0]                    sum;
      logic [UNDERRUN_SYMBOLS_W-1:0] count;
      sum   = prefix;
      count = underruns;
      for (int lane = 0; lane < SLOTS_CLOCK; lane++) begin
        logic [$clog2(SYMBOL_SLOTS)-1:0] slot;
        logic signed [WHOLE_W-1:0]       symbol;
        logic [5:0]                      offset;
        logic [TX_SYMBOL_W-1:0]          value;
        logic                            in_window;
        logic                            here;
        logic                            beyond;
        logic                            live;
        logic                            due;
        slot      = {walk, 2'(lane)};
        symbol    = WHOLE_W'(slot) - WHOLE_W'(SLOT_BIAS);
        offset    = 6'(symbol);
        value     = blocks[offset[5:4]].symbols[offset[3:0]*TX_SYMBOL_W +: TX_SYMBOL_W];
        in_window = (symbol >= 0);
        here      = in_window && present[offset[5:4]];
        beyond    = has_end && (symbol > end_symbol);
        live      = run && here && !beyond;
        due       = (symbol >= first_due) && (symbol <= last_due);
        if (differential(job.mod)) begin
          sum = sum + (live ? octant_step(job.mod, value[1:0]) : 3'd0);
          codes[slot] <= {live, sum};
        end else begin
          codes[slot] <= {live, absolute_octant(job.mod, value)};
        end
        if (run && due && in_window && !here && !beyond) begin
          count = count + 1'b1;
        end
        if (WHOLE_W'(slot) == chain_slot) begin
          chain_sum <= sum;
        end
        if (WHOLE_W'(slot) == final_slot) begin
          final_sum <= sum;
        end
      end
      prefix    <= sum;
      underruns <= count;
      walk      <= walk + 1'b1;
    end
  end

  // ===========================================================================
  // Context write
  // ===========================================================================

  assign advance_symbol = end_whole - WHOLE_W'(3);
  assign context_write  = (state == FRONT_WRITE);

  // ===========================================================================
  // Front sequence
  // ===========================================================================

  logic shaper_ready;
  logic shaper_start;

  assign shaper_start = (state == FRONT_HANDOVER) && shaper_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state      <= FRONT_IDLE;
      wait_count <= '0;
    end else begin
      case (state)
        FRONT_IDLE: begin
          if (accept) begin
            state      <= FRONT_LOAD;
            wait_count <= WAIT_W'(LATENCY - 1);
          end
        end
        FRONT_LOAD: begin
          wait_count <= wait_count - 1'b1;
          if (wait_count == '0) begin
            state <= FRONT_SETUP_1;
          end
        end
        FRONT_SETUP_1: state <= FRONT_SETUP_2;
        FRONT_SETUP_2: state <= FRONT_SETUP_3;
        FRONT_SETUP_3: state <= FRONT_SETUP_4;
        FRONT_SETUP_4: state <= FRONT_WALK;
        FRONT_WALK: begin
          if (walk == WALK_W'(WALK_CLOCKS - 1)) begin
            state <= FRONT_FINAL;
          end
        end
        FRONT_FINAL: state <= FRONT_WRITE;
        FRONT_WRITE: state <= FRONT_HANDOVER;
        FRONT_HANDOVER: begin
          if (shaper_ready) begin
            state <= FRONT_IDLE;
          end
        end
        default: state <= FRONT_IDLE;
      endcase
    end
  end

  // ===========================================================================
  // Retire report, underruns and events
  // ===========================================================================

  localparam int EVENTS = 3;

  logic [EVENTS-1:0] event_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire.valid    <= 1'b0;
      underrun_valid  <= 1'b0;
      event_pending   <= '0;
      event_out.valid <= 1'b0;
    end else begin
      retire.valid    <= context_write;
      underrun_valid  <= context_write && (underruns != '0);
      event_out.valid <= 1'b0;
      if (context_write) begin
        event_pending <= {burst_end, underruns != '0, burst_start};
      end else if (event_pending != '0) begin
        event_out.valid <= 1'b1;
        event_pending   <= event_pending & (event_pending - 1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (context_write) begin
      retire.channel        <= job.channel;
      retire.advance        <= advance;
      retire.running        <= context_new.running;
      retire.underrun_count <= context_new.underruns;
      retire.start_frame    <= context_new.start_frame;
      underrun_symbols      <= underruns;
    end
  end

  always_ff @(posedge clk) begin
    logic [27:0] info;
    info = '0;
    info[CHANNEL_FIELD_W-1:0] = CHANNEL_FIELD_W'(job.channel);
    if (event_pending[0]) begin
      info[16 +: FRAME_NUMBER_W] = job.frame;
      event_out.entry <= '{kind: event_type_e'(TX_EVENT_BURST_START), info: info};
    end else if (event_pending[1]) begin
      event_out.entry <= '{kind: event_type_e'(TX_EVENT_UNDERRUN), info: info};
    end else begin
      info[16 +: FRAME_NUMBER_W] = job.frame;
      event_out.entry <= '{kind: event_type_e'(TX_EVENT_BURST_END), info: info};
    end
  end

  // ===========================================================================
  // Pulse table and shaper
  // ===========================================================================

  logic                               pulse_read;
  logic [$clog2(TX_PULSE_PHASES)-1:0] pulse_phase;
  logic signed [TX_PULSE_W-1:0]       pulse_low  [TX_PULSE_SPAN];
  logic signed [TX_PULSE_W-1:0]       pulse_high [TX_PULSE_SPAN];
  tx_chan_tag_t                       tag;

  // The sub-band is not needed past the scheduler
  logic [SUBBAND_W-1:0] unused_subband;

  assign unused_subband = job.subband;

  assign tag = '{spectrum:   job.spectrum,
                 bin_offset: job.bin_offset,
                 profile:    job.profile,
                 frame:      job.frame,
                 channel:    job.channel};

  gdc_tx_mod_pulse u_pulse (
    .clk    (clk),
    .rst_n  (rst_n),
    .access (pulse),
    .read   (pulse_read),
    .phase  (pulse_phase),
    .low    (pulse_low),
    .high   (pulse_high)
  );

  gdc_tx_mod_shaper #(
    .SYMBOL_SLOTS (SYMBOL_SLOTS),
    .SLOT_BIAS    (SLOT_BIAS),
    .CODE_W       (CODE_W)
  ) u_shaper (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (shaper_start),
    .start_ready   (shaper_ready),
    .start_timing  (relative_start),
    .rate_step     (job.rate_step),
    .theta         (start_theta),
    .increment     (increment),
    .gain          (job.gain),
    .octant_offset (octant_offset),
    .codes         (codes),
    .tag           (tag),
    .pulse_read    (pulse_read),
    .pulse_phase   (pulse_phase),
    .pulse_low     (pulse_low),
    .pulse_high    (pulse_high),
    .out           (out)
  );

endmodule
