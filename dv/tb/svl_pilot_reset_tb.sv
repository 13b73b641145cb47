// Pilot unit from an unknown start: sideband, flags, lock and status known once reset is released.
module svl_pilot_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;

  logic clk;
  logic rst_n;

  sym_t [P-1:0] x;
  sym_t [P-1:0] y;
  logic [P-1:0] flag_x;
  logic [P-1:0] flag_y;
  logic [1:0] lock;
  side_t side;
  stat_pilot_t stat;

  svl_pilot u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .restart_i(1'b0),
      .cfg_i    ('0),
      .x_i      ('0),
      .y_i      ('0),
      .side_i   ('0),
      .x_o      (x),
      .y_o      (y),
      .flag_x_o (flag_x),
      .flag_y_o (flag_y),
      .lock_o   (lock),
      .side_o   (side),
      .stat_o   (stat)
  );

  svl_reset_check #(
      .UNIT("svl_pilot")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({flag_x, flag_y, lock, side, stat}))
  );

endmodule
