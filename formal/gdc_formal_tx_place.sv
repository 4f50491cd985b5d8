// =============================================================================
// gdc_formal_tx_place.sv : spectrum pool proof harness
// =============================================================================

module gdc_formal_tx_place
  import gdc_pkg::*;
  import gdc_tx_pkg::*;
(
  input logic                       clk,
  input logic                       start_free,
  input logic [TX_POOL_BUF_W-1:0]   spectrum_free,
  input logic [BIN_OFFSET_W-1:0]    offset_free,
  input logic                       odd_frame_free,
  input logic                       inverse_free,
  input logic                       inverse_empty_free,
  input logic [TX_POOL_BUF_W-1:0]   inverse_spectrum_free,
  input logic [JOB_LIST_W-1:0]      inverse_jobs_free
);

  localparam int CHAN_BINS = TX_JOB_POINTS;
  localparam int BIN_IDX_W = $clog2(CHAN_BINS);

  // Pool states of a spectrum, as the scheduler sees it
  localparam logic [1:0] POOL_FREE    = 2'd0;
  localparam logic [1:0] POOL_FILLING = 2'd1;
  localparam logic [1:0] POOL_QUEUED  = 2'd2;
  localparam logic [1:0] POOL_READING = 2'd3;

  // ===========================================================================
  // Environment choices, free or scripted
  // ===========================================================================

  logic                     start_choice;
  logic [TX_POOL_BUF_W-1:0] spectrum_choice;
  logic [BIN_OFFSET_W-1:0]  offset_choice;
  logic                     odd_frame_choice;
  logic                     inverse_choice;
  logic                     inverse_empty_choice;
  logic [TX_POOL_BUF_W-1:0] inverse_spectrum_choice;
  logic [JOB_LIST_W-1:0]    inverse_jobs_choice;

  // ===========================================================================
  // Interfaces and unit
  // ===========================================================================

  gdc_stream_if #(.W(TX_CHAN_BIN_W), .INDEX_W(BIN_IDX_W), .TAG_W(TX_CHAN_TAG_W)) bin_link (.clk(clk));
  gdc_stream_if #(.W(TX_POOL_W),     .INDEX_W(TX_BIN_W),     .TAG_W(TX_BLOCK_TAG_W)) spectrum_link (.clk(clk));
  gdc_access_if #(.INDEX_W(TX_PROFILE_INDEX_W), .DATA_W(REG_W))                    profile (.clk(clk));
  gdc_tx_inverse_if                                                                inverse (.clk(clk));

  logic reset_n;

  gdc_tx_place u_place (
    .clk          (clk),
    .rst_n        (reset_n),
    .bins_in      (bin_link),
    .profile      (profile),
    .inverse      (inverse),
    .spectrum_out (spectrum_link)
  );

  assign profile.req   = 1'b0;
  assign profile.write = 1'b0;
  assign profile.index = '0;
  assign profile.wdata = '0;

  // ===========================================================================
  // Reset
  // ===========================================================================

  logic started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  assign reset_n = started;

  // ===========================================================================
  // Pool reference
  // ===========================================================================

  // A job may start only into a free spectrum, which it claims, or into one
  // whose block is still owed jobs. An inverse job names a filling spectrum
  // and the number of jobs of its block, some of which may still be on
  // their way through the modulator.
  logic [1:0]            pool_state [TX_POOL];
  logic [JOB_LIST_W-1:0] pool_started [TX_POOL];
  logic [JOB_LIST_W-1:0] pool_owed [TX_POOL];
  logic [JOB_LIST_W-1:0] pool_total [TX_POOL];
  logic [1:0]            pool_reuse [TX_POOL];

  // ===========================================================================
  // Channel bin stream
  // ===========================================================================

  // A job's 128 bins come on consecutive clocks, as the forward transform
  // sends them
  logic                          job_active;
  logic [BIN_IDX_W-1:0]          job_bin;
  logic [TX_POOL_BUF_W-1:0]      job_spectrum;
  logic [BIN_OFFSET_W-1:0]       job_offset;
  logic                          job_odd_frame;
  logic                          job_start;
  logic                          job_allowed;
  tx_chan_tag_t                  job_tag;

  always_comb begin
    case (pool_state[spectrum_choice])
      POOL_FREE:    job_allowed = 1'b1;
      POOL_FILLING: job_allowed = (pool_started[spectrum_choice] != JOB_LIST_W'(CHANNELS));
      POOL_QUEUED:  job_allowed = (pool_owed[spectrum_choice] != '0);
      default:      job_allowed = 1'b0;
    endcase
  end

  assign job_start = !job_active && start_choice && job_allowed;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      job_active <= 1'b0;
      job_bin    <= '0;
    end else if (job_start) begin
      job_active <= 1'b1;
      job_bin    <= '0;
    end else if (job_active) begin
      job_active <= (job_bin != BIN_IDX_W'(CHAN_BINS - 1));
      job_bin    <= job_bin + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_start) begin
      job_spectrum  <= spectrum_choice;
      job_offset    <= offset_choice;
      job_odd_frame <= odd_frame_choice;
    end
  end

  always_comb begin
    job_tag            = '0;
    job_tag.spectrum   = job_spectrum;
    job_tag.bin_offset = job_offset;
    job_tag.frame      = FRAME_NUMBER_W'(job_odd_frame);
  end

  assign bin_link.valid = job_active;
  assign bin_link.re    = '0;
  assign bin_link.im    = '0;
  assign bin_link.index = BIN_IDX_W'(job_bin);
  assign bin_link.first = (job_bin == '0);
  assign bin_link.last  = (job_bin == BIN_IDX_W'(CHAN_BINS - 1));
  assign bin_link.tag   = job_tag;

  // ===========================================================================
  // Inverse job offers
  // ===========================================================================

  // An offer is held until the unit takes it
  logic             offer_load;
  logic             offer_allowed;
  tx_inverse_desc_t offer_desc;
  logic             inverse_push;

  logic [JOB_LIST_W-1:0] offer_started;

  assign offer_started = pool_started[inverse_spectrum_choice]
                       + JOB_LIST_W'(job_start && (spectrum_choice == inverse_spectrum_choice));
  assign offer_allowed = inverse_empty_choice
                      || ((pool_state[inverse_spectrum_choice] == POOL_FILLING)
                          && (inverse_jobs_choice >= offer_started)
                          && (inverse_jobs_choice != '0)
                          && (inverse_jobs_choice <= JOB_LIST_W'(CHANNELS)));
  assign offer_load    = (!inverse.valid || inverse.ready) && inverse_choice && offer_allowed;
  assign inverse_push  = inverse.valid && inverse.ready;

  always_comb begin
    offer_desc          = '0;
    offer_desc.spectrum = inverse_spectrum_choice;
    offer_desc.empty    = inverse_empty_choice;
  end

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      inverse.valid <= 1'b0;
      inverse.desc  <= '0;
      inverse.jobs  <= '0;
    end else if (offer_load) begin
      inverse.valid <= 1'b1;
      inverse.desc  <= offer_desc;
      inverse.jobs  <= inverse_empty_choice ? '0 : inverse_jobs_choice;
    end else if (inverse_push) begin
      inverse.valid <= 1'b0;
    end
  end

  // ===========================================================================
  // Pool reference updates
  // ===========================================================================

  logic                     bin_written;
  logic [TX_POOL_BUF_W-1:0] written_spectrum;
  logic                     reader_start;
  tx_inverse_desc_t         reader_desc;
  logic                     reader_read;
  logic [TX_POOL_BUF_W-1:0] read_spectrum;
  logic                     released;
  logic [TX_POOL_BUF_W-1:0] released_spectrum;

  assign bin_written       = u_place.write_slot;
  assign written_spectrum  = u_place.pipe_spectrum[u_place.WRITE_AT];
  assign reader_start      = u_place.queue_pop && !u_place.head_desc.empty;
  assign reader_desc       = u_place.head_desc;
  assign reader_read       = u_place.reader_uses;
  assign read_spectrum     = u_place.reader_spectrum;
  assign released          = inverse.release_valid;
  assign released_spectrum = inverse.release_spectrum;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      for (int buffer = 0; buffer < TX_POOL; buffer++) begin
        pool_state[buffer]   <= POOL_FREE;
        pool_started[buffer] <= '0;
        pool_owed[buffer]    <= '0;
        pool_total[buffer]   <= '0;
        pool_reuse[buffer]   <= '0;
      end
    end else begin
      for (int buffer = 0; buffer < TX_POOL; buffer++) begin
        if (job_start && (spectrum_choice == TX_POOL_BUF_W'(buffer))) begin
          case (pool_state[buffer])
            POOL_FREE: begin
              pool_state[buffer]   <= POOL_FILLING;
              pool_started[buffer] <= JOB_LIST_W'(1);
            end
            POOL_FILLING: pool_started[buffer] <= pool_started[buffer] + 1'b1;
            default:      pool_owed[buffer] <= pool_owed[buffer] - 1'b1;
          endcase
        end

        if (offer_load && !inverse_empty_choice && (inverse_spectrum_choice == TX_POOL_BUF_W'(buffer))) begin
          pool_state[buffer] <= POOL_QUEUED;
          pool_total[buffer] <= inverse_jobs_choice;
          pool_owed[buffer]  <= inverse_jobs_choice - pool_started[buffer]
                             - JOB_LIST_W'(job_start && (spectrum_choice == TX_POOL_BUF_W'(buffer)));
        end

        if (reader_start && (reader_desc.spectrum == TX_POOL_BUF_W'(buffer))) begin
          pool_state[buffer] <= POOL_READING;
        end

        if (released && (released_spectrum == TX_POOL_BUF_W'(buffer))) begin
          pool_state[buffer]   <= POOL_FREE;
          pool_started[buffer] <= '0;
          pool_owed[buffer]    <= '0;
          pool_total[buffer]   <= '0;
          if (pool_reuse[buffer] != '1) begin
            pool_reuse[buffer] <= pool_reuse[buffer] + 1'b1;
          end
        end
      end
    end
  end

  // Bins of a spectrum still on their way to their write, from the input
  // register through the pair reorder and the accumulation pipeline. A bin
  // of a swapped pair waits in the reorder until its partner has passed.
  logic [TX_POOL-1:0] in_flight;

  always_comb begin
    in_flight = '0;
    if (u_place.head_valid) begin
      in_flight[u_place.head_spectrum] = 1'b1;
    end
    if (u_place.order_valid[1] && !(u_place.order[1].swap && u_place.order[1].bin[0])) begin
      in_flight[u_place.order[1].spectrum] = 1'b1;
    end
    if (u_place.order_valid[2] && u_place.order[2].swap && !u_place.order[2].bin[0]) begin
      in_flight[u_place.order[2].spectrum] = 1'b1;
    end
    if (u_place.slot_valid) begin
      in_flight[u_place.slot_spectrum] = 1'b1;
    end
    for (int stage = 1; stage <= u_place.PIPE_DEPTH; stage++) begin
      if (u_place.pipe_valid[stage]) begin
        in_flight[u_place.pipe_spectrum[stage]] = 1'b1;
      end
    end
    if (job_active) begin
      in_flight[job_spectrum] = 1'b1;
    end
  end

  // ===========================================================================
  // Strengthening invariants
  // ===========================================================================

  // Each invariant ties the unit's state to the reference and is proved with
  // the properties, so that k-induction closes. A job is counted in the
  // unit's accumulated jobs once its last bin is written, which is bin 126
  // of a swapped job and bin 127 of any other.
  localparam int QUEUE_PTR_W = $clog2(TX_POOL);
  localparam int LAST_W      = 5;

  logic [LAST_W-1:0]     lasts [TX_POOL];
  logic [TX_POOL-1:0]    queued;
  logic [TX_POOL-1:0]    offered;
  logic [TX_POOL-1:0]    reading;
  logic [TX_POOL-1:0]    releasing;
  logic [2:0]            holders [TX_POOL];
  logic [JOB_LIST_W-1:0] begun [TX_POOL];

  function automatic logic is_last(logic swap, logic [BIN_IDX_W-1:0] bin);
    return swap ? (bin == BIN_IDX_W'(CHAN_BINS - 2)) : (bin == BIN_IDX_W'(CHAN_BINS - 1));
  endfunction

  always_comb begin
    for (int buffer = 0; buffer < TX_POOL; buffer++) begin
      lasts[buffer] = '0;
    end
    if (u_place.head_valid && is_last(u_place.head_swap, u_place.in_bin)) begin
      lasts[u_place.head_spectrum] += 1'b1;
    end
    if (u_place.order_valid[1] && !(u_place.order[1].swap && u_place.order[1].bin[0])
        && is_last(u_place.order[1].swap, u_place.order[1].bin)) begin
      lasts[u_place.order[1].spectrum] += 1'b1;
    end
    if (u_place.order_valid[2] && u_place.order[2].swap && !u_place.order[2].bin[0]
        && is_last(u_place.order[2].swap, u_place.order[2].bin)) begin
      lasts[u_place.order[2].spectrum] += 1'b1;
    end
    if (u_place.slot_valid && u_place.slot_last) begin
      lasts[u_place.slot_spectrum] += 1'b1;
    end
    for (int stage = 1; stage <= u_place.PIPE_DEPTH; stage++) begin
      if (u_place.pipe_valid[stage] && u_place.pipe_last[stage]) begin
        lasts[u_place.pipe_spectrum[stage]] += 1'b1;
      end
    end
    if (job_active && !((job_bin == BIN_IDX_W'(CHAN_BINS - 1)) && u_place.job_swap)) begin
      lasts[job_spectrum] += 1'b1;
    end
  end

  always_comb begin
    queued    = '0;
    offered   = '0;
    reading   = '0;
    releasing = '0;
    if (inverse.release_valid) begin
      releasing[inverse.release_spectrum] = 1'b1;
    end
    for (int entry = 0; entry < TX_POOL; entry++) begin
      logic [QUEUE_PTR_W-1:0] place;
      place = u_place.queue_read + QUEUE_PTR_W'(entry);
      if (((QUEUE_PTR_W + 1)'(entry) < u_place.queue_count) && !u_place.queue_desc[place].empty) begin
        queued[u_place.queue_desc[place].spectrum] = 1'b1;
      end
    end
    if (inverse.valid && !inverse.desc.empty) begin
      offered[inverse.desc.spectrum] = 1'b1;
    end
    if (u_place.reader_active && !u_place.reader_empty) begin
      reading[u_place.reader_spectrum] = 1'b1;
    end
    for (int stage = 1; stage <= RAM_READ_LATENCY; stage++) begin
      if (u_place.feed_valid[stage] && !u_place.feed_empty[stage]
          && (u_place.feed_bin[stage] == TX_BIN_W'(TX_SPEC_BINS - 1))) begin
        reading[u_place.feed_spectrum[stage]] = 1'b1;
      end
    end
  end

  always_comb begin
    for (int buffer = 0; buffer < TX_POOL; buffer++) begin
      holders[buffer] = '0;
      for (int entry = 0; entry < TX_POOL; entry++) begin
        logic [QUEUE_PTR_W-1:0] place;
        place = u_place.queue_read + QUEUE_PTR_W'(entry);
        if (((QUEUE_PTR_W + 1)'(entry) < u_place.queue_count) && !u_place.queue_desc[place].empty
            && (u_place.queue_desc[place].spectrum == TX_POOL_BUF_W'(buffer))) begin
          holders[buffer] += 1'b1;
        end
      end
      begun[buffer] = (pool_state[buffer] == POOL_FILLING) ? pool_started[buffer]
                                                           : pool_total[buffer] - pool_owed[buffer];
    end
  end

  for (genvar buffer = 0; buffer < TX_POOL; buffer++) begin : g_invariant
    always_ff @(posedge clk) begin
      if (reset_n && started) begin
        case (pool_state[buffer])
          POOL_FREE: begin
            a_inv_free : assert ((u_place.accumulated[buffer] == '0) && !in_flight[buffer]
                                 && !queued[buffer] && !offered[buffer] && !reading[buffer]
                                 && !releasing[buffer]);
          end
          POOL_FILLING: begin
            a_inv_filling : assert ((pool_started[buffer] != '0)
                                    && (pool_started[buffer] <= JOB_LIST_W'(CHANNELS))
                                    && !queued[buffer] && !offered[buffer] && !reading[buffer]
                                    && !releasing[buffer]
                                    && (JOB_LIST_W'(u_place.accumulated[buffer]) + JOB_LIST_W'(lasts[buffer])
                                        == pool_started[buffer])
                                    && (u_place.accumulated[buffer] <= pool_started[buffer]));
          end
          POOL_QUEUED: begin
            a_inv_queued : assert ((pool_total[buffer] != '0)
                                   && (pool_total[buffer] <= JOB_LIST_W'(CHANNELS))
                                   && (pool_owed[buffer] <= pool_total[buffer]));
            a_inv_queued_once : assert ((queued[buffer] != offered[buffer]) && !reading[buffer]
                                        && !releasing[buffer] && (holders[buffer] <= 3'd1));
            a_inv_queued_jobs : assert ((JOB_LIST_W'(u_place.accumulated[buffer]) + JOB_LIST_W'(lasts[buffer])
                                         == begun[buffer])
                                        && (u_place.accumulated[buffer] <= begun[buffer]));
            if (offered[buffer]) begin
              a_inv_offer_jobs : assert (inverse.jobs == pool_total[buffer]);
            end
          end
          default: begin
            a_inv_reading_total : assert (releasing[buffer]
                                          || (u_place.accumulated[buffer] == pool_total[buffer]));
            a_inv_reading : assert ((reading[buffer] != releasing[buffer]) && !queued[buffer]
                                    && !offered[buffer] && !in_flight[buffer]);
          end
        endcase
      end
    end
  end

  // The input register holds the bin sent a clock before, and a job keeps
  // the spectrum and bank swap that its first bin set
  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_inv_input_valid : assert (u_place.in_valid == (job_active ? (job_bin != '0) : u_place.in_valid));
      if (u_place.in_valid) begin
        a_inv_input : assert ((u_place.in_bin == (job_active ? job_bin - 1'b1 : BIN_IDX_W'(CHAN_BINS - 1)))
                              && (u_place.in_spectrum == job_spectrum)
                              && (u_place.in_offset == job_offset)
                              && (u_place.in_first == (u_place.in_bin == '0))
                              && (u_place.in_last == (u_place.in_bin == BIN_IDX_W'(CHAN_BINS - 1))));
      end
      if (!job_active && u_place.in_valid) begin
        a_inv_input_end : assert (u_place.in_last);
      end
      a_inv_taking : assert (u_place.taking == (u_place.in_valid && !u_place.in_first));
      if (u_place.taking) begin
        a_inv_job : assert ((u_place.job_spectrum == job_spectrum)
                            && (u_place.job_swap == (u_place.in_offset[0]
                                                     != (u_place.phase ^ u_place.in_bin[0]))));
      end
    end
  end

  // Slot S uses bank phase(S), and the pipeline keeps the alternation
  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      if (u_place.slot_valid) begin
        a_inv_slot_bank : assert (u_place.slot_target[0] == u_place.phase);
      end
    end
  end

  for (genvar stage = 1; stage <= RAM_READ_LATENCY + 4; stage++) begin : g_stage
    always_ff @(posedge clk) begin
      if (reset_n && started && u_place.pipe_valid[stage]) begin
        a_inv_stage_bank : assert (u_place.pipe_target[stage][0] == (u_place.phase ^ 1'(stage % 2)));
      end
    end
  end

  // A job's last bin is the last of its bins to be written
  for (genvar buffer = 0; buffer < TX_POOL; buffer++) begin : g_tail
    always_ff @(posedge clk) begin
      if (reset_n && started && in_flight[buffer]) begin
        a_inv_tail : assert (lasts[buffer] != '0);
      end
    end
  end

  // Queue entries carry the job count of their block
  for (genvar entry = 0; entry < TX_POOL; entry++) begin : g_entry
    logic [QUEUE_PTR_W-1:0] place;

    assign place = u_place.queue_read + QUEUE_PTR_W'(entry);

    always_ff @(posedge clk) begin
      if (reset_n && started && ((QUEUE_PTR_W + 1)'(entry) < u_place.queue_count)
          && !u_place.queue_desc[place].empty) begin
        a_inv_entry_jobs : assert (u_place.queue_jobs[place] == pool_total[u_place.queue_desc[place].spectrum]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_inv_queue_count : assert (u_place.queue_count <= (QUEUE_PTR_W + 1)'(TX_POOL));
      a_inv_pointers : assert (u_place.queue_write == u_place.queue_read + QUEUE_PTR_W'(u_place.queue_count));
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      // No bin is added into a spectrum whose inverse job has started to read it
      if (bin_written) begin
        a_pool_write_owned : assert ((pool_state[written_spectrum] == POOL_FILLING)
                                     || (pool_state[written_spectrum] == POOL_QUEUED));
      end

      // An inverse job starts once every bin of every job of its block is in
      if (reader_start) begin
        a_pool_read_complete : assert ((pool_state[reader_desc.spectrum] == POOL_QUEUED)
                                       && (pool_owed[reader_desc.spectrum] == '0)
                                       && !in_flight[reader_desc.spectrum]);
      end

      // A spectrum is read only by its own inverse job and freed by it, so
      // a read after an early release would find it free or filling
      if (reader_read) begin
        a_pool_read_owned : assert (pool_state[read_spectrum] == POOL_READING);
      end
      if (released) begin
        a_pool_release_read : assert ((pool_state[released_spectrum] == POOL_READING)
                                      && !(u_place.reader_active && !u_place.reader_empty
                                           && (read_spectrum == released_spectrum)));
      end

      // Reads and accumulation never meet in one spectrum or one bank
      a_pool_one_pick : assert (2'(u_place.pick_odd) + 2'(u_place.pick_normal) + 2'(u_place.pick_even) <= 2'd1);
      if (u_place.slot_valid && u_place.write_slot
          && (u_place.slot_spectrum == written_spectrum)) begin
        a_pool_banks_apart : assert (u_place.slot_target[0] != u_place.pipe_target[u_place.WRITE_AT][0]);
      end
      if (reader_read) begin
        a_pool_reader_alone : assert (!(u_place.slot_valid && (u_place.slot_spectrum == read_spectrum))
                                      && !(bin_written && (written_spectrum == read_spectrum)));
      end
    end
  end

  // ===========================================================================
  // Covers
  // ===========================================================================

  logic reused;
  logic read_beside_fill;
  logic empty_taken;

  always_comb begin
    reused           = 1'b0;
    read_beside_fill = 1'b0;
    if (job_start && (pool_reuse[spectrum_choice] != '0)) begin
      reused = 1'b1;
    end
    if (reader_read && bin_written && (written_spectrum != read_spectrum)) begin
      read_beside_fill = 1'b1;
    end
  end

  assign empty_taken = inverse_push && inverse.desc.empty;

  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      c_pool_reused : cover (reused);
      c_pool_read_beside_fill : cover (read_beside_fill);
      c_pool_empty_taken : cover (empty_taken);
    end
  end

  logic [2:0] hits;
  logic [2:0] covered;

  assign hits = {reused, read_beside_fill, empty_taken};

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      covered <= '0;
    end else begin
      covered <= covered | hits;
    end
  end

`ifdef GDC_FORMAL_REACH
  always_ff @(posedge clk) begin
    if (reset_n && started) begin
      a_reach_covers : assert ((covered | hits) != '1);
    end
  end
`endif

`ifdef GDC_FORMAL_SCENARIO
  // ===========================================================================
  // Script
  // ===========================================================================

  // Spectrum 0 gets two jobs and spectrum 1 one, each inverse job offered as
  // soon as its block has started. Spectrum 0 takes its second block while
  // spectrum 1 is read, and an empty inverse job comes last.
  logic [3:0] jobs_sent;
  logic [2:0] offers_sent;

  always_ff @(posedge clk) begin
    if (!reset_n) begin
      jobs_sent   <= '0;
      offers_sent <= '0;
    end else begin
      if (job_start) begin
        jobs_sent <= jobs_sent + 1'b1;
      end
      if (offer_load) begin
        offers_sent <= offers_sent + 1'b1;
      end
    end
  end

  assign offset_choice    = BIN_OFFSET_W'(5);
  assign odd_frame_choice = 1'b1;

  always_comb begin
    start_choice    = 1'b0;
    spectrum_choice = '0;
    case (jobs_sent)
      4'd0, 4'd1: begin start_choice = 1'b1; spectrum_choice = 2'd0; end
      4'd2:       begin start_choice = 1'b1; spectrum_choice = 2'd1; end
      4'd3:       begin start_choice = (pool_state[0] == POOL_FREE); spectrum_choice = 2'd0; end
      default:    ;
    endcase

    inverse_choice          = 1'b0;
    inverse_empty_choice    = 1'b0;
    inverse_spectrum_choice = '0;
    inverse_jobs_choice     = '0;
    case (offers_sent)
      3'd0: begin inverse_choice = (jobs_sent == 4'd1); inverse_jobs_choice = 4'd2; end
      3'd1: begin inverse_choice = (jobs_sent == 4'd3); inverse_spectrum_choice = 2'd1;
                  inverse_jobs_choice = 4'd1; end
      3'd2: begin inverse_choice = (jobs_sent == 4'd4); inverse_jobs_choice = 4'd1; end
      3'd3: begin inverse_choice = 1'b1; inverse_empty_choice = 1'b1; end
      default: ;
    endcase
  end
`else
  assign start_choice            = start_free;
  assign spectrum_choice         = spectrum_free;
  assign offset_choice           = offset_free;
  assign odd_frame_choice        = odd_frame_free;
  assign inverse_choice          = inverse_free;
  assign inverse_empty_choice    = inverse_empty_free;
  assign inverse_spectrum_choice = inverse_spectrum_free;
  assign inverse_jobs_choice     = inverse_jobs_free;
`endif

endmodule
