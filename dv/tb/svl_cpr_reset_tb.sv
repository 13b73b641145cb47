// Carrier recovery from an unknown start: sidebands, error phase and status known once reset is released.
module svl_cpr_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP4 = P / 4;
  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  sym_t [P-1:0] x;
  sym_t [P-1:0] y;
  sym_side_t side;
  sym_t [EP4-1:0] err_x;
  sym_t [EP4-1:0] err_y;
  side_t err_side;
  logic [1:0] err_phase;
  stat_cpr_t stat;

  always #1.5625 clk = ~clk;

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

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({side, err_side, err_phase, stat})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_cpr: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
