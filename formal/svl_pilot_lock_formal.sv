// Formal harness of one pilot lock state machine.
module svl_pilot_lock_formal
  import svl_pkg::*;
#(
    parameter  int P      = 4,
    localparam int POS_W  = $clog2(PILOT_MAX + 1),
    localparam int OFF_W  = $clog2(PILOT_MAX),
    localparam int LANE_W = $clog2(P),
    localparam int SEQ_W  = $clog2((PILOT_MAX + P - 1) / P + 2),
    localparam int SLOTS  = (P + PILOT_MIN - 1) / PILOT_MIN
) (
    input logic                                 clk_i,
    input logic                                 rst_ni,
    input logic [PILOT_MAX-1:0][SLOTS-1:0][1:0] quad_i,
    input logic [PILOT_MAX-1:0][SLOTS-1:0]      present_i,
    input logic [    POS_W-1:0]                 pos_i,
    input logic [    POS_W-1:0]                 spacing_i,
    input logic [          3:0]                 lock_len_i,
    input logic [          5:0]                 err_limit_i,
    input logic                                 valid_i,
    input logic                                 restart_i,
    input logic                                 found_i,
    input logic [    OFF_W-1:0]                 found_off_i
);

  logic              lock_o;
  logic [       1:0] rot_o;
  logic [ OFF_W-1:0] off_o;
  logic [ POS_W-1:0] first_lane_o;
  logic [       8:0] prbs_o;
  logic [      15:0] err_count_o;
  logic [      15:0] slip_count_o;
  logic              change_o;
  logic [LANE_W-1:0] change_lane_o;
  logic [       1:0] change_rot_o;
  logic              slip_o;
  logic [ SEQ_W-1:0] slip_back_o;
  logic [LANE_W-1:0] slip_lane_o;
  logic [       1:0] slip_rot_o;

  svl_pilot_lock #(
      .P(P)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .quad_i       (quad_i),
      .present_i    (present_i),
      .pos_i        (pos_i),
      .spacing_i    (spacing_i),
      .lock_len_i   (lock_len_i),
      .err_limit_i  (err_limit_i),
      .valid_i      (valid_i),
      .restart_i    (restart_i),
      .found_i      (found_i),
      .found_off_i  (found_off_i),
      .lock_o       (lock_o),
      .rot_o        (rot_o),
      .off_o        (off_o),
      .first_lane_o (first_lane_o),
      .prbs_o       (prbs_o),
      .err_count_o  (err_count_o),
      .slip_count_o (slip_count_o),
      .change_o     (change_o),
      .change_lane_o(change_lane_o),
      .change_rot_o (change_rot_o),
      .slip_o       (slip_o),
      .slip_back_o  (slip_back_o),
      .slip_lane_o  (slip_lane_o),
      .slip_rot_o   (slip_rot_o)
  );

  // ENVIRONMENT
  // The working configuration changes only with a restart in svl_pilot, so it
  // is held constant here.
  logic first = 1'b1;
  logic [POS_W-1:0] spacing_q;
  logic [3:0] lock_len_q;
  logic [5:0] err_limit_q;

  always_ff @(posedge clk_i) begin
    first <= 1'b0;
    spacing_q <= spacing_i;
    lock_len_q <= lock_len_i;
    err_limit_q <= err_limit_i;
  end

  always_comb begin
    assume (spacing_i >= POS_W'(PILOT_MIN) && spacing_i <= POS_W'(PILOT_MAX));
    assume (lock_len_i != '0);
    assume (pos_i < spacing_i);
    assume (POS_W'(found_off_i) < spacing_i);
    if (first) begin
      assume (!rst_ni);
    end else begin
      assume (spacing_i == spacing_q && lock_len_i == lock_len_q && err_limit_i == err_limit_q);
    end
  end

endmodule
