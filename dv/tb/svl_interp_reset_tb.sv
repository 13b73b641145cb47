// Interpolator from an unknown start: sideband and skip known once reset is released.
module svl_interp_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP = 2 * P;
  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  smp_t [EP-1:0] x;
  smp_t [EP-1:0] y;
  logic skip;
  side_t side;

  always #1.5625 clk = ~clk;

  svl_interp u_dut (
      .clk_i      (clk),
      .rst_ni     (rst_n),
      .x_i        ('0),
      .y_i        ('0),
      .side_i     ('0),
      .nco_delta_i('0),
      .nco_load_i (1'b0),
      .nco_phase_i('0),
      .x_o        (x),
      .y_o        (y),
      .skip_o     (skip),
      .side_o     (side)
  );

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({skip, side})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_interp: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
