// Register block from an unknown start: control outputs known once reset is released.
module svl_regs_reset_tb;
  import svl_pkg::*;

  logic clk;
  logic rst_n;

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

  svl_reset_check #(
      .UNIT         ("svl_regs"),
      .RESET_UNKNOWN(1'b0)
  ) u_check (
      .clk_o(clk),
      .rst_no(rst_n),
      .unknown_i($isunknown(
          {pready, pslverr, irq, cfg, epoch, restart, coef_we, coef_bank, tap_snap, snapshot}
      ))
  );

endmodule
