// Decision-error and symbol power averages and the noise reciprocal for one polarization.
module svl_demap_noise
  import svl_pkg::*;
#(
    parameter  int LANES   = 32,
    localparam int RECIP_W = 10,
    localparam int EXP_W   = 5
) (
    input  logic                    clk_i,
    input  logic                    rst_ni,
    input  sym_t [  LANES-1:0]      sym_i,
    input  logic [  LANES-1:0][1:0] inner_i,      // im and re inside the 16QAM ring threshold
    input  mod_e                    mod_i,
    input  logic                    valid_i,
    input  logic                    restart_i,
    input  logic [        3:0]      shift_i,
    output logic [RECIP_W-1:0]      recip_o,      // table value for the block on sym_i
    output logic [RECIP_W-1:0]      recip_qam_o,  // the same scaled by SYM_QAM_D / 512
    output logic [  EXP_W-1:0]      exp_o,
    output logic [       15:0]      noise_o,
    output logic [       15:0]      signal_o
);

  `include "svl_assert.svh"

  localparam int ERR_W = SYM_W + 1;
  localparam int POW_W = 23;
  localparam int SIG_W = 24;
  // The mean stage also scales by MEAN_MUL, which is a shift only at P = 32. At P = 96 the
  // part stage therefore takes 48 lanes a group and leaves two parts for the mean stage.
  localparam int GROUPS = (LANES > 32) ? 2 : 8;
  localparam int GROUP = LANES / GROUPS;
  localparam int PART_W = SIG_W + $clog2(GROUP);
  localparam int TOTAL_W = PART_W + $clog2(GROUPS);
  localparam int CARRY_W = $clog2(GROUPS);
  localparam int NOISE_W = 31;  // 8 fraction bits
  localparam int SIGNAL_W = 28;  // 4 fraction bits, only reported
  localparam int SIGNAL_FRAC = 4;
  localparam int FRAC = 8;
  localparam int MASK_W = 15;
  localparam int MEAN_MUL = (65536 + LANES / 2) / LANES;  // 2^16 / P rounded, no divider
  localparam int MEAN_W = TOTAL_W - 5 + 11;
  localparam int QAM_INNER = SYM_QAM_D;
  localparam int QAM_OUTER = 3 * SYM_QAM_D;
  localparam logic [NOISE_W-1:0] NOISE_START = NOISE_W'(1) << 23;
  localparam logic [SIGNAL_W-1:0] SIGNAL_START = SIGNAL_W'(1) << 23;
  localparam logic [RECIP_W-1:0] RECIP_START = 10'd1016;
  localparam logic [EXP_W-1:0] EXP_START = 5'd23;

  // RECIPROCAL TABLE
  // R[m] = round(131072 / (129 + 2m)), the reciprocal of 1 + (m + 0.5) / 64 scaled by 2^10.
  localparam logic [63:0][RECIP_W-1:0] RECIP = {
    10'd514,
    10'd518,
    10'd522,
    10'd526,
    10'd531,
    10'd535,
    10'd539,
    10'd544,
    10'd548,
    10'd553,
    10'd558,
    10'd563,
    10'd567,
    10'd572,
    10'd577,
    10'd583,
    10'd588,
    10'd593,
    10'd599,
    10'd604,
    10'd610,
    10'd615,
    10'd621,
    10'd627,
    10'd633,
    10'd639,
    10'd646,
    10'd652,
    10'd659,
    10'd665,
    10'd672,
    10'd679,
    10'd686,
    10'd694,
    10'd701,
    10'd708,
    10'd716,
    10'd724,
    10'd732,
    10'd741,
    10'd749,
    10'd758,
    10'd767,
    10'd776,
    10'd785,
    10'd794,
    10'd804,
    10'd814,
    10'd824,
    10'd835,
    10'd846,
    10'd857,
    10'd868,
    10'd880,
    10'd892,
    10'd904,
    10'd917,
    10'd930,
    10'd943,
    10'd957,
    10'd971,
    10'd986,
    10'd1001,
    10'd1016
  };

  function automatic logic [63:0][RECIP_W-1:0] scale_table();
    logic [63:0][RECIP_W-1:0] table_out;
    for (int m = 0; m < 64; m++) begin
      table_out[m] = RECIP_W'((int'(RECIP[m]) * SYM_QAM_D + 256) >> 9);
    end
    return table_out;
  endfunction

  localparam logic [63:0][RECIP_W-1:0] RECIP_QAM = scale_table();

  // PIPELINE CONTROL
  logic              full_a_q;
  logic              full_b_q;
  logic              full_c_q;
  logic [       3:0] shift_a_q;
  logic [       3:0] shift_b_q;
  (* keep *)logic [       3:0] shift_c_q;
  (* keep *)logic [       3:0] shift_sig_q;  // copy of shift_c_q for the symbol power
  (* keep *)logic [MASK_W-1:0] mask_c_q;  // ones below bit shift_c_q
  (* keep *)logic [MASK_W-1:0] mask_sig_q;

  // DECISION ERROR AND SYMBOL POWER
  function automatic logic signed [ERR_W-1:0] decision(logic signed [SYM_W-1:0] value, logic inner,
                                                       mod_e mode);
    logic [SYM_W:0] level;
    if (mode == MOD_16QAM) begin
      level = inner ? (SYM_W + 1)'(QAM_INNER) : (SYM_W + 1)'(QAM_OUTER);
    end else begin
      level = (SYM_W + 1)'(SYM_ONE);
    end
    return value[SYM_W-1] ? -$signed(ERR_W'(level)) : $signed(ERR_W'(level));
  endfunction

  logic [LANES-1:0][POW_W-1:0] power_d, power_q;
  logic [LANES-1:0][SIG_W-1:0] sig_power_d, sig_power_q;

  always_comb begin
    for (int k = 0; k < LANES; k++) begin
      logic signed [ERR_W-1:0] err_re;
      logic signed [ERR_W-1:0] err_im;
      err_re = ERR_W'(sym_i[k].re) - decision(sym_i[k].re, inner_i[k][0], mod_i);
      err_im = ERR_W'(sym_i[k].im) - decision(sym_i[k].im, inner_i[k][1], mod_i);
      power_d[k] = POW_W'(err_re * err_re) + POW_W'(err_im * err_im);
      sig_power_d[k] = SIG_W'(sym_i[k].re * sym_i[k].re) + SIG_W'(sym_i[k].im * sym_i[k].im);
    end
  end

  // BLOCK SUM
  logic [GROUPS-1:0][PART_W-1:0] part_d, part_q;
  logic [GROUPS-1:0][PART_W-1:0] sig_part_d, sig_part_q;
  logic [CARRY_W-1:0] carry_d, carry_q;  // carry out of the parts' five low bits
  logic [CARRY_W-1:0] sig_carry_d, sig_carry_q;
  logic [POW_W-1:0] mean_d, mean_q;
  logic [SIG_W-1:0] sig_mean_d, sig_mean_q;

  // The part stage adds the five low bits of the parts and keeps only their carry, so the
  // mean stage starts its sum of shifted terms at once. ((sum of parts) >> 5) equals the sum
  // of (part >> 5) plus that carry, and the carry enters the product as one term.
  function automatic logic [CARRY_W-1:0] low_carry(logic [GROUPS-1:0][PART_W-1:0] parts);
    logic [CARRY_W+4:0] low;
    low = '0;
    for (int g = 0; g < GROUPS; g++) begin
      low = low + (CARRY_W + 5)'(parts[g][4:0]);
    end
    return CARRY_W'(low >> 5);
  endfunction

  function automatic logic [MEAN_W-1:0] scaled_mean(logic [GROUPS-1:0][PART_W-1:0] parts,
                                                    logic [CARRY_W-1:0] carry);
    logic [MEAN_W-1:0] sum;
    sum = MEAN_W'(carry) * MEAN_W'(MEAN_MUL);
    for (int i = 0; i < 16; i++) begin
      if (((MEAN_MUL >> i) & 1) != 0) begin
        for (int g = 0; g < GROUPS; g++) begin
          sum = sum + (MEAN_W'(parts[g] >> 5) << i);
        end
      end
    end
    return sum >> 11;
  endfunction

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      part_d[g] = '0;
      sig_part_d[g] = '0;
      for (int i = 0; i < GROUP; i++) begin
        part_d[g] = part_d[g] + PART_W'(power_q[g*GROUP+i]);
        sig_part_d[g] = sig_part_d[g] + PART_W'(sig_power_q[g*GROUP+i]);
      end
    end
    carry_d = low_carry(part_d);
    sig_carry_d = low_carry(sig_part_d);
    mean_d = POW_W'(scaled_mean(part_q, carry_q));
    sig_mean_d = SIG_W'(scaled_mean(sig_part_q, sig_carry_q));
  end

  // LEAKY AVERAGES
  // a + ((m - a) >>> s) is formed as a - (a >> s) + (m >> s) - borrow, where the borrow is
  // set when the low s bits of m are below those of a. Both sums are built and the borrow
  // only selects one, so the loop through a holds a single carry chain. The result is
  // the same. The mask of the low s bits is registered beside the shift. Synthesis feeds
  // the borrow into the carry input of one adder, and decoding the wide-fanout shift in
  // front of it was too slow at P = 96.
  logic [NOISE_W-1:0] noise_d, noise_q;
  logic [SIGNAL_W-1:0] signal_d, signal_q;

  function automatic logic [MASK_W-1:0] low_mask(logic [3:0] shift);
    return ~(MASK_W'('1) << shift);
  endfunction

  function automatic logic [NOISE_W-1:0] leak(logic [NOISE_W-1:0] average,
                                              logic [NOISE_W-1:0] target, logic [3:0] shift,
                                              logic [MASK_W-1:0] low);
    logic [NOISE_W-1:0] mask;
    logic [NOISE_W-1:0] less;
    logic [NOISE_W-1:0] more;
    mask = NOISE_W'(low);
    less = average + ~(average >> shift) + (target >> shift);
    more = average + ~(average >> shift) + (target >> shift) + NOISE_W'(1);
    return ((target & mask) < (average & mask)) ? less : more;
  endfunction

  assign noise_d = leak(noise_q, NOISE_W'({mean_q, FRAC'(0)}), shift_c_q, mask_c_q);
  assign signal_d = SIGNAL_W'(leak(
      NOISE_W'(signal_q), NOISE_W'({sig_mean_q, SIGNAL_FRAC'(0)}), shift_sig_q, mask_sig_q
  ));

  // NORMALIZE AND TABLE
  logic [EXP_W-1:0] exp_d, exp_q;
  logic [RECIP_W-1:0] recip_d, recip_q;
  logic [RECIP_W-1:0] recip_qam_d, recip_qam_q;

  always_comb begin
    logic [5:0] mantissa;
    exp_d = '0;
    for (int i = 0; i < NOISE_W; i++) begin
      if (noise_q[i]) begin
        exp_d = EXP_W'(i);
      end
    end
    mantissa = 6'((noise_q << (EXP_W'(NOISE_W - 1) - exp_d)) >> (NOISE_W - 7));
    recip_d = RECIP[mantissa];
    recip_qam_d = RECIP_QAM[mantissa];
  end

  // VALID-STEPPED PIPELINE
  // Every stage moves only with a valid block, so the reciprocal used by block b always comes
  // from the average after block b-5 whatever idle cycles lie between.

  always_ff @(posedge clk_i) begin
    if (valid_i) begin
      power_q <= power_d;
      part_q <= part_d;
      carry_q <= carry_d;
      mean_q <= mean_d;
      sig_power_q <= sig_power_d;
      sig_part_q <= sig_part_d;
      sig_carry_q <= sig_carry_d;
      sig_mean_q <= sig_mean_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      full_a_q <= 1'b0;
      full_b_q <= 1'b0;
      full_c_q <= 1'b0;
      shift_a_q <= '0;
      shift_b_q <= '0;
      shift_c_q <= '0;
      shift_sig_q <= '0;
      mask_c_q <= '0;
      mask_sig_q <= '0;
      noise_q <= NOISE_START;
      signal_q <= SIGNAL_START;
      recip_q <= RECIP_START;
      recip_qam_q <= RECIP_QAM[0];
      exp_q <= EXP_START;
    end else if (restart_i) begin
      full_a_q <= valid_i;
      full_b_q <= 1'b0;
      full_c_q <= 1'b0;
      shift_a_q <= shift_i;
      noise_q <= NOISE_START;
      signal_q <= SIGNAL_START;
      recip_q <= RECIP_START;
      recip_qam_q <= RECIP_QAM[0];
      exp_q <= EXP_START;
    end else if (valid_i) begin
      full_a_q <= 1'b1;
      full_b_q <= full_a_q;
      full_c_q <= full_b_q;
      shift_a_q <= shift_i;
      shift_b_q <= shift_a_q;
      shift_c_q <= shift_b_q;
      shift_sig_q <= shift_b_q;
      mask_c_q <= low_mask(shift_b_q);
      mask_sig_q <= low_mask(shift_b_q);
      if (full_c_q) begin
        noise_q  <= noise_d;
        signal_q <= signal_d;
      end
      recip_q <= recip_d;
      recip_qam_q <= recip_qam_d;
      exp_q <= exp_d;
    end
  end

  assign recip_o = restart_i ? RECIP_START : recip_q;
  assign recip_qam_o = restart_i ? RECIP_QAM[0] : recip_qam_q;
  assign exp_o = restart_i ? EXP_START : exp_q;
  assign noise_o = (noise_q >> 12) > NOISE_W'(16'hFFFF) ? 16'hFFFF : 16'(noise_q >> 12);
  assign signal_o = (signal_q >> 8) > SIGNAL_W'(16'hFFFF) ? 16'hFFFF : 16'(signal_q >> 8);

  `SVL_ASSERT_INIT(a_lane_groups, LANES % GROUPS == 0 && GROUPS > 1)
  `SVL_ASSERT(a_recip_range, recip_q >= 10'd514 && recip_q <= 10'd1016, clk_i, rst_ni)
  `SVL_ASSERT(a_recip_qam_range, recip_qam_q >= 10'd230 && recip_qam_q <= 10'd454, clk_i, rst_ni)
  `SVL_ASSERT(a_mask_shift, mask_c_q == low_mask(shift_c_q) && mask_sig_q == low_mask(shift_sig_q),
              clk_i, rst_ni)
  `SVL_ASSERT(a_fill_order, (!full_c_q || full_b_q) && (!full_b_q || full_a_q), clk_i, rst_ni)

endmodule
