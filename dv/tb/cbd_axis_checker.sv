// AXI4-Stream handshake rules for one stream of the top-level testbench.

module cbd_axis_checker #(
    parameter string Name = "axis",
    parameter int unsigned DataWidth = 32
) (
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic                 tvalid_i,
    input logic                 tready_i,
    input logic [DataWidth-1:0] tdata_i,
    input logic                 tlast_i
);

  // ASSERTIONS

  valid_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      tvalid_i
  ) && !$isunknown(
      tready_i
  ))
  else $error("%s: tvalid or tready unknown", Name);

  data_known_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i |-> !$isunknown(
      {tdata_i, tlast_i}
  ))
  else $error("%s: tdata or tlast unknown while tvalid is high", Name);

  valid_held_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_i |=> tvalid_i)
  else $error("%s: tvalid dropped before the transfer", Name);

  data_stable_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tvalid_i && !tready_i |=> $stable(
      tdata_i
  ) && $stable(
      tlast_i
  ))
  else $error("%s: tdata or tlast changed before the transfer", Name);

endmodule
