// Monitor from an unknown start: snapshot and interrupt sources known once reset is released.
module svl_mon_reset_tb;
  import svl_pkg::*;

  logic clk;
  logic rst_n;

  mon_snap_t snap;
  logic [IRQ_N-1:0] irq_src;

  svl_mon u_dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .restart_i (1'b0),
      .snapshot_i(1'b0),
      .dd_en_i   (1'b0),
      .mod_i     (mod_e'(0)),
      .fe_i      ('0),
      .tl_i      ('0),
      .eb_i      ('0),
      .eb_valid_i(1'b0),
      .eq_i      ('0),
      .foe_i     ('0),
      .cpr_i     ('0),
      .pilot_i   ('0),
      .demap_i   ('0),
      .drop_i    (1'b0),
      .snap_o    (snap),
      .irq_src_o (irq_src)
  );

  svl_reset_check #(
      .UNIT         ("svl_mon"),
      .KIND         ("status"),
      .RESET_UNKNOWN(1'b0)
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({snap, irq_src}))
  );

endmodule
