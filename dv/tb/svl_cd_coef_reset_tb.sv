// Coefficient store from an unknown start: bank in use known once reset is released.
module svl_cd_coef_reset_tb;
  import svl_pkg::*;

  parameter int N = 128;
  parameter int COPIES = 4;

  logic clk;
  logic rst_n;

  coef_t rdata;
  logic bank_use;
  coef_t [COPIES-1:0][N-1:0] coef;

  svl_cd_coef u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .we_i         (1'b0),
      .bank_i       (1'b0),
      .addr_i       ('0),
      .wdata_i      ('0),
      .rdata_o      (rdata),
      .load_i       (1'b0),
      .load_bank_i  (1'b0),
      .load_bypass_i(1'b0),
      .bank_use_o   (bank_use),
      .coef_o       (coef)
  );

  svl_reset_check #(
      .UNIT("svl_cd_coef")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown(bank_use))
  );

endmodule
