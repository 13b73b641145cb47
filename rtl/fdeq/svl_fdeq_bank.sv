// Two coefficient banks of the frequency-domain equalizer, written by filter and flipped whole.
module svl_fdeq_bank
  import svl_pkg::*;
  import svl_fft_pkg::*;
#(
    parameter int N = 128,
    parameter int COPIES = 2,
    localparam int FILTERS = 4,
    localparam int FILTER_W = 2,
    localparam int BANKS = 2
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // writer
    input  logic                                     start_i,   // start transform into both banks
    input  logic                                     we_i,
    input  logic  [FILTER_W-1:0]                     filter_i,  // xx, xy, yx, yy
    input  coef_t [       N-1:0]                     wdata_i,
    input  logic                                     flip_i,
    output logic                                     sel_o,
    // bin products
    output coef_t [  COPIES-1:0][FILTERS-1:0][N-1:0] coef_o     // equal copies of the active bank
);

  `include "svl_assert.svh"

  // Spike of 16384 on tap 32 of xx and yy, cross filters zero
  function automatic coef_t start_coef(int filter, int k);
    coef_t result;
    int    index;
    index = (BULK_DELAY * k * (TW_TABLE / N)) % TW_TABLE;
    if (filter == 0 || filter == FILTERS - 1) begin
      result.re = tw_cos(index);
      result.im = -tw_sin(index);
    end else begin
      result = '0;
    end
    return result;
  endfunction

  // SELECT
  logic sel_q;
  logic sel_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sel_q <= 1'b0;
    end else if (start_i) begin
      sel_q <= 1'b0;
    end else if (flip_i) begin
      sel_q <= !sel_q;
    end
  end

  assign sel_next = start_i ? 1'b0 : (sel_q ^ flip_i);
  assign sel_o    = sel_q;

  // BANKS AND COPIES
  // The copies are taken with the select of the next cycle. A write that the
  // same cycle's flip makes active is forwarded, so the copies always equal
  // the active bank.
  coef_t [BANKS-1:0][FILTERS-1:0][N-1:0] bank_q;  // read view of the word registers

  for (genvar f = 0; f < FILTERS; f++) begin : g_filter
    logic write_filter;
    logic write_hit;

    assign write_filter = we_i && !start_i && (filter_i == FILTER_W'(f));
    assign write_hit    = write_filter && flip_i;

    for (genvar k = 0; k < N; k++) begin : g_bin
      localparam coef_t START = start_coef(f, k);
      coef_t selected;

      for (genvar b = 0; b < BANKS; b++) begin : g_bank
        coef_t word_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            word_q <= START;
          end else if (start_i) begin
            word_q <= START;
          end else if (write_filter && (sel_q != 1'(b))) begin
            word_q <= wdata_i[k];
          end
        end

        assign bank_q[b][f][k] = word_q;
      end

      always_comb begin
        if (start_i) begin
          selected = START;
        end else if (write_hit) begin
          selected = wdata_i[k];
        end else begin
          selected = bank_q[sel_next][f][k];
        end
      end

      for (genvar c = 0; c < COPIES; c++) begin : g_copy
        (* keep *) coef_t copy_q;

        always_ff @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            copy_q <= START;
          end else begin
            copy_q <= selected;
          end
        end

        assign coef_o[c][f][k] = copy_q;
      end
    end
  end

  // ASSERTIONS
  `SVL_ASSERT_KNOWN(a_control_known, {start_i, we_i, flip_i}, clk_i, rst_ni)
  `SVL_ASSERT(a_filter_known, we_i |-> !$isunknown(filter_i), clk_i, rst_ni)
  `SVL_ASSERT(a_select_held, !(start_i || flip_i) |=> $stable(sel_o), clk_i, rst_ni)
  `SVL_ASSERT(a_copy_equals_bank, coef_o[0] == bank_q[sel_q], clk_i, rst_ni)
  `SVL_ASSERT(a_copies_equal, coef_o[COPIES-1] == coef_o[0], clk_i, rst_ni)
  `SVL_ASSERT(a_start_both, $past(start_i) |-> bank_q[0] == bank_q[1], clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_size, N == 128 || N == 256)
  `SVL_ASSERT_INIT(a_copies, COPIES >= 1)

endmodule
