// Tone table, confirmation and context ownership for the carriers found by the band scanner.

module cbd_allocator #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type peak_t = cbd_pkg::peak_t,
    parameter type token_t = cbd_pkg::token_t,
    parameter type segment_t = cbd_pkg::segment_t,
    parameter type burst_cfg_t = cbd_pkg::burst_cfg_t,
    parameter type events_t = cbd_pkg::front_events_t,
    localparam int unsigned NumContexts = Cfg.num_contexts,
    localparam int unsigned NumEntries = Cfg.num_contexts + Cfg.num_untracked,
    localparam int unsigned ExpiredW = $clog2(NumEntries + 1),
    localparam int unsigned RadiusW = 10,
    localparam int unsigned GuardW = 13
) (
    input logic clk_i,
    input logic free_clk_i,  // feeds the tone-table bank gates
    input logic test_en_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET

    input logic [cbd_pkg::CountW-1:0] write_count_i,  // samples written before this cycle

    // PEAKS AND FRAME MARKERS
    input  logic  peak_valid_i,
    output logic  peak_ready_o,
    input  peak_t peak_i,

    // RELEASES FROM THE RECORD UNIT
    input logic                     release_valid_i,
    input logic [cbd_pkg::CtxW-1:0] release_ctx_i,
    input logic                     last_word_i,      // a record's last word is offered

    // SETTINGS OF THE LATEST FRAME TICK
    input logic                              alloc_enable_i,
    input logic       [         RadiusW-1:0] merge_radius_i,
    input logic       [          GuardW-1:0] guard_i,
    input segment_t   [Cfg.num_segments-1:0] segments_i,
    input burst_cfg_t [                 1:0] burst_cfg_i,     // indexed by rate

    // INIT TOKENS TO THE SCHEDULER
    output logic   token_valid_o,
    input  logic   token_ready_i,
    output token_t token_o,

    output logic    [NumContexts-1:0] busy_o,
    output events_t                   events_o,
    output logic    [   ExpiredW-1:0] expired_count_o,
    output logic                      quiescent_o,
    output logic                      enable_o          // clock enable of this unit
);

  localparam int unsigned NumSegments = Cfg.num_segments;
  localparam int unsigned CtxW = cbd_pkg::CtxW;
  localparam int unsigned ToneW = cbd_pkg::ToneW;
  localparam int unsigned PowerW = cbd_pkg::PowerW;
  localparam int unsigned FrameW = cbd_pkg::FrameW;
  localparam int unsigned CountW = cbd_pkg::CountW;
  localparam int unsigned FrameShift = 7;  // 128 samples per frame
  localparam int unsigned FullFrameW = CountW - FrameShift;
  localparam int unsigned SegmentW = 2;
  localparam int unsigned FifoW = (NumContexts > 1) ? $clog2(NumContexts) : 1;
  localparam int unsigned LastW = 3;
  localparam int unsigned AgeW = 5;
  localparam int unsigned StepW = AgeW + 1;
  localparam logic [AgeW-1:0] AgeMax = '1;
  localparam int unsigned SeenW = 5;
  localparam logic [SeenW-1:0] SeenMax = '1;
  localparam logic [SeenW-1:0] ConfirmSightings4800 = 5'd10;
  localparam logic [SeenW-1:0] ConfirmSightingsNear2400 = 5'd14;  // may be a 2,400-baud line
  localparam logic [SeenW-1:0] ConfirmSightings2400 = 5'd16;
  localparam logic [AgeW-1:0] ConfirmWindow = 5'd24;
  localparam int unsigned LineReach = 1024;  // 1,200 Hz, half the 2,400-baud symbol rate
  localparam int unsigned LastMax = 2;
  localparam int unsigned LastMaxTracked = 6;  // bridges a carrier hidden for a few frames
  localparam int unsigned EstimateOffset = 384;  // three frames
  localparam int unsigned BacklogLimit = 7424;
  localparam int unsigned ScreenReach4800 = 2816;  // 3,300 Hz, 11/16 of the symbol rate
  localparam int unsigned ScreenReach2400 = 1408;
  localparam int unsigned BurstHead = 192;  // carrier, preamble and UW symbols
  localparam int unsigned PilotBlock = 16;
  localparam int unsigned FrameSymbolShift4800 = 3;  // 8 symbols a frame
  localparam int unsigned FrameSymbolShift2400 = 2;
  localparam int unsigned ScreenTail = 6;  // frames after the last symbol
  localparam int unsigned SymbolsW = 13;
  localparam int unsigned ScreenW = 11;  // up to 1,138 frames for a 12-bit payload at 2,400 baud
  localparam logic [ScreenW-1:0] StepMax = '1;

  // A tone that has left every segment at its confirmation is screened for the longest burst
  localparam int unsigned LongestPayload = 2048;
  localparam int unsigned LongestSymbols = BurstHead + LongestPayload +
      PilotBlock * ((LongestPayload - 1) >> 8);
  localparam logic [ScreenW-1:0] LongestFrames4800 = ScreenW'(
      ((LongestSymbols + (1 << FrameSymbolShift4800) - 1) >> FrameSymbolShift4800) + ScreenTail);
  localparam logic [ScreenW-1:0] LongestFrames2400 = ScreenW'(
      ((LongestSymbols + (1 << FrameSymbolShift2400) - 1) >> FrameSymbolShift2400) + ScreenTail);

  // TYPES

  typedef enum logic [2:0] {
    EntryFree    = 3'd0,
    EntryPending = 3'd1,
    EntryTracked = 3'd2,
    EntryDropped = 3'd3,
    EntryIgnored = 3'd4
  } entry_state_e;

  typedef struct packed {
    entry_state_e            state;
    logic signed [ToneW-1:0] tone;
    logic [PowerW-1:0]       power;      // S of the strongest sighting while pending
    logic [LastW-1:0]        last;       // frames since the last sighting
    logic [AgeW-1:0]         age;        // frames since the first sighting, saturating
    logic [SeenW-1:0]        seen;       // frames with a sighting before the screen, saturating
    logic                    near_slow;  // an enabled 2,400-baud segment lies within line reach
    logic [GuardW-1:0]       guard;      // guard setting of the first sighting
    cbd_pkg::rate_e          rate;
    logic [CtxW-1:0]         ctx;
    logic                    screen_loaded;  // sighted C times, whether or not a slot was free
  } entry_t;

  typedef struct packed {
    logic                    used;
    logic signed [ToneW-1:0] tone;
    logic [PowerW-1:0]       power;
    cbd_pkg::rate_e          rate;
    logic [ScreenW-1:0]      frames_left;  // frames to the end frame
  } screen_t;

  typedef struct packed {
    logic [CtxW-1:0]   ctx;
    logic [FrameW-1:0] frame;  // first frame whose peaks follow the release
  } release_t;

  typedef enum logic [2:0] {
    StIdle    = 3'd0,
    StLookup  = 3'd1,
    StApply   = 3'd2,
    StRelease = 3'd3,
    StAge     = 3'd4
  } state_e;

  // STATE

  state_e                        state_q;
  state_e                        state_d;
  logic                          peak_marker;
  logic        [     FrameW-1:0] peak_frame_q;
  logic signed [      ToneW-1:0] peak_tone_q;
  logic        [     PowerW-1:0] peak_power_q;
  entry_t      [ NumEntries-1:0] tones_q;
  entry_t      [ NumEntries-1:0] tones_d;
  screen_t     [ NumEntries-1:0] screens_q;
  screen_t     [ NumEntries-1:0] screens_d;
  logic        [NumContexts-1:0] busy_q;
  logic        [NumContexts-1:0] busy_d;

  release_t    [NumContexts-1:0] releases_q;
  logic        [      FifoW-1:0] release_head_q;
  logic        [      FifoW-1:0] release_tail_q;
  logic        [        FifoW:0] release_count_q;
  logic                          release_push;
  logic                          release_pop;

  logic                          alloc_enable_q;
  logic        [    RadiusW-1:0] radius_q;
  logic        [     GuardW-1:0] guard_q;
  segment_t    [NumSegments-1:0] segments_q;
  burst_cfg_t  [            1:0] burst_cfg_q;

  logic        [     FrameW-1:0] frame_q;  // frame of the latest marker
  logic signed [       CountW:0] estimate_base_q;  // 128 f - 384
  logic signed [       CountW:0] start_floor_q;  // 128 f - 7424

  logic                          token_valid_q;
  token_t                        token_q;
  token_t                        token_d;
  logic                          token_load;

  events_t                       events_q;
  events_t                       events_d;
  logic        [   ExpiredW-1:0] expired_q;
  logic        [   ExpiredW-1:0] expired_d;

  // LOOKUP RESULTS OF THE HELD PEAK

  logic                          band_hit_q;
  logic        [   SegmentW-1:0] band_index_q;
  logic                          near_slow_q;
  logic                          match_hit_q;
  logic        [ NumEntries-1:0] match_first_q;  // one-hot
  logic                          free_hit_q;
  logic        [ NumEntries-1:0] free_first_q;  // one-hot
  logic                          screened_q;
  logic        [ NumEntries-1:0] vacant_slot_q;  // one-hot, lowest screen not in use

  // SEGMENT LOOKUP

  function automatic logic [NumSegments-1:0] segment_hits(logic signed [ToneW-1:0] tone,
                                                          segment_t [NumSegments-1:0] segments);
    logic [NumSegments-1:0] hits;
    for (int s = 0; s < NumSegments; s++) begin
      hits[s] = segments[s].enable && (tone >= segments[s].low) && (tone <= segments[s].high);
    end
    return hits;
  endfunction

  logic [NumSegments-1:0] band_hits;
  logic                   band_hit;
  logic [   SegmentW-1:0] band_index;

  assign band_hits = segment_hits(peak_tone_q, segments_q);

  // A 2,400-baud preamble line lies up to 1,200 Hz outside its segment, so a new 4,800-baud entry
  // this close to an enabled 2,400-baud segment needs more sightings than such a line can give.
  localparam int unsigned ReachW = ToneW + 2;

  logic [NumSegments-1:0] slow_hits;
  logic                   near_slow;

  always_comb begin
    for (int s = 0; s < NumSegments; s++) begin
      logic signed [ReachW-1:0] reach;
      logic signed [ReachW-1:0] tone;
      reach = ReachW'(LineReach) + ReachW'(radius_q);
      tone = ReachW'(peak_tone_q);
      slow_hits[s] = segments_q[s].enable && (segments_q[s].rate == cbd_pkg::Rate2400) &&
          (tone >= ReachW'(segments_q[s].low) - reach) && (tone <= ReachW'(segments_q[s].high) + reach);
    end
  end

  assign near_slow = |slow_hits;

  always_comb begin
    band_hit   = 1'b0;
    band_index = '0;
    for (int s = NumSegments - 1; s >= 0; s--) begin
      if (band_hits[s]) begin
        band_hit   = 1'b1;
        band_index = SegmentW'(s);
      end
    end
  end

  // MERGE COMPARE AND FREE ENTRY

  logic        [NumEntries-1:0] match;
  logic                         match_hit;
  logic        [NumEntries-1:0] match_first;
  logic                         free_hit;
  logic        [NumEntries-1:0] free_first;

  // The distance is tested against both signs of the radius, which needs no negation of the
  // difference
  logic signed [       ToneW:0] radius;

  assign radius = (ToneW + 1)'(radius_q);

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      logic signed [ToneW:0] difference;
      difference = (ToneW + 1)'(peak_tone_q) - (ToneW + 1)'(tones_q[e].tone);
      match[e] = (tones_q[e].state != EntryFree) && (difference <= radius) &&
          (difference >= -radius);
    end
  end

  // The lowest match and the lowest free entry are kept one-hot, so that no entry is ever
  // selected by an index past the end of the 48-entry table. The match takes each entry's
  // lower entries as one OR, which avoids a 48-stage priority chain.
  always_comb begin
    match_hit = |match;
    for (int e = 0; e < NumEntries; e++) begin
      match_first[e] = match[e] && !(|(match & ((NumEntries'(1) << e) - 1'b1)));
    end
  end

  always_comb begin
    free_hit   = 1'b0;
    free_first = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (tones_q[e].state == EntryFree) begin
        free_hit   = 1'b1;
        free_first = NumEntries'(1) << e;
      end
    end
  end

  // SCREEN COMPARE AND VACANT SLOT

  logic        [NumEntries-1:0] screen_hits;
  logic                         screened;
  logic        [NumEntries-1:0] vacant_slot;
  logic        [    PowerW+1:0] peak_power_times_four;

  assign peak_power_times_four = {peak_power_q, 2'b00};

  always_comb begin
    for (int k = 0; k < NumEntries; k++) begin
      logic signed [ToneW:0] difference;
      logic signed [ToneW:0] reach;
      difference = (ToneW + 1)'(peak_tone_q) - (ToneW + 1)'(screens_q[k].tone);
      reach = (screens_q[k].rate == cbd_pkg::Rate4800) ? (ToneW + 1)'(ScreenReach4800) :
          (ToneW + 1)'(ScreenReach2400);
      screen_hits[k] = screens_q[k].used && (difference <= reach) && (difference >= -reach) &&
          (peak_power_times_four < (PowerW + 2)'(screens_q[k].power));
    end
  end

  assign screened = |screen_hits;

  // Registered in the lookup with the other results. No slot changes between the lookup and the
  // apply of a peak, so the slot is still vacant when the apply loads it.
  always_comb begin
    vacant_slot = '0;
    for (int k = NumEntries - 1; k >= 0; k--) begin
      if (!screens_q[k].used) begin
        vacant_slot = NumEntries'(1) << k;
      end
    end
  end

  // CONFIRMATION

  entry_state_e                           matched_state;
  logic                                   counting;
  logic signed    [            ToneW-1:0] matched_tone;
  logic           [             AgeW-1:0] matched_age;
  logic           [            SeenW-1:0] seen;
  logic           [           GuardW-1:0] matched_guard;
  logic           [           PowerW-1:0] matched_power;
  logic                                   stronger;
  logic signed    [            ToneW-1:0] confirm_tone;
  cbd_pkg::rate_e                         matched_rate;
  logic           [            SeenW-1:0] confirm_sightings;
  logic                                   screen_load;
  logic                                   confirm;
  logic           [      NumSegments-1:0] confirm_hits;
  logic                                   confirm_band_hit;
  logic           [         SegmentW-1:0] confirm_band;
  cbd_pkg::mode_e                         confirm_mode;
  cbd_pkg::rate_e                         confirm_rate;
  logic           [cbd_pkg::PayloadW-1:0] confirm_payload;
  logic           [          ScreenW-1:0] confirm_frames_left;
  logic                                   context_free;
  logic           [             CtxW-1:0] context_index;
  entry_t                                 matched;

  always_comb begin
    matched = '0;
    for (int e = 0; e < NumEntries; e++) begin
      matched = matched | (tones_q[e] & {$bits(entry_t) {match_first_q[e]}});
    end
  end

  assign matched_state = matched.state;
  assign matched_tone = matched.tone;
  assign matched_age = matched.age;
  assign matched_guard = matched.guard;
  assign matched_rate = matched.rate;
  assign matched_power = matched.power;

  // An IGNORED entry that has loaded no screen counts its sightings like a PENDING one, and the
  // C-th loads a screen and nothing more
  assign counting = (matched_state == EntryPending) || (matched_state == EntryIgnored &&
      !matched.screen_loaded);

  // A stronger sighting while pending moves the tone before the confirmation looks at it
  assign stronger = counting && (peak_power_q > matched_power);
  assign confirm_tone = stronger ? peak_tone_q : matched_tone;
  // One sighting a frame: an entry that already took a peak in this frame has a last of zero
  assign seen = ((matched.last != '0) && (matched.seen != SeenMax)) ? matched.seen + 1'b1 :
      matched.seen;
  assign confirm_sightings = (matched_rate == cbd_pkg::Rate2400) ? ConfirmSightings2400 :
      matched.near_slow ? ConfirmSightingsNear2400 : ConfirmSightings4800;
  assign screen_load = match_hit_q && counting && (seen >= confirm_sightings) &&
      (matched_age < ConfirmWindow);
  assign confirm = screen_load && (matched_state == EntryPending);
  // A stronger sighting takes the peak's own segment hits, so the repeated lookup runs beside the
  // compare of the two S and not after it
  assign confirm_hits = stronger ? band_hits : segment_hits(matched_tone, segments_q);

  always_comb begin
    confirm_band_hit = 1'b0;
    confirm_band     = '0;
    for (int s = NumSegments - 1; s >= 0; s--) begin
      if (confirm_hits[s]) begin
        confirm_band_hit = 1'b1;
        confirm_band     = SegmentW'(s);
      end
    end
  end

  assign confirm_mode = segments_q[confirm_band].mode;
  assign confirm_rate = segments_q[confirm_band].rate;
  assign confirm_payload = segments_q[confirm_band].payload_len;

  // The end frame of a screen is kept as the frames left to it. Each segment's count from the
  // first sighting, less the entry's age, is formed before the segment found selects one.
  logic [NumSegments-1:0][ScreenW-1:0] screen_frames_q;  // ceil(sps L / 128) + 6
  logic [NumSegments-1:0][ScreenW-1:0] frames_left_by_segment;
  logic [    ScreenW-1:0]              longest_frames_left;

  always_comb begin
    for (int s = 0; s < NumSegments; s++) begin
      frames_left_by_segment[s] = screen_frames_q[s] - ScreenW'(matched_age);
    end
  end

  assign longest_frames_left = ((matched_rate == cbd_pkg::Rate4800) ? LongestFrames4800 :
      LongestFrames2400) - ScreenW'(matched_age);
  assign confirm_frames_left = confirm_band_hit ? frames_left_by_segment[confirm_band] :
      longest_frames_left;

  always_comb begin
    context_free  = 1'b0;
    context_index = '0;
    for (int c = NumContexts - 1; c >= 0; c--) begin
      if (!busy_q[c]) begin
        context_free  = 1'b1;
        context_index = CtxW'(c);
      end
    end
  end

  // START SAMPLE

  logic signed [CountW:0] estimate;
  logic signed [CountW:0] start;

  always_comb begin
    estimate = estimate_base_q - (CountW + 1)'({matched_age, 7'd0}) - (CountW + 1)'(matched_guard);
    start = (estimate > start_floor_q) ? estimate : start_floor_q;
    if (start < 0) begin
      start = '0;
    end
  end

  always_comb begin
    token_d                 = token_q;
    token_d.kind            = cbd_pkg::TokInit;
    token_d.ctx             = context_index;
    token_d.start           = start[CountW-1:0];
    token_d.freq            = {confirm_tone, 16'd0};
    token_d.void_job        = 1'b0;
    token_d.cfg             = burst_cfg_q[confirm_rate];
    token_d.cfg.mode        = confirm_mode;
    token_d.cfg.rate        = confirm_rate;
    token_d.cfg.segment     = confirm_band;
    token_d.cfg.payload_len = confirm_payload;
  end

  // FRAME MARKER

  // The marker carries 32 bits of frame index. The upper bits come from the write count, which
  // is at least two frames ahead of any marker the scanner sends, less one when the low bits of
  // the count have wrapped past the marker's.
  logic        [FullFrameW-1:0] count_frame;
  logic                         marker_wrapped;
  logic        [FullFrameW-1:0] marker_frame;
  logic        [    FrameW-1:0] frame_step;
  logic        [   ScreenW-1:0] step;
  release_t                     release_head;
  logic signed [    FrameW-1:0] release_slack;
  logic                         release_due;

  assign count_frame = write_count_i[CountW-1:FrameShift];
  assign marker_wrapped = count_frame[FrameW-1:0] < peak_frame_q;
  assign marker_frame = {
    count_frame[FullFrameW-1:FrameW] - (FullFrameW - FrameW)'(marker_wrapped), peak_frame_q
  };
  assign frame_step = peak_frame_q - frame_q;
  assign step = (frame_step > FrameW'(StepMax)) ? StepMax : ScreenW'(frame_step);

  // The release state always comes before the aging, so the frame figures of the marker are
  // registered there and the aging and the start figures start from flops.
  logic [FullFrameW-1:0] marker_frame_q;
  logic [   ScreenW-1:0] step_q;  // saturating, above the frames left of any screen
  logic [     StepW-1:0] age_step;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      marker_frame_q <= '0;
      step_q         <= '0;
    end else if (state_q == StRelease) begin
      marker_frame_q <= marker_frame;
      step_q         <= step;
    end
  end

  assign age_step = (step_q > ScreenW'(AgeMax)) ? StepW'(AgeMax) : StepW'(step_q);

  assign release_head  = releases_q[release_head_q];
  assign release_slack = peak_frame_q - release_head.frame;
  assign release_due   = (release_count_q != '0) && (release_slack >= 0);

  // AGING

  entry_t  [NumEntries-1:0] aged;
  logic    [NumEntries-1:0] expiring;
  logic    [NumEntries-1:0] expiring_q;
  logic    [  ExpiredW-1:0] expired;
  screen_t [NumEntries-1:0] aged_screens;

  always_comb begin
    aged     = tones_q;
    expiring = '0;
    for (int e = 0; e < NumEntries; e++) begin
      logic [StepW-1:0] since_last;
      logic [StepW-1:0] since_first;
      logic [StepW-1:0] last_max;
      since_last  = StepW'(tones_q[e].last) + age_step;
      since_first = StepW'(tones_q[e].age) + age_step;
      last_max = (tones_q[e].state == EntryTracked) ? StepW'(LastMaxTracked) : StepW'(LastMax);
      if (tones_q[e].state != EntryFree) begin
        if (since_last > last_max) begin
          aged[e].state = EntryFree;
          expiring[e]   = (tones_q[e].state == EntryPending);
        end else begin
          aged[e].last = LastW'(since_last);
          aged[e].age  = (since_first > StepW'(AgeMax)) ? AgeMax : AgeW'(since_first);
        end
      end
    end
  end

  // A screen is freed on the borrow, when the step passes the frames left (f > E)
  always_comb begin
    aged_screens = screens_q;
    for (int k = 0; k < NumEntries; k++) begin
      logic [ScreenW:0] screen_left;  // with the borrow on top
      screen_left = {1'b0, screens_q[k].frames_left} - {1'b0, step_q};
      if (screens_q[k].used) begin
        if (screen_left[ScreenW]) begin
          aged_screens[k].used = 1'b0;
        end else begin
          aged_screens[k].frames_left = screen_left[ScreenW-1:0];
        end
      end
    end
  end

  // The expired entries are counted in the cycle after the aging, which keeps the count off the
  // path of the aging.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expiring_q <= '0;
    end else begin
      expiring_q <= (state_q == StAge) ? expiring : '0;
    end
  end

  always_comb begin
    expired = '0;
    for (int e = 0; e < NumEntries; e++) begin
      expired = expired + ExpiredW'(expiring_q[e]);
    end
  end

  // MERGED AND NEW ENTRY

  entry_t  updated;
  entry_t  fresh;
  screen_t loaded;

  always_comb begin
    updated      = matched;
    updated.last = '0;
    if (counting) begin
      updated.seen = seen;
    end
    if (stronger) begin
      updated.tone  = peak_tone_q;
      updated.power = peak_power_q;
    end
    if (screen_load) begin
      updated.screen_loaded = 1'b1;
    end
    if (confirm) begin
      if (!alloc_enable_q || !confirm_band_hit) begin
        updated.state = EntryIgnored;
      end else if (context_free) begin
        updated.state = EntryTracked;
        updated.ctx   = context_index;
      end else begin
        updated.state = EntryDropped;
      end
    end
  end

  // The screen takes the tone and S after the peak, and the rate of its segment
  always_comb begin
    loaded             = '0;
    loaded.used        = 1'b1;
    loaded.tone        = confirm_tone;
    loaded.power       = stronger ? peak_power_q : matched_power;
    loaded.rate        = confirm_band_hit ? confirm_rate : matched_rate;
    loaded.frames_left = confirm_frames_left;
  end

  always_comb begin
    fresh           = '0;
    fresh.state     = alloc_enable_q ? EntryPending : EntryIgnored;
    fresh.tone      = peak_tone_q;
    fresh.power     = peak_power_q;
    fresh.guard     = guard_q;
    fresh.rate      = segments_q[band_index_q].rate;
    fresh.seen      = SeenW'(1);
    fresh.near_slow = near_slow_q;
  end

  // NEXT STATE

  always_comb begin
    state_d     = state_q;
    tones_d     = tones_q;
    screens_d   = screens_q;
    busy_d      = busy_q;
    events_d    = '0;
    expired_d   = expired;
    token_load  = 1'b0;
    release_pop = 1'b0;

    case (state_q)
      StIdle: begin
        if (peak_valid_i) begin
          state_d = peak_marker ? StRelease : StLookup;
        end
      end

      // The table is written at the end of every apply, so a peak is compared only once the
      // token slot is free and the previous peak's update has landed.
      StLookup: begin
        if (!token_valid_q || token_ready_i) begin
          state_d = StApply;
        end
      end

      StApply: begin
        events_d.peak = 1'b1;
        if (!band_hit_q) begin
          events_d.out_of_band = 1'b1;
        end else if (screened_q) begin
          // Counted as a peak alone. It keeps the entry the merge would pick from ageing, and
          // from counting a later peak of this frame as a sighting.
          for (int e = 0; e < NumEntries; e++) begin
            if (match_first_q[e]) begin
              tones_d[e].last = '0;
            end
          end
        end else if (match_hit_q) begin
          events_d.merge = 1'b1;
          if (confirm) begin
            if (!alloc_enable_q || !confirm_band_hit) begin
              events_d.ignored = 1'b1;
            end else begin
              events_d.detection = 1'b1;
              if (context_free) begin
                busy_d[context_index] = 1'b1;
                token_load = 1'b1;
              end else begin
                events_d.drop = 1'b1;
              end
            end
          end
          for (int e = 0; e < NumEntries; e++) begin
            if (match_first_q[e]) begin
              tones_d[e] = updated;
            end
          end
          // With every slot in use no screen is loaded
          for (int k = 0; k < NumEntries; k++) begin
            if (screen_load && vacant_slot_q[k]) begin
              screens_d[k] = loaded;
            end
          end
        end else if (free_hit_q) begin
          events_d.ignored = !alloc_enable_q;
          for (int e = 0; e < NumEntries; e++) begin
            if (free_first_q[e]) begin
              tones_d[e] = fresh;
            end
          end
        end else begin
          events_d.tone_full = 1'b1;
        end

        if (peak_valid_i) begin
          state_d = peak_marker ? StRelease : StLookup;
        end else begin
          state_d = StIdle;
        end
      end

      // Releases leave in the order they came, one a cycle. An entry still tracking the
      // released context keeps its tone as DROPPED until it ages out.
      StRelease: begin
        if (release_due) begin
          release_pop = 1'b1;
          busy_d[release_head.ctx] = 1'b0;
          for (int e = 0; e < NumEntries; e++) begin
            if (tones_q[e].state == EntryTracked && tones_q[e].ctx == release_head.ctx) begin
              tones_d[e].state = EntryDropped;
            end
          end
        end else begin
          state_d = StAge;
        end
      end

      StAge: begin
        tones_d   = aged;
        screens_d = aged_screens;
        state_d   = StIdle;
      end

      default: state_d = StIdle;
    endcase

    events_d.expired = (expiring_q != '0);
  end

  assign peak_ready_o = (state_q == StIdle) || (state_q == StApply);
  assign peak_marker  = peak_i.marker;
  assign release_push = release_valid_i;

  // TONE TABLE

  // Each entry has its own gate, opened by the steps that change it: the apply step for the
  // matched or the free entry (for a screened peak, the matched entry alone), the release step
  // for an entry tracking the released context, and the age step for every entry in use.
  logic [NumEntries-1:0] entry_write;

  for (genvar e = 0; e < NumEntries; e++) begin : g_entry
    entry_t entry_q;
    logic   apply_write;
    logic   release_write;
    logic   age_write;
    logic   entry_clk;

    assign apply_write = state_q == StApply && band_hit_q &&
        (match_hit_q ? match_first_q[e] : !screened_q && free_hit_q && free_first_q[e]);
    assign release_write = state_q == StRelease && release_due &&
        tones_q[e].state == EntryTracked && tones_q[e].ctx == release_head.ctx;
    assign age_write = state_q == StAge && tones_q[e].state != EntryFree;
    assign entry_write[e] = apply_write || release_write || age_write;

    cbd_clock_gate u_gate (
        .clk_i    (free_clk_i),
        .en_i     (entry_write[e]),
        .test_en_i(test_en_i),
        .clk_o    (entry_clk)
    );

    always_ff @(posedge entry_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        entry_q <= '0;
      end else if (entry_write[e]) begin
        entry_q <= tones_d[e];
      end
    end

    assign tones_q[e] = entry_q;
  end

  // SCREEN TABLE

  // One gate a slot, opened by its load and by the age step while it is in use
  logic [NumEntries-1:0] screen_write;

  for (genvar k = 0; k < NumEntries; k++) begin : g_screen
    screen_t slot_q;
    logic    load_write;
    logic    age_write;
    logic    slot_clk;

    assign load_write = state_q == StApply && band_hit_q && !screened_q && screen_load &&
        vacant_slot_q[k];
    assign age_write = state_q == StAge && screens_q[k].used;
    assign screen_write[k] = load_write || age_write;

    cbd_clock_gate u_gate (
        .clk_i    (free_clk_i),
        .en_i     (screen_write[k]),
        .test_en_i(test_en_i),
        .clk_o    (slot_clk)
    );

    always_ff @(posedge slot_clk or negedge rst_ni) begin
      if (!rst_ni) begin
        slot_q <= '0;
      end else if (screen_write[k]) begin
        slot_q <= screens_d[k];
      end
    end

    assign screens_q[k] = slot_q;
  end

  // REGISTERS

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      peak_frame_q <= '0;
      peak_tone_q <= '0;
      peak_power_q <= '0;
      busy_q <= '0;
    end else begin
      state_q <= state_d;
      if (peak_valid_i && peak_ready_o) begin
        peak_frame_q <= peak_i.frame;
        peak_tone_q  <= peak_i.tone;
        peak_power_q <= peak_i.power;
      end
      busy_q <= busy_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      band_hit_q    <= 1'b0;
      band_index_q  <= '0;
      near_slow_q   <= 1'b0;
      match_hit_q   <= 1'b0;
      match_first_q <= '0;
      free_hit_q    <= 1'b0;
      free_first_q  <= '0;
      screened_q    <= 1'b0;
      vacant_slot_q <= '0;
    end else if (state_q == StLookup) begin
      band_hit_q    <= band_hit;
      band_index_q  <= band_index;
      near_slow_q   <= near_slow;
      match_hit_q   <= match_hit;
      match_first_q <= match_first;
      free_hit_q    <= free_hit;
      free_first_q  <= free_first;
      screened_q    <= screened;
      vacant_slot_q <= vacant_slot;
    end
  end

  // Settings and frame figures of the marker
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_enable_q <= 1'b0;
      radius_q       <= '0;
      guard_q        <= '0;
      segments_q     <= '0;
      burst_cfg_q    <= '0;
      frame_q        <= '0;
    end else if (state_q == StAge) begin
      alloc_enable_q <= alloc_enable_i;
      radius_q       <= merge_radius_i;
      guard_q        <= guard_i;
      segments_q     <= segments_i;
      burst_cfg_q    <= burst_cfg_i;
      frame_q        <= peak_frame_q;
    end
  end

  // The start figures 128 (f - 3) and 128 (f - 58) are subtracted in frames, the low half in
  // the aging and the high half with its borrow a cycle later. The first peak of the frame
  // reads them two cycles after the aging at the earliest.
  localparam int unsigned LowW = FullFrameW / 2;
  localparam int unsigned HighW = CountW + 1 - FrameShift - LowW;
  localparam int unsigned EstimateFrames = EstimateOffset >> FrameShift;
  localparam int unsigned BacklogFrames = BacklogLimit >> FrameShift;

  logic                     aged_q;
  logic [           LowW:0] estimate_low_q;  // with the borrow on top
  logic [           LowW:0] floor_low_q;
  logic [FullFrameW-1:LowW] frame_high_q;
  logic [        HighW-1:0] estimate_high;
  logic [        HighW-1:0] floor_high;

  assign estimate_high = HighW'(frame_high_q) - HighW'(estimate_low_q[LowW]);
  assign floor_high    = HighW'(frame_high_q) - HighW'(floor_low_q[LowW]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aged_q          <= 1'b0;
      estimate_low_q  <= '0;
      floor_low_q     <= '0;
      frame_high_q    <= '0;
      estimate_base_q <= '0;
      start_floor_q   <= '0;
    end else begin
      aged_q <= (state_q == StAge);
      if (state_q == StAge) begin
        estimate_low_q <= {1'b0, marker_frame_q[LowW-1:0]} - (LowW + 1)'(EstimateFrames);
        floor_low_q    <= {1'b0, marker_frame_q[LowW-1:0]} - (LowW + 1)'(BacklogFrames);
        frame_high_q   <= marker_frame_q[FullFrameW-1:LowW];
      end
      if (aged_q) begin
        estimate_base_q <= {estimate_high, estimate_low_q[LowW-1:0], FrameShift'(0)};
        start_floor_q   <= {floor_high, floor_low_q[LowW-1:0], FrameShift'(0)};
      end
    end
  end

  // Frames of each segment's burst from the first sighting to the end frame, formed from the
  // segments of the marker a cycle after the aging, like the start figures. The pilot blocks
  // 16 floor((P - 1) / 256) are taken as 16 ceil(P / 256) - 16, which needs no sign.
  logic [NumSegments-1:0][SymbolsW-1:0] burst_symbols;
  logic [NumSegments-1:0][ ScreenW-1:0] screen_frames;

  always_comb begin
    for (int s = 0; s < NumSegments; s++) begin
      logic [cbd_pkg::PayloadW-1:0] payload;
      logic [cbd_pkg::PayloadW-8:0] blocks;
      payload = segments_q[s].payload_len;
      blocks = (cbd_pkg::PayloadW - 7)'(payload[cbd_pkg::PayloadW-1:8]) +
          (cbd_pkg::PayloadW - 7)'(|payload[7:0]);
      burst_symbols[s] = SymbolsW'(BurstHead - PilotBlock) + SymbolsW'(payload) +
          SymbolsW'(blocks) * SymbolsW'(PilotBlock);
      if (segments_q[s].rate == cbd_pkg::Rate4800) begin
        screen_frames[s] = ScreenW'((burst_symbols[s] + SymbolsW'((1 << FrameSymbolShift4800) - 1))
            >> FrameSymbolShift4800) + ScreenW'(ScreenTail);
      end else begin
        screen_frames[s] = ScreenW'((burst_symbols[s] + SymbolsW'((1 << FrameSymbolShift2400) - 1))
            >> FrameSymbolShift2400) + ScreenW'(ScreenTail);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      screen_frames_q <= '0;
    end else if (aged_q) begin
      screen_frames_q <= screen_frames;
    end
  end

  // Release queue
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      releases_q      <= '0;
      release_head_q  <= '0;
      release_tail_q  <= '0;
      release_count_q <= '0;
    end else begin
      if (release_push) begin
        releases_q[release_tail_q].ctx <= release_ctx_i;
        releases_q[release_tail_q].frame <= write_count_i[FrameShift+FrameW-1:FrameShift] - 1'b1;
        release_tail_q <= (release_tail_q == FifoW'(NumContexts - 1)) ? '0 : release_tail_q + 1'b1;
      end
      if (release_pop) begin
        release_head_q <= (release_head_q == FifoW'(NumContexts - 1)) ? '0 : release_head_q + 1'b1;
      end
      release_count_q <= release_count_q + (FifoW + 1)'(release_push) - (FifoW + 1)'(release_pop);
    end
  end

  // Init token and event pulses
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      token_valid_q <= 1'b0;
      token_q       <= '0;
      events_q      <= '0;
      expired_q     <= '0;
    end else begin
      if (token_load) begin
        token_valid_q <= 1'b1;
        token_q       <= token_d;
      end else if (token_ready_i) begin
        token_valid_q <= 1'b0;
      end
      events_q  <= events_d;
      expired_q <= expired_d;
    end
  end

  assign token_valid_o   = token_valid_q;
  assign token_o         = token_q;
  assign busy_o          = busy_q;
  assign events_o        = events_q;
  assign expired_count_o = expired_q;
  assign quiescent_o     = (state_q == StIdle) && !token_valid_q && (expiring_q == '0);

  // CLOCK ENABLE

  // The release is the last word taken by the sink, so the offered last word covers it without
  // the sink's ready port.
  logic active;

  assign active   = state_q != StIdle || token_valid_q || events_q != '0 || aged_q ||
      expiring_q != '0;
  assign enable_o = peak_valid_i || last_word_i || active;

  // The sample count within a frame is not used here
  logic unused_inputs;
  assign unused_inputs = ^write_count_i[FrameShift-1:0];

  // ASSERTIONS

`ifndef SYNTHESIS
  logic [NumContexts-1:0] release_pending_q;
  logic [           31:0] detect_count_q;
  logic [           31:0] drop_count_q;
  logic [           31:0] release_count_total_q;
  logic                   tracked_clash;
  logic                   tracked_idle;
  logic [           31:0] busy_total;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_pending_q     <= '0;
      detect_count_q        <= '0;
      drop_count_q          <= '0;
      release_count_total_q <= '0;
    end else begin
      if (release_pop) begin
        release_pending_q[release_head.ctx] <= 1'b0;
      end
      if (release_push) begin
        release_pending_q[release_ctx_i] <= 1'b1;
      end
      detect_count_q        <= detect_count_q + 32'(events_q.detection);
      drop_count_q          <= drop_count_q + 32'(events_q.drop);
      release_count_total_q <= release_count_total_q + 32'(release_pop);
    end
  end

  assign busy_total = $countones(busy_q);

  always_comb begin
    tracked_clash = 1'b0;
    tracked_idle  = 1'b0;
    for (int a = 0; a < NumEntries; a++) begin
      if (tones_q[a].state == EntryTracked) begin
        if (32'(tones_q[a].ctx) >= NumContexts || !busy_q[tones_q[a].ctx]) begin
          tracked_idle = 1'b1;
        end
        for (int b = a + 1; b < NumEntries; b++) begin
          if (tones_q[b].state == EntryTracked && tones_q[b].ctx == tones_q[a].ctx) begin
            tracked_clash = 1'b1;
          end
        end
      end
    end
  end

`ifndef FORMAL
  token_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      token_valid_o && !token_ready_i |=> token_valid_o && $stable(
      token_o
  ))
  else $error("cbd_allocator: init token dropped or changed before it was taken");

  peak_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      peak_valid_i && !peak_ready_o |=> peak_valid_i && $stable(
      peak_i
  ))
  else $error("cbd_allocator: peak withdrawn or changed before it was taken");

  release_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> 32'(release_ctx_i) < NumContexts)
  else $error("cbd_allocator: release of context %0d outside the build", release_ctx_i);

  release_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> busy_q[release_ctx_i] && !release_pending_q[release_ctx_i])
  else $error("cbd_allocator: release of context %0d, which is not busy", release_ctx_i);

  release_after_init_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_valid_i |-> !(token_valid_q && token_q.ctx == release_ctx_i))
  else $error("cbd_allocator: release of context %0d before its init token left", release_ctx_i);

  release_overflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      release_push && !release_pop |-> release_count_q < (FifoW + 1)'(NumContexts))
  else $error("cbd_allocator: release queue overflow");

  release_underflow_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_pop |-> release_count_q != '0)
  else $error("cbd_allocator: release queue underflow");

  tracked_unique_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tracked_clash)
  else $error("cbd_allocator: two tracked entries name one context");

  tracked_busy_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !tracked_idle)
  else $error("cbd_allocator: a tracked entry names a context that is not busy");

  allocation_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) token_load |-> !busy_q[context_index])
  else $error("cbd_allocator: context %0d allocated while busy", context_index);

  detections_balance_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      detect_count_q + 32'(events_q.detection) ==
      release_count_total_q + drop_count_q + 32'(events_q.drop) + busy_total)
  else $error("cbd_allocator: detections differ from records + drops + busy");

  start_figures_ready_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) aged_q |-> state_q != StApply)
  else $error("cbd_allocator: peak applied before the start figures of its frame were formed");

  release_covered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_valid_i |-> last_word_i)
  else $error("cbd_allocator: release without an offered last word");

  alloc_quiet_a :
  assert property (@(posedge free_clk_i) disable iff (!rst_ni)
                   !active && !peak_valid_i && !release_valid_i |->
                   !token_valid_o && events_o == '0 ##1 !active)
  else $error("cbd_allocator: work while the active term and every input valid are low");

  peak_frame_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StLookup |-> peak_frame_q == frame_q)
  else
    $error("cbd_allocator: peak of frame %0d after the marker of frame %0d", peak_frame_q, frame_q);

  events_t peak_only;

  always_comb begin
    peak_only      = '0;
    peak_only.peak = 1'b1;
  end

  events_t merge_only;

  always_comb begin
    merge_only       = '0;
    merge_only.peak  = 1'b1;
    merge_only.merge = 1'b1;
  end

  screened_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StApply && band_hit_q && screened_q |->
      (entry_write & ~match_first_q) == '0 && screen_write == '0 && screens_d == screens_q &&
      !token_load && busy_d == busy_q && events_d == peak_only)
  else $error("cbd_allocator: a screened peak wrote beyond its refresh or raised an event");

  ignored_screen_silent_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q == StApply && band_hit_q && !screened_q && screen_load &&
      matched_state == EntryIgnored |->
      !token_load && busy_d == busy_q && events_d == merge_only && updated.state == EntryIgnored)
  else $error("cbd_allocator: an ignored tone that took its screen raised an event");

  // Tone table banks. Each gate takes its entry's write, so the checks are that the write marks
  // every change of the next-state logic and, in the runs with the gates open, that an entry
  // without a write holds.
  for (genvar e = 0; e < NumEntries; e++) begin : g_entry_check
    tone_entry_write_complete_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !entry_write[e] |-> tones_d[e] == tones_q[e])
    else $error("cbd_allocator: tone entry %0d changes in a step that does not write it", e);

    // A screened peak changes the last sighting of the entry it refreshes and nothing else
    entry_t refreshed;

    always_comb begin
      refreshed = tones_q[e];
      if (match_first_q[e]) begin
        refreshed.last = '0;
      end
    end

    screened_refresh_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        state_q == StApply && band_hit_q && screened_q |-> tones_d[e] == refreshed)
    else $error("cbd_allocator: a screened peak changed more of tone entry %0d than its last", e);

    screen_not_pending_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !(tones_q[e].screen_loaded && tones_q[e].state == EntryPending))
    else $error("cbd_allocator: tone entry %0d is pending and has loaded a screen", e);

    tone_entry_in_domain_a :
    assert property (@(posedge free_clk_i) disable iff (!rst_ni) entry_write[e] |-> enable_o)
    else $error("cbd_allocator: tone entry %0d written with the allocator's domain closed", e);

