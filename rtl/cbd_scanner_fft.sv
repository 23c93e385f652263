// Scanner front half: frame read from the ring, Hann window and the in-place radix-2 FFT.

module cbd_scanner_fft #(
    parameter type req_t = cbd_pkg::ring_req_t,
    parameter type rsp_t = cbd_pkg::ring_rsp_t
) (
    input logic clk_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET
    input logic start_i,
    input  logic [cbd_pkg::CountW-1:0] base_i,  // first sample of the frame, from the cycle after start
    output logic done_o,

    // Frame sample reads
    output logic ring_req_valid_o,
    input  logic ring_req_ready_i,
    output req_t ring_req_o,
    input  logic ring_rsp_valid_i,
    input  rsp_t ring_rsp_i,

    // FFT work RAM
    output logic        ram_en_o,
    output logic        ram_we_o,
    output logic [ 7:0] ram_addr_o,
    output logic [31:0] ram_wdata_o,
    input  logic [31:0] ram_rdata_i,

    // Shared multiplier
    output logic signed [16:0] mul_a_o,
    output logic signed [16:0] mul_b_o,
    input  logic signed [33:0] mul_p_i
);

  import cbd_pkg::*;
  import cbd_tables_pkg::*;

  localparam int unsigned Points = 256;
  localparam int unsigned AddrW = $clog2(Points);
  localparam int unsigned IndexW = AddrW - 1;  // butterfly within a stage
  localparam int unsigned StageW = 3;
  localparam int unsigned SlotW = StageW + IndexW + 1;
  localparam int unsigned Butterflies = Points / 2 * 8;
  localparam int unsigned WriteLag = 2;  // slots from the reads of a butterfly to its writes
  localparam int unsigned LastSlot = Butterflies + WriteLag - 1;
  localparam int unsigned ValueW = 16;
  localparam int unsigned OperandW = 17;
  localparam int unsigned ProductW = 34;
  localparam int unsigned WindowShift = 13;
  localparam int unsigned TwiddleShift = 15;
  localparam int unsigned SumW = ProductW + 1;
  localparam int unsigned RotatedW = SumW - TwiddleShift;
  localparam int unsigned UpperW = RotatedW + 1;
  localparam int unsigned FillW = AddrW + 1;  // counts 0 to 256
  localparam int unsigned HalfW = AddrW - 1;  // frames start every 128 samples
  localparam int unsigned BaseW = CountW - HalfW;
  localparam int unsigned BaseLowW = BaseW / 2;
  localparam int unsigned Credits = 2;

  typedef enum logic [1:0] {
    FftIdle,
    FftLoad,
    FftButterfly,
    FftDone
  } state_e;

  typedef struct packed {
    logic signed [ValueW-1:0] im;
    logic signed [ValueW-1:0] re;
  } value_t;

  state_e             state_q;

  // LOAD: READS

  logic   [FillW-1:0] requested_q;
  logic   [FillW-1:0] windowed_q;
  logic   [      1:0] in_flight_q;  // granted and not yet windowed
  logic               grant;
  logic               consume;

  assign ring_req_valid_o = (state_q == FftLoad) && !requested_q[AddrW] &&
                            (in_flight_q < 2'(Credits));
  assign grant = ring_req_valid_o && ring_req_ready_i;

  // The base is a multiple of half a frame, so a request index is the base or the next half-frame
  // step above the low bits of the request count. This keeps a long sum out of the ring's grant.
  // The next step is formed over two cycles, low half and then high half with its carry, and is
  // first used 128 requests after the start.
  logic [BaseLowW:0] next_low_q;  // with the carry on top
  logic [BaseW-1:BaseLowW] next_high_q;

  always_ff @(posedge clk_i) begin
    next_low_q  <= {1'b0, base_i[HalfW+:BaseLowW]} + 1'b1;
    next_high_q <= base_i[CountW-1:HalfW+BaseLowW] + (BaseW - BaseLowW)'(next_low_q[BaseLowW]);
  end

  assign ring_req_o.index = {
    requested_q[HalfW] ? {next_high_q, next_low_q[BaseLowW-1:0]} : base_i[CountW-1:HalfW],
    requested_q[HalfW-1:0]
  };

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      requested_q <= '0;
      in_flight_q <= '0;
    end else begin
      if (start_i) begin
        requested_q <= '0;
      end else if (grant) begin
        requested_q <= requested_q + 1'b1;
      end
      in_flight_q <= in_flight_q + 2'(grant) - 2'(consume);
    end
  end

  // LOAD: RESPONSE QUEUE

  sample_t       queue_q       [Credits];
  logic          queue_wr_q;
  logic          queue_rd_q;
  logic    [1:0] queue_count_q;
  sample_t       queue_head;

  assign queue_head = queue_q[queue_rd_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_wr_q    <= 1'b0;
      queue_rd_q    <= 1'b0;
      queue_count_q <= '0;
    end else begin
      if (ring_rsp_valid_i) begin
        queue_wr_q <= !queue_wr_q;
      end
      if (consume) begin
        queue_rd_q <= !queue_rd_q;
      end
      queue_count_q <= queue_count_q + 2'(ring_rsp_valid_i) - 2'(consume);
    end
  end

  always_ff @(posedge clk_i) begin
    if (ring_rsp_valid_i) begin
      queue_q[queue_wr_q] <= ring_rsp_i.sample;
    end
  end

  // LOAD: WINDOW

  // Two cycles a sample on the shared multiplier, I then Q. The Q cycle writes the windowed
  // pair to the bit-reversed address.
  logic                     window_q_phase_q;
  logic signed [ValueW-1:0] windowed_i_q;
  logic                     window_busy;
  logic        [ AddrW-1:0] window_index;
  logic        [ AddrW-1:0] window_addr;
  logic signed [ValueW-1:0] window_value;

  assign window_busy = (state_q == FftLoad) && (queue_count_q != '0);
  assign window_index = windowed_q[AddrW-1:0];
  assign consume = window_busy && window_q_phase_q;
  assign window_value = ValueW'((mul_p_i + (ProductW'(1) <<< (WindowShift - 1))) >>> WindowShift);

  always_comb begin
    for (int bit_index = 0; bit_index < AddrW; bit_index++) begin
      window_addr[bit_index] = window_index[AddrW-1-bit_index];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_q_phase_q <= 1'b0;
      windowed_q       <= '0;
    end else begin
      if (start_i) begin
        window_q_phase_q <= 1'b0;
        windowed_q       <= '0;
      end else if (window_busy) begin
        window_q_phase_q <= !window_q_phase_q;
        if (window_q_phase_q) begin
          windowed_q <= windowed_q + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (window_busy && !window_q_phase_q) begin
      windowed_i_q <= window_value;
    end
  end

  // The coefficient is looked up a sample ahead, which keeps the table off the multiplier's path
  logic [ValueW-1:0] hann_q;

  always_ff @(posedge clk_i) begin
    if (start_i) begin
      hann_q <= HANN[0];
    end else if (consume) begin
      hann_q <= HANN[window_index+1'b1];
    end
  end

  // BUTTERFLIES

  // Slot n reads butterfly n in phases 0 and 1, turns butterfly n - 1 through the multiplier
  // and writes butterfly n - 2 in phases 2 and 3. The first butterflies of a stage touch
  // addresses that the previous stage wrote long before, so no drain is needed between stages.
  // Each product is registered and summed a cycle later, which keeps the adder off the
  // multiplier's path, so the outputs of butterfly n - 2 are formed in phase 0 of slot n.
  logic        [   SlotW-1:0] slot_q;
  logic        [         1:0] phase_q;
  logic                       read_slot;
  logic                       write_slot;
  logic        [  StageW-1:0] stage;
  logic        [  IndexW-1:0] index;
  logic        [   AddrW-1:0] low_mask;
  logic        [   AddrW-1:0] addr_a;
  logic        [   AddrW-1:0] addr_b;
  logic        [  IndexW-1:0] twiddle_index;
  logic signed [  ValueW-1:0] cosine_q;
  logic signed [  ValueW-1:0] sine_q;
  value_t                     a_q;
  value_t                     a_hold_q;
  value_t                     b_q;
  logic        [   AddrW-1:0] next_a_q;
  logic        [   AddrW-1:0] next_b_q;
  logic        [   AddrW-1:0] write_a_q;
  logic        [   AddrW-1:0] write_b_q;
  logic signed [ProductW-1:0] product_q;
  logic signed [    SumW-1:0] real_sum_q;  // br C + bi S
  logic signed [    SumW-1:0] imag_sum_q;  // bi C - br S
  logic signed [RotatedW-1:0] rotated_re;
  logic signed [RotatedW-1:0] rotated_im;
  logic signed [  UpperW-1:0] upper_re;
  logic signed [  UpperW-1:0] upper_im;
  logic signed [  UpperW-1:0] lower_re;
  logic signed [  UpperW-1:0] lower_im;
  value_t                     out_a_q;
  value_t                     out_b_q;

  assign read_slot = !slot_q[SlotW-1];
  assign write_slot = slot_q >= SlotW'(WriteLag);
  assign stage = slot_q[IndexW+:StageW];
  assign index = slot_q[IndexW-1:0];

  // Address a has bit s clear and b = a + 2^s, the twiddle is (a mod 2^s) << (7 - s)
  assign low_mask = (AddrW'(1) << stage) - 1'b1;
  assign addr_a = ((AddrW'(index) & ~low_mask) << 1) | (AddrW'(index) & low_mask);
  assign addr_b = addr_a | (AddrW'(1) << stage);
  assign twiddle_index = (index & low_mask[IndexW-1:0]) << (StageW'(IndexW) - stage);

  assign rotated_re = RotatedW'((real_sum_q + (SumW'(1) <<< (TwiddleShift - 1))) >>> TwiddleShift);
  assign rotated_im = RotatedW'((imag_sum_q + (SumW'(1) <<< (TwiddleShift - 1))) >>> TwiddleShift);
  assign upper_re = UpperW'(a_hold_q.re) + UpperW'(rotated_re);
  assign upper_im = UpperW'(a_hold_q.im) + UpperW'(rotated_im);
  assign lower_re = UpperW'(a_hold_q.re) - UpperW'(rotated_re);
  assign lower_im = UpperW'(a_hold_q.im) - UpperW'(rotated_im);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q  <= '0;
      phase_q <= '0;
    end else if (state_q != FftButterfly) begin
      slot_q  <= '0;
      phase_q <= '0;
    end else begin
      phase_q <= phase_q + 1'b1;
      if (phase_q == 2'd3) begin
        slot_q <= slot_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == FftButterfly) begin
      product_q <= mul_p_i;
      unique case (phase_q)
        2'd0: begin
          real_sum_q <= SumW'(product_q);
          a_hold_q   <= a_q;
          out_a_q.re <= ValueW'(upper_re >>> 1);
          out_a_q.im <= ValueW'(upper_im >>> 1);
          out_b_q.re <= ValueW'(lower_re >>> 1);
          out_b_q.im <= ValueW'(lower_im >>> 1);
        end
        2'd1: begin
          a_q        <= ram_rdata_i;
          real_sum_q <= real_sum_q + SumW'(product_q);
        end
        2'd2: begin
          b_q        <= ram_rdata_i;
          imag_sum_q <= SumW'(product_q);
          cosine_q   <= TWIDDLE_COS[twiddle_index];
          sine_q     <= TWIDDLE_SIN[twiddle_index];
        end
        2'd3: begin
          imag_sum_q <= imag_sum_q - SumW'(product_q);
          next_a_q   <= addr_a;
          next_b_q   <= addr_b;
          write_a_q  <= next_a_q;
          write_b_q  <= next_b_q;
        end
      endcase
    end
  end

  // SEQUENCE

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= FftIdle;
    end else begin
      unique case (state_q)
        FftIdle: begin
          if (start_i) begin
            state_q <= FftLoad;
          end
        end
        FftLoad: begin
          if (consume && window_index == AddrW'(Points - 1)) begin
            state_q <= FftButterfly;
          end
        end
        FftButterfly: begin
          if (phase_q == 2'd3 && slot_q == SlotW'(LastSlot)) begin
            state_q <= FftDone;
          end
        end
        FftDone: begin
          state_q <= FftIdle;
        end
      endcase
    end
  end

  assign done_o = (state_q == FftDone);

  // RAM AND MULTIPLIER

  always_comb begin
    ram_en_o    = 1'b0;
    ram_we_o    = 1'b0;
    ram_addr_o  = addr_a;
    ram_wdata_o = out_a_q;
    mul_a_o     = OperandW'(queue_head.i);
    mul_b_o     = {1'b0, hann_q};
    if (state_q == FftLoad) begin
      if (window_q_phase_q) begin
        mul_a_o = OperandW'(queue_head.q);
      end
      ram_en_o    = consume;
      ram_we_o    = 1'b1;
      ram_addr_o  = window_addr;
      ram_wdata_o = {window_value, windowed_i_q};
    end else if (state_q == FftButterfly) begin
      unique case (phase_q)
        2'd0: begin
          ram_en_o = read_slot;
          mul_a_o  = OperandW'(b_q.im);
          mul_b_o  = OperandW'(sine_q);
        end
        2'd1: begin
          ram_en_o   = read_slot;
          ram_addr_o = addr_b;
          mul_a_o    = OperandW'(b_q.im);
          mul_b_o    = OperandW'(cosine_q);
        end
        2'd2: begin
          ram_en_o    = write_slot;
          ram_we_o    = 1'b1;
          ram_addr_o  = write_a_q;
          ram_wdata_o = out_a_q;
          mul_a_o     = OperandW'(b_q.re);
          mul_b_o     = OperandW'(sine_q);
        end
        2'd3: begin
          ram_en_o    = write_slot;
          ram_we_o    = 1'b1;
          ram_addr_o  = write_b_q;
          ram_wdata_o = out_b_q;
          mul_a_o     = OperandW'(b_q.re);
          mul_b_o     = OperandW'(cosine_q);
        end
      endcase
    end
  end

  // A lapped frame sample cannot occur at the guaranteed scanner rate and is used as read
  logic unused_lapped;
  assign unused_lapped = ring_rsp_i.lapped;

  // ASSERTIONS

`ifndef SYNTHESIS
  request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ring_req_valid_o && !ring_req_ready_i |=> ring_req_valid_o && $stable(
      ring_req_o
  ))
  else $error("cbd_scanner_fft: ring request dropped or changed while waiting");

  response_expected_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ring_rsp_valid_i |-> state_q == FftLoad && queue_count_q < 2'(Credits))
  else $error("cbd_scanner_fft: ring response without a request or queue space");

  request_index_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ring_req_valid_o |-> ring_req_o.index == base_i + CountW'(requested_q))
  else $error("cbd_scanner_fft: request index %0d off the frame base", ring_req_o.index);

  credits_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_flight_q <= 2'(Credits))
  else $error("cbd_scanner_fft: more reads in flight than queue entries");

  start_when_idle_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) start_i |-> state_q == FftIdle)
  else $error("cbd_scanner_fft: start while busy");

  load_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == FftLoad ##1 state_q == FftButterfly
                   |-> requested_q == FillW'(Points) && in_flight_q == '0)
  else $error("cbd_scanner_fft: butterflies started before the whole frame was windowed");

  // The scaling keeps every value within 16 bits, so the dropped top bit is a sign copy
  values_in_range_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == FftButterfly && phase_q == 2'd0 && slot_q >= SlotW'(2)
                   && slot_q <= SlotW'(Butterflies + 1)
                   |-> upper_re[UpperW-1:ValueW] inside {'0, '1}
                   && upper_im[UpperW-1:ValueW] inside {'0, '1}
                   && lower_re[UpperW-1:ValueW] inside {'0, '1}
                   && lower_im[UpperW-1:ValueW] inside {'0, '1})
  else $error("cbd_scanner_fft: butterfly output leaves 16 bits");

  // No work left, for the quiet check of the scanner
  logic idle;

  assign idle = state_q == FftIdle && in_flight_q == '0 && queue_count_q == '0;
`endif

endmodule
