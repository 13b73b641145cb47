// Register block from an unknown start: control outputs known once reset is released.
module svl_regs_reset_tb;
  import svl_pkg::*;

  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic [APB_DW-1:0] prdata;
  logic pready;
  logic pslverr;
  cfg_t cfg;
  logic epoch;
  logic restart;
  logic coef_we;
  logic coef_bank;
  logic [COEF_AW-1:0] coef_addr;
  coef_t coef_wdata;
  logic tap_snap;
  logic [5:0] tap_addr;
  logic snapshot;
  logic irq;

  always #1.5625 clk = ~clk;

  svl_regs u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .psel_i       (1'b0),
      .penable_i    (1'b0),
      .pwrite_i     (1'b0),
      .paddr_i      ('0),
      .pwdata_i     ('0),
      .pstrb_i      ('0),
      .pprot_i      ('0),
      .prdata_o     (prdata),
      .pready_o     (pready),
      .pslverr_o    (pslverr),
      .cfg_o        (cfg),
      .epoch_o      (epoch),
      .restart_o    (restart),
      .coef_we_o    (coef_we),
      .coef_bank_o  (coef_bank),
      .coef_addr_o  (coef_addr),
      .coef_wdata_o (coef_wdata),
      .coef_rdata_i ('0),
      .cd_bank_use_i(1'b0),
      .tap_snap_o   (tap_snap),
      .tap_addr_o   (tap_addr),
      .tap_rdata_i  ('0),
      .los_i        (1'b0),
      .cpr_lock_i   (2'b00),
      .out_epoch_i  (1'b0),
      .snapshot_o   (snapshot),
      .snap_i       ('0),
      .irq_src_i    ('0),
      .irq_o        (irq)
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown(
              {pready, pslverr, irq, cfg, epoch, restart, coef_we, coef_bank, tap_snap, snapshot}
          )) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_regs: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
