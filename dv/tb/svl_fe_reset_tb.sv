// Front end from an unknown start: sideband and status known once reset is released.
module svl_fe_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP = 2 * P;
  localparam int ADC_BUS_W = EP * ADC_W;

  logic clk;
  logic rst_n;

  smp_t [EP-1:0] x;
  smp_t [EP-1:0] y;
  side_t side;
  stat_fe_t stat;

  svl_fe u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .restart_i(1'b0),
      .cfg_i    ('0),
      .epoch_i  (1'b0),
      .adc_xi_i ({ADC_BUS_W{1'b0}}),
      .adc_xq_i ({ADC_BUS_W{1'b0}}),
      .adc_yi_i ({ADC_BUS_W{1'b0}}),
      .adc_yq_i ({ADC_BUS_W{1'b0}}),
      .x_o      (x),
      .y_o      (y),
      .side_o   (side),
      .stat_o   (stat)
  );

  svl_reset_check #(
      .UNIT("svl_fe")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({side, stat}))
  );

endmodule
