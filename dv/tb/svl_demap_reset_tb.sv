// Demapper from an unknown start: stream control and status known once reset is released.
module svl_demap_reset_tb;
  import svl_pkg::*;

  localparam int P = 32;
  localparam int TDATA_W = P * 2 * LLR_SLOTS * LLR_W;
  localparam int TUSER_W = 2 * P + 4;
  localparam int CYCLES = 64;

  int unknown_cycles = 0;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  logic tvalid;
  logic [TDATA_W-1:0] tdata;
  logic [TUSER_W-1:0] tuser;
  logic out_epoch;
  logic drop;
  stat_demap_t stat;

  always #1.5625 clk = ~clk;

  svl_demap u_dut (
      .clk_i          (clk),
      .rst_ni         (rst_n),
      .restart_i      (1'b0),
      .cfg_i          ('0),
      .mod_i          (mod_e'(0)),
      .x_i            ('0),
      .y_i            ('0),
      .flag_x_i       ('0),
      .flag_y_i       ('0),
      .lock_i         ('0),
      .side_i         ('0),
      .m_axis_tvalid_o(tvalid),
      .m_axis_tready_i(1'b1),
      .m_axis_tdata_o (tdata),
      .m_axis_tuser_o (tuser),
      .out_epoch_o    (out_epoch),
      .drop_o         (drop),
      .stat_o         (stat)
  );

  initial begin
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (CYCLES) begin
      @(negedge clk);
      if ($isunknown({tvalid, out_epoch, drop, stat})) begin
        unknown_cycles++;
        $error("unknown control output at %0t", $time);
      end
    end
    if (unknown_cycles == 0)
      $display("svl_demap: control outputs known for %0d cycles after reset", CYCLES);
    $finish;
  end

endmodule
