// Self-checking testbench for the single- and two-port RAM wrappers.

module tb_cbd_sram;

  timeunit 1ns; timeprecision 1ps;

  localparam realtime ClockPeriod = 15.625ns;
  localparam int unsigned RandomSteps = 3000;
  localparam int unsigned WatchdogCycles = 40000;
  localparam int unsigned MacroMinBits = 4096;

  // Every macro shape of the wrappers once, a padded macro and split macros for each port
  // count, and flop arrays at the size limit and at a depth that is no power of two.
  typedef struct packed {
    int unsigned depth;
    int unsigned width;
  } shape_t;

  localparam int unsigned Shapes1p = 18;
  localparam shape_t Shape1p[Shapes1p] = '{
      '{64, 80},
      '{256, 32},
      '{256, 40},
      '{256, 64},
      '{256, 100},
      '{512, 10},
      '{512, 20},
      '{512, 64},
      '{1024, 8},
      '{1024, 16},
      '{1024, 20},
      '{1024, 64},
      '{2048, 3},
      '{4096, 8},
      '{4096, 12},
      '{8192, 32},
      '{48, 12},
      '{2048, 2}
  };
  localparam int unsigned Shapes2p = 8;
  localparam shape_t Shape2p[Shapes2p] = '{
      '{64, 70},
      '{256, 32},
      '{512, 16},
      '{512, 20},
      '{1024, 16},
      '{1024, 40},
      '{40, 8},
      '{256, 16}
  };
  localparam int unsigned Shapes = Shapes1p + Shapes2p;

`ifdef CBD_SRAM_MACROS
  localparam bit MacroBuild = 1'b1;
`else
  localparam bit MacroBuild = 1'b0;
