// Formal harness of the elastic buffer.
module svl_ebuf_formal
  import svl_pkg::*;
#(
    parameter  int P  = 4,
    localparam int EP = 2 * P
) (
    input logic           clk_i,
    input logic           rst_ni,
    input smp_t  [EP-1:0] x_i,
    input smp_t  [EP-1:0] y_i,
    input logic           skip_i,
    input side_t          side_i
);

  logic first = 1'b1;

  always_ff @(posedge clk_i) begin
    first <= 1'b0;
  end

  always_comb begin
    if (first) begin
      assume (!rst_ni);
    end
    if (!side_i.valid) begin
      assume (!skip_i);
    end
  end

  smp_t [EP-1:0] x_o, y_o;
  side_t side_o;
  logic parity_o;
  stat_eb_t stat_o;

  svl_ebuf #(
      .P(P)
  ) u_dut (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .x_i     (x_i),
      .y_i     (y_i),
      .skip_i  (skip_i),
      .side_i  (side_i),
      .x_o     (x_o),
      .y_o     (y_o),
      .side_o  (side_o),
      .parity_o(parity_o),
      .stat_o  (stat_o)
  );

endmodule
