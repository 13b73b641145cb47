// Carrier recovery from an unknown start: sidebands, error phase and status known once reset is released.
module svl_cpr_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP4 = P / 4;

  logic clk;
  logic rst_n;

  sym_t [P-1:0] x;
  sym_t [P-1:0] y;
  sym_side_t side;
  sym_t [EP4-1:0] err_x;
  sym_t [EP4-1:0] err_y;
  side_t err_side;
  logic [1:0] err_phase;
  stat_cpr_t stat;

  svl_cpr u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .restart_i   (1'b0),
      .pilot_lock_i('0),
      .cfg_i       ('0),
      .mod_i       (mod_e'(0)),
      .x_i         ('0),
      .y_i         ('0),
      .side_i      ('0),
      .foe_ph0_i   ('0),
      .foe_dw_i    ('0),
      .x_o         (x),
      .y_o         (y),
      .side_o      (side),
      .err_x_o     (err_x),
      .err_y_o     (err_y),
      .err_side_o  (err_side),
      .err_phase_o (err_phase),
      .stat_o      (stat)
  );

  svl_reset_check #(
      .UNIT("svl_cpr")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({side, err_side, err_phase, stat}))
  );

endmodule
