// Elastic buffer from an unknown start: sideband, parity and status known once reset is released.
module svl_ebuf_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP = 2 * P;

  logic clk;
  logic rst_n;

  smp_t [EP-1:0] x;
  smp_t [EP-1:0] y;
  side_t side;
  logic parity;
  stat_eb_t stat;

  svl_ebuf u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .x_i     ('0),
      .y_i     ('0),
      .skip_i  (1'b0),
      .side_i  ('0),
      .x_o     (x),
      .y_o     (y),
      .side_o  (side),
      .parity_o(parity),
      .stat_o  (stat)
  );

  svl_reset_check #(
      .UNIT("svl_ebuf")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({side, parity, stat}))
  );

endmodule
