// Interpolator from an unknown start: sideband and skip known once reset is released.
module svl_interp_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP = 2 * P;

  logic clk;
  logic rst_n;

  smp_t [EP-1:0] x;
  smp_t [EP-1:0] y;
  logic skip;
  side_t side;

  svl_interp u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .x_i        ('0),
      .y_i        ('0),
      .side_i     ('0),
      .nco_delta_i('0),
      .nco_load_i (1'b0),
      .nco_phase_i('0),
      .x_o        (x),
      .y_o        (y),
      .skip_o     (skip),
      .side_o     (side)
  );

  svl_reset_check #(
      .UNIT("svl_interp")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({skip, side}))
  );

endmodule
