// Proof harness for the record unit with finishes on four contexts.

module cbd_record_out_formal (
    input logic clk_i,
    input logic rst_ni,

    input logic                write_i,
    input cbd_pkg::rec_write_t write_data_i,

    input logic             finish_valid_i,
    input cbd_pkg::header_t finish_i,

    input logic                     init_i,
    input logic [cbd_pkg::CtxW-1:0] init_ctx_i,

    input logic [3:0][31:0] catchup_i,

    input logic m_axis_tready_i
);

  import cbd_pkg::*;

  localparam cfg_t FormalCfg = '{
      num_contexts: 4,
      ring_depth: 8192,
      max_payload: 2048,
      num_segments: 4,
      num_untracked: 16,
      enable_qpsk: 1'b1,
      enable_esn0: 1'b1
  };
  localparam int unsigned Contexts = FormalCfg.num_contexts;
  localparam int unsigned IndexW = $clog2(Contexts);
  localparam int unsigned MaxSymbols = 12;  // records of up to 11 words
  localparam int unsigned HeaderWords = 8;

  logic               finish_ready;
  logic               tvalid;
  logic    [    31:0] tdata;
  logic               tlast;
  logic               release_pulse;
  logic    [CtxW-1:0] release_ctx;
  logic               record_event;
  status_e            record_status;
  logic    [    31:0] record_catchup;
  logic               busy;

  cbd_record_out #(
      .Cfg(FormalCfg)
  ) u_dut (
      .clk_i           (clk_i),
      .free_clk_i      (clk_i),
      .test_en_i       (1'b1),
      .rst_ni          (rst_ni),
      .write_i         (write_i),
      .write_data_i    (write_data_i),
      .finish_valid_i  (finish_valid_i),
      .finish_ready_o  (finish_ready),
      .finish_i        (finish_i),
      .init_i          (init_i),
      .init_ctx_i      (init_ctx_i),
      .catchup_i       (catchup_i),
      .m_axis_tvalid_o (tvalid),
      .m_axis_tready_i (m_axis_tready_i),
      .m_axis_tdata_o  (tdata),
      .m_axis_tlast_o  (tlast),
      .release_o       (release_pulse),
      .release_ctx_o   (release_ctx),
      .record_o        (record_event),
      .record_status_o (record_status),
      .record_catchup_o(record_catchup),
      .busy_o          (busy),
      .active_o        ()
  );

  // ENVIRONMENT

  `include "cbd_formal_reset.svh"

  // Reference queue of the records owed, in the order their finishes were taken
  logic    [  IndexW-1:0] owed_ctx_q                                             [Contexts];
  logic    [        15:0] owed_words_q                                           [Contexts];
  logic    [  IndexW-1:0] owed_head_q;
  logic    [    IndexW:0] owed_count_q;
  logic    [Contexts-1:0] done_q;  // finish taken since the init
  logic    [Contexts-1:0] owed_q;  // record owed and not yet released
  logic                   finish_hold_q;
  header_t                finish_q;
  logic    [        15:0] word_q;  // words of the current record accepted so far
  logic                   released_q;  // a record has been released since reset

  logic                   finish_take;
  logic                   finish_fresh;
  logic    [  IndexW-1:0] finish_index;
  logic    [  IndexW-1:0] init_index;
  logic    [        15:0] finish_words;
  logic                   out_pop;
  logic    [  IndexW-1:0] head_slot;

  assign finish_take = finish_valid_i && finish_ready;
  assign finish_index = finish_i.ctx[IndexW-1:0];
  assign init_index = init_ctx_i[IndexW-1:0];
  assign finish_fresh = !done_q[finish_index] || (init_i && init_index == finish_index);
  assign out_pop = tvalid && m_axis_tready_i;
  assign head_slot = owed_head_q;

  // Eight values a word, one per BPSK symbol and two per QPSK or OQPSK symbol
  assign finish_words = 16'(HeaderWords) + ((finish_i.mode == ModeBpsk) ?
      16'((finish_i.symbols + 13'd7) >> 3) : 16'((finish_i.symbols + 13'd3) >> 2));

  always_comb begin
    if (rst_ni && !first_q) begin
      // A finish is held until taken, and names one of four contexts in a valid mode.
      if (finish_hold_q) begin
        assume (finish_valid_i && finish_i == finish_q);
      end
      if (finish_valid_i) begin
        assume (32'(finish_i.ctx) < Contexts);
        assume (finish_i.mode != 2'd3);
        assume (32'(finish_i.symbols) <= MaxSymbols);
      end

      // Frame sync writes a context's soft values before its finish, within the region.
      if (write_i) begin
        assume (32'(write_data_i.ctx) < Contexts);
        assume (32'(write_data_i.addr) < MaxSymbols);
        assume (!owed_q[write_data_i.ctx[IndexW-1:0]]);
      end

      // An init names a context that owes no record.
      if (init_i) begin
        assume (32'(init_ctx_i) < Contexts);
        assume (!owed_q[init_index]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      owed_head_q   <= '0;
      owed_count_q  <= '0;
      done_q        <= '0;
      owed_q        <= '0;
      finish_hold_q <= 1'b0;
      word_q        <= '0;
      released_q    <= 1'b0;
    end else begin
      released_q    <= released_q || release_pulse;
      finish_hold_q <= finish_valid_i && !finish_ready;
      finish_q      <= finish_i;
      if (init_i) begin
        done_q[init_index] <= 1'b0;
      end
      if (finish_take && finish_fresh) begin
        done_q[finish_index] <= 1'b1;
        owed_q[finish_index] <= 1'b1;
        owed_ctx_q[head_slot+IndexW'(owed_count_q)] <= finish_index;
        owed_words_q[head_slot+IndexW'(owed_count_q)] <= finish_words;
      end
      if (release_pulse) begin
        owed_q[owed_ctx_q[head_slot]] <= 1'b0;
        owed_head_q <= owed_head_q + 1'b1;
      end
      owed_count_q <= owed_count_q + (IndexW + 1)'(finish_take && finish_fresh) -
          (IndexW + 1)'(release_pulse);
      if (out_pop) begin
        word_q <= tlast ? '0 : word_q + 1'b1;
      end
    end
  end

  // PROPERTIES

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      // Every word belongs to an owed record, and records leave in the order of their finishes
      if (tvalid) begin
        word_owed_a : assert (owed_count_q != '0);
      end
      if (out_pop && word_q == '0) begin
        first_word_a :
        assert (tdata[31:24] == 8'hCB && tdata[12:8] == CtxW'(owed_ctx_q[head_slot]));
      end

      // Whole records: tlast on the last word of the record and on no other
      if (out_pop) begin
        tlast_position_a : assert (tlast == (word_q == owed_words_q[head_slot] - 1'b1));
      end

      // Release with the last word only, for the record just sent
      release_last_word_a : assert (release_pulse == (out_pop && tlast));
      if (release_pulse) begin
        release_ctx_a : assert (release_ctx == CtxW'(owed_ctx_q[head_slot]));
        release_owed_a : assert (owed_count_q != '0);
      end

      // Nothing lost: every owed record is still held by the unit
      owed_held_a :
      assert (32'(owed_count_q) == 32'(u_dut.order_count_q) + 32'(u_dut.send_state_q != 3'd0));
    end
  end

  // REACHABILITY

  always_ff @(posedge clk_i) begin
    if (rst_ni && !first_q) begin
      record_c : cover (release_pulse);
      two_records_c : cover (release_pulse && owed_count_q == 3'd2);
      duplicate_c : cover (finish_take && !finish_fresh);
      data_c : cover (out_pop && tlast && word_q > 16'(HeaderWords));
      second_record_c : cover (out_pop && word_q == '0 && released_q);
    end
  end

  logic unused_outputs;
  assign unused_outputs = ^{record_event, record_status, record_catchup, busy};

endmodule
