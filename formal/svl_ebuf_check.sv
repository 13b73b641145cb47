// Checks of the elastic buffer, bound into svl_ebuf.
module svl_ebuf_check
  import svl_pkg::*;
#(
    parameter  int P      = 32,
    localparam int EP     = 2 * P,
    localparam int LANE_W = $clog2(EP)
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic                  skip_i,
    input logic                  in_valid_i,
    input logic                  out_valid_i,
    input stat_eb_t              stat_o,
    input smp_t     [    EP-1:0] x_i,
    input smp_t     [    EP-1:0] y_i,
    input smp_t     [    EP-1:0] x_o,
    input smp_t     [    EP-1:0] y_o,
    input logic     [LANE_W-1:0] lane_i,       // lane of the next tracked sample
    input smp_t     [  2*EP-1:0] x_buf_i,
    input smp_t     [  2*EP-1:0] y_buf_i
);

  `include "svl_assert.svh"

  localparam int BLOCK = 2 * P;

  // REFERENCE COUNTS
  logic [CNT_W-1:0] written_q;
  logic [CNT_W-1:0] emitted_q;
  logic [CNT_W-1:0] count;

  assign count = !in_valid_i ? '0 : skip_i ? CNT_W'(BLOCK - 1) : CNT_W'(BLOCK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      written_q <= '0;
      emitted_q <= '0;
    end else begin
      written_q <= written_q + count;
      emitted_q <= emitted_q + (out_valid_i ? CNT_W'(BLOCK) : '0);
    end
  end

  // IDLE TRACKING
  // An output idle is judged only when the input was valid in the two cycles
  // before it and a block had been emitted, because the spacing holds only
  // from the first emission and while every input block is valid.
  logic            valid_q;
  logic            armed_q;
  logic            judged_q;
  logic            idle_seen_q;
  logic [FILL_W:0] gap_q;
  logic            idle;

  assign idle = !out_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      armed_q  <= 1'b0;
      judged_q <= 1'b0;
    end else begin
      valid_q  <= in_valid_i;
      armed_q  <= in_valid_i && (armed_q || (out_valid_i && valid_q));
      judged_q <= armed_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      idle_seen_q <= 1'b0;
      gap_q <= '0;
    end else if (!judged_q) begin
      idle_seen_q <= 1'b0;
      gap_q <= '0;
    end else if (idle) begin
      idle_seen_q <= 1'b1;
      gap_q <= (FILL_W + 1)'(1);
    end else if (gap_q < (FILL_W + 1)'(BLOCK)) begin
      gap_q <= gap_q + 1'b1;
    end
  end

  // TRACKED SAMPLE
  // One input sample at a time is followed to the output by its stream index.
  // The formal tools pick its lane through the free low bits of the last
  // input sample, and simulation takes it from the changing counters.
  logic [LANE_W-1:0] lane;
  logic tracking_q;
  logic [CNT_W-1:0] index_q;
  smp_t x_value_q;
  smp_t y_value_q;
  logic capture;
  logic in_block;
  logic [CNT_W-1:0] offset;

`ifdef FORMAL
  assign lane = y_i[EP-1].im[LANE_W-1:0];
