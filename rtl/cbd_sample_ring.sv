// Sample ring with the input stream, the sample count, the frame tick and a shared read port.

module cbd_sample_ring #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type req_t = cbd_pkg::ring_req_t,
    parameter type rsp_t = cbd_pkg::ring_rsp_t
) (
    input logic clk_i,
    input logic test_en_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET

    // Sample input
    input  logic        s_axis_tvalid_i,
    output logic        s_axis_tready_o,
    input  logic [31:0] s_axis_tdata_i,

    // Sample count and frame tick
    output logic [cbd_pkg::CountW-1:0] count_o,
    output logic                       tick_o,
    output logic                       tick_due_o,  // the next accepted sample is a tick
    output logic [cbd_pkg::FrameW-1:0] frame_o,

    // Scanner reads
    input  logic scan_req_valid_i,
    output logic scan_req_ready_o,
    input  req_t scan_req_i,
    output logic scan_rsp_valid_o,
    output rsp_t scan_rsp_o,

    // Job fetch reads
    input  logic fetch_req_valid_i,
    output logic fetch_req_ready_o,
    input  req_t fetch_req_i,
    output logic fetch_rsp_valid_o,
    output rsp_t fetch_rsp_o
);

  import cbd_pkg::*;

  localparam int unsigned Depth = Cfg.ring_depth;
  localparam int unsigned AddrW = $clog2(Depth);
  localparam int unsigned WordW = 32;
  localparam int unsigned FrameStepW = 7;  // a frame starts every 128 samples
  localparam int unsigned QLsb = 16;  // Q field of the input word
  localparam int unsigned PartW = 16;  // part of the sample count
  localparam int unsigned Parts = CountW / PartW;

  typedef enum logic {
    ClientScan  = 1'b0,
    ClientFetch = 1'b1
  } client_e;

  // INPUT AND WRITE STAGE

  logic                 accept;
  logic    [CountW-1:0] count_q;
  logic                 write_q;
  logic    [ AddrW-1:0] write_addr_q;
  sample_t              write_sample_q;
  sample_t              input_sample;
  logic                 tick_due;

  // Ready follows the synchronized reset, so the first cycle after reset already accepts
  assign s_axis_tready_o = rst_ni;
  assign accept = s_axis_tvalid_i && s_axis_tready_o;

  assign input_sample.i = s_axis_tdata_i[SampleW-1:0];
  assign input_sample.q = s_axis_tdata_i[QLsb+:SampleW];

  // The count is kept in parts of 16 bits, so that the input valid only enables short sums. A
  // part steps with the sample after the one that fills every part below it. The fill of the
  // lowest part is flagged one sample ahead.
  logic [PartW-1:0] count_part_q                        [Parts];
  logic             low_full_q;  // lowest part all ones
  logic [Parts-1:0] part_step;

  always_comb begin
    logic carry;
    part_step[0] = accept;
    carry = accept && low_full_q;
    for (int part = 1; part < Parts; part++) begin
      part_step[part] = carry;
      carry = carry && (&count_part_q[part]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_part_q <= '{default: '0};
      low_full_q   <= 1'b0;
      write_q      <= 1'b0;
    end else begin
      write_q <= accept;
      if (accept) begin
        low_full_q <= count_part_q[0] == PartW'(2 ** PartW - 2);
      end
      for (int part = 0; part < Parts; part++) begin
        if (part_step[part]) begin
          count_part_q[part] <= count_part_q[part] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    for (int part = 0; part < Parts; part++) begin
      count_q[part*PartW+:PartW] = count_part_q[part];
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept) begin
      write_addr_q   <= count_q[AddrW-1:0];
      write_sample_q <= input_sample;
    end
  end

  // FRAME TICK

  // Sample 128 f + 255 is the last of frame f, so the tick falls on a count of 127 modulo 128
  // from the second frame step on
  assign tick_due = (&count_q[FrameStepW-1:0]) && (|count_q[CountW-1:FrameStepW]);
  assign tick_o = accept && tick_due;
  assign tick_due_o = tick_due;
  assign frame_o = count_q[FrameStepW+:FrameW] - 1'b1;
  assign count_o = count_q;

  // READ ARBITER

  logic    scan_ready;
  logic    fetch_ready;
  logic    port_free;
  client_e priority_q;
  logic    grant_scan;
  logic    grant_fetch;
  logic    read;
  req_t    read_req;
  logic    read_lapped;

  assign port_free = !write_q;
  assign scan_ready = scan_req_valid_i;
  assign fetch_ready = fetch_req_valid_i;

  assign grant_scan = port_free && scan_ready && (!fetch_ready || priority_q == ClientScan);
  assign grant_fetch = port_free && fetch_ready && (!scan_ready || priority_q == ClientFetch);
  assign read = grant_scan || grant_fetch;
  assign read_req = grant_fetch ? fetch_req_i : scan_req_i;
  // Lapped reads lie below the count less the depth. Its part above the ring address is kept as
  // a register, loaded with the old count at each step of that part, so no subtraction is needed.
  // Both clients are compared before the grant picks one.
  logic                    count_past_depth;
  logic [CountW-AddrW-1:0] lap_high_q;  // count_q[CountW-1:AddrW] - 1
  logic [      CountW-1:0] lap_limit;
  logic                    scan_lapped;
  logic                    fetch_lapped;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lap_high_q <= '1;
    end else if (accept && (&count_q[AddrW-1:0])) begin
      lap_high_q <= count_q[CountW-1:AddrW];
    end
  end

  assign count_past_depth = |count_q[CountW-1:AddrW];
  assign lap_limit = {lap_high_q, count_q[AddrW-1:0]};
  assign scan_lapped = scan_req_i.index < lap_limit;
  assign fetch_lapped = fetch_req_i.index < lap_limit;
  assign read_lapped = count_past_depth && (grant_fetch ? fetch_lapped : scan_lapped);

  assign scan_req_ready_o = grant_scan;
  assign fetch_req_ready_o = grant_fetch;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_q <= ClientScan;
    end else if (grant_scan) begin
      priority_q <= ClientFetch;
    end else if (grant_fetch) begin
      priority_q <= ClientScan;
    end
  end

  // RING RAM

  logic             ram_en;
  logic [AddrW-1:0] ram_addr;
  logic [WordW-1:0] ram_wdata;
  logic [WordW-1:0] ram_rdata;

  assign ram_en = write_q || read;
  assign ram_addr = write_q ? write_addr_q : read_req.index[AddrW-1:0];
  assign ram_wdata = WordW'(write_sample_q);

  cbd_sram_1p #(
      .Depth(Depth),
      .Width(WordW)
  ) u_ram (
      .clk_i     (clk_i),
      .free_clk_i(clk_i),
      .test_en_i (test_en_i),
      .en_i      (ram_en),
      .we_i      (write_q),
      .addr_i    (ram_addr),
      .wdata_i   (ram_wdata),
      .rdata_o   (ram_rdata)
  );

  // RESPONSES

  logic scan_rsp_q;
  logic fetch_rsp_q;
  logic lapped_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scan_rsp_q  <= 1'b0;
      fetch_rsp_q <= 1'b0;
      lapped_q    <= 1'b0;
    end else begin
      scan_rsp_q  <= grant_scan;
      fetch_rsp_q <= grant_fetch;
      if (read) begin
        lapped_q <= read_lapped;
      end
    end
  end

  assign scan_rsp_valid_o   = scan_rsp_q;
  assign fetch_rsp_valid_o  = fetch_rsp_q;
  assign scan_rsp_o.sample  = ram_rdata[$bits(sample_t)-1:0];
  assign scan_rsp_o.lapped  = lapped_q;
  assign fetch_rsp_o.sample = ram_rdata[$bits(sample_t)-1:0];
  assign fetch_rsp_o.lapped = lapped_q;

  logic unused_bits;
  assign unused_bits = ^{s_axis_tdata_i[31:QLsb+SampleW], s_axis_tdata_i[QLsb-1:SampleW],
                         ram_rdata[WordW-1:$bits(
      sample_t
  )]};

  // ASSERTIONS

