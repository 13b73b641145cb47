// Tap centroid from an unknown start: centroid and its valid flag known once reset is released.
module svl_eq_centroid_reset_tb;
  import svl_pkg::*;
  import svl_eq_pkg::*;

  logic clk;
  logic rst_n;

  logic signed [15:0] centroid;
  logic valid;

  svl_eq_centroid u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .restart_i (1'b0),
      .tap_i     ('0),
      .load_i    (1'b0),
      .centroid_o(centroid),
      .valid_o   (valid)
  );

  svl_reset_check #(
      .UNIT("svl_eq_centroid")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({centroid, valid}))
  );

endmodule
