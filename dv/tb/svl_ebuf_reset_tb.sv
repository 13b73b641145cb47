// Elastic buffer from an unknown start: sideband, parity and status known once reset is released.
module svl_ebuf_reset_tb;
  import svl_pkg::*;

  parameter int P = 32;
  localparam int EP = 2 * P;
  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  smp_t [EP-1:0] x;
  smp_t [EP-1:0] y;
  side_t side;
  logic parity;
  stat_eb_t stat;

  always #1.5625 clk = ~clk;

  svl_ebuf u_dut (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .x_i     ('0),
      .y_i     ('0),
      .skip_i  (1'b0),
      .side_i  ('0),
      .x_o     (x),
      .y_o     (y),
      .side_o  (side),
      .parity_o(parity),
      .stat_o  (stat)
  );

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({side, parity, stat})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_ebuf: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
