// Single-port RAM with one cycle of read latency, in flops or IHP SG13G2 macros.

// Every bm_bist macro takes the same pins. BIST is held off with its own clock tied low, the
// bit mask is all ones and A_DLY must be tied high as the datasheet demands.
`define CBD_SRAM_1P_BIST_MACRO(CELL)                  \
    CELL u_macro (                                    \
        .A_CLK      (clk_i),                          \
        .A_MEN      (en_i),                           \
        .A_WEN      (we_i),                           \
        .A_REN      (read),                           \
        .A_ADDR     (addr_i),                         \
        .A_DIN      (tile_wdata),                     \
        .A_DLY      (1'b1),                           \
        .A_DOUT     (tile_rdata),                     \
        .A_BM       ({MacroWidth{1'b1}}),             \
        .A_BIST_CLK (1'b0),                           \
        .A_BIST_EN  (1'b0),                           \
        .A_BIST_MEN (1'b0),                           \
        .A_BIST_WEN (1'b0),                           \
        .A_BIST_REN (1'b0),                           \
        .A_BIST_ADDR({AddrWidth{1'b0}}),              \
        .A_BIST_DIN ({MacroWidth{1'b0}}),             \
        .A_BIST_BM  ({MacroWidth{1'b0}})              \
    );

module cbd_sram_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 32
) (
    input  logic                     clk_i,
    input  logic                     free_clk_i,  // feeds the row gates of a flop array
    input  logic                     test_en_i,
    input  logic                     en_i,
    input  logic                     we_i,
    input  logic [$clog2(Depth)-1:0] addr_i,
    input  logic [        Width-1:0] wdata_i,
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
      64:      return 64;
      256:     return (width <= 32) ? 32 : (width <= 48) ? 48 : 64;
      512:     return (width <= 16) ? 16 : (width <= 32) ? 32 : 64;
      1024:    return (width <= 8) ? 8 : (width <= 16) ? 16 : (width <= 32) ? 32 : 64;
      2048:    return 64;
      4096:    return (width <= 8) ? 8 : 16;
      8192:    return 32;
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
    $error("cbd_sram_1p: Depth must be at least 2");
  end

  // STORAGE

  if (!UseMacro) begin : g_flops
    logic [Width-1:0] mem_q[Depth];
    logic [Width-1:0] rdata_q;

    if (RowGates) begin : g_gated
      // One gate per row, opened by the write of that row
      for (genvar r = 0; r < Depth; r++) begin : g_row
        logic row_write;

        assign row_write = en_i && we_i && addr_i == AddrWidth'(r);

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
        if (en_i && we_i) begin
          mem_q[addr_i] <= wdata_i;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (en_i && !we_i) begin
        rdata_q <= mem_q[addr_i];
      end
    end

    assign rdata_o = rdata_q;
  end else begin : g_macro
    logic unused_gate_inputs;
    assign unused_gate_inputs = ^{free_clk_i, test_en_i};

`ifdef CBD_SRAM_MACROS
    if (MacroWidth == 0) begin : g_shape_error
      $error("cbd_sram_1p: no SRAM macro for Depth %0d Width %0d", Depth, Width);
    end else begin : g_tiles
      localparam int unsigned PadWidth = Tiles * MacroWidth;

      logic                read;
      logic [PadWidth-1:0] wdata_pad;
      logic [PadWidth-1:0] rdata_pad;

      assign read = en_i && !we_i;
      assign wdata_pad = PadWidth'(wdata_i);
      assign rdata_o = rdata_pad[Width-1:0];

      for (genvar tile = 0; tile < Tiles; tile++) begin : g_tile
        logic [MacroWidth-1:0] tile_wdata;
        logic [MacroWidth-1:0] tile_rdata;

        assign tile_wdata = wdata_pad[tile*MacroWidth+:MacroWidth];
        assign rdata_pad[tile*MacroWidth+:MacroWidth] = tile_rdata;

        if (Depth == 64 && MacroWidth == 64) begin : g_64x64
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_64x64_c2_bm_bist)
        end else if (Depth == 256 && MacroWidth == 32) begin : g_256x32
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_256x32_c2_bm_bist)
        end else if (Depth == 256 && MacroWidth == 48) begin : g_256x48
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_256x48_c2_bm_bist)
        end else if (Depth == 256 && MacroWidth == 64) begin : g_256x64
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_256x64_c2_bm_bist)
        end else if (Depth == 512 && MacroWidth == 16) begin : g_512x16
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_512x16_c2_bm_bist)
        end else if (Depth == 512 && MacroWidth == 32) begin : g_512x32
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_512x32_c2_bm_bist)
        end else if (Depth == 512 && MacroWidth == 64) begin : g_512x64
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_512x64_c2_bm_bist)
        end else if (Depth == 1024 && MacroWidth == 8) begin : g_1024x8
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_1024x8_c2_bm_bist)
        end else if (Depth == 1024 && MacroWidth == 16) begin : g_1024x16
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_1024x16_c2_bm_bist)
        end else if (Depth == 1024 && MacroWidth == 32) begin : g_1024x32
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_1024x32_c2_bm_bist)
        end else if (Depth == 1024 && MacroWidth == 64) begin : g_1024x64
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_1024x64_c2_bm_bist)
        end else if (Depth == 2048 && MacroWidth == 64) begin : g_2048x64
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_2048x64_c2_bm_bist)
        end else if (Depth == 4096 && MacroWidth == 8) begin : g_4096x8
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_4096x8_c3_bm_bist)
        end else if (Depth == 4096 && MacroWidth == 16) begin : g_4096x16
          `CBD_SRAM_1P_BIST_MACRO(RM_IHPSG13_1P_4096x16_c3_bm_bist)
        end else if (Depth == 8192 && MacroWidth == 32) begin : g_8192x32
          RM_IHPSG13_1P_8192x32_c4 u_macro (
              .A_CLK (clk_i),
              .A_MEN (en_i),
              .A_WEN (we_i),
              .A_REN (read),
              .A_ADDR(addr_i),
              .A_DIN (tile_wdata),
              .A_DLY (1'b1),
              .A_DOUT(tile_rdata)
          );
        end else begin : g_shape_error
          $error("cbd_sram_1p: macro list misses Depth %0d Width %0d", Depth, MacroWidth);
        end
      end
    end
`endif

  end

  // ASSERTIONS

`ifndef SYNTHESIS
  if (Depth != 2 ** AddrWidth) begin : g_addr_range_check
    addr_in_range_a :
    assert property (@(posedge clk_i) en_i |-> addr_i < AddrWidth'(Depth))
    else $error("cbd_sram_1p: address %0d past Depth %0d", addr_i, Depth);
  end

  en_known_a :
  assert property (@(posedge clk_i) !$isunknown(en_i))
  else $error("cbd_sram_1p: en_i is unknown");

  control_known_a :
  assert property (@(posedge clk_i) en_i |-> !$isunknown({we_i, addr_i}))
  else $error("cbd_sram_1p: we_i or addr_i unknown while enabled");
`endif

endmodule

`undef CBD_SRAM_1P_BIST_MACRO
