// Timing loop from an unknown start: NCO controls and status known once reset is released.
module svl_tloop_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP = 2 * P;

  logic clk;
  logic rst_n;

  logic [NCO_FRAC_W-1:0] nco_delta;
  logic nco_load;
  logic [NCO_FRAC_W:0] nco_phase;
  stat_tl_t stat;

  svl_tloop u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .restart_i       (1'b0),
      .cfg_i           ('0),
      .cd_x_i          ('0),
      .cd_y_i          ('0),
      .cd_side_i       ('0),
      .eb_x_i          ('0),
      .eb_y_i          ('0),
      .eb_side_i       ('0),
      .eb_parity_i     (1'b0),
      .centroid_i      ('0),
      .centroid_valid_i(1'b0),
      .centroid_y_i    ('0),
      .centroid_joint_i(1'b0),
      .nco_delta_o     (nco_delta),
      .nco_load_o      (nco_load),
      .nco_phase_o     (nco_phase),
      .stat_o          (stat)
  );

  svl_reset_check #(
      .UNIT("svl_tloop")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({nco_delta, nco_load, nco_phase, stat}))
  );

endmodule
