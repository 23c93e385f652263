// One row of a flop RAM, clocked through a gate of its own that opens on a write of the row.

module cbd_ram_row #(
    parameter int unsigned Width = 32
) (
    input  logic             clk_i,      // free-running clock of the row gate
    input  logic             test_en_i,
    input  logic             write_i,
    input  logic [Width-1:0] wdata_i,
    output logic [Width-1:0] row_o
);

  logic [Width-1:0] row_q;
  logic             row_clk;

  cbd_clock_gate u_gate (
      .clk_i    (clk_i),
      .en_i     (write_i),
      .test_en_i(test_en_i),
      .clk_o    (row_clk)
  );

  // The write is held on the flop too, because the gate passes every edge while test_en_i is high
  always_ff @(posedge row_clk) begin
    if (write_i) begin
      row_q <= wdata_i;
    end
  end

  assign row_o = row_q;

  // ASSERTIONS

`ifndef SYNTHESIS
`ifdef CBD_GATES_OPEN
  row_hold_a :
  assert property (@(posedge clk_i) !write_i |=> $stable(row_q))
  else $error("cbd_ram_row: row changed without a write");
`endif
`endif

endmodule
