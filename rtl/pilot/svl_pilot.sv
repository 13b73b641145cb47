// Pilot sync: pilot grid search, absolute quadrant, X/Y tributary check and pilot flags.
module svl_pilot
  import svl_pkg::*;
#(
    parameter int P     = 32,
    parameter int EQ_FD = 0    // X/Y realignment of up to 15 symbols, one more cycle
) (
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                restart_i,
    input  cfg_pilot_t          cfg_i,
    input  sym_t        [P-1:0] x_i,
    input  sym_t        [P-1:0] y_i,
    input  sym_side_t           side_i,
    output sym_t        [P-1:0] x_o,
    output sym_t        [P-1:0] y_o,
    output logic        [P-1:0] flag_x_o,
    output logic        [P-1:0] flag_y_o,
    output logic        [  1:0] lock_o,
    output side_t               side_o,
    output stat_pilot_t         stat_o
);

  `include "svl_assert.svh"

  localparam int LAT = lat_pilot(P, EQ_FD);
  localparam int LAT_BASE = lat_pilot(P);  // record and data delay, the same in every build
  localparam int REACH = (EQ_FD != 0) ? 15 : 7;  // largest X/Y realignment in symbols
  localparam int SHIFT_W = $clog2(REACH + 1);
  localparam int SLOTS = (P + PILOT_MIN - 1) / PILOT_MIN;
  localparam int POS_W = $clog2(PILOT_MAX + 1);
  localparam int OFF_W = $clog2(PILOT_MAX);
  localparam int IDX_W = POS_W + 2;
  localparam int LANE_W = $clog2(P);
  localparam int SEQ_W = $clog2((PILOT_MAX + P - 1) / P + 2);  // blocks up to the oldest record

  // WORKING CONFIGURATION
  logic             loaded_q;
  logic             epoch_q;
  logic [POS_W-1:0] spacing_q;
  logic [      3:0] lock_len_q;
  logic [      5:0] err_limit_q;
  logic             diff_q;
  logic             load;
  logic [POS_W-1:0] spacing_new;
  logic [POS_W-1:0] spacing;
  logic [      3:0] lock_len;
  logic [      5:0] err_limit;
  logic             diff;
  logic             restart;

  always_comb begin
    load = side_i.valid && (!loaded_q || side_i.epoch != epoch_q);
    if (cfg_i.spacing < 9'(PILOT_MIN)) begin
      spacing_new = POS_W'(PILOT_MIN);
    end else if (cfg_i.spacing > 9'(PILOT_MAX)) begin
      spacing_new = POS_W'(PILOT_MAX);
    end else begin
      spacing_new = POS_W'(cfg_i.spacing);
    end
    spacing   = load ? spacing_new : spacing_q;
    lock_len  = load ? ((cfg_i.lock_count == '0) ? 4'd1 : cfg_i.lock_count) : lock_len_q;
    err_limit = load ? cfg_i.err_limit : err_limit_q;
    diff      = load ? cfg_i.diff_en : diff_q;
    restart   = restart_i || (load && (!loaded_q || spacing_new != spacing_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      loaded_q <= 1'b0;
      epoch_q <= 1'b0;
      spacing_q <= POS_W'(PILOT_MAX);
      lock_len_q <= 4'd1;
      err_limit_q <= '0;
      diff_q <= 1'b0;
    end else if (load) begin
      loaded_q <= 1'b1;
      epoch_q <= side_i.epoch;
      spacing_q <= spacing;
      lock_len_q <= lock_len;
      err_limit_q <= err_limit;
      diff_q <= diff;
    end
  end

  // GRID POSITION
  logic [POS_W-1:0] pos_q;
  logic [POS_W-1:0] pos_block;
  logic [POS_W-1:0] pos_next;

  function automatic logic [IDX_W-1:0] advance(logic [POS_W-1:0] pos, logic [POS_W-1:0] grid);
    logic [IDX_W-1:0] next;
    next = IDX_W'(pos) + IDX_W'(P);
    for (int j = 0; j < SLOTS; j++) begin
      if (next >= IDX_W'(grid)) begin
        next = next - IDX_W'(grid);
      end
    end
    return next;
  endfunction

  // The next position is prepared for each case from early signals, and the late restart and
  // load only select one, which keeps the modulo chain off the paths from side_i.
  always_comb begin
    pos_block = restart ? '0 : pos_q;
    if (!restart) begin
      pos_next = POS_W'(advance(pos_q, spacing_q));
    end else if (load) begin
      pos_next = POS_W'(advance('0, spacing_new));
    end else begin
      pos_next = POS_W'(advance('0, spacing_q));
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pos_q <= '0;
    end else if (side_i.valid) begin
      pos_q <= POS_W'(pos_next);
    end else if (restart) begin
      pos_q <= '0;
    end
  end

  // SEARCH PIPELINE
  // Stage 1 registers the quadrants, stage 2 selects pilots per offset, stage 3 updates
  // the offset state words and stage 4 runs the lock state machines.
  logic [1:0][    P-1:0][1:0] quad_q;  // [polarization][lane]
  logic [3:0]                 valid_q;
  logic [3:0]                 restart_q;
  logic [2:0][POS_W-1:0]      pos_stage_q;
  logic [3:0][POS_W-1:0]      spacing_stage_q;
  logic [2:0][      3:0]      lock_len_stage_q;
  logic [2:0][      5:0]      err_limit_stage_q;
  logic [3:0]                 diff_stage_q;
  logic [1:0][    P-1:0][1:0] quad_in;

  always_comb begin
    for (int k = 0; k < P; k++) begin
      quad_in[0][k] = {x_i[k].im[SYM_W-1], x_i[k].re[SYM_W-1] ^ x_i[k].im[SYM_W-1]};
      quad_in[1][k] = {y_i[k].im[SYM_W-1], y_i[k].re[SYM_W-1] ^ y_i[k].im[SYM_W-1]};
    end
  end

  always_ff @(posedge clk_i) begin
    quad_q <= quad_in;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      restart_q <= '0;
      pos_stage_q <= '0;
      spacing_stage_q <= '0;
      lock_len_stage_q <= '0;
      err_limit_stage_q <= '0;
      diff_stage_q <= '0;
    end else begin
      valid_q <= {valid_q[2:0], side_i.valid};
      restart_q <= {restart_q[2:0], restart};
      pos_stage_q <= {pos_stage_q[1:0], pos_block};
      spacing_stage_q <= {spacing_stage_q[2:0], spacing};
      lock_len_stage_q <= {lock_len_stage_q[1:0], lock_len};
      err_limit_stage_q <= {err_limit_stage_q[1:0], err_limit};
      diff_stage_q <= {diff_stage_q[2:0], diff};
    end
  end

  // PER POLARIZATION SEARCH AND LOCK
  logic [1:0]             found;
  logic [1:0][ OFF_W-1:0] found_off;
  logic [1:0]             lock;
  logic [1:0][       1:0] rot;
  logic [1:0][ OFF_W-1:0] off;
  logic [1:0][ POS_W-1:0] first_lane;
  logic [1:0][       8:0] prbs;
  logic [1:0][      15:0] err_count;
  logic [1:0][      15:0] slip_count;
  logic [1:0]             change;
  logic [1:0][LANE_W-1:0] change_lane;
  logic [1:0][       1:0] change_rot;
  logic [1:0]             slip;
  logic [1:0][ SEQ_W-1:0] slip_back;
  logic [1:0][LANE_W-1:0] slip_lane;
  logic [1:0][       1:0] slip_rot;

  for (genvar p = 0; p < 2; p++) begin : g_pol
    logic [PILOT_MAX-1:0][SLOTS-1:0][1:0] pilot_quad;
    logic [PILOT_MAX-1:0][SLOTS-1:0]      pilot_present;

    svl_pilot_search #(
        .P(P)
    ) u_search (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .quad_i         (quad_q[p]),
        .pos_i          (pos_stage_q[0]),
        .spacing_i      (spacing_stage_q[0]),
        .lock_len_i     (lock_len_stage_q[0]),
        .valid_i        (valid_q[0]),
        .restart_i      (restart_q[0]),
        .found_o        (found[p]),
        .found_off_o    (found_off[p]),
        .pilot_quad_o   (pilot_quad),
        .pilot_present_o(pilot_present)
    );

    svl_pilot_lock #(
        .P(P)
    ) u_lock (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .quad_i       (pilot_quad),
        .present_i    (pilot_present),
        .pos_i        (pos_stage_q[2]),
        .spacing_i    (spacing_stage_q[2]),
        .lock_len_i   (lock_len_stage_q[2]),
        .err_limit_i  (err_limit_stage_q[2]),
        .valid_i      (valid_q[2]),
        .restart_i    (restart_q[2]),
        .found_i      (found[p]),
        .found_off_i  (found_off[p]),
        .lock_o       (lock[p]),
        .rot_o        (rot[p]),
        .off_o        (off[p]),
        .first_lane_o (first_lane[p]),
        .prbs_o       (prbs[p]),
        .err_count_o  (err_count[p]),
        .slip_count_o (slip_count[p]),
        .change_o     (change[p]),
        .change_lane_o(change_lane[p]),
        .change_rot_o (change_rot[p]),
        .slip_o       (slip[p]),
        .slip_back_o  (slip_back[p]),
        .slip_lane_o  (slip_lane[p]),
        .slip_rot_o   (slip_rot[p])
    );
  end

  // X/Y TRIBUTARY CHECK AND REALIGNMENT
  // The masks advance a PRBS state by 256 bits, the distance between the two seeds.
  localparam logic [8:0][8:0] ADVANCE = {
    9'h0B5, 9'h14A, 9'h0A5, 9'h142, 9'h0A1, 9'h140, 9'h0A0, 9'h050, 9'h028
  };

  function automatic logic [8:0] advance_256(logic [8:0] prbs_in);
    logic [8:0] result;
    for (int i = 0; i < 9; i++) begin
      result[i] = ^(prbs_in & ADVANCE[i]);
    end
    return result;
  endfunction

  function automatic logic [8:0] next_pilot(logic [8:0] prbs_in);
    return {prbs_in[6] ^ prbs_in[1], prbs_in[5] ^ prbs_in[0], prbs_in[8:2]};
  endfunction

  // A block boundary can fall between the last X and Y pilots when the grids differ, so
  // the windows may then be one pilot apart either way.
  function automatic logic same_time(logic [8:0] prbs_in, logic [8:0] ahead, logic near);
    return prbs_in == ahead ||
        (near && (prbs_in == next_pilot(ahead) || next_pilot(prbs_in) == ahead));
  endfunction

  logic [IDX_W-1:0]              off_gap;  // (off_Y - off_X) mod S
  logic                          y_late;
  logic                          y_early;
  logic                          swap_q;
  logic                          swap_d;
  logic [      1:0][SHIFT_W-1:0] shift_q;
  logic [      1:0][SHIFT_W-1:0] shift_d;

  always_comb begin
    logic [8:0] ahead_x;
    logic [8:0] ahead_y;
    logic [IDX_W-1:0] spacing_now;
    spacing_now = IDX_W'(spacing_stage_q[3]);
    off_gap = IDX_W'(off[1]) - IDX_W'(off[0]);
    if (off[1] < off[0]) begin
      off_gap = off_gap + spacing_now;
    end
    y_late  = off_gap >= IDX_W'(1) && off_gap <= IDX_W'(REACH);
    y_early = off_gap >= spacing_now - IDX_W'(REACH) && off_gap <= spacing_now - IDX_W'(1);
    ahead_x = advance_256(prbs[0]);
    ahead_y = advance_256(prbs[1]);

    swap_d  = restart_q[3] ? 1'b0 : swap_q;
    shift_d = restart_q[3] ? '0 : shift_q;
    if (valid_q[3] && lock[0] && lock[1]) begin
      if (off_gap == '0 || y_late || y_early) begin
        if (same_time(prbs[1], ahead_x, y_late || y_early)) begin
          swap_d = 1'b0;
        end else if (same_time(prbs[0], ahead_y, y_late || y_early)) begin
          swap_d = 1'b1;
        end
      end
      shift_d = '0;
      if (y_late) begin
        shift_d[0] = SHIFT_W'(off_gap);
      end else if (y_early) begin
        shift_d[1] = SHIFT_W'(spacing_now - off_gap);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      swap_q  <= 1'b0;
      shift_q <= '0;
    end else begin
      swap_q  <= swap_d;
      shift_q <= shift_d;
    end
  end

  // BLOCK RECORD
  localparam int RECORDS = LAT_BASE - 5;  // R5 to R(L-1)

  typedef struct packed {
    logic                    valid;
    logic [SEQ_W-1:0]        seq;
    logic                    swap;
    logic                    diff;
    logic [1:0][SHIFT_W-1:0] shift;
    logic [1:0]              lock;
    logic [1:0][P-1:0]       flag;
    logic [1:0][P-1:0][1:0]  rot;
  } record_t;

  record_t               record_new;
  record_t [RECORDS-1:0] record_q;
  record_t [RECORDS-1:0] record_fix;
  logic    [  SEQ_W-1:0] seq_q;

  always_comb begin
    logic [IDX_W-1:0] lane;
    record_new.valid = valid_q[3];
    record_new.seq   = seq_q;
    record_new.swap  = swap_d;
    record_new.diff  = diff_stage_q[3];
    record_new.shift = shift_d;
    record_new.flag  = '0;
    record_new.rot   = '0;
    for (int p = 0; p < 2; p++) begin
      record_new.lock[p] = valid_q[3] && lock[p];
      for (int j = 0; j < SLOTS; j++) begin
        lane = IDX_W'(first_lane[p]) + IDX_W'(j) * IDX_W'(spacing_stage_q[3]);
        for (int k = 0; k < P; k++) begin
          if (record_new.lock[p] && lane == IDX_W'(k)) begin
            record_new.flag[p][k] = 1'b1;
          end
        end
      end
      for (int k = 0; k < P; k++) begin
        if (record_new.lock[p]) begin
          record_new.rot[p][k] = (change[p] && LANE_W'(k) < change_lane[p]) ? change_rot[p] : rot[p];
        end
      end
    end
  end

  // SLIP REWRITE
  // A slip of the block in R4 rewrites the records of earlier blocks still held, counted
  // back in valid blocks so that idle cycles do not change the result.
  always_comb begin
    for (int i = 0; i < RECORDS; i++) begin
      logic [SEQ_W-1:0] distance;
      record_fix[i] = record_q[i];
      distance = seq_q - record_q[i].seq;
      for (int p = 0; p < 2; p++) begin
        if (valid_q[3] && slip[p] && record_q[i].valid && record_q[i].lock[p]) begin
          for (int k = 0; k < P; k++) begin
            if ((distance != '0 && distance < slip_back[p]) ||
                (distance == slip_back[p] && LANE_W'(k) >= slip_lane[p])) begin
              record_fix[i].rot[p][k] = slip_rot[p];
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_q <= '0;
      seq_q <= '0;
    end else begin
      record_q[0] <= record_new;
      for (int i = 1; i < RECORDS; i++) begin
        record_q[i] <= record_fix[i-1];
      end
      if (valid_q[3]) begin
        seq_q <= seq_q + 1'b1;
      end
    end
  end

  // DATA DELAY LINE
  sym_t [1:0][P-1:0] data_in;
  sym_t [1:0][P-1:0] data_out;

  assign data_in[0] = x_i;
  assign data_in[1] = y_i;

  svl_pipe #(
      .WIDTH($bits(data_in)),
      .DEPTH(LAT_BASE - 1)
  ) u_data_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   (data_in),
      .q_o   (data_out)
  );

  svl_pipe #(
      .WIDTH($bits(side_t)),
      .DEPTH(LAT),
      .RESET(1'b1)
  ) u_side_pipe (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .d_i   ({side_i.valid, side_i.epoch}),
      .q_o   (side_o)
  );

  // OUTPUT STAGE
  function automatic logic signed [SYM_W-1:0] negate(logic signed [SYM_W-1:0] value);
    return (value == {1'b1, {(SYM_W - 1) {1'b0}}}) ? {1'b0, {(SYM_W - 1) {1'b1}}} : -value;
  endfunction

  function automatic sym_t rotate(sym_t value, logic [1:0] quarter);
    sym_t result;
    unique case (quarter)
      2'd0: result = value;
      2'd1: begin
        result.re = value.im;
        result.im = negate(value.re);
      end
      2'd2: begin
        result.re = negate(value.re);
        result.im = negate(value.im);
      end
      default: begin
        result.re = negate(value.im);
        result.im = value.re;
      end
    endcase
    return result;
  endfunction

  function automatic logic [1:0] quadrant(sym_t value);
    return {value.im[SYM_W-1], value.re[SYM_W-1] ^ value.im[SYM_W-1]};
  endfunction

  typedef struct packed {
    sym_t       sym;
    logic [1:0] rot;
    logic       flag;
  } lane_t;

  // Fields of the record that the output register reads
  typedef struct packed {
    logic       valid;
    logic       swap;
    logic       diff;
    logic [1:0] lock;
  } out_ctl_t;

  record_t                   record_out;
  out_ctl_t                  out_ctl;
  out_ctl_t                  out_ctl_use;
  lane_t    [1:0][    P-1:0] whole;
  lane_t    [1:0][    P-1:0] shifted;
  lane_t    [1:0][    P-1:0] shifted_use;
  lane_t    [1:0][REACH-1:0] tail_q;  // lanes P-REACH to P-1 of the previous valid block
  logic     [1:0][      1:0] ref_d;
  logic     [1:0][      1:0] ref_q;  // quadrant of the last data symbol per output
  sym_t     [1:0][    P-1:0] sym_d;
  sym_t     [1:0][    P-1:0] sym_q;
  logic     [1:0][    P-1:0] flag_d;
  logic     [1:0][    P-1:0] flag_q;
  logic     [1:0]            lock_d;
  logic     [1:0]            lock_q;

  assign record_out = record_fix[RECORDS-1];

  // REALIGNMENT
  always_comb begin
    out_ctl.valid = record_out.valid;
    out_ctl.swap  = record_out.swap;
    out_ctl.diff  = record_out.diff;
    out_ctl.lock  = record_out.lock;
    for (int p = 0; p < 2; p++) begin
      for (int k = 0; k < P; k++) begin
        whole[p][k].sym = data_out[p][k];
        whole[p][k].rot = record_out.rot[p][k];
        whole[p][k].flag = record_out.flag[p][k];
        shifted[p][k] = whole[p][k];
        for (int s = 1; s <= REACH; s++) begin
          if (record_out.shift[p] == SHIFT_W'(s)) begin
            shifted[p][k] = (k >= s) ? whole[p][(k+P-s)%P] : tail_q[p][(REACH-s+k)%REACH];
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tail_q <= '0;
    end else if (record_out.valid) begin
      for (int p = 0; p < 2; p++) begin
        tail_q[p] <= whole[p][P-1-:REACH];
      end
    end
  end

  // The wide shift of the frequency-domain builds takes a register of its own.
  if (EQ_FD != 0) begin : g_shift_reg
    lane_t    [1:0][P-1:0] shifted_q;
    out_ctl_t              out_ctl_q;

    always_ff @(posedge clk_i) begin
      shifted_q <= shifted;
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        out_ctl_q <= '0;
      end else begin
        out_ctl_q <= out_ctl;
      end
    end

    assign shifted_use = shifted_q;
    assign out_ctl_use = out_ctl_q;
  end else begin : g_shift_wire
    assign shifted_use = shifted;
    assign out_ctl_use = out_ctl;
  end

  // OUTPUT REGISTER
  always_comb begin
    for (int o = 0; o < 2; o++) begin
      int src;
      src = out_ctl_use.swap ? 1 - o : o;
      for (int k = 0; k < P; k++) begin
        logic [1:0] near_ref;
        logic [1:0] far_ref;
        logic [1:0] amount;
        near_ref = (k >= 1) ? quadrant(shifted_use[src][(k+P-1)%P].sym) : ref_q[o];
        far_ref  = (k >= 2) ? quadrant(shifted_use[src][(k+P-2)%P].sym) : ref_q[o];
        if (out_ctl_use.diff && !shifted_use[src][k].flag) begin
          amount = (k >= 1 && shifted_use[src][(k+P-1)%P].flag) ? far_ref : near_ref;
        end else begin
          amount = shifted_use[src][k].rot;
        end
        sym_d[o][k]  = rotate(shifted_use[src][k].sym, amount);
        flag_d[o][k] = out_ctl_use.valid && shifted_use[src][k].flag;
      end
      lock_d[o] = out_ctl_use.valid && out_ctl_use.lock[src];
      ref_d[o] = shifted_use[src][P-1].flag ? quadrant(shifted_use[src][P-2].sym) :
          quadrant(shifted_use[src][P-1].sym);
    end
  end

  always_ff @(posedge clk_i) begin
    sym_q <= sym_d;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      flag_q <= '0;
      lock_q <= '0;
      ref_q  <= '0;
    end else begin
      flag_q <= flag_d;
      lock_q <= lock_d;
      if (out_ctl_use.valid) begin
        ref_q <= ref_d;
      end
    end
  end

  assign x_o = sym_q[0];
  assign y_o = sym_q[1];
  assign flag_x_o = flag_q[0];
  assign flag_y_o = flag_q[1];
  assign lock_o = lock_q;

  // The equalizer sideband fields and the sequence number of the leaving record are not used.
  logic [$bits(sym_side_t)+SEQ_W-1:0] unused_bits;
  assign unused_bits = {side_i, record_out.seq};

  // STATUS
  always_comb begin
    stat_o = '0;
    for (int p = 0; p < 2; p++) begin
      stat_o.lock[p] = lock[p];
      stat_o.err_count[p] = err_count[p];
      stat_o.slip_count[p] = slip_count[p];
      stat_o.offset[p] = off[p];
    end
  end

  `SVL_ASSERT_INIT(a_lat_room, LAT_BASE >= 7 && LAT == LAT_BASE + (EQ_FD != 0 ? LAT_PILOT_FD : 0))
  `SVL_ASSERT_INIT(a_reach_unambiguous, 2 * REACH < PILOT_MIN && REACH <= P)
  `SVL_ASSERT_INIT(a_shift_width, 2 ** SHIFT_W == REACH + 1)  // every shift code is a valid shift
  `SVL_ASSERT(a_lock_valid, side_o.valid || lock_o == '0, clk_i, rst_ni)
  `SVL_ASSERT(a_shift_one_side, shift_q[0] == '0 || shift_q[1] == '0, clk_i, rst_ni)
  `SVL_ASSERT(a_flags_valid, side_o.valid || (flag_x_o == '0 && flag_y_o == '0), clk_i, rst_ni)
  `SVL_ASSERT(a_flag_count, $countones(flag_x_o) <= SLOTS && $countones(flag_y_o) <= SLOTS, clk_i,
              rst_ni)
  `SVL_ASSERT(a_pos_in_grid, pos_q < spacing_q || !loaded_q, clk_i, rst_ni)
  `SVL_ASSERT_KNOWN(a_side_known, side_o.valid, clk_i, rst_ni)

endmodule
