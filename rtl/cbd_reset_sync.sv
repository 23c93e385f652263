// Reset synchronizer, asserted asynchronously and released on the second clock edge.

module cbd_reset_sync (
    input  logic clk_i,
    input  logic rst_ni,
    output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ASSERTIONS

`ifndef SYNTHESIS
  // Deferred, so that the asynchronous clear has landed when it is checked. An unknown start
  // before the first reset edge is not counted.
  always_comb begin
    held_in_reset_a :
    assert final (!(rst_ni === 1'b0 && rst_no === 1'b1))
    else $error("cbd_reset_sync: rst_no high while rst_ni is low");
  end
`endif

endmodule
