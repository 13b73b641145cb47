// Checks of the pilot lock state machine, bound into svl_pilot_lock.
module svl_pilot_lock_check
  import svl_pkg::*;
#(
    parameter  int P     = 32,
    localparam int POS_W = $clog2(PILOT_MAX + 1),
    localparam int OFF_W = $clog2(PILOT_MAX),
    localparam int REACH = (PILOT_MAX + P - 1) / P,
    localparam int SEQ_W = $clog2((PILOT_MAX + P - 1) / P + 2),
    localparam int SLOTS = (P + PILOT_MIN - 1) / PILOT_MIN
) (
    input logic                            clk_i,
    input logic                            rst_ni,
    input logic [PILOT_MAX-1:0][SLOTS-1:0] present_i,
    input logic [          3:0]            lock_len_i,
    input logic                            valid_i,
    input logic                            restart_i,
    input logic                            found_i,
    input logic [    OFF_W-1:0]            found_off_i,
    input logic                            lock_o,
    input logic [    OFF_W-1:0]            off_o,
    input logic [PILOT_MAX-1:0]            off_hot,
    input logic [          8:0]            prbs_o,
    input logic                            searching,
    input logic                            verifying,
    input logic [          2:0]            fill_dut,
    input logic [          3:0]            checks_dut,
    input logic [          1:0]            rot_o,
    input logic                            pend,
    input logic [          1:0]            pend_rot,
    input logic [         15:0]            slip_count_o,
    input logic                            change_o,
    input logic                            slip_o,
    input logic [    SEQ_W-1:0]            slip_back_o
);

  `include "svl_assert.svh"

  localparam int FILL = 5;
  localparam int CHECKS_MIN = 6;
  localparam int COUNT_W = 6;

  // PILOTS AT THE TRACKED OFFSET
  logic             enter;
  logic [OFF_W-1:0] offset;
  logic [      1:0] pilots;

  assign enter  = valid_i && !restart_i && searching && found_i;
  assign offset = enter ? found_off_i : off_o;

  always_comb begin
    pilots = '0;
    for (int j = 0; j < SLOTS; j++) begin
      if (present_i[offset][j]) begin
        pilots = pilots + 1'b1;
      end
    end
    if (!valid_i) begin
      pilots = '0;
    end
  end

  // PILOTS SINCE VERIFY WAS ENTERED
  logic [COUNT_W-1:0] count_q;
  logic               lock_q;
  logic               valid_q;
  logic               restart_q;
  logic [        3:0] lock_len_q;
  logic               pend_q;
  logic [        1:0] rot_q;
  logic [       15:0] slip_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      lock_q <= 1'b0;
      valid_q <= 1'b0;
      restart_q <= 1'b0;
      lock_len_q <= '0;
      pend_q <= 1'b0;
      rot_q <= '0;
      slip_count_q <= '0;
    end else begin
      if (restart_i) begin
        count_q <= '0;
      end else if (enter) begin
        count_q <= COUNT_W'(pilots);
      end else if (verifying) begin
        count_q <= count_q + COUNT_W'(pilots);
      end else if (valid_i) begin
        count_q <= '0;
      end
      lock_q <= lock_o;
      valid_q <= valid_i;
      restart_q <= restart_i;
      lock_len_q <= lock_len_i;
      pend_q <= pend;
      rot_q <= rot_o;
      slip_count_q <= slip_count_o;
    end
  end

  // PROPERTIES
  logic [COUNT_W-1:0] needed;
  logic               rise;
  logic               p_lock_count;
  logic               p_lock_on_block;
  logic               p_restart_drops;
  logic               p_prbs_nonzero;
  logic               p_count_match;
  logic               p_fill_first;
  logic               updated;
  logic [       17:0] slip_total;
  logic               p_pend_locked;
  logic               p_pend_new;
  logic               p_slip_pending;
  logic               p_slip_reach;
  logic               p_rotation_by_slip;
  logic               p_slip_count;
  logic               p_off_hot;

  assign needed = COUNT_W'(FILL) + ((lock_len_q > 4'(CHECKS_MIN)) ? COUNT_W'(lock_len_q)
      : COUNT_W'(CHECKS_MIN));
  assign rise = lock_o && !lock_q;
  assign p_lock_count = !rise || count_q >= needed;
  assign p_lock_on_block = !rise || (valid_q && !restart_q);
  assign p_restart_drops = !restart_q || !lock_o;
  assign p_prbs_nonzero = !lock_o || prbs_o != '0;
  assign p_count_match = !verifying || count_q == COUNT_W'(fill_dut) + COUNT_W'(checks_dut);
  assign p_fill_first = !verifying || fill_dut <= 3'(FILL) && (fill_dut == 3'(FILL) || checks_dut == '0) && checks_dut != '1;

  // Slip path. A slip that reaches back into earlier blocks needs a pilot that was pending
  // before the block, and the rotation moves in lock only through a slip.
  assign updated = valid_q && !restart_q;
  assign slip_total = 18'(slip_count_q) + 18'(slip_o) + 18'(change_o);
  assign p_pend_locked = !pend || lock_o;
  assign p_pend_new = !pend || pend_rot != rot_o;
  assign p_slip_pending = !(updated && slip_o) || (pend_q && lock_q);
  assign p_slip_reach = !slip_o || (slip_back_o != '0 && slip_back_o <= SEQ_W'(REACH));
  assign p_rotation_by_slip = !(updated && lock_q && lock_o && rot_o != rot_q) || slip_o || change_o;
  assign p_off_hot = off_hot == PILOT_MAX'(1) << off_o;
  assign p_slip_count = !updated ||
      slip_count_o == ((slip_total > 18'hFFFF) ? 16'hFFFF : 16'(slip_total));

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_lock_count : assert (p_lock_count);
      f_lock_on_block : assert (p_lock_on_block);
      f_restart_drops : assert (p_restart_drops);
      f_prbs_nonzero : assert (p_prbs_nonzero);
      f_count_match : assert (p_count_match);
      f_fill_first : assert (p_fill_first);
      f_pend_locked : assert (p_pend_locked);
      f_pend_new : assert (p_pend_new);
      f_slip_pending : assert (p_slip_pending);
      f_slip_reach : assert (p_slip_reach);
      f_rotation_by_slip : assert (p_rotation_by_slip);
      f_slip_count : assert (p_slip_count);
      f_off_hot : assert (p_off_hot);
      f_lock : cover (rise);
      f_slip : cover (updated && slip_o && lock_o);
    end
  end
`else
  `SVL_ASSERT(c_lock_count, p_lock_count, clk_i, rst_ni)
  `SVL_ASSERT(c_lock_on_block, p_lock_on_block, clk_i, rst_ni)
  `SVL_ASSERT(c_restart_drops, p_restart_drops, clk_i, rst_ni)
  `SVL_ASSERT(c_prbs_nonzero, p_prbs_nonzero, clk_i, rst_ni)
  `SVL_ASSERT(c_count_match, p_count_match, clk_i, rst_ni)
  `SVL_ASSERT(c_fill_first, p_fill_first, clk_i, rst_ni)
  `SVL_ASSERT(c_pend_locked, p_pend_locked, clk_i, rst_ni)
  `SVL_ASSERT(c_pend_new, p_pend_new, clk_i, rst_ni)
  `SVL_ASSERT(c_slip_pending, p_slip_pending, clk_i, rst_ni)
  `SVL_ASSERT(c_slip_reach, p_slip_reach, clk_i, rst_ni)
  `SVL_ASSERT(c_rotation_by_slip, p_rotation_by_slip, clk_i, rst_ni)
  `SVL_ASSERT(c_slip_count, p_slip_count, clk_i, rst_ni)
  `SVL_ASSERT(c_off_hot, p_off_hot, clk_i, rst_ni)
  `SVL_COVER(c_lock, rise, clk_i, rst_ni)
  `SVL_COVER(c_slip, updated && slip_o && lock_o, clk_i, rst_ni)
`endif

endmodule

bind svl_pilot_lock svl_pilot_lock_check #(
    .P(P)
) u_lock_check (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .present_i   (present_i),
    .lock_len_i  (lock_len_i),
    .valid_i     (valid_i),
    .restart_i   (restart_i),
    .found_i     (found_i),
    .found_off_i (found_off_i),
    .lock_o      (lock_o),
    .off_o       (off_o),
    .off_hot     (off_hot_q),
    .prbs_o      (prbs_o),
    .searching   (state_q == ST_SEARCH),
    .verifying   (state_q == ST_VERIFY),
    .fill_dut    (fill_q),
    .checks_dut  (checks_q),
    .rot_o       (rot_o),
    .pend        (pend_q),
    .pend_rot    (pend_rot_q),
    .slip_count_o(slip_count_o),
    .change_o    (change_o),
    .slip_o      (slip_o),
    .slip_back_o (slip_back_o)
);
