// Register map, record helpers and the C imports of the top-level testbench.

package cbd_tb_pkg;

  // CHANNEL GENERATOR
  import "DPI-C" function longint cbd_chan_hash(string name);
  import "DPI-C" function int cbd_chan_new(
    string seed_name,
    real   noise_sigma
  );
  import "DPI-C" function void cbd_chan_free(int h);
  import "DPI-C" function int cbd_chan_add_burst(
    int h,
    int mode,
    int rate,
    longint start_sample,
    real timing_frac,
    real rate_ppm,
    real freq_hz,
    real ramp_hz_s,
    real phase_deg,
    real ebn0_db,
    int payload_len,
    int uw,
    int pilot,
    int stop_symbol
  );
  import "DPI-C" function int cbd_chan_add_phase_step(
    int  h,
    int  burst,
    int  symbol,
    real step_deg
  );
  import "DPI-C" function int cbd_chan_set_amp(
    int  h,
    int  burst,
    real amp
  );
  import "DPI-C" function int cbd_chan_add_cw(
    int h,
    real freq_hz,
    real amplitude,
    longint start,
    longint stop
  );
  import "DPI-C" function int cbd_chan_next(
    int h,
    output int i,
    output int q
  );
  import "DPI-C" function longint cbd_chan_index(int h);
  import "DPI-C" function int cbd_chan_num_bursts(int h);
  import "DPI-C" function int cbd_chan_burst_mode(
    int h,
    int burst
  );
  import "DPI-C" function int cbd_chan_burst_rate(
    int h,
    int burst
  );
  import "DPI-C" function int cbd_chan_burst_bit(
    int h,
    int burst,
    int k
  );
  import "DPI-C" function int cbd_chan_burst_nbits(
    int h,
    int burst
  );
  import "DPI-C" function int cbd_chan_burst_nsym(
    int h,
    int burst
  );
  import "DPI-C" function int cbd_chan_burst_data_sym(
    int h,
    int burst,
    int d
  );
  import "DPI-C" function longint cbd_chan_burst_start(
    int h,
    int burst
  );
  import "DPI-C" function longint cbd_chan_burst_end(
    int h,
    int burst
  );
  import "DPI-C" function real cbd_chan_burst_sym_pos(
    int h,
    int burst,
    int symbol
  );
  import "DPI-C" function real cbd_chan_burst_uw_pos(
    int h,
    int burst
  );
  import "DPI-C" function real cbd_chan_burst_amp(
    int h,
    int burst
  );

  // REFERENCE MODEL
  import "DPI-C" function void cbd_model_reset(
    int enable_qpsk,
    int enable_esn0
  );
  import "DPI-C" function int cbd_model_apb_write(
    int addr,
    int data,
    longint stamp,
    int in_tick_cycle
  );
  import "DPI-C" function int cbd_model_apb_write_strb(
    int addr,
    int data,
    int strb,
    longint stamp,
    int in_tick_cycle
  );
  import "DPI-C" function int cbd_model_apb_read(
    int addr,
    output int pslverr
  );
  import "DPI-C" function int cbd_model_read_mask(int addr);
  import "DPI-C" function void cbd_model_sample(
    int i,
    int q
  );
  import "DPI-C" function longint cbd_model_sample_count();
  import "DPI-C" function void cbd_model_flush();
  import "DPI-C" function void cbd_model_release(
    int ctx,
    longint stamp
  );
  import "DPI-C" function int cbd_model_busy();
  import "DPI-C" function int cbd_model_irq();
  import "DPI-C" function int cbd_model_errors();
  import "DPI-C" function string cbd_model_error_text();
  import "DPI-C" function int cbd_model_record_count();
  import "DPI-C" function int cbd_model_record_len(int n);
  import "DPI-C" function int cbd_model_record_word(
    int n,
    int w
  );
  import "DPI-C" function void cbd_model_record_pop();
  import "DPI-C" function int cbd_model_token_count();
  import "DPI-C" function longint cbd_model_token(
    int n,
    int field
  );

  // Fields of cbd_model_token
  localparam int TokenFrame = 0;
  localparam int TokenCtx = 1;
  localparam int TokenStart = 2;
  localparam int TokenFreq = 3;
  localparam int TokenMode = 4;
  localparam int TokenRate = 5;

  // TIMING
  localparam int unsigned NominalSpacing = 833;
  localparam int unsigned ScannerSpacing = 64;
  localparam int unsigned SampleRate = 76800;
  localparam longint FrameStep = 128;
  localparam int unsigned CatchupBoundNominal = 3072;  // 40 ms
  localparam int unsigned RingDepth = 8192;

  // REGISTER MAP
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegBuild = 12'h004;
  localparam logic [11:0] RegCtrl = 12'h008;
  localparam logic [11:0] RegStatus = 12'h00C;
  localparam logic [11:0] RegIrqStatus = 12'h010;
  localparam logic [11:0] RegIrqMask = 12'h014;
  localparam logic [11:0] RegBusy = 12'h018;
  localparam logic [11:0] RegLive = 12'h01C;
  localparam logic [11:0] RegScanCfg = 12'h020;
  localparam logic [11:0] RegScanFreeze = 12'h024;
  localparam logic [11:0] RegMerge = 12'h028;
  localparam logic [11:0] RegGuard = 12'h02C;
  localparam logic [11:0] RegUw = 12'h030;
  localparam logic [11:0] RegPilot = 12'h034;
  localparam logic [11:0] RegSyncThr = 12'h038;
  localparam logic [11:0] RegUwLimit = 12'h03C;
  localparam logic [11:0] RegCarAcq4800 = 12'h040;
  localparam logic [11:0] RegCarTrk4800 = 12'h044;
  localparam logic [11:0] RegTim4800 = 12'h048;
  localparam logic [11:0] RegCarAcq2400 = 12'h04C;
  localparam logic [11:0] RegCarTrk2400 = 12'h050;
  localparam logic [11:0] RegTim2400 = 12'h054;
  localparam logic [11:0] RegSegLow = 12'h080;  // + 16 n
  localparam logic [11:0] RegSegHigh = 12'h084;
  localparam logic [11:0] RegSegCfg = 12'h088;
  localparam logic [11:0] RegSegCommit = 12'h0C0;
  localparam logic [11:0] RegCntClear = 12'h0FC;
  localparam logic [11:0] RegCntPeaks = 12'h100;
  localparam logic [11:0] RegCntDetect = 12'h104;
  localparam logic [11:0] RegCntMerge = 12'h108;
  localparam logic [11:0] RegCntOob = 12'h10C;
  localparam logic [11:0] RegCntDrop = 12'h110;
  localparam logic [11:0] RegCntRecOk = 12'h114;
  localparam logic [11:0] RegCntRecLost = 12'h118;
  localparam logic [11:0] RegCntRecNoUw = 12'h11C;
  localparam logic [11:0] RegCntRecOvr = 12'h120;
  localparam logic [11:0] RegCntSlip = 12'h124;
  localparam logic [11:0] RegCntIgnored = 12'h128;
  localparam logic [11:0] RegCntExpired = 12'h12C;
  localparam logic [11:0] RegCntToneFull = 12'h130;
  localparam logic [11:0] RegCntScanLate = 12'h134;
  localparam logic [11:0] RegCntFrames = 12'h138;
  localparam logic [11:0] RegWorstCatchup = 12'h13C;
  localparam int unsigned Counters = 16;

  localparam logic [31:0] IdValue = 32'hCBD0_0100;
  localparam logic [31:0] UwDefault = 32'h1ACF_FC1D;
  localparam logic [15:0] PilotDefault = 16'h396C;

  localparam int unsigned IrqDrop = 0;
  localparam int unsigned IrqOverrun = 1;
  localparam int unsigned IrqRecord = 2;
  localparam int unsigned IrqLate = 3;

  typedef enum int {
    AccessRo,
    AccessRw,
    AccessW1c,
    AccessWo
  } access_e;

  typedef struct {
    logic [11:0]     addr;
    string           name;
    access_e access;
    logic [31:0]     reset;
    logic [31:0]     mask;   // bits that hold state and read back
  } reg_info_t;

  function automatic string counter_name(int n);
    string names[Counters] = '{
        "CNT_PEAKS",
        "CNT_DETECT",
        "CNT_MERGE",
        "CNT_OOB",
        "CNT_DROP",
        "CNT_REC_OK",
        "CNT_REC_LOST",
        "CNT_REC_NOUW",
        "CNT_REC_OVR",
        "CNT_SLIP",
        "CNT_IGNORED",
        "CNT_EXPIRED",
        "CNT_TONE_FULL",
        "CNT_SCAN_LATE",
        "CNT_FRAMES",
        "WORST_CATCHUP"
    };
    return names[n];
  endfunction

  function automatic logic [31:0] build_value(bit qpsk, bit esn0);
    return {16'(RingDepth / 256), 8'd32, 6'd0, esn0, qpsk};
  endfunction

  // Every register of the map, segment entries included
  function automatic void register_table(bit qpsk, bit esn0, ref reg_info_t registers[$]);
    registers.delete();
    registers.push_back('{RegId, "ID", AccessRo, IdValue, '1});
    registers.push_back('{RegBuild, "BUILD", AccessRo, build_value(qpsk, esn0), '1});
    registers.push_back('{RegCtrl, "CTRL", AccessRw, 32'h0, 32'h3});
    registers.push_back('{RegStatus, "STATUS", AccessRo, 32'h1, 32'h7});
    registers.push_back('{RegIrqStatus, "IRQ_STATUS", AccessW1c, 32'h0, 32'hF});
    registers.push_back('{RegIrqMask, "IRQ_MASK", AccessRw, 32'h0, 32'hF});
    registers.push_back('{RegBusy, "BUSY", AccessRo, 32'h0, '1});
    registers.push_back('{RegLive, "LIVE", AccessRo, 32'h0, '1});
    registers.push_back('{RegScanCfg, "SCAN_CFG", AccessRw, 32'h1004_3050, 32'hFF0F_FFFF});
    registers.push_back('{RegScanFreeze, "SCAN_FREEZE", AccessRw, 32'd48, 32'hFF});
    registers.push_back('{RegMerge, "MERGE", AccessRw, 32'd384, 32'h3FF});
    registers.push_back('{RegGuard, "GUARD", AccessRw, 32'd256, 32'h1FFF});
    registers.push_back('{RegUw, "UW", AccessRw, UwDefault, '1});
    registers.push_back('{RegPilot, "PILOT", AccessRw, 32'(PilotDefault), 32'hFFFF});
    registers.push_back('{RegSyncThr, "SYNC_THR", AccessRw, 32'h0018_3050, 32'hFF_FFFF});
    registers.push_back('{RegUwLimit, "UW_LIMIT", AccessRw, 32'd288, 32'hFFF});
    registers.push_back('{RegCarAcq4800, "CAR_ACQ_4800", AccessRw, 32'h0201_0322, '1});
    registers.push_back('{RegCarTrk4800, "CAR_TRK_4800", AccessRw, 32'h003B_0112, '1});
    registers.push_back('{RegTim4800, "TIM_4800", AccessRw, 32'h03DA_0302, '1});
    registers.push_back('{RegCarAcq2400, "CAR_ACQ_2400", AccessRw, 32'h0201_0322, '1});
    registers.push_back('{RegCarTrk2400, "CAR_TRK_2400", AccessRw, 32'h00E7_021E, '1});
    registers.push_back('{RegTim2400, "TIM_2400", AccessRw, 32'h03DA_0302, '1});
    for (int n = 0; n < 4; n++) begin
      registers.push_back('{RegSegLow + 12'(16 * n), $sformatf("SEG_LOW[%0d]", n), AccessRw, 32'h0,
                          32'hFFFF});
      registers.push_back('{RegSegHigh + 12'(16 * n), $sformatf("SEG_HIGH[%0d]", n), AccessRw,
                          32'h0, 32'hFFFF});
      registers.push_back('{RegSegCfg + 12'(16 * n), $sformatf("SEG_CFG[%0d]", n), AccessRw,
                          32'h0800_0000, 32'h0FFF_000F});
    end
    registers.push_back('{RegSegCommit, "SEG_COMMIT", AccessWo, 32'h0, 32'h0});
    registers.push_back('{RegCntClear, "CNT_CLEAR", AccessWo, 32'h0, 32'h0});
    for (int n = 0; n < Counters; n++) begin
      registers.push_back('{RegCntPeaks + 12'(4 * n), counter_name(n), AccessRo, 32'h0, '1});
    end
  endfunction


  // Registers whose value follows the cycle timing of the block
  function automatic bit timed_register(logic [11:0] addr);
    logic [11:0] word = {addr[11:2], 2'b00};
    return word inside {RegStatus, RegIrqStatus, RegBusy, RegLive} ||
        (word >= RegCntPeaks && word <= RegWorstCatchup);
  endfunction

  // WRITE RULES

  // Eight ones, no run of more than three equal bits, no stretch of more than four alternating bits
  function automatic bit pilot_valid(logic [15:0] pattern);
    int run = 1;
    int alternating = 1;
    int longest_run = 1;
    int longest_alternating = 1;
    for (int i = 14; i >= 0; i--) begin
      if (pattern[i] == pattern[i+1]) begin
        run++;
        alternating = 1;
      end else begin
        alternating++;
        run = 1;
      end
      if (run > longest_run) longest_run = run;
      if (alternating > longest_alternating) longest_alternating = alternating;
    end
    return $countones(pattern) == 8 && longest_run <= 3 && longest_alternating <= 4;
  endfunction

  function automatic bit seg_cfg_valid(logic [31:0] value);
    return value[27:16] != 0 && value[27:16] <= 12'd2048 && value[2:1] != 2'd3;
  endfunction

  function automatic bit seg_edge_valid(logic [31:0] value);
    return value[31:16] == {16{value[15]}};
  endfunction

  // FREQUENCY UNITS

  // Tone in 1/256 bin of 300 Hz
  function automatic int tone_of_hz(real hz);
    return int'($floor(hz * 256.0 / 300.0 + 0.5));
  endfunction

  function automatic real hz_of_word(logic [31:0] word);
    return real'($signed(word)) * real'(SampleRate) / 4294967296.0;
  endfunction

  // RANDOM STREAMS

  // Splitmix64 streams seeded from names, so that a test draws the same stimulus in every simulator
  class cbd_random;
    longint unsigned state;

    function new(string name);
      state = cbd_chan_hash(name);
    endfunction

    function longint unsigned next64();
      longint unsigned z;
      state += 64'h9E37_79B9_7F4A_7C15;
      z = state;
      z = (z ^ (z >> 30)) * 64'hBF58_476D_1CE4_E5B9;
      z = (z ^ (z >> 27)) * 64'h94D0_49BB_1331_11EB;
      return z ^ (z >> 31);
    endfunction

    function logic [31:0] word();
      return 32'(next64() >> 32);
    endfunction

    // Uniform in low to high, both included
    function int unsigned range(int unsigned high, int unsigned low = 0);
      return low + int'((next64() >> 32) % (longint'(high) - longint'(low) + 1));
    endfunction

    function real uniform(real low, real high);
      return low + (high - low) * real'(next64() >> 11) / 9007199254740992.0;
    endfunction
  endclass

  // RECORDS

  localparam logic [7:0] RecordSync = 8'hCB;
  localparam int unsigned RecordOk = 0;
  localparam int unsigned RecordLost = 1;
  localparam int unsigned RecordNoUw = 2;
  localparam int unsigned RecordOverrun = 3;
  localparam int unsigned HeaderWords = 8;

  function automatic int unsigned soft_values(int unsigned mode, int unsigned symbols);
    return (mode == 0) ? symbols : 2 * symbols;
  endfunction

  function automatic int unsigned record_words(int unsigned mode, int unsigned symbols);
    return HeaderWords + (soft_values(mode, symbols) + 7) / 8;
  endfunction

  function automatic string status_name(int unsigned status);
    case (status)
      0: return "OK";
      1: return "LOST";
      2: return "NO_UW";
      3: return "OVERRUN";
      default: return $sformatf("status %0d", status);
    endcase
  endfunction

  class cbd_record;
    logic [31:0] words[$];
    longint unsigned end_cycle;
    longint stamp;  // samples accepted before the last word's cycle

    function int unsigned status();
      return 32'(words[0][23:20]);
    endfunction

    function int unsigned mode();
      return 32'(words[0][19:18]);
    endfunction

    function int unsigned rate();
      return 32'(words[0][17]);
    endfunction

    function int unsigned segment();
      return 32'(words[0][16:15]);
    endfunction

    function int unsigned ctx();
      return 32'(words[0][12:8]);
    endfunction

    function int unsigned symbols();
      return 32'(words[1][12:0]);
    endfunction

    function int unsigned slips();
      return 32'(words[1][23:16]);
    endfunction

    function int unsigned rotation();
      return 32'(words[1][25:24]);
    endfunction

    // Timestamp in 1/256 sample
    function longint timestamp_fine();
      return longint'({words[3], words[2], words[4][7:0]});
    endfunction

    function real timestamp();
      return real'(timestamp_fine()) / 256.0;
    endfunction

    function logic [31:0] frequency();
      return words[5];
    endfunction

    function int esn0();
      return int'($signed(words[6][15:0]));
    endfunction

    function int unsigned catchup();
      return words[7];
    endfunction

    // Soft value n, sign-extended
    function int soft_value(int unsigned n);
      logic [3:0] nibble = words[HeaderWords+n/8][4*(n%8)+:4];
      return int'($signed(nibble));
    endfunction

    function string describe();
      return $sformatf(
          "ctx %0d %s mode %0d rate %0d seg %0d symbols %0d ts %.3f freq %.2f Hz (%08h) esn0 %0d",
          ctx(),
          status_name(
              status()
          ),
          mode(),
          rate(),
          segment(),
          symbols(),
          timestamp(),
          hz_of_word(
              frequency()
          ),
          frequency(),
          esn0()
      );
    endfunction
  endclass

endpackage
