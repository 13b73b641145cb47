// Equalizer adaptation from an unknown start: phase, tap load and status known once reset is released.
module svl_eq_adapt_reset_tb;
  import svl_pkg::*;
  import svl_eq_pkg::*;

  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  logic [SEQ_W-1:0] in_seq;
  tap_bank_t tap;
  eq_phase_e phase;
  logic gen;
  logic tap_load;
  stat_eq_t stat;

  always #1.5625 clk = ~clk;

  svl_eq_adapt u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .restart_i (1'b0),
      .cfg_i     ('0),
      .mod_i     (mod_e'(0)),
      .in_valid_i(1'b0),
      .in_seq_o  (in_seq),
      .err_side_i('0),
      .live_i    (1'b0),
      .tag_i     ('0),
      .grad_i    ('0),
      .blk_stat_i('0),
      .centroid_i('0),
      .tap_o     (tap),
      .phase_o   (phase),
      .gen_o     (gen),
      .tap_load_o(tap_load),
      .stat_o    (stat)
  );

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({in_seq, phase, gen, tap_load, stat})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_eq_adapt: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
