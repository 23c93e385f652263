// Ownership proof harness for the allocator, on a build of four contexts.

module cbd_allocator_formal (
    input logic clk_i,
    input logic rst_ni,

    input logic [cbd_pkg::CountW-1:0] write_count_i,

    input logic           peak_valid_i,
    input cbd_pkg::peak_t peak_i,

    input logic                     release_valid_i,
    input logic [cbd_pkg::CtxW-1:0] release_ctx_i,

    input logic                       alloc_enable_i,
    input logic                [ 9:0] merge_radius_i,
    input logic                [12:0] guard_i,
    input cbd_pkg::segment_t   [ 3:0] segments_i,
    input cbd_pkg::burst_cfg_t [ 1:0] burst_cfg_i,

    input logic token_ready_i
);

  localparam cbd_pkg::cfg_t FormalCfg = '{
      num_contexts: 4,
      ring_depth: 8192,
      max_payload: 2048,
      num_segments: 4,
      num_untracked: 2,
      enable_qpsk: 1'b1,
      enable_esn0: 1'b1
  };
  localparam int unsigned NumContexts = FormalCfg.num_contexts;
  localparam int unsigned NumEntries = FormalCfg.num_contexts + FormalCfg.num_untracked;
  localparam int unsigned FifoW = $clog2(NumContexts);
  localparam int unsigned CtxW = cbd_pkg::CtxW;
  localparam logic [2:0] TrackedState = 3'd2;  // EntryTracked of the allocator's table

  logic                                     peak_ready;
  logic                                     token_valid;
  cbd_pkg::token_t                          token;
  logic                   [NumContexts-1:0] busy;
  cbd_pkg::front_events_t                   events;
  logic                   [            2:0] expired_count;
  logic                                     quiescent;

  cbd_allocator #(
      .Cfg(FormalCfg)
  ) u_dut (
      .clk_i          (clk_i),
      .free_clk_i     (clk_i),
      .test_en_i      (1'b1),
      .rst_ni         (rst_ni),
      .write_count_i  (write_count_i),
      .peak_valid_i   (peak_valid_i),
      .peak_ready_o   (peak_ready),
      .peak_i         (peak_i),
      .release_valid_i(release_valid_i),
      .release_ctx_i  (release_ctx_i),
      .last_word_i    (release_valid_i),
      .alloc_enable_i (alloc_enable_i),
      .merge_radius_i (merge_radius_i),
      .guard_i        (guard_i),
      .segments_i     (segments_i),
      .burst_cfg_i    (burst_cfg_i),
      .token_valid_o  (token_valid),
      .token_ready_i  (token_ready_i),
      .token_o        (token),
      .busy_o         (busy),
      .events_o       (events),
      .expired_count_o(expired_count),
      .quiescent_o    (quiescent),
      .enable_o       ()
  );

  // ENVIRONMENT

  `include "cbd_formal_reset.svh"

  // A release names a busy context that has no release waiting and whose init token has left.
  logic [NumContexts-1:0] pending_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      pending_q <= '0;
    end else begin
      for (int c = 0; c < NumContexts; c++) begin
        pending_q[c] <= (pending_q[c] && busy[c]) || (release_valid_i && release_ctx_i == CtxW'(c));
      end
    end
  end

  always_comb begin
    if (release_valid_i) begin
      assume (32'(release_ctx_i) < NumContexts);
      assume (busy[release_ctx_i[FifoW-1:0]]);
      assume (!pending_q[release_ctx_i[FifoW-1:0]]);
      assume (!(token_valid && token.ctx == release_ctx_i));
    end
  end

`ifdef FORMAL_COVER
  // An allocation needs ten frames with a sighting, at five cycles a frame. The cover task holds
  // the settings at one enabled 4,800-baud segment over the whole band and puts peaks on three
  // tones only, which keeps each step small enough to reach a depth of 60.
  localparam logic signed [cbd_pkg::ToneW-1:0] ToneStep = 16'sd1024;

  always_comb begin
    assume (alloc_enable_i);
    assume (merge_radius_i == 10'd64);
    assume (guard_i == '0);
    assume (write_count_i == 64'h1000);
    assume (burst_cfg_i == '0);
    assume (segments_i[0].enable);
    assume (segments_i[0].rate == cbd_pkg::Rate4800);
    assume (segments_i[0].low == 16'sh8000);
    assume (segments_i[0].high == 16'sh7fff);
    for (int s = 1; s < 4; s++) begin
      assume (!segments_i[s].enable);
    end
    if (peak_valid_i && !peak_i.marker) begin
      assume (peak_i.tone inside {-ToneStep, 16'sd0, ToneStep});
    end
  end
`endif

  // BOOKKEEPING

  logic            [31:0] detections_q;
  logic            [31:0] drops_q;
  logic            [31:0] records_q;
  logic            [31:0] owned;
  logic                   token_hold_q;
  cbd_pkg::token_t        token_q;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      detections_q <= '0;
      drops_q      <= '0;
      records_q    <= '0;
      token_hold_q <= 1'b0;
      token_q      <= '0;
    end else begin
      detections_q <= detections_q + 32'(events.detection);
      drops_q      <= drops_q + 32'(events.drop);
      records_q    <= records_q + 32'(release_valid_i);
      token_hold_q <= token_valid && !token_ready_i;
      token_q      <= token;
    end
  end

  assign owned = $countones(busy & ~pending_q);

  // Contexts in the release queue, and whether two queue slots name one context
  logic [NumContexts-1:0] queued;
  logic                   queue_clash;
  logic                   queue_range;

  always_comb begin
    queued      = '0;
    queue_clash = 1'b0;
    queue_range = 1'b1;
    for (int i = 0; i < NumContexts; i++) begin
      logic [FifoW-1:0] slot;
      slot = u_dut.release_head_q + FifoW'(i);
      if (32'(i) < 32'(u_dut.release_count_q)) begin
        if (32'(u_dut.releases_q[slot].ctx) >= NumContexts) begin
          queue_range = 1'b0;
        end else begin
          if (queued[u_dut.releases_q[slot].ctx[FifoW-1:0]]) begin
            queue_clash = 1'b1;
          end
          queued[u_dut.releases_q[slot].ctx[FifoW-1:0]] = 1'b1;
        end
      end
    end
  end

  // Tracked entries: one per context at most, each on a busy context
  logic tracked_clash;
  logic tracked_idle;

  always_comb begin
    tracked_clash = 1'b0;
    tracked_idle  = 1'b0;
    for (int a = 0; a < NumEntries; a++) begin
      if (u_dut.tones_q[a].state == TrackedState) begin
        if (32'(u_dut.tones_q[a].ctx) >= NumContexts) begin
          tracked_idle = 1'b1;
        end else if (!busy[u_dut.tones_q[a].ctx[FifoW-1:0]]) begin
          tracked_idle = 1'b1;
        end
        for (int b = a + 1; b < NumEntries; b++) begin
          if (u_dut.tones_q[b].state == TrackedState && u_dut.tones_q[b].ctx == u_dut.tones_q[a].ctx) begin
            tracked_clash = 1'b1;
          end
        end
      end
    end
  end

  // PROPERTIES

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      // Ownership
      tracked_unique_a : assert (!tracked_clash);
      tracked_busy_a : assert (!tracked_idle);
      allocation_free_a : assert (!u_dut.token_load || !busy[u_dut.context_index[FifoW-1:0]]);
      balance_a :
      assert (detections_q + 32'(events.detection) ==
                          records_q + drops_q + 32'(events.drop) + owned);

      // Release queue
      queue_fill_a : assert (32'(u_dut.release_count_q) <= NumContexts);
      queue_tail_a :
      assert (u_dut.release_tail_q == u_dut.release_head_q + FifoW'(u_dut.release_count_q));
      queue_range_a : assert (queue_range);
      queue_unique_a : assert (!queue_clash);
      queue_pending_a : assert (queued == (pending_q & busy));

      // Init token
      token_busy_a :
      assert (!token_valid || (32'(token.ctx) < NumContexts && busy[token.ctx[FifoW-1:0]]));
      token_queue_a : assert (!token_valid || !pending_q[token.ctx[FifoW-1:0]]);
      token_held_a : assert (!token_hold_q || (token_valid && token == token_q));
    end
  end

  // REACHABILITY

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      allocation_c : cover (u_dut.token_load);
      release_c : cover (u_dut.release_pop);
      expiry_c : cover (events.expired && expired_count > 3'd1);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{peak_ready, expired_count, quiescent};

endmodule
