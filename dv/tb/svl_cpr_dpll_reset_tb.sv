// Carrier phase loop from an unknown start: frequency, lock and clear request known once reset is released.
module svl_cpr_dpll_reset_tb;
  import svl_pkg::*;
  import svl_cpr_pkg::*;

  parameter int P = 32;

  logic clk;
  logic rst_n;

  logic [P-1:0][PHASE_W-1:0] phase;
  trig_split_t [P-1:0] trig;
  logic signed [PHASE_W-1:0] freq;
  logic lock;
  logic nolock;

  svl_cpr_dpll u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tag_i   ('0),
      .phi_i   ('0),
      .vv_i    ('0),
      .middle_i('0),
      .phase_o (phase),
      .trig_o  (trig),
      .freq_o  (freq),
      .lock_o  (lock),
      .nolock_o(nolock)
  );

  svl_reset_check #(
      .UNIT("svl_cpr_dpll")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({freq, lock, nolock}))
  );

endmodule
