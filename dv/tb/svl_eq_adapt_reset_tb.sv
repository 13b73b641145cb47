// Equalizer adaptation from an unknown start: phase, tap load and status known once reset is released.
module svl_eq_adapt_reset_tb;
  import svl_pkg::*;
  import svl_eq_pkg::*;

  logic clk;
  logic rst_n;

  logic [SEQ_W-1:0] in_seq;
  tap_bank_t tap;
  eq_phase_e phase;
  logic gen;
  logic tap_load;
  stat_eq_t stat;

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

  svl_reset_check #(
      .UNIT("svl_eq_adapt")
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({in_seq, phase, gen, tap_load, stat}))
  );

endmodule
