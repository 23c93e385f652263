// Reset is held in the first cycle and released after it.
logic first_q = 1'b1;

always_ff @(posedge clk_i) begin
  first_q <= 1'b0;
end

always_comb begin
  if (first_q) begin
    assume (!rst_ni);
  end else begin
    assume (rst_ni);
  end
end
