module lup_bpu_feed
  import lup_pkg::*;
  import lup_bpu_pkg::*;
#(
  parameter cfg_t        Cfg   = CfgFr2,
  parameter int unsigned Index = 0
) (
  input  logic                               clk_i,
  input  logic                               rst_ni,
  input  job_ctx_array_t                     job_ctx_i,
  input  lane_beat_t                         lane_i,
  input  mx_beat_t                           mx_i,
  // controller
  output logic                               row_valid_o,
  output logic                               row_first_o,
  output logic                               row_last_o,
  output logic           [ UserCntWidth-1:0] units_o,
  input  logic                               h_read_i,
  input  logic           [  AntIdxWidth-1:0] h_addr_i,
  input  logic                               z_read_i,
  input  logic           [  AntIdxWidth-1:0] z_addr_i,
  input  logic                               unit_read_i,
  input  logic           [ UserIdxWidth-1:0] unit_addr_i,
  input  logic                               solve_i,
  input  logic                               back_i,
  input  logic                               done_i,
  // array
  output logic           [        Users-1:0] active_o,
  output load_vec_t                          loading_o,
  output logic           [ UserCntWidth-1:0] users_o,
  output user_vec_t                          h_row_o,
  output logic           [        Users-1:0] inj_valid_o,
  output acc_vec_t                           inj_o,
  input  logic           [        Users-1:0] out_valid_i,
  input  user_vec_t                          out_i,
  input  logic           [SatCountWidth-1:0] sat_count_i,
  input  logic           [ UserCntWidth-1:0] floor_count_i,
  input  floor_vec_t                         floor_add_i,
  // bias engine
  output logic           [        Users-1:0] user_active_o,
  output logic                               w_valid_o,
  output logic                               w_first_o,
  output logic                               w_last_o,
  output user_vec_t                          w_o,
  output user_vec_t                          h_o,
  output logic                               soft_o,
  output logic           [   NoiseWidth-1:0] noise_o,
  output logic                               unit_valid_o,
  output logic           [ UserIdxWidth-1:0] unit_index_o,
  output logic                               unit_last_o,
  output logic           [        Users-1:0] floored_o,
  input  logic                               terms_valid_i,
  input  user_terms_t                        terms_i,
  input  logic           [   UserCntWidth:0] bias_sat_i,
  // unit outputs
  output logic                               out_row_valid_o,
  output user_vec_t                          out_row_o,
  output logic                               out_terms_valid_o,
  output user_terms_t                        out_terms_o,
  output slot_t                              slot_o,
  output group_t                             group_o,
  output set_t                               set_o,
  output logic                               done_o,
  output logic           [        Slots-1:0] busy_o,
  output stat_inc_t                          stat_o
);

  localparam int unsigned CplxWidth = $bits(cplx16_t);
  localparam int unsigned RowWidth = Users * CplxWidth;
  localparam int unsigned HalfLanes = Lanes / 2;
  localparam int unsigned Last = Users - 1;
  localparam int unsigned CountWidth = StatIncWidth;
  localparam logic signed [SampleWidth-1:0] SampleMin = {1'b1, {(SampleWidth - 1) {1'b0}}};
  localparam logic signed [AccWidth-1:0] AccMax = {1'b0, {(AccWidth - 1) {1'b1}}};

  if (!Cfg.matrix_port && Users > HalfLanes) begin : g_bad_users
    $error("lup_bpu_feed: %0d users need the matrix port", Users);
  end

  // H frame intake, from the matrix port or from one half of the lanes
  logic frame_hit;
  logic in_valid;
  logic in_eof;
  slot_t in_slot;
  group_t in_group;
  set_t in_set;
  user_vec_t in_row;
  logic capture_q;
  logic [AntIdxWidth-1:0] row_index_q;
  logic take_row;
  logic building_q;
  slot_t slot_q;
  group_t group_q;
  set_t set_q;
  logic [UserCntWidth-1:0] users_q;
  logic [UserCntWidth-1:0] columns_q;
  load_vec_t loading_q;
  logic [NoiseWidth-1:0] noise_q;
  logic soft_q;
  logic [Users-1:0] user_active;
  logic [Users-1:0] column_active;

  if (Cfg.matrix_port) begin : g_matrix_port
    assign frame_hit = mx_i.valid && mx_i.sof && mx_i.bpu == BpuIdxWidth'(Index);
    assign in_valid = mx_i.valid;
    assign in_eof = mx_i.eof;
    assign in_slot = mx_i.slot;
    assign in_group = mx_i.group;
    assign in_set = mx_i.set;
    assign in_row = mx_i.row;

    logic unused_lane;
    assign unused_lane = ^lane_i;
  end else begin : g_lane_path
    logic hit_lo;
    logic hit_hi;
    logic take_hi_q;
    logic take_hi;

    assign hit_lo = lane_i.tag.bpu_lo_valid && lane_i.tag.bpu_lo == BpuIdxWidth'(Index);
    assign hit_hi = lane_i.tag.bpu_hi_valid && lane_i.tag.bpu_hi == BpuIdxWidth'(Index);
    assign frame_hit = lane_i.valid && lane_i.sof && lane_i.tag.kind == FrameH && (hit_lo || hit_hi);
    assign in_valid = lane_i.valid;
    assign in_eof = lane_i.eof;
    assign in_slot = lane_i.tag.slot;
    assign in_group = lane_i.tag.group;
    assign in_set = lane_i.tag.set;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        take_hi_q <= 1'b0;
      end else if (frame_hit && !building_q) begin
        take_hi_q <= !hit_lo;
      end
    end

    assign take_hi = capture_q ? take_hi_q : !hit_lo;
    assign in_row = take_hi ? user_vec_t'(lane_i.data[Lanes-1:HalfLanes]) :
        user_vec_t'(lane_i.data[HalfLanes-1:0]);

    logic unused_mx;
    logic unused_lane;
    assign unused_mx   = ^mx_i;
    assign unused_lane = ^{lane_i.eoj, lane_i.eoj_slot};
  end

  assign take_row = in_valid && (capture_q || (frame_hit && !building_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      capture_q <= 1'b0;
      row_index_q <= '0;
      slot_q <= '0;
      group_q <= '0;
      set_q <= '0;
      users_q <= '0;
      columns_q <= '0;
      loading_q <= '0;
      noise_q <= '0;
      soft_q <= 1'b0;
    end else begin
      if (frame_hit && !building_q) begin
        capture_q <= 1'b1;
        slot_q <= in_slot;
        group_q <= in_group;
        set_q <= in_set;
        users_q <= job_ctx_i[in_slot].users;
        columns_q <= job_ctx_i[in_slot].columns;
        loading_q <= job_ctx_i[in_slot].loading;
        noise_q <= job_ctx_i[in_slot].noise_var;
        soft_q <= Cfg.has_soft_input && job_ctx_i[in_slot].soft_input;
      end
      if (take_row) begin
        row_index_q <= row_index_q + AntIdxWidth'(1);
        if (row_index_q == AntIdxWidth'(Antennas - 1)) begin
          capture_q <= 1'b0;
        end
      end
    end
  end

  // The matrix takes the users' columns and the interference vectors behind them, and the
  // bias terms are those of the users alone.
  for (genvar u = 0; u < Users; u++) begin : g_active
    assign user_active[u]   = UserCntWidth'(u) < users_q;
    assign column_active[u] = UserCntWidth'(u) < columns_q;
  end

  // registered row, feeding the Gram and the H RAM
  logic row_valid_q;
  logic row_first_q;
  logic row_last_q;
  logic [AntIdxWidth-1:0] row_addr_q;
  user_vec_t row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_valid_q <= 1'b0;
      row_first_q <= 1'b0;
      row_last_q  <= 1'b0;
      row_addr_q  <= '0;
    end else begin
      row_valid_q <= take_row;
      row_first_q <= take_row && !capture_q;
      row_last_q  <= take_row && row_index_q == AntIdxWidth'(Antennas - 1);
      row_addr_q  <= row_index_q;
    end
  end

  // Gram row, delayed to meet the registered command
  user_vec_t gram_row_q;

  always_ff @(posedge clk_i) begin
    if (take_row) begin
      row_q <= in_row;
    end
    gram_row_q <= row_q;
  end

  // unit columns for the controller, one for every active column of a soft-input matrix
  logic [UserCntWidth-1:0] unit_columns;

  assign unit_columns = soft_q ? columns_q : '0;

  assign row_valid_o = row_valid_q;
  assign row_first_o = row_first_q;
  assign row_last_o = row_last_q;
  assign units_o = unit_columns;

  // H and Z RAMs
  logic [RowWidth-1:0] h_rdata;
  logic [RowWidth-1:0] z_rdata;
  logic [RowWidth-1:0] z_ram_rdata;
  logic [RowWidth-1:0] unit_rdata;
  logic z_write;
  logic unit_write;
  logic [RowCountWidth-1:0] z_rows_q;
  logic unit_rd_q;
  user_vec_t solved_row;
  logic solved_valid;

  lup_ram_sp #(
    .Depth(Antennas),
    .Width(RowWidth)
  ) u_h_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (row_valid_q || h_read_i),
    .we_i   (row_valid_q),
    .addr_i (row_valid_q ? row_addr_q : h_addr_i),
    .wdata_i(row_q),
    .rdata_o(h_rdata)
  );

  // forward results: antenna rows in the Z RAM, unit columns in a store of their own
  assign z_write = solved_valid && !back_i && z_rows_q < RowCountWidth'(Antennas);
  assign unit_write = solved_valid && !back_i && z_rows_q >= RowCountWidth'(Antennas);

  lup_ram_sp #(
    .Depth(Antennas),
    .Width(RowWidth)
  ) u_z_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (z_write || z_read_i),
    .we_i   (z_write),
    .addr_i (z_write ? z_rows_q[AntIdxWidth-1:0] : z_addr_i),
    .wdata_i(solved_row),
    .rdata_o(z_ram_rdata)
  );

  lup_ram_sp #(
    .Depth(Users),
    .Width(RowWidth)
  ) u_unit_ram (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .req_i  (unit_write || (unit_read_i && back_i)),
    .we_i   (unit_write),
    .addr_i (unit_write ? UserIdxWidth'(z_rows_q - RowCountWidth'(Antennas)) : unit_addr_i),
    .wdata_i(solved_row),
    .rdata_o(unit_rdata)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      z_rows_q  <= '0;
      unit_rd_q <= 1'b0;
    end else begin
      if (back_i) begin
        z_rows_q <= '0;
      end else if (solved_valid) begin
        z_rows_q <= z_rows_q + RowCountWidth'(1);
      end
      unit_rd_q <= unit_read_i && back_i;
    end
  end

  assign z_rdata = unit_rd_q ? unit_rdata : z_ram_rdata;

  // Copies of the phase, one per position and use, a cycle behind the controller. The phase
  // changes only while the skew, the array and the deskew are empty, which an assertion checks.
  (* keep = "true" *)logic [Users-1:0] skew_back_q;
  (* keep = "true" *)logic [Users-1:0] inj_back_q;
  (* keep = "true" *)logic [Users-1:0] deskew_back_q;
  (* keep = "true" *)logic [Users-1:0] solved_back_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      skew_back_q <= '0;
      inj_back_q <= '0;
      deskew_back_q <= '0;
      solved_back_q <= '0;
    end else begin
      skew_back_q <= {Users{back_i}};
      inj_back_q <= {Users{back_i}};
      deskew_back_q <= {Users{back_i}};
      solved_back_q <= {Users{back_i}};
    end
  end

  // input skew: position p enters the array SkewStep * p cycles late
  logic rd_valid_q;
  logic [Users-1:0] skew_valid;
  user_vec_t skew_row;
  logic [Users-1:0] inj_valid_q;
  acc_vec_t inj_q;
  logic [Users-1:0] inj_sat_q;
  logic [Users-1:0] inj_sat_im_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rd_valid_q <= 1'b0;
    end else begin
      rd_valid_q <= back_i ? z_read_i || unit_read_i : (h_read_i || unit_read_i) && solve_i;
    end
  end

  for (genvar p = 0; p < Users; p++) begin : g_skew
    cplx16_t lane_in;

    assign lane_in = skew_back_q[p] ? z_rdata[(Last-p)*CplxWidth+:CplxWidth] :
        h_rdata[p*CplxWidth+:CplxWidth];

    lup_delay #(
      .Depth (SkewStep * p),
      .data_t(cplx16_t)
    ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(rd_valid_q),
      .data_i (lane_in),
      .valid_o(skew_valid[p]),
      .data_o (skew_row[p])
    );
  end

  // Loading of each unit column with the floor's addition, lambda = l + 16 f, its shift
  // k = floor((18 - msb(lambda)) / 2) and the forward initial value sat_s(rs(lambda, 1 - k), 24),
  // one column a cycle from the start of the forward substitution
  localparam int unsigned LambdaWidth = LoadWidth + 1;
  localparam int unsigned ShiftWidth = 5;
  localparam int unsigned ShiftTarget = 18;
  localparam int unsigned FloorScale = 4;

  typedef logic signed [ShiftWidth-1:0] unit_shift_t;

  logic solve_q;
  logic prep_busy_q;
  logic [UserIdxWidth-1:0] prep_column_q;
  logic [2:0] prep_valid_q;
  logic [2:0][UserIdxWidth-1:0] prep_index_q;
  logic [LambdaWidth-1:0] lambda_q;
  logic [LambdaWidth-1:0] lambda_d_q;
  unit_shift_t prep_shift_q;
  unit_shift_t prep_shift_d_q;
  logic [LambdaWidth+1:0] lambda_round_q;
  unit_shift_t [Users-1:0] unit_shift_q;
  logic [Users-1:0][AccWidth-1:0] unit_init_q;
  logic [Users-1:0] unit_init_sat_q;

  function automatic unit_shift_t lambda_shift(input logic [LambdaWidth-1:0] lambda);
    int position;
    position = 0;
    for (int b = 0; b < LambdaWidth; b++) begin
      if (lambda[b]) begin
        position = b;
      end
    end
    if (lambda == '0) begin
      return '0;
    end
    return unit_shift_t'((int'(ShiftTarget) - position) >>> 1);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      solve_q <= 1'b0;
      prep_busy_q <= 1'b0;
      prep_column_q <= '0;
      prep_valid_q <= '0;
      prep_index_q <= '0;
    end else begin
      solve_q <= solve_i;
      if (solve_i && !solve_q && !back_i) begin
        prep_busy_q   <= 1'b1;
        prep_column_q <= '0;
      end else if (prep_busy_q) begin
        prep_column_q <= prep_column_q + UserIdxWidth'(1);
        if (prep_column_q == UserIdxWidth'(Users - 1)) begin
          prep_busy_q <= 1'b0;
        end
      end
      prep_valid_q <= {prep_valid_q[1:0], prep_busy_q};
      prep_index_q <= {prep_index_q[1:0], prep_column_q};
    end
  end

  // the rounding constant 2^-k of a right shift is added ahead of the shift
  always_ff @(posedge clk_i) begin
    lambda_q <= LambdaWidth'(loading_q[prep_column_q]) +
        (LambdaWidth'(floor_add_i[prep_column_q]) << FloorScale);
    lambda_d_q <= lambda_q;
    prep_shift_q <= lambda_shift(lambda_q);
    prep_shift_d_q <= prep_shift_q;
    lambda_round_q <= (LambdaWidth + 2)'(lambda_d_q) +
        (prep_shift_q <= 0 ? (LambdaWidth + 2)'(1) << (-prep_shift_q) : '0);
  end

  always_ff @(posedge clk_i) begin
    if (prep_valid_q[2]) begin
      logic [LambdaWidth+ShiftWidth+8:0] value;
      if (prep_shift_d_q <= 0) begin
        value = (LambdaWidth + ShiftWidth + 9)'(lambda_round_q) >> (1 - prep_shift_d_q);
      end else begin
        value = (LambdaWidth + ShiftWidth + 9)'(lambda_round_q) << (prep_shift_d_q - 1);
      end
      unit_shift_q[prep_index_q[2]] <= prep_shift_d_q;
      unit_init_sat_q[prep_index_q[2]] <= value > (LambdaWidth + ShiftWidth + 9)'(AccMax);
      unit_init_q[prep_index_q[2]] <= value > (LambdaWidth + ShiftWidth + 9)'(AccMax) ? AccMax :
          AccWidth'(value);
    end
  end

  // Rows of each skewed position since its stream started: rows from 64 on are unit columns.
  // The rows of a phase are back to back, and phases are apart. The unit column's flag and
  // shift are registered from the next count, so the injection starts from registers.
  logic [Users-1:0][RowCountWidth-1:0] lane_rows_q;
  logic [Users-1:0] unit_lane_q;
  logic [Users-1:0] unit_own_q;
  unit_shift_t [Users-1:0] lane_shift_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_rows_q <= '0;
      unit_lane_q <= '0;
      unit_own_q  <= '0;
    end else begin
      for (int p = 0; p < Users; p++) begin
        logic [RowCountWidth-1:0] rows_next;
        rows_next = skew_valid[p] ? lane_rows_q[p] + RowCountWidth'(1) : '0;
        lane_rows_q[p] <= rows_next;
        unit_lane_q[p] <= rows_next >= RowCountWidth'(Antennas);
        unit_own_q[p]  <= rows_next == RowCountWidth'(Antennas + p);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Users; p++) begin
      logic [RowCountWidth-1:0] rows_next;
      rows_next = skew_valid[p] ? lane_rows_q[p] + RowCountWidth'(1) : '0;
      lane_shift_q[p] <= unit_shift_q[UserIdxWidth'(rows_next-RowCountWidth'(Antennas))];
    end
  end

  // injection: sat_s(conj(h) 2^8, 24) forward, z 2^4 back, and for unit column j the loading
  // forward and sat_s(rs(z, k - 4), 24) back
  localparam int unsigned BackShift = InitShiftBack;
  localparam int unsigned WideWidth = SampleWidth + 16;

  function automatic acc_sat_t unit_back(input logic signed [SampleWidth-1:0] value,
                                         input unit_shift_t shift);
    logic signed [WideWidth-1:0] wide;
    logic signed [WideWidth-1:0] scaled;
    int amount;
    acc_sat_t result;
    wide   = WideWidth'(value);
    amount = int'(shift) - int'(BackShift);
    if (amount > 0) begin
      scaled = (wide + (WideWidth'(1) <<< (amount - 1))) >>> amount;
    end else begin
      scaled = wide <<< (-amount);
    end
    result = acc_sat(SumWidth'(scaled));
    return result;
  endfunction

  acc_sat_t back_re[Users];
  acc_sat_t back_im[Users];

  for (genvar p = 0; p < Users; p++) begin : g_unit_lane
    assign back_re[p] = unit_back(skew_row[p].re, lane_shift_q[p]);
    assign back_im[p] = unit_back(skew_row[p].im, lane_shift_q[p]);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_valid_q <= '0;
      inj_sat_q <= '0;
      inj_sat_im_q <= '0;
    end else begin
      inj_valid_q <= skew_valid;
      for (int p = 0; p < Users; p++) begin
        inj_sat_im_q[p] <= unit_lane_q[p] && inj_back_q[p] && skew_valid[p] &&
            column_active[Last-p] && back_im[p].event_flag;
        if (unit_lane_q[p] && !inj_back_q[p]) begin
          inj_sat_q[p] <= skew_valid[p] && unit_own_q[p] && unit_init_sat_q[p];
        end else if (unit_lane_q[p]) begin
          inj_sat_q[p] <= skew_valid[p] && column_active[Last-p] && back_re[p].event_flag;
        end else begin
          inj_sat_q[p] <= skew_valid[p] && !inj_back_q[p] && column_active[p] &&
              skew_row[p].im == SampleMin;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int p = 0; p < Users; p++) begin
      if (unit_lane_q[p] && inj_back_q[p]) begin
        inj_q[p].re <= back_re[p].value;
        inj_q[p].im <= back_im[p].value;
      end else if (unit_lane_q[p]) begin
        inj_q[p].re <= unit_own_q[p] ? unit_init_q[p] : '0;
        inj_q[p].im <= '0;
      end else if (inj_back_q[p]) begin
        inj_q[p].re <= AccWidth'(skew_row[p].re) <<< InitShiftBack;
        inj_q[p].im <= AccWidth'(skew_row[p].im) <<< InitShiftBack;
      end else begin
        inj_q[p].re <= AccWidth'(skew_row[p].re) <<< InitShiftFwd;
        inj_q[p].im <= skew_row[p].im == SampleMin
                     ? AccMax
                     : -(AccWidth'(skew_row[p].im) <<< InitShiftFwd);
      end
    end
  end

  // to the array
  assign active_o = column_active;
  assign loading_o = loading_q;
  assign users_o = users_q;
  assign h_row_o = gram_row_q;
  assign inj_valid_o = inj_valid_q;
  assign inj_o = inj_q;

  // users whose own pivot is floored at this basepoint
  for (genvar u = 0; u < Users; u++) begin : g_floored
    assign floored_o[u] = |floor_add_i[u];
  end

  // output deskew: position p leaves the array ChainStep * (Last - p) cycles ahead of the last
  logic [Users-1:0] deskew_valid;
  user_vec_t deskew_row;

  for (genvar p = 0; p < Users; p++) begin : g_deskew
    cplx16_t lane_in;
    logic valid_in;

    assign lane_in  = deskew_back_q[p] ? out_i[Last-p] : out_i[p];
    assign valid_in = deskew_back_q[p] ? out_valid_i[Last-p] : out_valid_i[p];

    lup_delay #(
      .Depth (ChainStep * (Last - p)),
      .data_t(cplx16_t)
    ) u_delay (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .valid_i(valid_in),
      .data_i (lane_in),
      .valid_o(deskew_valid[p]),
      .data_o (deskew_row[p])
    );

    assign solved_row[p] = solved_back_q[p] ? deskew_row[Last-p] : deskew_row[p];
  end

  assign solved_valid = deskew_valid[0];

  // bias engine: the antenna rows' W, then the unit columns' T
  logic [RowCountWidth-1:0] w_rows_q;
  logic w_row;
  logic unit_row;
  logic [UserIdxWidth-1:0] unit_index;

  assign w_row = solved_valid && back_i && w_rows_q < RowCountWidth'(Antennas);
  assign unit_row = solved_valid && back_i && w_rows_q >= RowCountWidth'(Antennas);
  assign unit_index = UserIdxWidth'(w_rows_q - RowCountWidth'(Antennas));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_rows_q <= '0;
    end else if (!back_i) begin
      w_rows_q <= '0;
    end else if (solved_valid) begin
      w_rows_q <= w_rows_q + RowCountWidth'(1);
    end
  end

  // to the bias engine
  assign user_active_o = user_active;
  assign w_valid_o = w_row;
  assign w_first_o = w_rows_q == '0;
  assign w_last_o = w_rows_q == RowCountWidth'(Antennas - 1);
  assign w_o = solved_row;
  assign h_o = h_rdata;
  assign soft_o = soft_q;
  assign noise_o = noise_q;
  assign unit_valid_o = unit_row;
  assign unit_index_o = unit_index;
  assign unit_last_o = unit_row && UserCntWidth'(unit_index) == columns_q - UserCntWidth'(1);

  // events
  logic [CountWidth-1:0] sat_total_q;
  logic [CountWidth-1:0] floor_total_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sat_total_q   <= '0;
      floor_total_q <= '0;
    end else if (row_valid_q && row_first_q) begin
      sat_total_q   <= '0;
      floor_total_q <= '0;
    end else begin
      sat_total_q <= sat_total_q + CountWidth'(sat_count_i) + CountWidth'($countones(
          inj_sat_q
      )) + CountWidth'($countones(
          inj_sat_im_q
      ));
      floor_total_q <= floor_total_q + CountWidth'(floor_count_i);
    end
  end

  // outputs
  logic out_row_valid_q;
  logic out_terms_valid_q;
  user_vec_t out_row_q;
  user_terms_t out_terms_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_row_valid_q <= 1'b0;
      out_terms_valid_q <= 1'b0;
      done_o <= 1'b0;
      busy_o <= '0;
      building_q <= 1'b0;
      stat_o <= '0;
    end else begin
      out_row_valid_q <= w_row;
      out_terms_valid_q <= terms_valid_i;
      done_o <= done_i;
      stat_o <= '0;
      if (done_i) begin
        stat_o.valid <= 1'b1;
        stat_o.slot <= slot_q;
        stat_o.saturations <= sat_total_q + CountWidth'(bias_sat_i);
        stat_o.floors <= floor_total_q;
      end
      if (frame_hit && !building_q) begin
        busy_o[in_slot] <= 1'b1;
        building_q <= 1'b1;
      end else if (done_i) begin
        busy_o <= '0;
        building_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_row) begin
      out_row_q <= solved_row;
    end
    if (terms_valid_i) begin
      out_terms_q <= terms_i;
    end
  end

  assign out_row_valid_o = out_row_valid_q;
  assign out_row_o = out_row_q;
  assign out_terms_valid_o = out_terms_valid_q;
  assign out_terms_o = out_terms_q;

  // slot and group hold from the frame until the next one
  assign slot_o = slot_q;
  assign group_o = group_q;
  assign set_o = set_q;

  // assertions
  no_frame_while_building_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) frame_hit |-> !building_q);

  frame_length_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    capture_q && in_valid && in_eof |-> row_index_q == AntIdxWidth'(Antennas - 1));

  columns_cover_users_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    frame_hit && !building_q |-> job_ctx_i[in_slot].columns >= job_ctx_i[in_slot].users);

  frame_unbroken_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) capture_q |-> in_valid);

  busy_one_slot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(busy_o));

  busy_while_building_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) building_q == |busy_o);

  done_after_terms_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_o |-> out_terms_valid_q);

  rows_ordered_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_row_valid_q |=> !out_terms_valid_q || !out_row_valid_q);

  rows_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) row_last_q |-> row_index_q == '0);

  z_rows_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $rose(
      back_i
  ) |-> z_rows_q == RowCountWidth'(Antennas) + RowCountWidth'(unit_columns));

  w_rows_complete_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    terms_valid_i |-> w_rows_q == RowCountWidth'(Antennas) + RowCountWidth'(unit_columns));

  unit_rows_soft_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) unit_read_i |-> soft_q);

  ram_port_free_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(row_valid_q && h_read_i) && !(z_write && z_read_i));

  back_copies_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    rd_valid_q || skew_valid != '0 || inj_valid_q != '0 || out_valid_i != '0 || deskew_valid != '0
    |-> skew_back_q == {Users{back_i}} && inj_back_q == {Users{back_i}} &&
        deskew_back_q == {Users{back_i}} && solved_back_q == {Users{back_i}});

  deskew_aligned_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) deskew_valid == '0 || deskew_valid == '1);

  stat_with_done_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) stat_o.valid == done_o);

  config_matches_a :
  assert property (@(posedge clk_i) Cfg.users == 8'(Users) && Cfg.antennas == 8'(Antennas));

endmodule
