// Shared configuration, tokens and request/response types of the demodulator.
package cbd_pkg;

  // CONFIGURATION
  typedef struct packed {
    int unsigned num_contexts;
    int unsigned ring_depth;
    int unsigned max_payload;
    int unsigned num_segments;
    int unsigned num_untracked;
    bit          enable_qpsk;
    bit          enable_esn0;
  } cfg_t;

`ifdef CBD_NO_QPSK
  localparam bit BuildQpsk = 1'b0;
`else
  localparam bit BuildQpsk = 1'b1;
`endif
`ifdef CBD_NO_ESN0
  localparam bit BuildEsn0 = 1'b0;
`else
  localparam bit BuildEsn0 = 1'b1;
`endif

  localparam cfg_t DefaultCfg = '{
    num_contexts: 32,
    ring_depth: 8192,
    max_payload: 2048,
    num_segments: 4,
    num_untracked: 16,
    enable_qpsk: BuildQpsk,
    enable_esn0: BuildEsn0
  };

  // WIDTHS
  localparam int unsigned CtxW = 5;  // context index
  localparam int unsigned CountW = 64;  // sample count
  localparam int unsigned OffsetW = 14;  // read pointer offset
  localparam int unsigned SampleW = 12;
  localparam int unsigned FrameW = 32;
  localparam int unsigned ToneW = 16;  // frequency in 1/256 bin
  localparam int unsigned PowerW = 34;  // four-frame moving sum
  localparam int unsigned PhaseW = 32;  // DDS phase and frequency word
  localparam int unsigned PayloadW = 12;
  localparam int unsigned SymbolW = 16;  // symbol index within a burst
  localparam int unsigned SoftW = 4;
  localparam int unsigned MfW = 16;  // decimator and matched-filter samples
  localparam int unsigned MixW = 15;  // mixer output
  localparam int unsigned GainW = 24;
  localparam int unsigned EsnoW = 16;
  localparam int unsigned JobSamples = 64;

  // ENUMERATIONS
  typedef enum logic [1:0] {
    ModeBpsk  = 2'd0,
    ModeQpsk  = 2'd1,
    ModeOqpsk = 2'd2
  } mode_e;

  typedef enum logic {
    Rate2400 = 1'b0,
    Rate4800 = 1'b1
  } rate_e;

  typedef enum logic [3:0] {
    StatusOk      = 4'd0,
    StatusLost    = 4'd1,
    StatusNoUw    = 4'd2,
    StatusOverrun = 4'd3
  } status_e;

  // SAMPLES
  typedef struct packed {
    logic signed [SampleW-1:0] q;
    logic signed [SampleW-1:0] i;
  } sample_t;

  // RING READ PORT
  typedef struct packed {
    logic [CountW-1:0] index;  // absolute sample count
  } ring_req_t;

  typedef struct packed {
    sample_t sample;
    logic    lapped;  // sample was overwritten before the read
  } ring_rsp_t;

  // SEGMENT TABLE
  typedef struct packed {
    logic signed [ToneW-1:0] low;
    logic signed [ToneW-1:0] high;
    mode_e                   mode;
    rate_e                   rate;
    logic [PayloadW-1:0]     payload_len;
    logic                    enable;
  } segment_t;

  // LOOP SETTINGS, PER RATE
  typedef struct packed {
    logic [15:0] kp;
    logic [15:0] ki;
  } gains_t;

  typedef struct packed {
    gains_t carrier_acq;
    gains_t carrier_trk;
    gains_t timing;
  } loop_cfg_t;

  // SCANNER SETTINGS
  typedef struct packed {
    logic [7:0] alpha;  // unsigned Q4.4
    logic [7:0] beta;  // unsigned Q4.4
    logic [3:0] floor_shift;
    logic [7:0] learn_frames;
    logic [7:0] freeze_max;
  } scan_cfg_t;

  // PEAK, SCANNER TO ALLOCATOR
  typedef struct packed {
    logic                    marker;  // frame marker, no peak
    logic [FrameW-1:0]       frame;
    logic signed [ToneW-1:0] tone;
    logic [PowerW-1:0]       power;
  } peak_t;

  // PER-BURST SETTINGS, COPIED AT ALLOCATION
  typedef struct packed {
    mode_e               mode;
    rate_e               rate;
    logic [1:0]          segment;
    logic [PayloadW-1:0] payload_len;
    logic [31:0]         uw;
    logic [15:0]         pilot;
    logic [7:0]          uw_thr;
    logic [7:0]          pilot_thr;
    logic [7:0]          loss_thr;
    logic [11:0]         uw_limit;
    loop_cfg_t           loops;
  } burst_cfg_t;

  // JOB PIPELINE TOKEN
  typedef enum logic [1:0] {
    TokInit  = 2'd0,
    TokJob   = 2'd1,
    TokAbort = 2'd2
  } token_kind_e;

  typedef struct packed {
    token_kind_e       kind;
    logic [CtxW-1:0]   ctx;
    logic [CountW-1:0] start;  // context start sample (init) or job first sample
    logic [PhaseW-1:0] freq;  // coarse DDS word (init)
    logic              void_job;  // job read a lapped sample, carries no data
    burst_cfg_t        cfg;  // per-burst settings (init)
  } token_t;

  // Complex value at the decimated or MF rate
  typedef struct packed {
    logic signed [MfW-1:0] q;
    logic signed [MfW-1:0] i;
  } iq_t;

  // Front to back: a token beat, then 16 data beats for a job that is not void
  typedef struct packed {
    logic   is_data;
    token_t tok;
    iq_t    value;
  } front_beat_t;

  // Back to frame sync
  typedef enum logic [1:0] {
    BackToken  = 2'd0,  // init, abort or void job, passed on
    BackSymbol = 2'd1,
    BackJobEnd = 2'd2
  } back_kind_e;

  typedef struct packed {
    back_kind_e          kind;
    token_t              tok;  // BackToken
    logic [SymbolW-1:0]  index;  // symbol number from the start sample
    iq_t                 value;  // derotated, normalized Q12
    logic [31:0]         tau;  // timing state of the step, Q16.16 MF samples
    logic                timed;  // timing set before the step (BackSymbol)
    logic [PhaseW-1:0]   freq;  // DDS word in use (BackJobEnd)
  } back_beat_t;

  // Cross-stage updates, applied from the context's next job
  typedef struct packed {
    logic [CtxW-1:0]   ctx;
    logic [PhaseW-1:0] delta;  // added to the DDS word
  } freq_update_t;

  // Frame sync to record unit
  typedef struct packed {
    logic [CtxW-1:0]     ctx;
    logic [PayloadW-1:0] addr;  // data symbol number
    logic [2*SoftW-1:0]  data;  // Q nibble high, I nibble low
  } rec_write_t;

  // Record header fields, sent with the finish
  typedef struct packed {
    status_e                 status;
    mode_e                   mode;
    rate_e                   rate;
    logic [1:0]              segment;
    logic [CtxW-1:0]         ctx;
    logic [PayloadW:0]       symbols;
    logic [7:0]              slips;
    logic [1:0]              rotation;
    logic [CountW-1:0]       timestamp;
    logic [7:0]              fraction;
    logic [PhaseW-1:0]       freq;
    logic signed [EsnoW-1:0] esn0;
  } header_t;

  // STATUS AND COUNTER EVENTS, UNITS TO REGISTERS
  typedef struct packed {
    logic peak;
    logic detection;
    logic merge;
    logic out_of_band;
    logic drop;
    logic ignored;
    logic expired;
    logic tone_full;
    logic scan_late;
    logic frame;
  } front_events_t;

  typedef struct packed {
    logic    record;
    status_e status;
    logic    slip;
  } back_events_t;

endpackage
