// Formal harness of the register block with a legal APB4 master.
module svl_regs_formal
  import svl_pkg::*;
#(
    parameter int P = 4
) (
    input logic                   clk_i,
    input logic                   rst_ni,
    input logic                   psel_i,
    input logic                   penable_i,
    input logic                   pwrite_i,
    input logic      [APB_AW-1:0] paddr_i,
    input logic      [APB_DW-1:0] pwdata_i,
    input logic      [       3:0] pstrb_i,
    input logic      [       2:0] pprot_i,
    input coef_t                  coef_rdata_i,
    input logic                   cd_bank_use_i,
    input logic                   out_epoch_i,
    input logic      [      31:0] tap_rdata_i,
    input logic                   los_i,
    input logic      [       1:0] cpr_lock_i,
    input mon_snap_t              snap_i,
    input logic      [ IRQ_N-1:0] irq_src_i
);

  logic [APB_DW-1:0] prdata_o;
  logic pready_o;
  logic pslverr_o;
  cfg_t cfg_o;
  logic epoch_o;
  logic restart_o;
  logic coef_we_o;
  logic coef_bank_o;
  logic [COEF_AW-1:0] coef_addr_o;
  coef_t coef_wdata_o;
  logic snapshot_o;
  logic tap_snap_o;
  logic [5:0] tap_addr_o;
  logic irq_o;

  svl_regs #(
      .P(P)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .psel_i       (psel_i),
      .penable_i    (penable_i),
      .pwrite_i     (pwrite_i),
      .paddr_i      (paddr_i),
      .pwdata_i     (pwdata_i),
      .pstrb_i      (pstrb_i),
      .pprot_i      (pprot_i),
      .prdata_o     (prdata_o),
      .pready_o     (pready_o),
      .pslverr_o    (pslverr_o),
      .cfg_o        (cfg_o),
      .epoch_o      (epoch_o),
      .restart_o    (restart_o),
      .coef_we_o    (coef_we_o),
      .coef_bank_o  (coef_bank_o),
      .coef_addr_o  (coef_addr_o),
      .coef_wdata_o (coef_wdata_o),
      .coef_rdata_i (coef_rdata_i),
      .cd_bank_use_i(cd_bank_use_i),
      .tap_snap_o   (tap_snap_o),
      .tap_addr_o   (tap_addr_o),
      .tap_rdata_i  (tap_rdata_i),
      .los_i        (los_i),
      .cpr_lock_i   (cpr_lock_i),
      .out_epoch_i  (out_epoch_i),
      .snapshot_o   (snapshot_o),
      .snap_i       (snap_i),
      .irq_src_i    (irq_src_i),
      .irq_o        (irq_o)
  );

  // ENVIRONMENT
  logic first = 1'b1;
  logic setup_q;
  logic access_q;
  logic write_q;
  logic [APB_AW-1:0] addr_q;
  logic [APB_DW-1:0] data_q;
  logic [3:0] strb_q;
  logic bank_q;
  logic bank_use_q;

  always_ff @(posedge clk_i) begin
    first <= 1'b0;
    setup_q <= psel_i && !penable_i;
    access_q <= psel_i && penable_i && !pready_o;
    write_q <= pwrite_i;
    addr_q <= paddr_i;
    data_q <= pwdata_i;
    strb_q <= pstrb_i;
    bank_q <= cfg_o.cd.bank;
    bank_use_q <= cd_bank_use_i;
  end

  // The CD unit only ever moves to the bank that the last commit selected.
  always_comb begin
    if (first) begin
      assume (!rst_ni);
    end else begin
      assume (!penable_i || psel_i);
      if (setup_q || access_q) begin
        assume (psel_i && penable_i);
        assume (pwrite_i == write_q && paddr_i == addr_q);
        assume (pwdata_i == data_q && pstrb_i == strb_q);
      end else begin
        assume (!penable_i);
      end
      assume (cd_bank_use_i == bank_use_q || cd_bank_use_i == bank_q);
    end
  end

endmodule
