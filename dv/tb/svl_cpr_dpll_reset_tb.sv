// Carrier phase loop from an unknown start: frequency, lock and clear request known once reset is released.
module svl_cpr_dpll_reset_tb;
  import svl_pkg::*;
  import svl_cpr_pkg::*;

  parameter int P = 32;
  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  logic [P-1:0][PHASE_W-1:0] phase;
  trig_split_t [P-1:0] trig;
  logic signed [PHASE_W-1:0] freq;
  logic lock;
  logic nolock;

  always #1.5625 clk = ~clk;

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

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({freq, lock, nolock})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_cpr_dpll: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
