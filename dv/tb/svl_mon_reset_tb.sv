// Monitor from an unknown start: snapshot and interrupt sources known once reset is released.
module svl_mon_reset_tb;
  import svl_pkg::*;

  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  mon_snap_t snap;
  logic [IRQ_N-1:0] irq_src;

  always #1.5625 clk = ~clk;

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

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({snap, irq_src})) begin
        unknown_cycles++;
        $error("unknown status output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_mon: status outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
