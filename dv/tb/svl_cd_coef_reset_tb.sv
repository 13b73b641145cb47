// Coefficient store from an unknown start: bank in use known once reset is released.
module svl_cd_coef_reset_tb;
  import svl_pkg::*;

  parameter int N = 128;
  parameter int COPIES = 4;
  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n;

  coef_t rdata;
  logic bank_use;
  coef_t [COPIES-1:0][N-1:0] coef;

  always #1.5625 clk = ~clk;

  svl_cd_coef u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .we_i         (1'b0),
      .bank_i       (1'b0),
      .addr_i       ('0),
      .wdata_i      ('0),
      .rdata_o      (rdata),
      .load_i       (1'b0),
      .load_bank_i  (1'b0),
      .load_bypass_i(1'b0),
      .bank_use_o   (bank_use),
      .coef_o       (coef)
  );

  // The reset pin powers up unknown and falls before the first clock edge.
  initial begin
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown(bank_use)) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_cd_coef: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
