// Dispersion compensation from an unknown start: sideband and bank in use known once reset is released.
module svl_cd_reset_tb;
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
  coef_t coef_rdata;
  logic bank_use;

  always #1.5625 clk = ~clk;

  svl_cd u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .cfg_i       ('0),
      .x_i         ('0),
      .y_i         ('0),
      .side_i      ('0),
      .x_o         (x),
      .y_o         (y),
      .side_o      (side),
      .coef_we_i   (1'b0),
      .coef_bank_i (1'b0),
      .coef_addr_i ('0),
      .coef_wdata_i('0),
      .coef_rdata_o(coef_rdata),
      .bank_use_o  (bank_use)
  );

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({side, bank_use})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_cd: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
