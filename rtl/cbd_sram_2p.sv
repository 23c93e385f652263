// Two-port RAM, one write and one read port, in flops or IHP SG13G2 macros.

// Port A of the macro writes and port B reads. BIST is held off with its own clocks tied low, the
// bit masks are all ones and both DLY pins must be tied high as the datasheet demands.
`define CBD_SRAM_2P_BIST_MACRO(CELL)                  \
    CELL u_macro (                                    \
        .A_CLK      (clk_i),                          \
        .A_MEN      (wen_i),                          \
        .A_WEN      (wen_i),                          \
        .A_REN      (1'b0),                           \
        .A_ADDR     (waddr_i),                        \
        .A_DIN      (tile_wdata),                     \
        .A_DLY      (1'b1),                           \
        .A_DOUT     (unused_dout),                    \
        .A_BM       ({MacroWidth{1'b1}}),             \
        .A_BIST_CLK (1'b0),                           \
        .A_BIST_EN  (1'b0),                           \
        .A_BIST_MEN (1'b0),                           \
        .A_BIST_WEN (1'b0),                           \
        .A_BIST_REN (1'b0),                           \
        .A_BIST_ADDR({AddrWidth{1'b0}}),              \
        .A_BIST_DIN ({MacroWidth{1'b0}}),             \
        .A_BIST_BM  ({MacroWidth{1'b0}}),             \
        .B_CLK      (clk_i),                          \
        .B_MEN      (ren_i),                          \
        .B_WEN      (1'b0),                           \
        .B_REN      (ren_i),                          \
        .B_ADDR     (raddr_i),                        \
        .B_DIN      ({MacroWidth{1'b0}}),             \
        .B_DLY      (1'b1),                           \
        .B_DOUT     (tile_rdata),                     \
        .B_BM       ({MacroWidth{1'b0}}),             \
        .B_BIST_CLK (1'b0),                           \
        .B_BIST_EN  (1'b0),                           \
        .B_BIST_MEN (1'b0),                           \
        .B_BIST_WEN (1'b0),                           \
        .B_BIST_REN (1'b0),                           \
        .B_BIST_ADDR({AddrWidth{1'b0}}),              \
        .B_BIST_DIN ({MacroWidth{1'b0}}),             \
        .B_BIST_BM  ({MacroWidth{1'b0}})              \
    );

module cbd_sram_2p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     free_clk_i,  // feeds the row gates of a flop array
    input  logic                     test_en_i,
    input  logic                     wen_i,
    input  logic [$clog2(Depth)-1:0] waddr_i,
    input  logic [        Width-1:0] wdata_i,
    input  logic                     ren_i,
    input  logic [$clog2(Depth)-1:0] raddr_i,
    output logic [        Width-1:0] rdata_o
);

  localparam int unsigned AddrWidth = $clog2(Depth);

  // MACRO SELECTION

`ifdef CBD_SRAM_MACROS
  localparam int unsigned MacroMinBits = 4096;  // arrays of this size or less stay in flops

  // Narrowest macro of this depth that holds the word, or the widest one when the word must be
  // split over several macros. Zero means no macro has this depth.
  function automatic int unsigned macro_width(int unsigned depth, int unsigned width);
    case (depth)
      64:      return 32;
      256:     return 32;
      512:     return (width <= 16) ? 16 : 32;
      1024:    return (width <= 16) ? 16 : 32;
      default: return 0;
    endcase
  endfunction

  localparam int unsigned MacroWidth = macro_width(Depth, Width);
  localparam int unsigned Tiles = (MacroWidth == 0) ? 1 : (Width + MacroWidth - 1) / MacroWidth;
  localparam bit UseMacro = (Depth * Width) > MacroMinBits;
