// Frequency offset estimator from an unknown start: sideband, phase step and status known once reset is released.
module svl_foe_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;

  logic clk;
  logic rst_n;

  sym_t [P-1:0] x;
  sym_t [P-1:0] y;
  sym_side_t side;
  logic [PHASE_W-1:0] ph0;
  logic [PHASE_W-1:0] dw;
  stat_foe_t stat;

  svl_foe u_dut (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .restart_i(1'b0),
      .cfg_i    ('0),
      .x_i      ('0),
      .y_i      ('0),
      .side_i   ('0),
      .x_o      (x),
      .y_o      (y),
      .side_o   (side),
      .ph0_o    (ph0),
      .dw_o     (dw),
      .stat_o   (stat)
  );

  // The phase outputs travel with a block and count only while it is valid.
  svl_reset_check #(
      .UNIT("svl_foe")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({side, stat}) || (side.valid && $isunknown({ph0, dw})))
  );

endmodule
