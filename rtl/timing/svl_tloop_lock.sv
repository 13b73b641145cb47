// Lock metric of the timing loop: midpoint share of the EB block power over a window.
module svl_tloop_lock
  import svl_pkg::*;
#(
    parameter  int P       = 32,
    localparam int EP      = 2 * P,
    localparam int BLOCK_W = 2 * SMP_W + $clog2(EP)
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic               clear_i,
    input  smp_t [     EP-1:0] x_i,
    input  smp_t [     EP-1:0] y_i,
    input  logic               use_i,           // block updates the loop
    input  logic               det_use_i,       // the same in the determinant form
    input  logic [BLOCK_W-1:0] det_mid_i,       // its terms, DET_AT cycles after det_use_i
    input  logic [BLOCK_W-1:0] det_cen_i,
    input  logic [        3:0] win_log2_i,
    input  logic [       15:0] on_i,
    input  logic [       15:0] off_i,
    output logic               metric_valid_o,
    output logic [       15:0] metric_o,
    output logic [       15:0] on_o,            // thresholds of the window's last block
    output logic [       15:0] off_o
);

  `include "svl_assert.svh"

  localparam int PW_W = 2 * SMP_W;  // re^2 + im^2, unsigned
  localparam int TREE_STAGES = ($clog2(EP) + 1) / 2;
  localparam int DET_AT = 9 + TREE_STAGES;
  localparam int ACC_W = BLOCK_W + 1 + 15;
  localparam int COUNT_W = 15;
  localparam int Q_W = 16;

  typedef struct packed {
    logic [3:0]  win_log2;
    logic [15:0] on;
    logic [15:0] off;
  } tag_t;

  // SAMPLE POWER
  logic [EP-1:0][PW_W-1:0] centre_q, mid_q;
  logic power_valid_q;
  tag_t power_tag_q;

  function automatic logic [PW_W-1:0] power(input smp_t s);
    return PW_W'(s.re * s.re) + PW_W'(s.im * s.im);
  endfunction

  always_ff @(posedge clk_i) begin
    for (int j = 0; j < P; j++) begin
      centre_q[2*j]   <= power(x_i[2*j]);
      centre_q[2*j+1] <= power(y_i[2*j]);
      mid_q[2*j]      <= power(x_i[2*j+1]);
      mid_q[2*j+1]    <= power(y_i[2*j+1]);
    end
  end

  // BLOCK SUMS
  logic [BLOCK_W-1:0] centre_sum, mid_sum;
  logic block_valid;
  tag_t block_tag;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_valid_q <= 1'b0;
      power_tag_q   <= '0;
    end else begin
      power_valid_q <= use_i && !clear_i;
      power_tag_q   <= '{win_log2: win_log2_i, on: on_i, off: off_i};
    end
  end

  svl_sum_tree #(
      .N     (EP),
      .IN_W  (PW_W),
      .OUT_W (BLOCK_W),
      .STAGES(TREE_STAGES),
      .SIGNED(1'b0)
  ) u_centre_sum (
      .clk_i(clk_i),
      .en_i (1'b1),
      .d_i  (centre_q),
      .sum_o(centre_sum)
  );

  svl_sum_tree #(
      .N     (EP),
      .IN_W  (PW_W),
      .OUT_W (BLOCK_W),
      .STAGES(TREE_STAGES),
      .SIGNED(1'b0),
      .TAG_W ($bits(tag_t))
  ) u_mid_sum (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .clear_i    (clear_i),
      .en_i       (1'b1),
      .valid_i    (power_valid_q),
      .tag_i      (power_tag_q),
      .d_i        (mid_q),
      .sum_o      (mid_sum),
      .sum_valid_o(block_valid),
      .sum_tag_o  (block_tag)
  );

  // DETERMINANT FORM
  logic [DET_AT-1:0] det_valid_q;
  tag_t [DET_AT-1:0] det_tag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      det_valid_q <= '0;
    end else if (clear_i) begin
      det_valid_q <= '0;
    end else begin
      det_valid_q <= {det_valid_q[DET_AT-2:0], det_use_i};
    end
  end

  always_ff @(posedge clk_i) begin
    det_tag_q <= {det_tag_q[DET_AT-2:0], tag_t'{win_log2: win_log2_i, on: on_i, off: off_i}};
  end

  // WINDOW
  logic [COUNT_W-1:0] count_q;
  logic [ACC_W-1:0] mid_acc_q, total_acc_q;
  logic [ACC_W-1:0] mid_next, total_next;
  logic window_end;
  logic term_valid;
  logic [BLOCK_W-1:0] term_mid, term_cen;
  tag_t term_tag;

  assign term_valid = block_valid || det_valid_q[DET_AT-1];
  assign term_mid   = det_valid_q[DET_AT-1] ? det_mid_i : mid_sum;
  assign term_cen   = det_valid_q[DET_AT-1] ? det_cen_i : centre_sum;
  assign term_tag   = det_valid_q[DET_AT-1] ? det_tag_q[DET_AT-1] : block_tag;

  assign mid_next   = mid_acc_q + ACC_W'(term_mid);
  assign total_next = total_acc_q + ACC_W'(term_mid) + ACC_W'(term_cen);
  assign window_end = count_q >= (COUNT_W'(1) << term_tag.win_log2) - 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q     <= '0;
      mid_acc_q   <= '0;
      total_acc_q <= '0;
    end else if (clear_i) begin
      count_q     <= '0;
      mid_acc_q   <= '0;
      total_acc_q <= '0;
    end else if (term_valid) begin
      if (window_end) begin
        count_q     <= '0;
        mid_acc_q   <= '0;
        total_acc_q <= '0;
      end else begin
        count_q     <= count_q + 1'b1;
        mid_acc_q   <= mid_next;
        total_acc_q <= total_next;
      end
    end
  end

  // RESTORING DIVISION
  // One quotient bit per stage. The remainder starts at or below the divisor,
  // so a full window of midpoints or an empty window ends at 65535 by itself.
  logic [Q_W:0] div_valid_q;
  logic [Q_W:0][ACC_W:0] rem_q;
  logic [Q_W:0][ACC_W-1:0] divisor_q;
  logic [Q_W:0][Q_W-1:0] quot_q;
  logic [Q_W:0][31:0] limits_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      div_valid_q <= '0;
    end else if (clear_i) begin
      div_valid_q <= '0;
    end else begin
      div_valid_q <= {div_valid_q[Q_W-1:0], term_valid && window_end};
    end
  end

  always_ff @(posedge clk_i) begin
    rem_q[0]     <= (ACC_W + 1)'(mid_next);
    divisor_q[0] <= total_next;
    quot_q[0]    <= '0;
    limits_q[0]  <= {term_tag.on, term_tag.off};
    for (int i = 1; i <= Q_W; i++) begin
      logic [ACC_W+1:0] twice;
      twice = {rem_q[i-1], 1'b0};
      if (twice >= (ACC_W + 2)'(divisor_q[i-1])) begin
        rem_q[i]  <= (ACC_W + 1)'(twice - (ACC_W + 2)'(divisor_q[i-1]));
        quot_q[i] <= {quot_q[i-1][Q_W-2:0], 1'b1};
      end else begin
        rem_q[i]  <= (ACC_W + 1)'(twice);
        quot_q[i] <= {quot_q[i-1][Q_W-2:0], 1'b0};
      end
      divisor_q[i] <= divisor_q[i-1];
      limits_q[i]  <= limits_q[i-1];
    end
  end

  assign metric_valid_o = div_valid_q[Q_W];
  assign metric_o = quot_q[Q_W];
  assign {on_o, off_o} = limits_q[Q_W];

  // ASSERTIONS
  `SVL_ASSERT(a_share, !div_valid_q[0] || rem_q[0] <= (ACC_W + 1)'(divisor_q[0]), clk_i, rst_ni)
  `SVL_ASSERT(a_clear, clear_i |=> !metric_valid_o, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_metric_known, metric_valid_o ? metric_o : '0, clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_tree, TREE_STAGES == (P == 32 ? 3 : 4))
  `SVL_ASSERT(a_one_form, !(block_valid && det_valid_q[DET_AT-1]), clk_i, rst_ni)

endmodule
