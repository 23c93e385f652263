  localparam int unsigned ObservedBins = 256;

  // FFT output and power of each bin as it enters the window, because the window carries
  // neither past the power stage
  logic signed [15:0] bin_xr   [ObservedBins];
  logic signed [15:0] bin_xi   [ObservedBins];
  logic        [31:0] bin_power[ObservedBins];

  always @(posedge clk) begin
    if (`CBD_SCANNER_INST.u_bins.state_q == 2'd2) begin
      if (`CBD_SCANNER_INST.u_bins.phase_q == 2'd3 && `CBD_SCANNER_INST.u_bins.advance && `CBD_SCANNER_INST.u_bins.read_active) begin
        bin_xr[`CBD_SCANNER_INST.u_bins.read_bin] = `CBD_SCANNER_INST.u_bins.read_xr_q;
        bin_xi[`CBD_SCANNER_INST.u_bins.read_bin] = `CBD_SCANNER_INST.u_bins.read_xi_q;
      end
      if (`CBD_SCANNER_INST.u_bins.phase_q == 2'd2 && `CBD_SCANNER_INST.u_bins.write_history)
        bin_power[`CBD_SCANNER_INST.u_bins.hand_bin_q] = `CBD_SCANNER_INST.u_bins.hand_power_q;
    end
  end

  assign obs_valid = `CBD_SCANNER_INST.u_bins.decide_active && `CBD_SCANNER_INST.u_bins.phase_q == 2'd3 &&
      `CBD_SCANNER_INST.u_bins.commit;
  assign obs_frame = `CBD_SCANNER_INST.frame_q[FrameW-1:0];
  assign obs_learn = `CBD_SCANNER_INST.frame_learn_q;
  assign obs_bin = `CBD_SCANNER_INST.u_bins.center.bin;
  assign obs_xr = bin_xr[obs_bin];
  assign obs_xi = bin_xi[obs_bin];
  assign obs_power = bin_power[obs_bin];
  assign obs_sum = `CBD_SCANNER_INST.u_bins.center.sum;
  assign obs_floor = `CBD_SCANNER_INST.u_bins.floor_valid ? `CBD_SCANNER_INST.u_bins.center.floor : '0;
  assign obs_hot = `CBD_SCANNER_INST.u_bins.hot_q;
  assign obs_alpha = `CBD_SCANNER_INST.u_bins.center.alpha;
  assign obs_near = `CBD_SCANNER_INST.u_bins.near;
  assign obs_peak = `CBD_SCANNER_INST.u_bins.peak_q;
  assign obs_tone = `CBD_SCANNER_INST.u_bins.peak_q ? `CBD_SCANNER_INST.u_bins.tone : '0;

