// Record unit: soft-value buffer, finish queue, record stream and context release.

module cbd_record_out #(
    parameter cbd_pkg::cfg_t Cfg = cbd_pkg::DefaultCfg,
    parameter type rec_write_t = cbd_pkg::rec_write_t,
    parameter type header_t = cbd_pkg::header_t,
    localparam int unsigned CtxW = cbd_pkg::CtxW,
    localparam int unsigned NumContexts = Cfg.num_contexts
) (
    input logic clk_i,
    input logic free_clk_i,  // feeds the row gates of the flop RAMs
    input logic test_en_i,
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,  // also disables the assertions
    // verilator lint_on SYNCASYNCNET

    // SOFT VALUES FROM FRAME SYNC
    input logic       write_i,
    input rec_write_t write_data_i,

    // FINISHES FROM FRAME SYNC
    input  logic    finish_valid_i,
    output logic    finish_ready_o,
    input  header_t finish_i,

    // CONTEXT INIT, CLEARS THE FINISHED BIT
    input logic            init_i,
    input logic [CtxW-1:0] init_ctx_i,

    input logic [NumContexts-1:0][31:0] catchup_i,  // from the scheduler

    // RECORD STREAM
    output logic        m_axis_tvalid_o,
    input  logic        m_axis_tready_i,
    output logic [31:0] m_axis_tdata_o,
    output logic        m_axis_tlast_o,

    // RELEASE TO THE ALLOCATOR AND THE SCHEDULER
    output logic            release_o,
    output logic [CtxW-1:0] release_ctx_o,

    // RECORD EVENTS TO THE REGISTERS
    output logic                    record_o,
    output cbd_pkg::status_e        record_status_o,
    output logic                    record_slip_o,
    output logic             [31:0] record_catchup_o,

    output logic busy_o,   // a record is queued or being sent
    output logic active_o
);

  localparam int unsigned ContextSlots = 2 ** CtxW;
  localparam int unsigned SoftW = cbd_pkg::SoftW;
  localparam int unsigned ByteW = 2 * SoftW;
  localparam int unsigned WordW = 32;
  localparam int unsigned Lanes = WordW / ByteW;  // symbols per RAM word
  localparam int unsigned LaneW = $clog2(Lanes);
  localparam int unsigned SymbolAddrW = $clog2(Cfg.max_payload);
  localparam int unsigned QuadW = SymbolAddrW - LaneW;
  localparam int unsigned QuadCountW = QuadW + 1;
  localparam int unsigned WordAddrW = CtxW + QuadW;
  localparam int unsigned BankDepth = 8192;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned Banks = 2 ** (WordAddrW - BankAddrW);
  localparam int unsigned BankSelW = WordAddrW - BankAddrW;
  localparam int unsigned SymbolsW = cbd_pkg::PayloadW + 1;
  localparam int unsigned HeaderW = $bits(header_t);
  localparam int unsigned RowW = (HeaderW + 1) / 2;
  localparam int unsigned HeaderWords = 8;
  localparam int unsigned HeaderIdxW = $clog2(HeaderWords);
  localparam int unsigned OutDepth = 4;
  localparam int unsigned OutPtrW = $clog2(OutDepth);
  localparam logic [7:0] Sync = 8'hCB;

  if (Banks < 2) begin : g_bank_error
    $error("cbd_record_out: the record RAM needs at least two banks of %0d words", BankDepth);
  end

  // TYPES

  typedef enum logic [2:0] {
    SendIdle    = 3'd0,
    SendContext = 3'd1,
    SendRow0    = 3'd2,
    SendRow1    = 3'd3,
    SendWords   = 3'd4,
    SendDrain   = 3'd5
  } send_state_e;

  typedef enum logic [1:0] {
    ItemHeader = 2'd0,
    ItemRam    = 2'd1,
    ItemLanes  = 2'd2,
    ItemZero   = 2'd3
  } item_e;

  typedef struct packed {
    item_e                 kind;
    logic [HeaderIdxW-1:0] header_word;
    logic                  odd;          // second quad of a BPSK word
    logic                  last;
  } item_t;

  typedef struct packed {
    logic             last;
    logic [WordW-1:0] data;
  } out_entry_t;

  // SOFT-VALUE WRITES

  // The first three bytes of a RAM word wait in per-context lane RAMs, and the fourth write stores
  // the whole word. The last word of a record, when partial, is read from the lanes.
  logic [    LaneW-1:0] write_lane;
  logic                 write_completes;
  logic                 lane_read;
  logic [     CtxW-1:0] lane_read_ctx;
  logic [    ByteW-1:0] lane_rdata       [Lanes-1];
  logic                 flush_q;
  logic [    ByteW-1:0] flush_byte_q;
  logic [WordAddrW-1:0] flush_addr_q;
  logic                 reader_lane_read;
  logic [     CtxW-1:0] send_ctx_q;

  assign write_lane      = write_data_i.addr[LaneW-1:0];
  assign write_completes = write_i && (write_lane == LaneW'(Lanes - 1));
  assign lane_read       = write_completes || reader_lane_read;
  assign lane_read_ctx   = write_completes ? write_data_i.ctx : send_ctx_q;

  for (genvar lane = 0; lane < Lanes - 1; lane++) begin : g_lane
    cbd_sram_2p #(
        .Depth(ContextSlots),
        .Width(ByteW)
    ) u_lane (
        .clk_i(clk_i),
        .free_clk_i(free_clk_i),
        .test_en_i(test_en_i),
        .wen_i(write_i && (write_lane == LaneW'(lane))),
        .waddr_i(write_data_i.ctx),
        .wdata_i(write_data_i.data),
        .ren_i(lane_read),
        .raddr_i(lane_read_ctx),
        .rdata_o(lane_rdata[lane])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flush_q      <= 1'b0;
      flush_byte_q <= '0;
      flush_addr_q <= '0;
    end else begin
      flush_q <= write_completes;
      if (write_completes) begin
        flush_byte_q <= write_data_i.data;
        flush_addr_q <= {write_data_i.ctx, write_data_i.addr[SymbolAddrW-1:LaneW]};
      end
    end
  end

  // RECORD RAM

  logic [    WordW-1:0] flush_word;
  logic                 reader_ram_read;
  logic [WordAddrW-1:0] reader_ram_addr;
  logic [ BankSelW-1:0] read_bank_q;
  logic [    WordW-1:0] bank_rdata      [Banks];

  always_comb begin
    flush_word = {flush_byte_q, ByteW'(0), ByteW'(0), ByteW'(0)};
    for (int unsigned lane = 0; lane < Lanes - 1; lane++) begin
      flush_word[lane*ByteW+:ByteW] = lane_rdata[lane];
    end
  end

  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    logic write_here;
    logic read_here;

    assign write_here = flush_q && (flush_addr_q[WordAddrW-1-:BankSelW] == BankSelW'(bank));
    assign read_here  = reader_ram_read && (reader_ram_addr[WordAddrW-1-:BankSelW] == BankSelW'(bank));

    cbd_sram_1p #(
        .Depth(BankDepth),
        .Width(WordW)
    ) u_bank (
        .clk_i     (clk_i),
        .free_clk_i(free_clk_i),
        .test_en_i (test_en_i),
        .en_i      (write_here || read_here),
        .we_i      (write_here),
        .addr_i    (write_here ? flush_addr_q[BankAddrW-1:0] : reader_ram_addr[BankAddrW-1:0]),
        .wdata_i   (flush_word),
        .rdata_o   (bank_rdata[bank])
    );
  end

  // FINISH QUEUE

  // A finish is kept as two rows of the header RAM, indexed by context, and its context goes
  // into the order queue. Every context has at most one finish waiting, so the queue cannot fill.
  logic [ContextSlots-1:0] finished_q;
  logic                    finish_take;
  logic                    finish_fresh;
  logic                    row1_pending_q;
  logic [        CtxW-1:0] row1_ctx_q;
  logic [        RowW-1:0] row1_data_q;
  logic [      2*RowW-1:0] finish_padded;

  logic                    header_wen;
  logic [          CtxW:0] header_waddr;
  logic [        RowW-1:0] header_wdata;
  logic                    header_ren;
  logic [          CtxW:0] header_raddr;
  logic [        RowW-1:0] header_rdata;

  logic [        CtxW-1:0] order_wptr_q;
  logic [        CtxW-1:0] order_rptr_q;
  logic [          CtxW:0] order_count_q;
  logic                    order_push;
  logic                    order_pop;
  logic [        CtxW-1:0] order_rdata;

  assign finish_ready_o = !row1_pending_q;
  assign finish_take    = finish_valid_i && finish_ready_o;
  assign finish_fresh   = !finished_q[finish_i.ctx] || (init_i && init_ctx_i == finish_i.ctx);
  assign finish_padded  = (2 * RowW)'(finish_i);
  assign order_push     = finish_take && finish_fresh;

  assign header_wen     = order_push || row1_pending_q;
  assign header_waddr   = row1_pending_q ? {row1_ctx_q, 1'b1} : {finish_i.ctx, 1'b0};
  assign header_wdata   = row1_pending_q ? row1_data_q : finish_padded[RowW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finished_q     <= '0;
      row1_pending_q <= 1'b0;
      row1_ctx_q     <= '0;
      row1_data_q    <= '0;
      order_wptr_q   <= '0;
      order_rptr_q   <= '0;
      order_count_q  <= '0;
    end else begin
      if (init_i) begin
        finished_q[init_ctx_i] <= 1'b0;
      end
      row1_pending_q <= order_push;
      if (order_push) begin
        finished_q[finish_i.ctx] <= 1'b1;
        row1_ctx_q               <= finish_i.ctx;
        row1_data_q              <= finish_padded[2*RowW-1:RowW];
        order_wptr_q             <= order_wptr_q + 1'b1;
      end
      if (order_pop) begin
        order_rptr_q <= order_rptr_q + 1'b1;
      end
      order_count_q <= order_count_q + (CtxW + 1)'(order_push) - (CtxW + 1)'(order_pop);
    end
  end

  cbd_sram_2p #(
      .Depth(2 * ContextSlots),
      .Width(RowW)
  ) u_header_ram (
      .clk_i(clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i(test_en_i),
      .wen_i(header_wen),
      .waddr_i(header_waddr),
      .wdata_i(header_wdata),
      .ren_i(header_ren),
      .raddr_i(header_raddr),
      .rdata_o(header_rdata)
  );

  cbd_sram_2p #(
      .Depth(ContextSlots),
      .Width(CtxW)
  ) u_order_ram (
      .clk_i(clk_i),
      .free_clk_i(free_clk_i),
      .test_en_i(test_en_i),
      .wen_i(order_push),
      .waddr_i(order_wptr_q),
      .wdata_i(finish_i.ctx),
      .ren_i(order_pop),
      .raddr_i(order_rptr_q),
      .rdata_o(order_rdata)
  );

  // RECORD SEQUENCE

  send_state_e                  send_state_q;
  header_t                      header_q;
  logic        [      RowW-1:0] row0_q;
  logic        [          31:0] catchup_q;
  logic        [  HeaderIdxW:0] header_next_q;  // header words issued
  logic        [QuadCountW-1:0] quad_next_q;  // quads issued
  logic        [QuadCountW-1:0] quads_total_q;  // quads to issue, with a zero quad to pad BPSK
  logic        [QuadCountW-1:0] quads_data_q;  // quads holding symbols
  logic                         bpsk_q;

  logic                         out_space;
  logic                         issue;
  item_t                        issue_item;
  logic                         issue_blocked;
  logic                         issue_done;
  logic                         quad_full;
  logic                         quad_partial;

  logic                         item_valid_q;
  item_t                        item_q;

  logic                         out_pop;
  logic                         last_pop;
  logic        [    2*RowW-1:0] header_rows;

  assign header_rows = {header_rdata, row0_q};

  if (2 * RowW > HeaderW) begin : g_row_pad
    logic [2*RowW-HeaderW-1:0] unused_pad;
    assign unused_pad = header_rows[2*RowW-1:HeaderW];
  end

  assign order_pop = (send_state_q == SendIdle) && (order_count_q != '0);
  assign header_ren = (send_state_q == SendContext) || (send_state_q == SendRow0);
  assign header_raddr = (send_state_q == SendContext) ? {order_rdata, 1'b0} : {send_ctx_q, 1'b1};

  // Full quads come from the record RAM, a partial last one from the lanes, and past the symbols
  // a BPSK record pads its last word with a zero quad
  assign quad_partial = (quad_next_q + 1'b1 == quads_data_q) && (header_q.symbols[LaneW-1:0] != '0);
  assign quad_full = (quad_next_q < quads_data_q) && !quad_partial;

  always_comb begin
    issue_item       = '0;
    issue_done       = 1'b0;
    issue_blocked    = 1'b0;
    reader_ram_read  = 1'b0;
    reader_lane_read = 1'b0;
    reader_ram_addr  = {send_ctx_q, quad_next_q[QuadW-1:0]};
    if (header_next_q != (HeaderIdxW + 1)'(HeaderWords)) begin
      issue_item.kind = ItemHeader;
      issue_item.header_word = header_next_q[HeaderIdxW-1:0];
      issue_item.last        = (header_next_q == (HeaderIdxW + 1)'(HeaderWords - 1)) &&
          (quads_total_q == '0);
    end else if (quad_next_q != quads_total_q) begin
      issue_item.odd  = quad_next_q[0];
      issue_item.last = (quad_next_q + 1'b1 == quads_total_q);
      if (quad_partial) begin
        issue_item.kind = ItemLanes;
        issue_blocked   = write_completes;
      end else if (quad_full) begin
        issue_item.kind = ItemRam;
        issue_blocked   = flush_q;
      end else begin
        issue_item.kind = ItemZero;
      end
    end else begin
      issue_done = 1'b1;
    end
    issue = (send_state_q == SendWords) && out_space && !issue_blocked && !issue_done;
    reader_ram_read = issue && (issue_item.kind == ItemRam);
    reader_lane_read = issue && (issue_item.kind == ItemLanes);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      send_state_q  <= SendIdle;
      send_ctx_q    <= '0;
      header_q      <= '0;
      row0_q        <= '0;
      catchup_q     <= '0;
      header_next_q <= '0;
      quad_next_q   <= '0;
      quads_total_q <= '0;
      quads_data_q  <= '0;
      bpsk_q        <= 1'b0;
      item_valid_q  <= 1'b0;
      item_q        <= '0;
      read_bank_q   <= '0;
    end else begin
      item_valid_q <= issue;
      if (issue) begin
        item_q      <= issue_item;
        read_bank_q <= reader_ram_addr[WordAddrW-1-:BankSelW];
        if (issue_item.kind == ItemHeader) begin
          header_next_q <= header_next_q + 1'b1;
        end else begin
          quad_next_q <= quad_next_q + 1'b1;
        end
      end

      case (send_state_q)
        SendIdle: begin
          if (order_pop) begin
            send_state_q <= SendContext;
          end
        end
        SendContext: begin
          send_ctx_q   <= order_rdata;
          send_state_q <= SendRow0;
        end
        SendRow0: begin
          row0_q       <= header_rdata;
          send_state_q <= SendRow1;
        end
        SendRow1: begin
          header_t header;
          logic [QuadCountW-1:0] quads;
          logic bpsk;
          header = header_rows[HeaderW-1:0];
          quads  = QuadCountW'((header.symbols + SymbolsW'(Lanes - 1)) >> LaneW);
          bpsk   = (header.mode == cbd_pkg::ModeBpsk) || !Cfg.enable_qpsk;
          header_q      <= header;
          catchup_q     <= catchup_i[send_ctx_q];
          header_next_q <= '0;
          quad_next_q   <= '0;
          quads_data_q  <= quads;
          quads_total_q <= (bpsk && quads[0]) ? quads + 1'b1 : quads;
          bpsk_q        <= bpsk;
          send_state_q  <= SendWords;
        end
        SendWords: begin
          if (issue_done) begin
            send_state_q <= SendDrain;
          end
        end
        SendDrain: begin
          if (last_pop) begin
            send_state_q <= SendIdle;
          end
        end
        default: send_state_q <= SendIdle;
      endcase
    end
  end

  // WORD ASSEMBLY

  logic [    WordW-1:0] header_word;
  logic [    WordW-1:0] quad_data;
  logic [(WordW/2)-1:0] quad_nibbles;  // low nibble of each byte, for BPSK
  logic [(WordW/2)-1:0] low_half_q;
  logic                 item_push;
  logic [    WordW-1:0] item_word;

  always_comb begin
    header_word = '0;
    case (item_q.header_word)
      3'd0: begin
        header_word[31:24] = Sync;
        header_word[23:20] = header_q.status;
        header_word[19:18] = header_q.mode;
        header_word[17]    = header_q.rate;
        header_word[16:15] = header_q.segment;
        header_word[12:8]  = header_q.ctx;
        header_word[7:0]   = 8'(HeaderWords);
      end
      3'd1: begin
        header_word[12:0]  = header_q.symbols;
        header_word[23:16] = header_q.slips;
        header_word[25:24] = header_q.rotation;
      end
      3'd2: header_word = header_q.timestamp[31:0];
      3'd3: header_word = header_q.timestamp[63:32];
      3'd4: header_word[7:0] = header_q.fraction;
      3'd5: header_word = header_q.freq;
      3'd6: header_word[15:0] = header_q.esn0;
      default: header_word = catchup_q;
    endcase
  end

  always_comb begin
    case (item_q.kind)
      ItemRam: quad_data = bank_rdata[read_bank_q];
      ItemLanes: begin
        quad_data = '0;
        for (int unsigned lane = 0; lane < Lanes - 1; lane++) begin
          if (LaneW'(lane) < header_q.symbols[LaneW-1:0]) begin
            quad_data[lane*ByteW+:ByteW] = lane_rdata[lane];
          end
        end
      end
      default: quad_data = '0;
    endcase
    for (int unsigned lane = 0; lane < Lanes; lane++) begin
      quad_nibbles[lane*SoftW+:SoftW] = quad_data[lane*ByteW+:SoftW];
    end
  end

  always_comb begin
    item_push = 1'b0;
    item_word = '0;
    if (item_valid_q) begin
      if (item_q.kind == ItemHeader) begin
        item_push = 1'b1;
        item_word = header_word;
      end else if (!bpsk_q) begin
        item_push = 1'b1;
        item_word = quad_data;
      end else if (item_q.odd) begin
        item_push = 1'b1;
        item_word = {quad_nibbles, low_half_q};
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      low_half_q <= '0;
    end else if (item_valid_q && item_q.kind != ItemHeader && !item_q.odd) begin
      low_half_q <= quad_nibbles;
    end
  end

  // OUTPUT QUEUE

  out_entry_t [OutDepth-1:0] out_q;
  logic       [ OutPtrW-1:0] out_head_q;
  logic       [ OutPtrW-1:0] out_tail_q;
  logic       [   OutPtrW:0] out_count_q;

  // Room for this issue and the word still in assembly
  assign out_space       = (out_count_q + (OutPtrW + 1)'(item_valid_q)) < (OutPtrW + 1)'(OutDepth);
  assign out_pop         = m_axis_tvalid_o && m_axis_tready_i;
  assign last_pop        = out_pop && m_axis_tlast_o;

  assign m_axis_tvalid_o = (out_count_q != '0);
  assign m_axis_tdata_o  = out_q[out_head_q].data;
  assign m_axis_tlast_o  = out_q[out_head_q].last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_q       <= '0;
      out_head_q  <= '0;
      out_tail_q  <= '0;
      out_count_q <= '0;
    end else begin
      if (item_push) begin
        out_q[out_tail_q] <= '{last: item_q.last, data: item_word};
        out_tail_q        <= out_tail_q + 1'b1;
      end
      if (out_pop) begin
        out_head_q <= out_head_q + 1'b1;
      end
      out_count_q <= out_count_q + (OutPtrW + 1)'(item_push) - (OutPtrW + 1)'(out_pop);
    end
  end

  // RELEASE AND EVENTS

  // The release leaves in the cycle the last word is accepted, because the allocator stamps it
  // with that cycle's sample count.
  assign release_o        = last_pop;
  assign release_ctx_o    = send_ctx_q;
  assign record_o         = last_pop;
  assign record_status_o  = header_q.status;
  assign record_slip_o    = header_q.slips != '0;
  assign record_catchup_o = catchup_q;
  assign busy_o           = (send_state_q != SendIdle) || (order_count_q != '0) || row1_pending_q;
  assign active_o         = busy_o || flush_q || item_valid_q || (out_count_q != '0);

  // ASSERTIONS

`ifndef SYNTHESIS
  default clocking @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni); tvalid_held_a :
  assert property (m_axis_tvalid_o && !m_axis_tready_i |=> m_axis_tvalid_o)
  else $error("cbd_record_out: tvalid dropped before tready");

  tdata_stable_a :
  assert property (m_axis_tvalid_o && !m_axis_tready_i |=> $stable(
      {m_axis_tdata_o, m_axis_tlast_o}
  ))
  else $error("cbd_record_out: tdata or tlast changed while held");

  finish_valid_held_a :
  assert property (finish_valid_i && !finish_ready_o |=> finish_valid_i && $stable(finish_i))
  else $error("cbd_record_out: finish withdrawn or changed while waiting");

  order_overflow_a :
  assert property (order_push |-> order_count_q != (CtxW + 1)'(ContextSlots) || order_pop)
  else $error("cbd_record_out: finish queue overflow");

  order_underflow_a :
  assert property (order_pop |-> order_count_q != '0)
  else $error("cbd_record_out: finish queue underflow");

  out_overflow_a :
  assert property (item_push |-> out_count_q != (OutPtrW + 1)'(OutDepth) || out_pop)
  else $error("cbd_record_out: output queue overflow");

  write_range_a :
  assert property (write_i |-> write_data_i.addr < cbd_pkg::PayloadW'(Cfg.max_payload))
  else $error("cbd_record_out: soft value address %0d past the region", write_data_i.addr);

  write_while_sent_a :
  assert property (write_i && send_state_q inside {SendRow1, SendWords, SendDrain} |->
      write_data_i.ctx != send_ctx_q)
  else $error("cbd_record_out: soft value for context %0d while its record is sent", send_ctx_q);

  symbols_range_a :
  assert property (send_state_q == SendWords |-> header_q.symbols <= SymbolsW'(Cfg.max_payload))
  else $error("cbd_record_out: record of %0d symbols", header_q.symbols);

  last_in_drain_a :
  assert property (last_pop |-> send_state_q == SendDrain)
  else $error("cbd_record_out: last word left outside the drain state");

  // Word count of the record on the stream, and the finishes still owed a record
  logic [15:0] stream_words_q;
  logic [15:0] record_words;
  int unsigned owed_q;

  assign record_words = 16'(HeaderWords) + (bpsk_q ? 16'(quads_total_q >> 1) : 16'(quads_total_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_words_q <= '0;
      owed_q         <= 0;
    end else begin
      if (out_pop) begin
        stream_words_q <= m_axis_tlast_o ? '0 : stream_words_q + 1'b1;
      end
      owed_q <= owed_q + (order_push ? 1 : 0) - (release_o ? 1 : 0);
    end
  end

  tlast_position_a :
  assert property (out_pop |-> m_axis_tlast_o == (stream_words_q == record_words - 1'b1))
  else $error("cbd_record_out: tlast on word %0d of %0d", stream_words_q, record_words);

  release_after_record_a :
  assert property (release_o |-> stream_words_q == record_words - 1'b1)
  else $error("cbd_record_out: release after %0d of %0d words", stream_words_q + 1, record_words);

  one_record_per_finish_a :
  assert property (release_o |-> owed_q > 0)
  else $error("cbd_record_out: record without an accepted finish");

  queue_matches_owed_a :
  assert property (owed_q == int'(order_count_q) + int'(send_state_q != SendIdle))
  else $error("cbd_record_out: %0d finishes owed, %0d queued", owed_q, order_count_q);

  // Records owed in finish order, kept apart from the finish queue, each with its context and
  // its length in words
  logic [ContextSlots-1:0] taken_q;  // finish taken since the init
  logic [CtxW-1:0] expect_ctx_q[ContextSlots];
  logic [15:0] expect_words_q[ContextSlots];
  logic [CtxW-1:0] expect_head_q;
  logic [CtxW:0] expect_count_q;
  logic expect_push;
  logic finish_bpsk;
  logic [15:0] finish_words;

  assign expect_push = finish_take &&
      (!taken_q[finish_i.ctx] || (init_i && init_ctx_i == finish_i.ctx));
  assign finish_bpsk = (finish_i.mode == cbd_pkg::ModeBpsk) || !Cfg.enable_qpsk;
  assign finish_words = 16'(HeaderWords) +
      (finish_bpsk ? (16'(finish_i.symbols) + 16'd7) >> 3 : (16'(finish_i.symbols) + 16'd3) >> 2);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q        <= '0;
      expect_head_q  <= '0;
      expect_count_q <= '0;
    end else begin
      if (init_i) begin
        taken_q[init_ctx_i] <= 1'b0;
      end
      if (expect_push) begin
        taken_q[finish_i.ctx] <= 1'b1;
        expect_ctx_q[expect_head_q+CtxW'(expect_count_q)] <= finish_i.ctx;
        expect_words_q[expect_head_q+CtxW'(expect_count_q)] <= finish_words;
      end
      if (release_o) begin
        expect_head_q <= expect_head_q + 1'b1;
      end
      expect_count_q <= expect_count_q + (CtxW + 1)'(expect_push) - (CtxW + 1)'(release_o);
    end
  end

  word_owed_a :
  assert property (m_axis_tvalid_o |-> expect_count_q != '0)
  else $error("cbd_record_out: record word with no finish owed");

  record_order_a :
  assert property (out_pop && stream_words_q == '0 |->
      m_axis_tdata_o[31:24] == Sync && m_axis_tdata_o[12:8] == expect_ctx_q[expect_head_q])
  else
    $error(
        "cbd_record_out: record starts with %h, context %0d owed next",
        m_axis_tdata_o,
        expect_ctx_q[expect_head_q]
    );

  record_whole_a :
  assert property (out_pop |->
      m_axis_tlast_o == (stream_words_q == expect_words_q[expect_head_q] - 1'b1))
  else
    $error(
        "cbd_record_out: tlast %0b on word %0d of %0d",
        m_axis_tlast_o,
        stream_words_q,
        expect_words_q[expect_head_q]
    );

  release_with_last_a :
  assert property (release_o |-> out_pop && m_axis_tlast_o &&
      release_ctx_o == expect_ctx_q[expect_head_q])
  else $error("cbd_record_out: release of context %0d off its last word", release_ctx_o);

  nothing_lost_a :
  assert property (int'(expect_count_q) == int'(order_count_q) + int'(send_state_q != SendIdle))
  else $error("cbd_record_out: %0d records owed, %0d held", expect_count_q, order_count_q);

  record_quiet_a :
  assert property (@(posedge free_clk_i) !active_o && !write_i && !finish_valid_i && !init_i |->
                   !header_wen && !header_ren && !lane_read && !m_axis_tvalid_o && !release_o &&
                   !record_o ##1 !active_o)
  else $error("cbd_record_out: work while the active term and every input valid are low");
`endif

endmodule
