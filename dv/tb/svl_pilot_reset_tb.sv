// Pilot unit from an unknown start: sideband, flags, lock and status known once reset is released.
module svl_pilot_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  sym_t [P-1:0] x;
  sym_t [P-1:0] y;
  logic [P-1:0] flag_x;
  logic [P-1:0] flag_y;
  logic [1:0] lock;
  side_t side;
  stat_pilot_t stat;

  always #1.5625 clk = ~clk;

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

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({flag_x, flag_y, lock, side, stat})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_pilot: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
