// Dispersion compensation from an unknown start: sideband and bank in use known once reset is released.
module svl_cd_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP = 2 * P;

  logic clk;
  logic rst_n;

  smp_t [EP-1:0] x;
  smp_t [EP-1:0] y;
  side_t side;
  coef_t coef_rdata;
  logic bank_use;

  svl_cd u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       ('0),
      .x_i         ('0),
      .y_i         ('0),
      .side_i      ('0),
      .x_o         (x),
      .y_o         (y),
      .side_o      (side),
      .coef_we_i   (1'b0),
      .coef_bank_i (1'b0),
      .coef_addr_i ('0),
      .coef_wdata_i('0),
      .coef_rdata_o(coef_rdata),
      .bank_use_o  (bank_use)
  );

  svl_reset_check #(
      .UNIT("svl_cd")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({side, bank_use}))
  );

endmodule
