// Tap centroid from an unknown start: centroid and its valid flag known once reset is released.
module svl_eq_centroid_reset_tb;
  import svl_pkg::*;
  import svl_eq_pkg::*;

  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  logic signed [15:0] centroid;
  logic valid;

  always #1.5625 clk = ~clk;

  svl_eq_centroid u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .restart_i (1'b0),
      .tap_i     ('0),
      .load_i    (1'b0),
      .centroid_o(centroid),
      .valid_o   (valid)
  );

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({centroid, valid})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_eq_centroid: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
