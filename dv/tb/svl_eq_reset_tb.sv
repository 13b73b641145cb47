// Equalizer from an unknown start: sideband, centroid and status known once reset is released.
module svl_eq_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;

  logic clk;
  logic rst_n;

  sym_t [P-1:0] x;
  sym_t [P-1:0] y;
  sym_side_t side;
  logic signed [15:0] centroid;
  logic centroid_valid;
  logic [31:0] tap_rdata;
  stat_eq_t stat;

  svl_eq u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .restart_i       (1'b0),
      .cfg_i           ('0),
      .mod_i           (mod_e'(0)),
      .x_i             ('0),
      .y_i             ('0),
      .side_i          ('0),
      .x_o             (x),
      .y_o             (y),
      .side_o          (side),
      .err_x_i         ('0),
      .err_y_i         ('0),
      .err_side_i      ('0),
      .err_phase_i     ('0),
      .centroid_o      (centroid),
      .centroid_valid_o(centroid_valid),
      .tap_snap_i      (1'b0),
      .tap_addr_i      ('0),
      .tap_rdata_o     (tap_rdata),
      .stat_o          (stat)
  );

  svl_reset_check #(
      .UNIT("svl_eq")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({side, centroid, centroid_valid, stat}))
  );

endmodule