`ifdef CBD_GATES_OPEN
    tone_entry_hold_a :
    assert property (@(posedge free_clk_i) disable iff (!rst_ni)
        !entry_write[e] |=> $stable(tones_q[e]))
    else $error("cbd_allocator: tone entry %0d changed without a write", e);
`endif

  end

  // Screen table banks, checked as the tone table's
  for (genvar k = 0; k < NumEntries; k++) begin : g_screen_check
    screen_write_complete_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        !screen_write[k] |-> screens_d[k] == screens_q[k])
    else $error("cbd_allocator: screen %0d changes in a step that does not write it", k);

    screen_load_vacant_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        screen_write[k] && state_q == StApply |-> !screens_q[k].used)
    else $error("cbd_allocator: screen %0d loaded while in use", k);

    screen_held_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
        screens_q[k].used |=> !screens_q[k].used || ($stable(screens_q[k].tone) &&
        $stable(screens_q[k].power) && $stable(screens_q[k].rate)))
    else $error("cbd_allocator: screen %0d changed its tone, S or rate before it was freed", k);

    screen_in_domain_a :
    assert property (@(posedge free_clk_i) disable iff (!rst_ni) screen_write[k] |-> enable_o)
    else $error("cbd_allocator: screen %0d written with the allocator's domain closed", k);

`ifdef CBD_GATES_OPEN
    screen_hold_a :
    assert property (@(posedge free_clk_i) disable iff (!rst_ni)
        !screen_write[k] |=> $stable(screens_q[k]))
    else $error("cbd_allocator: screen %0d changed without a write", k);
`endif

  end
`endif
`endif

endmodule