`else
  localparam bit UseMacro = 1'b0;
`endif

  // Rows get clock gates in the arrays that stay in flops in the macro build. A larger flop
  // array only stands in for a macro in simulation, and gates on its thousands of rows would
  // make the simulation many times slower.
  localparam int unsigned RowGateMaxBits = 4096;
  localparam bit RowGates = (Depth * Width) <= RowGateMaxBits;

  if (Depth < 2) begin : g_depth_error
    $error("cbd_sram_2p: Depth must be at least 2");
  end

  // STORAGE

  // A read of the address written in the same cycle returns the old data.
  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    if (RowGates) begin : g_gated
      // One gate per row, opened by the write of that row
      for (genvar r = 0; r < Depth; r++) begin : g_row
        logic row_write;

        assign row_write = wen_i && waddr_i == AddrWidth'(r);

        cbd_ram_row #(
            .Width(Width)
        ) u_row (
            .clk_i    (free_clk_i),
            .test_en_i(test_en_i),
            .write_i  (row_write),
            .wdata_i  (wdata_i),
            .row_o    (mem_q[r])
        );
      end
    end else begin : g_plain
      logic unused_gate_inputs;
      assign unused_gate_inputs = ^{free_clk_i, test_en_i};

      always_ff @(posedge clk_i) begin
        if (wen_i) begin
          mem_q[waddr_i] <= wdata_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (ren_i) begin
        rdata_q <= mem_q[raddr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    logic unused_gate_inputs;
    assign unused_gate_inputs = ^{free_clk_i, test_en_i};

`ifdef CBD_SRAM_MACROS
    if (MacroWidth == 0) begin : g_shape_error
      $error("cbd_sram_2p: no SRAM macro for Depth %0d Width %0d", Depth, Width);
    end else begin : g_tiles
      localparam int unsigned PadWidth = Tiles * MacroWidth;

      logic [PadWidth-1:0] wdata_pad;
      logic [PadWidth-1:0] rdata_pad;

      assign wdata_pad = PadWidth'(wdata_i);
      assign rdata_o   = rdata_pad[Width-1:0];

      for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;
        logic [MacroWidth-1:0] unused_dout;

        assign tile_wdata = wdata_pad[tile*MacroWidth+:MacroWidth];
        assign rdata_pad[tile*MacroWidth+:MacroWidth] = tile_rdata;

        if (Depth == 64 && MacroWidth == 32) begin : g_64x32
          RM_IHPSG13_2P_64x32_c2 u_macro (
              .A_CLK (clk_i),
              .A_MEN (wen_i),
              .A_WEN (wen_i),
              .A_REN (1'b0),
              .A_ADDR(waddr_i),
              .A_DIN (tile_wdata),
              .A_DLY (1'b1),
              .A_DOUT(unused_dout),
              .B_CLK (clk_i),
              .B_MEN (ren_i),
              .B_WEN (1'b0),
              .B_REN (ren_i),
              .B_ADDR(raddr_i),
              .B_DIN ({MacroWidth{1'b0}}),
              .B_DLY (1'b1),
              .B_DOUT(tile_rdata)
          );
        end else if (Depth == 256 && MacroWidth == 32) begin : g_256x32
          `CBD_SRAM_2P_BIST_MACRO(RM_IHPSG13_2P_256x32_c2_bm_bist)
        end else if (Depth == 512 && MacroWidth == 16) begin : g_512x16
          `CBD_SRAM_2P_BIST_MACRO(RM_IHPSG13_2P_512x16_c2_bm_bist)
        end else if (Depth == 512 && MacroWidth == 32) begin : g_512x32
          `CBD_SRAM_2P_BIST_MACRO(RM_IHPSG13_2P_512x32_c2_bm_bist)
        end else if (Depth == 1024 && MacroWidth == 16) begin : g_1024x16
          `CBD_SRAM_2P_BIST_MACRO(RM_IHPSG13_2P_1024x16_c2_bm_bist)
        end else if (Depth == 1024 && MacroWidth == 32) begin : g_1024x32
          `CBD_SRAM_2P_BIST_MACRO(RM_IHPSG13_2P_1024x32_c2_bm_bist)
        end else begin : g_shape_error
          $error("cbd_sram_2p: macro list misses Depth %0d Width %0d", Depth, MacroWidth);
        end
      end
    end
`endif

  end

  // ASSERTIONS

`ifndef SYNTHESIS
  if (Depth != 2 ** AddrWidth) begin : g_addr_range_check
    waddr_in_range_a :
    assert property (@(posedge clk_i) wen_i |-> waddr_i < AddrWidth'(Depth))
    else $error("cbd_sram_2p: write address %0d past Depth %0d", waddr_i, Depth);

    raddr_in_range_a :
    assert property (@(posedge clk_i) ren_i |-> raddr_i < AddrWidth'(Depth))
    else $error("cbd_sram_2p: read address %0d past Depth %0d", raddr_i, Depth);
  end

  // The macros have no collision logic, so the old-data rule holds for the flop array alone.
  if (UseMacro) begin : g_collision_check
    no_collision_a :
    assert property (@(posedge clk_i) wen_i && ren_i |-> waddr_i != raddr_i)
    else $error("cbd_sram_2p: read and write of address %0d in one cycle", raddr_i);
  end

  enables_known_a :
  assert property (@(posedge clk_i) !$isunknown({wen_i, ren_i}))
  else $error("cbd_sram_2p: wen_i or ren_i is unknown");

  waddr_known_a :
  assert property (@(posedge clk_i) wen_i |-> !$isunknown(waddr_i))
  else $error("cbd_sram_2p: waddr_i unknown while writing");

  raddr_known_a :
  assert property (@(posedge clk_i) ren_i |-> !$isunknown(raddr_i))
  else $error("cbd_sram_2p: raddr_i unknown while reading");
`endif

endmodule

`undef CBD_SRAM_2P_BIST_MACRO
