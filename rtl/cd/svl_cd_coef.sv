// CD coefficient banks in flops, register port and working-set select.
module svl_cd_coef
  import svl_pkg::*;
  import svl_fft_pkg::*;
#(
    parameter int N = 128,
    parameter int COPIES = 2,
    localparam int BANKS = 2
) (
    input  logic                       clk_i,
    input  logic                       rst_ni,
    // register port
    input  logic                       we_i,
    input  logic                       bank_i,
    input  logic  [COEF_AW-1:0]        addr_i,
    input  coef_t                      wdata_i,
    output coef_t                      rdata_o,
    // working set
    input  logic                       load_i,
    input  logic                       load_bank_i,
    input  logic                       load_bypass_i,
    output logic                       bank_use_o,
    output coef_t [ COPIES-1:0][N-1:0] coef_o          // equal copies, one per group of readers
);

  `include "svl_assert.svh"

  // 32-sample delay, bin k: exp(-j*2*pi*k*32/N)
  function automatic coef_t delay_coef(int k);
    coef_t result;
    int    index;
    index = (BULK_DELAY * k * (TW_TABLE / N)) % TW_TABLE;
    result.re = tw_cos(index);
    result.im = -tw_sin(index);
    return result;
  endfunction

  // BANKS
  coef_t [BANKS-1:0][N-1:0] bank_q;
  logic                     addr_ok;

  if (N == (1 << COEF_AW)) begin : g_full
    assign addr_ok = 1'b1;
  end else begin : g_part
    assign addr_ok = (addr_i < COEF_AW'(N));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int b = 0; b < BANKS; b++) begin
        for (int k = 0; k < N; k++) begin
          bank_q[b][k] <= '0;
        end
      end
    end else if (we_i && addr_ok) begin
      bank_q[bank_i][addr_i[$clog2(N)-1:0]] <= wdata_i;
    end
  end

  // READ-BACK
  // A write in the same cycle is forwarded, so the read returns the new word.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rdata_o <= '0;
    end else if (!addr_ok) begin
      rdata_o <= '0;
    end else if (we_i) begin
      rdata_o <= wdata_i;
    end else begin
      rdata_o <= bank_q[bank_i][addr_i[$clog2(N)-1:0]];
    end
  end

  // WORKING SET
  logic bypass_q;
  logic bank_next;
  logic bypass_next;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_use_o <= 1'b0;
      bypass_q   <= 1'b0;
    end else if (load_i) begin
      bank_use_o <= load_bank_i;
      bypass_q   <= load_bypass_i;
    end
  end

  // The selected set is registered, so the bank select no longer shares a cycle
  // with the product. It is chosen with the select of the next cycle, and a
  // write to that bank in the same cycle is forwarded, so the copy always equals
  // the bank. Each group of multipliers reads a copy of its own, kept apart in
  // synthesis, because one register cannot drive all of them in a cycle.
  assign bank_next   = load_i ? load_bank_i : bank_use_o;
  assign bypass_next = load_i ? load_bypass_i : bypass_q;

  for (genvar k = 0; k < N; k++) begin : g_bin
    localparam coef_t DELAY = delay_coef(k);
    logic  write_hit;
    coef_t selected;

    assign write_hit = we_i && addr_ok && (bank_i == bank_next) && (addr_i[$clog2(
        N
    )-1:0] == $clog2(
        N
    )'(k));

    always_comb begin
      if (bypass_next) begin
        selected = DELAY;
      end else if (write_hit) begin
        selected = wdata_i;
      end else begin
        selected = bank_q[bank_next][k];
      end
    end

    for (genvar c = 0; c < COPIES; c++) begin : g_copy
      (* keep *) coef_t copy_q;

      always_ff @(posedge clk_i) begin
        copy_q <= selected;
      end

      assign coef_o[c][k] = copy_q;
    end
  end

  `SVL_ASSERT(a_write_idle_bank, we_i |-> bank_i != bank_use_o, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_load_known, load_i, clk_i, rst_ni)
  `SVL_ASSERT(a_bank_on_load, !load_i |=> $stable(bank_use_o), clk_i, rst_ni)
  `SVL_ASSERT(a_load_known_cfg, load_i |-> !$isunknown({load_bank_i, load_bypass_i}), clk_i, rst_ni)
  `SVL_ASSERT(a_copy_equals_bank, !bypass_q |-> coef_o[0] == bank_q[bank_use_o], clk_i, rst_ni)
  `SVL_ASSERT(a_copies_equal, coef_o[COPIES-1] == coef_o[0], clk_i, rst_ni)
  `SVL_ASSERT_INIT(a_size, N <= (1 << COEF_AW))

endmodule