`else
  assign lane = lane_i;
`endif

  assign offset   = index_q - emitted_q;
  assign in_block = tracking_q && out_valid_i && offset < CNT_W'(BLOCK);
  assign capture  = (!tracking_q || in_block) && CNT_W'(lane) < count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracking_q <= 1'b0;
      index_q <= '0;
      x_value_q <= '0;
      y_value_q <= '0;
    end else if (capture) begin
      tracking_q <= 1'b1;
      index_q <= written_q + CNT_W'(lane);
      x_value_q <= x_i[lane];
      y_value_q <= y_i[lane];
    end else if (in_block) begin
      tracking_q <= 1'b0;
    end
  end

  // BUFFER LEMMAS
  // A tracked sample not yet emitted sits in slot index - rd of the buffer, and
  // an emitted one is in the output register. Both only help the induction.
  logic [CNT_W-1:0] slot;
  logic held;
  logic p_slot;
  logic p_pending;

  assign slot = index_q - stat_o.rd_count;
  assign held = tracking_q && slot < CNT_W'(2 * BLOCK);
  assign p_slot = !held || (slot < CNT_W'(stat_o.fill) && x_buf_i[slot[LANE_W:0]] == x_value_q
      && y_buf_i[slot[LANE_W:0]] == y_value_q);
  assign p_pending = !tracking_q || held || in_block;

  // PROPERTIES
  logic p_order;
  logic p_conserve;
  logic p_written;
  logic p_read;
  logic p_fill_bound;
  logic p_no_double_idle;
  logic p_idle_spacing;

  assign p_order = !in_block || (x_o[offset[LANE_W-1:0]] == x_value_q
      && y_o[offset[LANE_W-1:0]] == y_value_q);
  assign p_conserve = stat_o.wr_count - stat_o.rd_count == CNT_W'(stat_o.fill);
  assign p_written = stat_o.wr_count == written_q;
  assign p_read = stat_o.rd_count == emitted_q + (out_valid_i ? CNT_W'(BLOCK) : '0);
  assign p_fill_bound = stat_o.fill < FILL_W'(2 * BLOCK);
  assign p_no_double_idle = !(judged_q && idle_seen_q && idle && gap_q == (FILL_W + 1)'(1));
  assign p_idle_spacing = !(judged_q && idle_seen_q && idle) || gap_q >= (FILL_W + 1)'(BLOCK);

`ifdef FORMAL
  always @(posedge clk_i) begin
    if (rst_ni) begin
      f_order : assert (p_order);
      f_slot : assert (p_slot);
      f_pending : assert (p_pending);
      f_conserve : assert (p_conserve);
      f_written : assert (p_written);
      f_read : assert (p_read);
      f_fill_bound : assert (p_fill_bound);
      f_no_double_idle : assert (p_no_double_idle);
      f_idle_spacing : assert (p_idle_spacing);
      f_tracked : cover (in_block && offset != '0);
      f_second_idle : cover (judged_q && idle_seen_q && idle);
    end
  end
`else
  `SVL_ASSERT(c_order, p_order, clk_i, rst_ni)
  `SVL_ASSERT(c_slot, p_slot, clk_i, rst_ni)
  `SVL_ASSERT(c_pending, p_pending, clk_i, rst_ni)
  `SVL_ASSERT(c_conserve, p_conserve, clk_i, rst_ni)
  `SVL_COVER(c_tracked, in_block, clk_i, rst_ni)
  `SVL_ASSERT(c_written, p_written, clk_i, rst_ni)
  `SVL_ASSERT(c_read, p_read, clk_i, rst_ni)
  `SVL_ASSERT(c_fill_bound, p_fill_bound, clk_i, rst_ni)
  `SVL_ASSERT(c_no_double_idle, p_no_double_idle, clk_i, rst_ni)
  `SVL_ASSERT(c_idle_spacing, p_idle_spacing, clk_i, rst_ni)
  `SVL_COVER(c_second_idle, judged_q && idle_seen_q && idle, clk_i, rst_ni)
`endif

endmodule

bind svl_ebuf svl_ebuf_check #(
    .P(P)
) u_ebuf_check (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .skip_i(skip_i),
    .in_valid_i(side_i.valid),
    .out_valid_i(side_o.valid),
    .stat_o(stat_o),
    .x_i(x_i),
    .y_i(y_i),
    .x_o(x_o),
    .y_o(y_o),
    .x_buf_i(x_buf_q),
    .y_buf_i(y_buf_q),
    .lane_i(SHIFT_W'(stat_o.fill ^ stat_o.wr_count[FILL_W-1:0]))
);
