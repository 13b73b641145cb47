// Frequency estimator widths, estimator states and constant tables.
package svl_foe_pkg;

  import svl_pkg::*;

  // WIDTHS
  localparam int DIFF_SHIFT = 12;  // rounding of the differential product
  localparam int SQ_SHIFT = 7;  // rounding of each squaring
  localparam int D1_W = 13;
  localparam int S1_W = 18;
  localparam int Q1_W = 27;
  localparam int BLK_W = 34;  // sum of 2P fourth powers
  localparam int WSUM_W = 52;  // window sum, up to 2^17 blocks
  localparam int NORM_W = 24;  // CORDIC input
  localparam int CORDIC_W = 26;
  localparam int ANGLE_W = 20;  // CORDIC angle, 2^20 for 2*pi
  localparam int CORDIC_ITER = 16;
  localparam int CORDIC_PER_STAGE = 1;  // two iterations of 26 bits miss the clock
  localparam int EST_FRAC = 16;
  localparam int EST_W = PHASE_W + EST_FRAC;  // 4*dw with fraction bits, one turn
  localparam int WIN_CNT_W = 18;
  localparam int TRIG_W = 14;  // 4096 is 1.0
  localparam int TRIG_FRAC = 12;
  localparam int LUT_BITS = 10;  // phase bits used for the rotation

  typedef enum logic [1:0] {
    EST_HOLD    = 2'd0,
    EST_ACQUIRE = 2'd1,
    EST_TRACK   = 2'd2
  } est_state_e;

  typedef struct packed {
    logic signed [TRIG_W-1:0] cos;
    logic signed [TRIG_W-1:0] sin;
  } trig_t;

  // round(4096 * cos(2*pi*n/1024)) for the first quadrant, n = 0..256
  function automatic logic [12:0] cos_entry(logic [8:0] n);
    unique case (n)
      9'd0: return 13'd4096;
      9'd1: return 13'd4096;
      9'd2: return 13'd4096;
      9'd3: return 13'd4095;
      9'd4: return 13'd4095;
      9'd5: return 13'd4094;
      9'd6: return 13'd4093;
      9'd7: return 13'd4092;
      9'd8: return 13'd4091;
      9'd9: return 13'd4090;
      9'd10: return 13'd4088;
      9'd11: return 13'd4087;
      9'd12: return 13'd4085;
      9'd13: return 13'd4083;
      9'd14: return 13'd4081;
      9'd15: return 13'd4079;
      9'd16: return 13'd4076;
      9'd17: return 13'd4074;
      9'd18: return 13'd4071;
      9'd19: return 13'd4068;
      9'd20: return 13'd4065;
      9'd21: return 13'd4062;
      9'd22: return 13'd4059;
      9'd23: return 13'd4055;
      9'd24: return 13'd4052;
      9'd25: return 13'd4048;
      9'd26: return 13'd4044;
      9'd27: return 13'd4040;
      9'd28: return 13'd4036;
      9'd29: return 13'd4031;
      9'd30: return 13'd4027;
      9'd31: return 13'd4022;
      9'd32: return 13'd4017;
      9'd33: return 13'd4012;
      9'd34: return 13'd4007;
      9'd35: return 13'd4002;
      9'd36: return 13'd3996;
      9'd37: return 13'd3991;
      9'd38: return 13'd3985;
      9'd39: return 13'd3979;
      9'd40: return 13'd3973;
      9'd41: return 13'd3967;
      9'd42: return 13'd3961;
      9'd43: return 13'd3954;
      9'd44: return 13'd3948;
      9'd45: return 13'd3941;
      9'd46: return 13'd3934;
      9'd47: return 13'd3927;
      9'd48: return 13'd3920;
      9'd49: return 13'd3912;
      9'd50: return 13'd3905;
      9'd51: return 13'd3897;
      9'd52: return 13'd3889;
      9'd53: return 13'd3881;
      9'd54: return 13'd3873;
      9'd55: return 13'd3865;
      9'd56: return 13'd3857;
      9'd57: return 13'd3848;
      9'd58: return 13'd3839;
      9'd59: return 13'd3831;
      9'd60: return 13'd3822;
      9'd61: return 13'd3812;
      9'd62: return 13'd3803;
      9'd63: return 13'd3794;
      9'd64: return 13'd3784;
      9'd65: return 13'd3775;
      9'd66: return 13'd3765;
      9'd67: return 13'd3755;
      9'd68: return 13'd3745;
      9'd69: return 13'd3734;
      9'd70: return 13'd3724;
      9'd71: return 13'd3713;
      9'd72: return 13'd3703;
      9'd73: return 13'd3692;
      9'd74: return 13'd3681;
      9'd75: return 13'd3670;
      9'd76: return 13'd3659;
      9'd77: return 13'd3647;
      9'd78: return 13'd3636;
      9'd79: return 13'd3624;
      9'd80: return 13'd3612;
      9'd81: return 13'd3600;
      9'd82: return 13'd3588;
      9'd83: return 13'd3576;
      9'd84: return 13'd3564;
      9'd85: return 13'd3551;
      9'd86: return 13'd3539;
      9'd87: return 13'd3526;
      9'd88: return 13'd3513;
      9'd89: return 13'd3500;
      9'd90: return 13'd3487;
      9'd91: return 13'd3474;
      9'd92: return 13'd3461;
      9'd93: return 13'd3447;
      9'd94: return 13'd3433;
      9'd95: return 13'd3420;
      9'd96: return 13'd3406;
      9'd97: return 13'd3392;
      9'd98: return 13'd3378;
      9'd99: return 13'd3363;
      9'd100: return 13'd3349;
      9'd101: return 13'd3334;
      9'd102: return 13'd3320;
      9'd103: return 13'd3305;
      9'd104: return 13'd3290;
      9'd105: return 13'd3275;
      9'd106: return 13'd3260;
      9'd107: return 13'd3244;
      9'd108: return 13'd3229;
      9'd109: return 13'd3214;
      9'd110: return 13'd3198;
      9'd111: return 13'd3182;
      9'd112: return 13'd3166;
      9'd113: return 13'd3150;
      9'd114: return 13'd3134;
      9'd115: return 13'd3118;
      9'd116: return 13'd3102;
      9'd117: return 13'd3085;
      9'd118: return 13'd3068;
      9'd119: return 13'd3052;
      9'd120: return 13'd3035;
      9'd121: return 13'd3018;
      9'd122: return 13'd3001;
      9'd123: return 13'd2984;
      9'd124: return 13'd2967;
      9'd125: return 13'd2949;
      9'd126: return 13'd2932;
      9'd127: return 13'd2914;
      9'd128: return 13'd2896;
      9'd129: return 13'd2878;
      9'd130: return 13'd2861;
      9'd131: return 13'd2843;
      9'd132: return 13'd2824;
      9'd133: return 13'd2806;
      9'd134: return 13'd2788;
      9'd135: return 13'd2769;
      9'd136: return 13'd2751;
      9'd137: return 13'd2732;
      9'd138: return 13'd2713;
      9'd139: return 13'd2694;
      9'd140: return 13'd2675;
      9'd141: return 13'd2656;
      9'd142: return 13'd2637;
      9'd143: return 13'd2618;
      9'd144: return 13'd2598;
      9'd145: return 13'd2579;
      9'd146: return 13'd2559;
      9'd147: return 13'd2540;
      9'd148: return 13'd2520;
      9'd149: return 13'd2500;
      9'd150: return 13'd2480;
      9'd151: return 13'd2460;
      9'd152: return 13'd2440;
      9'd153: return 13'd2420;
      9'd154: return 13'd2399;
      9'd155: return 13'd2379;
      9'd156: return 13'd2359;
      9'd157: return 13'd2338;
      9'd158: return 13'd2317;
      9'd159: return 13'd2296;
      9'd160: return 13'd2276;
      9'd161: return 13'd2255;
      9'd162: return 13'd2234;
      9'd163: return 13'd2213;
      9'd164: return 13'd2191;
      9'd165: return 13'd2170;
      9'd166: return 13'd2149;
      9'd167: return 13'd2127;
      9'd168: return 13'd2106;
      9'd169: return 13'd2084;
      9'd170: return 13'd2062;
      9'd171: return 13'd2041;
      9'd172: return 13'd2019;
      9'd173: return 13'd1997;
      9'd174: return 13'd1975;
      9'd175: return 13'd1953;
      9'd176: return 13'd1931;
      9'd177: return 13'd1909;
      9'd178: return 13'd1886;
      9'd179: return 13'd1864;
      9'd180: return 13'd1842;
      9'd181: return 13'd1819;
      9'd182: return 13'd1797;
      9'd183: return 13'd1774;
      9'd184: return 13'd1751;
      9'd185: return 13'd1729;
      9'd186: return 13'd1706;
      9'd187: return 13'd1683;
      9'd188: return 13'd1660;
      9'd189: return 13'd1637;
      9'd190: return 13'd1614;
      9'd191: return 13'd1591;
      9'd192: return 13'd1567;
      9'd193: return 13'd1544;
      9'd194: return 13'd1521;
      9'd195: return 13'd1498;
      9'd196: return 13'd1474;
      9'd197: return 13'd1451;
      9'd198: return 13'd1427;
      9'd199: return 13'd1404;
      9'd200: return 13'd1380;
      9'd201: return 13'd1356;
      9'd202: return 13'd1332;
      9'd203: return 13'd1309;
      9'd204: return 13'd1285;
      9'd205: return 13'd1261;
      9'd206: return 13'd1237;
      9'd207: return 13'd1213;
      9'd208: return 13'd1189;
      9'd209: return 13'd1165;
      9'd210: return 13'd1141;
      9'd211: return 13'd1117;
      9'd212: return 13'd1092;
      9'd213: return 13'd1068;
      9'd214: return 13'd1044;
      9'd215: return 13'd1020;
      9'd216: return 13'd995;
      9'd217: return 13'd971;
      9'd218: return 13'd946;
      9'd219: return 13'd922;
      9'd220: return 13'd897;
      9'd221: return 13'd873;
      9'd222: return 13'd848;
      9'd223: return 13'd824;
      9'd224: return 13'd799;
      9'd225: return 13'd774;
      9'd226: return 13'd750;
      9'd227: return 13'd725;
      9'd228: return 13'd700;
      9'd229: return 13'd675;
      9'd230: return 13'd651;
      9'd231: return 13'd626;
      9'd232: return 13'd601;
      9'd233: return 13'd576;
      9'd234: return 13'd551;
      9'd235: return 13'd526;
      9'd236: return 13'd501;
      9'd237: return 13'd476;
      9'd238: return 13'd451;
      9'd239: return 13'd426;
      9'd240: return 13'd401;
      9'd241: return 13'd376;
      9'd242: return 13'd351;
      9'd243: return 13'd326;
      9'd244: return 13'd301;
      9'd245: return 13'd276;
      9'd246: return 13'd251;
      9'd247: return 13'd226;
      9'd248: return 13'd201;
      9'd249: return 13'd176;
      9'd250: return 13'd151;
      9'd251: return 13'd126;
      9'd252: return 13'd101;
      9'd253: return 13'd75;
      9'd254: return 13'd50;
      9'd255: return 13'd25;
      9'd256: return 13'd0;
      default: return 13'd0;
    endcase
  endfunction

  // Quarter-wave lookup of cos and sin for a LUT_BITS phase.
  function automatic trig_t trig(logic [LUT_BITS-1:0] u);
    logic signed [TRIG_W-1:0] c0;
    logic signed [TRIG_W-1:0] s0;
    trig_t r;
    c0 = TRIG_W'(cos_entry({1'b0, u[7:0]}));
    s0 = TRIG_W'(cos_entry(9'd256 - {1'b0, u[7:0]}));
    unique case (u[9:8])
      2'd0: r = '{cos: c0, sin: s0};
      2'd1: r = '{cos: -s0, sin: c0};
      2'd2: r = '{cos: -c0, sin: -s0};
      default: r = '{cos: s0, sin: -c0};
    endcase
    return r;
  endfunction

endpackage
