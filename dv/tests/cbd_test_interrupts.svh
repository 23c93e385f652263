// The drop and record interrupts, the mask, and W1C clears timed against the record event

task automatic expect_irq(bit level, logic [31:0] status, string what);
  logic [31:0] value;
  if (irq !== level) tb_error($sformatf("%s: irq_o %b, expected %b", what, irq, level));
  reg_read(RegIrqStatus, value);
  if (value !== status)
    tb_error($sformatf("%s: IRQ_STATUS %08h, expected %08h", what, value, status));
endtask

// Passes record words until the last word of a record is offered, and holds that word
task automatic hold_last_word();
  sink_stall = 1'b0;
  forever begin
    @(negedge clk);
    #(ClockPeriod / 8);
    if (m_axis_tvalid && m_axis_tlast) begin
      sink_stall = 1'b1;
      m_axis_tready = 1'b0;
      break;
    end
  end
endtask

// Accepts the held word on the next rising edge only, after the sink has set its ready
task automatic accept_held_word();
  #(ClockPeriod / 8);
  m_axis_tready = 1'b1;
endtask

// A W1C of the record bit whose access edge is offset edges before the held last word is
// accepted, so a negative offset clears after the event
task automatic clear_against_record(int offset, bit stays, string what);
  int unsigned records = dut_records.size();
  longint unsigned event_cycle;

  hold_last_word();
  reg_write(RegIrqStatus, 32'hF);
  expect_irq(1'b0, 32'h0, {what, ", last word held"});

  apb_lock();
  @(negedge clk);
  psel = 1'b1;
  penable = 1'b0;
  pwrite = 1'b1;
  paddr = RegIrqStatus;
  pwdata = 32'(1) << IrqRecord;
  pstrb = 4'hF;
  pprot = 3'h0;
  apb_done = 1'b0;
  if (offset == -1) accept_held_word();
  @(negedge clk);
  penable = 1'b1;
  if (offset == 0) accept_held_word();
  @(negedge clk);
  psel = 1'b0;
  penable = 1'b0;
  if (offset == 1) accept_held_word();
  @(negedge clk);
  apb_unlock();

  if (!apb_done || apb_err || dut_records.size() != records + 1) begin
    tb_error($sformatf("%s: write done %b, pslverr %b, %0d records sent", what, apb_done, apb_err,
                       dut_records.size() - records));
    return;
  end
  event_cycle = dut_records[$].end_cycle;
  if (longint'(event_cycle) - longint'(apb_complete_cycle) != longint'(offset))
    tb_error($sformatf("%s: last word accepted on edge %0d, clear on edge %0d", what, event_cycle,
                       apb_complete_cycle));
  tb_info($sformatf("%s: last word accepted on edge %0d, clear on edge %0d, irq_o %b", what,
                    event_cycle, apb_complete_cycle, irq));
  expect_irq(stays, stays ? 32'(1) << IrqRecord : 32'h0, what);
endtask

task automatic test_interrupts(string seed_name);
  real late_frequency;
  int late;
  longint rise;

  drop_start(seed_name, late_frequency, late);
  reg_write(RegIrqMask, 32'(1) << IrqDrop);
  expect_irq(1'b0, 32'h0, "before the drop");

  // DROP
  // Every context is owned until the first record leaves, so the drop comes first
  sink_stall = 1'b1;
  source_on = 1'b1;
  rise = -1;
  while (rise < 0 && sample_count < 16_000) begin
    @(negedge clk);
    if (irq) rise = sample_count;
  end
  if (rise < 0) begin
    tb_error("no drop interrupt by sample 16,000");
  end else begin
    logic [31:0] drops;
    reg_read(RegCntDrop, drops);
    tb_info($sformatf("drop interrupt at sample %0d, CNT_DROP %0d", rise, drops));
    if (drops != 1) tb_error($sformatf("drop interrupt with CNT_DROP %0d", drops));
    expect_irq(1'b1, 32'(1) << IrqDrop, "drop");
  end

  // MASK AND W1C
  reg_write(RegIrqMask, 32'h0);
  expect_irq(1'b0, 32'(1) << IrqDrop, "drop masked");
  reg_write(RegIrqMask, 32'hF & ~(32'(1) << IrqDrop));
  expect_irq(1'b0, 32'(1) << IrqDrop, "every other bit unmasked");
  reg_write(RegIrqMask, 32'(1) << IrqDrop);
  expect_irq(1'b1, 32'(1) << IrqDrop, "drop unmasked again");
  reg_write(RegIrqStatus, 32'hF & ~(32'(1) << IrqDrop));
  expect_irq(1'b1, 32'(1) << IrqDrop, "W1C of the other bits");
  reg_write(RegIrqStatus, 32'h0);
  expect_irq(1'b1, 32'(1) << IrqDrop, "W1C of no bit");
  reg_write(RegIrqStatus, 32'(1) << IrqDrop);
  expect_irq(1'b0, 32'h0, "W1C of the drop bit");

  // RECORD SENT
  // The clear one edge after the event wins, the clear on the same edge and one edge before
  // it do not
  reg_write(RegIrqMask, 32'(1) << IrqRecord);
  clear_against_record(1, 1'b1, "record accepted one edge after the clear");
  clear_against_record(0, 1'b1, "record accepted on the edge of the clear");
  clear_against_record(-1, 1'b0, "record accepted one edge before the clear");
  reg_write(RegIrqMask, 32'h0);
  sink_stall = 1'b0;

  drop_finish(late_frequency, late);
endtask
