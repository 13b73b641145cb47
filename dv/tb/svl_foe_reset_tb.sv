// Frequency offset estimator from an unknown start: sideband, phase step and status known once reset is released.
module svl_foe_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  sym_t [P-1:0] x;
  sym_t [P-1:0] y;
  sym_side_t side;
  logic [PHASE_W-1:0] ph0;
  logic [PHASE_W-1:0] dw;
  stat_foe_t stat;

  always #1.5625 clk = ~clk;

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

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      // The phase outputs travel with a block and count only while it is valid.
      if ($isunknown({side, stat}) || (side.valid && $isunknown({ph0, dw}))) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_foe: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