`ifndef SYNTHESIS
  if (Depth != 2 ** AddrW || Depth < 256) begin : g_depth_error
    $error("cbd_sample_ring: ring_depth must be a power of two of at least 256");
  end

  // The sampled reset in the antecedent covers the release edge, where disable iff already sees
  // the new reset value but tready is still sampled low.
  no_lost_sample_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rst_ni && s_axis_tvalid_i |-> s_axis_tready_o)
  else $error("cbd_sample_ring: input sample not accepted");

  count_step_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) accept |=> count_q == $past(
      count_q
  ) + 1'b1)
  else $error("cbd_sample_ring: count did not step by one on a sample");

  lap_limit_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lap_limit == count_q - CountW'(Depth))
  else $error("cbd_sample_ring: lap limit %0d at count %0d", lap_limit, count_q);

  // Neither client asks for a sample before it is counted, so the arbiter does not compare
  // indices with the count
  scan_request_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_req_valid_i |-> scan_req_i.index < count_q)
  else
    $error(
        "cbd_sample_ring: scanner request for sample %0d at write count %0d",
        $sampled(
            scan_req_i.index
        ),
        $sampled(
            count_q
        )
    );

  fetch_request_written_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_req_valid_i |-> fetch_req_i.index < count_q)
  else
    $error(
        "cbd_sample_ring: fetch request for sample %0d at write count %0d",
        $sampled(
            fetch_req_i.index
        ),
        $sampled(
            count_q
        )
    );

  read_not_during_write_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) read |-> !write_q)
  else $error("cbd_sample_ring: read in a write cycle");

  one_grant_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(grant_scan && grant_fetch))
  else $error("cbd_sample_ring: both clients granted");

  scan_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_scan |=> scan_rsp_valid_o)
  else $error("cbd_sample_ring: scanner read without a response");

  scan_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_rsp_valid_o |-> $past(grant_scan))
  else $error("cbd_sample_ring: scanner response without a read");

  fetch_response_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) grant_fetch |=> fetch_rsp_valid_o)
  else $error("cbd_sample_ring: fetch read without a response");

  fetch_request_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fetch_rsp_valid_o |-> $past(grant_fetch))
  else $error("cbd_sample_ring: fetch response without a read");

  scan_request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   scan_req_valid_i && !scan_req_ready_o |=> scan_req_valid_i && $stable(
      scan_req_i
  ))
  else $error("cbd_sample_ring: scanner request dropped or changed while waiting");

  fetch_request_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fetch_req_valid_i && !fetch_req_ready_o
                   |=> fetch_req_valid_i && $stable(
      fetch_req_i
  ))
  else $error("cbd_sample_ring: fetch request dropped or changed while waiting");

  alternate_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_scan ##1 (port_free && scan_ready && fetch_ready) |-> grant_fetch)
  else $error("cbd_sample_ring: fetch not served after the scanner while both waited");

  alternate_back_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_fetch ##1 (port_free && scan_ready && fetch_ready) |-> grant_scan)
  else $error("cbd_sample_ring: scanner not served after the fetch while both waited");

  input_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {s_axis_tvalid_i, scan_req_valid_i, fetch_req_valid_i}
  ))
  else $error("cbd_sample_ring: unknown valid");
`endif

endmodule