`endif

  logic clk = 1'b0;

  always #(ClockPeriod / 2) clk = !clk;

  // BOOKKEEPING

  int unsigned shape_checks[Shapes];
  int unsigned shape_errors[Shapes];
  bit shape_done[Shapes];

  function automatic void check(int unsigned shape, bit ok, string what);
    shape_checks[shape]++;
    if (!ok) begin
      shape_errors[shape]++;
      $error("tb_cbd_sram: shape %0d: %s", shape, what);
    end
  endfunction

  function automatic logic [127:0] random_word();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // SINGLE-PORT

  for (genvar shape = 0; shape < Shapes1p; shape++) begin : g_1p
    localparam int unsigned Depth = Shape1p[shape].depth;
    localparam int unsigned Width = Shape1p[shape].width;
    localparam int unsigned AddrWidth = $clog2(Depth);
    localparam bit UseMacro = MacroBuild && (Depth * Width > MacroMinBits);

    logic                 en;
    logic                 we;
    logic [AddrWidth-1:0] addr;
    logic [    Width-1:0] wdata;
    logic [    Width-1:0] rdata;

    cbd_sram_1p #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i     (clk),
        .free_clk_i(clk),
        .test_en_i (1'b0),
        .en_i      (en),
        .we_i      (we),
        .addr_i    (addr),
        .wdata_i   (wdata),
        .rdata_o   (rdata)
    );

    logic [Width-1:0] model[Depth];
    bit known[Depth];
    logic [Width-1:0] held;
    bit pending_read;
    logic [AddrWidth-1:0] pending_addr;

    // Checks the result of the previous step at the falling edge, drives the next one and
    // checks that the output does not move before the rising edge.
    task automatic step(bit do_en, bit do_we, logic [AddrWidth-1:0] step_addr,
                        logic [Width-1:0] step_data);
      @(negedge clk);
      if (pending_read) begin
        if (known[pending_addr]) begin
          check(shape, rdata === model[pending_addr], $sformatf(
                "read of %0d gave %h, expected %h", pending_addr, rdata, model[pending_addr]));
        end
        held = rdata;
      end else begin
        check(shape, rdata === held, $sformatf("rdata moved to %h without a read", rdata));
      end

      en = do_en;
      we = do_we;
      addr = step_addr;
      wdata = step_data;
      if (do_en && do_we) begin
        model[step_addr] = step_data;
        known[step_addr] = 1'b1;
      end
      pending_read = do_en && !do_we;
      pending_addr = step_addr;

      #(ClockPeriod / 4);
      check(shape, rdata === held, "rdata moved before the clock edge");
    endtask

    function automatic logic [AddrWidth-1:0] pick_address();
      // Most steps stay in a small window so that reads find written data
      return AddrWidth'(($urandom_range(3) == 0) ? $urandom_range(Depth - 1) : $urandom_range(7));
    endfunction

    initial begin
      logic [Width-1:0] first;
      logic [Width-1:0] second;

      en = 1'b0;
      we = 1'b0;
      addr = '0;
      wdata = '0;
      pending_read = 1'b0;
      @(negedge clk);
      held   = rdata;

      // Write, read back, overwrite, idle, and a write without enable that must change nothing
      first  = Width'(random_word());
      second = ~first;
      step(1'b1, 1'b1, AddrWidth'(3), first);
      step(1'b1, 1'b0, AddrWidth'(3), '0);
      step(1'b1, 1'b1, AddrWidth'(3), second);
      step(1'b0, 1'b0, AddrWidth'(3), '0);
      step(1'b1, 1'b0, AddrWidth'(3), '0);
      step(1'b1, 1'b1, AddrWidth'(Depth - 1), first);
      step(1'b0, 1'b1, AddrWidth'(3), first);
      step(1'b1, 1'b0, AddrWidth'(Depth - 1), '0);
      step(1'b1, 1'b0, AddrWidth'(3), '0);

      repeat (RandomSteps) begin
        int unsigned kind;
        kind = $urandom_range(2);
        step(kind != 0, kind == 1, pick_address(), Width'(random_word()));
      end
      step(1'b0, 1'b0, '0, '0);
      step(1'b0, 1'b0, '0, '0);

      $display("tb_cbd_sram: 1p %0dx%0d %s: %0d checks, %0d errors", Depth, Width,
               UseMacro ? "macro" : "flops", shape_checks[shape], shape_errors[shape]);
      shape_done[shape] = 1'b1;
    end
  end

  // TWO-PORT

  for (genvar shape = 0; shape < Shapes2p; shape++) begin : g_2p
    localparam int unsigned Index = Shapes1p + shape;
    localparam int unsigned Depth = Shape2p[shape].depth;
    localparam int unsigned Width = Shape2p[shape].width;
    localparam int unsigned AddrWidth = $clog2(Depth);
    localparam bit UseMacro = MacroBuild && (Depth * Width > MacroMinBits);

    logic                 wen;
    logic [AddrWidth-1:0] waddr;
    logic [    Width-1:0] wdata;
    logic                 ren;
    logic [AddrWidth-1:0] raddr;
    logic [    Width-1:0] rdata;

    cbd_sram_2p #(
        .Depth(Depth),
        .Width(Width)
    ) u_dut (
        .clk_i     (clk),
        .free_clk_i(clk),
        .test_en_i (1'b0),
        .wen_i     (wen),
        .waddr_i   (waddr),
        .wdata_i   (wdata),
        .ren_i     (ren),
        .raddr_i   (raddr),
        .rdata_o   (rdata)
    );

    logic [Width-1:0] model[Depth];
    bit known[Depth];
    logic [Width-1:0] held;
    bit pending_read;
    bit pending_known;
    logic [Width-1:0] pending_value;
    int unsigned collisions;

    // The expected read value is taken before this step's write, which is the old-data rule
    task automatic step(bit do_wen, logic [AddrWidth-1:0] step_waddr, logic [Width-1:0] step_data,
                        bit do_ren, logic [AddrWidth-1:0] step_raddr);
      @(negedge clk);
      if (pending_read) begin
        if (pending_known) begin
          check(Index, rdata === pending_value, $sformatf(
                "read gave %h, expected %h", rdata, pending_value));
        end
        held = rdata;
      end else begin
        check(Index, rdata === held, $sformatf("rdata moved to %h without a read", rdata));
      end

      wen = do_wen;
      waddr = step_waddr;
      wdata = step_data;
      ren = do_ren;
      raddr = step_raddr;
      pending_read = do_ren;
      pending_known = known[step_raddr];
      pending_value = model[step_raddr];
      if (do_wen && do_ren && step_waddr == step_raddr && pending_known) begin
        collisions++;
      end
      if (do_wen) begin
        model[step_waddr] = step_data;
        known[step_waddr] = 1'b1;
      end

      #(ClockPeriod / 4);
      check(Index, rdata === held, "rdata moved before the clock edge");
    endtask

    function automatic logic [AddrWidth-1:0] pick_address();
      return AddrWidth'(($urandom_range(3) == 0) ? $urandom_range(Depth - 1) : $urandom_range(3));
    endfunction

    initial begin
      logic [Width-1:0] first;
      logic [Width-1:0] second;

      wen = 1'b0;
      waddr = '0;
      wdata = '0;
      ren = 1'b0;
      raddr = '0;
      pending_read = 1'b0;
      collisions = 0;
      @(negedge clk);
      held   = rdata;

      // Write then read back, and a write alone that must not disturb the output
      first  = Width'(random_word());
      second = ~first;
      step(1'b1, AddrWidth'(5), first, 1'b0, '0);
      step(1'b0, '0, '0, 1'b1, AddrWidth'(5));
      step(1'b1, AddrWidth'(Depth - 1), second, 1'b0, '0);
      step(1'b0, '0, '0, 1'b1, AddrWidth'(Depth - 1));
      step(1'b1, AddrWidth'(5), second, 1'b0, '0);

      // Read during write of the same address. The macros leave this undefined, so macro
      // shapes take no collisions and assert against them.
      if (!UseMacro) begin
        step(1'b1, AddrWidth'(5), first, 1'b1, AddrWidth'(5));
        step(1'b0, '0, '0, 1'b1, AddrWidth'(5));
      end

      repeat (RandomSteps) begin
        bit do_wen;
        bit do_ren;
        logic [AddrWidth-1:0] write_address;
        logic [AddrWidth-1:0] read_address;

        do_wen = 1'($urandom_range(1));
        do_ren = 1'($urandom_range(1));
        write_address = pick_address();
        read_address = pick_address();
        if (UseMacro && do_wen && write_address == read_address) begin
          do_ren = 1'b0;
        end
        step(do_wen, write_address, Width'(random_word()), do_ren, read_address);
      end
      step(1'b0, '0, '0, 1'b0, '0);
      step(1'b0, '0, '0, 1'b0, '0);

      if (!UseMacro) begin
        check(Index, collisions > 10, $sformatf("only %0d read-during-write steps", collisions));
      end

      $display("tb_cbd_sram: 2p %0dx%0d %s: %0d checks, %0d errors, %0d read-during-write", Depth,
               Width, UseMacro ? "macro" : "flops", shape_checks[Index], shape_errors[Index],
               collisions);
      shape_done[Index] = 1'b1;
    end
  end

  // RESULT

  initial begin
    int unsigned passed;
    int unsigned failed;

    wait (shape_done.and());
    passed = 0;
    failed = 0;
    foreach (shape_errors[shape]) begin
      if (shape_errors[shape] == 0 && shape_checks[shape] > RandomSteps) begin
        passed++;
      end else begin
        failed++;
      end
    end
    $display("tb_cbd_sram: %0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "tb_cbd_sram: %0d shapes failed", failed);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "tb_cbd_sram: watchdog expired after %0d cycles", WatchdogCycles);
  end

endmodule
