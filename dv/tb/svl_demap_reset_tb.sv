// Demapper from an unknown start: stream control and status known once reset is released.
module svl_demap_reset_tb;
  import svl_pkg::*;

  localparam int P = 32;
  localparam int TDATA_W = P * 2 * LLR_SLOTS * LLR_W;
  localparam int TUSER_W = 2 * P + 4;

  logic clk;
  logic rst_n;

  logic tvalid;
  logic [TDATA_W-1:0] tdata;
  logic [TUSER_W-1:0] tuser;
  logic out_epoch;
  logic drop;
  stat_demap_t stat;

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

  svl_reset_check #(
      .UNIT         ("svl_demap"),
      .RESET_UNKNOWN(1'b0)
  ) u_check (
      .clk_o    (clk),
      .rst_no   (rst_n),
      .unknown_i($isunknown({tvalid, out_epoch, drop, stat}))
  );

endmodule
