// Front end from an unknown start: sideband and status known once reset is released.
module svl_fe_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP = 2 * P;
  localparam int ADC_BUS_W = EP * ADC_W;
  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  smp_t [EP-1:0] x;
  smp_t [EP-1:0] y;
  side_t side;
  stat_fe_t stat;

  always #1.5625 clk = ~clk;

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

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({side, stat})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_fe: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
