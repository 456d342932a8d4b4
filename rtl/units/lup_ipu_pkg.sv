package lup_ipu_pkg;

  import lup_pkg::*;

  localparam int unsigned Halves = 2;
  localparam int unsigned WeightWidth = 11;
  localparam int unsigned WeightShift = 10;
  localparam int unsigned ShortStride = 5;
  localparam int unsigned LongStride = 15;

  typedef logic [WeightWidth-1:0] weight_t;
  typedef logic [BpuIdxWidth-1:0] unit_idx_t;

  // interpolation weights round(1024 n / S)
  localparam weight_t WeightShort[ShortStride] = '{11'd0, 11'd205, 11'd410, 11'd614, 11'd819};
  localparam weight_t WeightLong[LongStride] = '{
      11'd0,
      11'd68,
      11'd137,
      11'd205,
      11'd273,
      11'd341,
      11'd410,
      11'd478,
      11'd546,
      11'd614,
      11'd683,
      11'd751,
      11'd819,
      11'd887,
      11'd956
  };

  // Each lane blends a fixed pair of units with one of two fixed weights, so the weighting is a
  // product by a constant and the unit selection a choice between two constant indexes.
  typedef enum logic [1:0] {
    BlendNone  = 2'd0,
    BlendShort = 2'd1,
    BlendLong  = 2'd2
  } blend_e;

  typedef blend_e [Lanes-1:0] frame_blend_t;

  function automatic unit_idx_t short_lower(int unsigned lane);
    return (lane == Lanes - 1) ? unit_idx_t'(Bpus - 1) : unit_idx_t'(lane / ShortStride);
  endfunction

  function automatic unit_idx_t short_upper(int unsigned lane);
    return (lane == Lanes - 1) ? unit_idx_t'(Bpus - 1) : unit_idx_t'(lane / ShortStride + 1);
  endfunction

  // stride-15 unit pairs {0, 3} and {1, 2}
  function automatic unit_idx_t pair_first(logic pair);
    return unit_idx_t'(pair_unit(pair, 1'b0));
  endfunction

  function automatic unit_idx_t pair_second(logic pair);
    return unit_idx_t'(pair_unit(pair, 1'b1));
  endfunction

  function automatic unit_idx_t long_lower(int unsigned lane, logic pair);
    return (lane == Lanes - 1) ? pair_second(pair) : pair_first(pair);
  endfunction

  function automatic frame_blend_t lane_blend(logic stride15, lane_mask_t lane_mask);
    frame_blend_t modes;
    for (int l = 0; l < Lanes; l++) begin
      modes[l] = BlendNone;
      if (l != 0 && l != Lanes - 1) begin
        if (stride15) begin
          if (lane_mask[Lanes-1]) begin
            modes[l] = BlendLong;
          end
        end else if (l % ShortStride != 0 && lane_mask[ShortStride*(l/ShortStride+1)]) begin
          modes[l] = BlendShort;
        end
      end
    end
    return modes;
  endfunction

  function automatic logic [Bpus-1:0] units_needed(logic stride15, logic pair,
                                                   lane_mask_t lane_mask);
    logic [Bpus-1:0] wanted;
    for (int k = 0; k < Bpus; k++) begin
      if (stride15) begin
        wanted[k] = (unit_idx_t'(k) == pair_first(pair) && lane_mask[0]) ||
            (unit_idx_t'(k) == pair_second(pair) && lane_mask[Lanes-1]);
      end else begin
        wanted[k] = lane_mask[ShortStride*k];
      end
    end
    return wanted;
  endfunction

  // units and weight that the lane's blend applies, the left unit alone where the weight is zero
  function automatic lane_interp_t [Lanes-1:0] lane_interp(logic stride15, logic pair,
                                                           lane_mask_t lane_mask);
    lane_interp_t [Lanes-1:0] interp;
    frame_blend_t modes;
    modes = lane_blend(stride15, lane_mask);
    for (int l = 0; l < Lanes; l++) begin
      interp[l] = '0;
      if (lane_mask[l]) begin
        interp[l].left  = stride15 ? long_lower(l, pair) : short_lower(l);
        interp[l].right = interp[l].left;
        case (modes[l])
          BlendShort: begin
            interp[l].right  = short_upper(l);
            interp[l].weight = WeightShort[l%ShortStride];
          end
          BlendLong: begin
            interp[l].right  = pair_second(pair);
            interp[l].weight = WeightLong[l%LongStride];
          end
          default: ;
        endcase
      end
    end
    return interp;
  endfunction

  typedef enum logic [1:0] {
    HalfFree    = 2'd0,
    HalfFilling = 2'd1,
    HalfReady   = 2'd2,
    HalfInUse   = 2'd3
  } half_state_e;

  typedef struct packed {
    half_state_e state;
    slot_t       slot;
    group_t      group;
    set_t        set;
  } half_t;

  localparam int unsigned Couplings = Users * (Users - 1);

  // soft-input terms of a half, without the unused diagonal of T
  typedef struct packed {
    t_entry_t [Couplings-1:0]             t;
    logic [Users-1:0][NoiseTermWidth-1:0] n;
  } soft_store_t;

  function automatic int unsigned coupling(int unsigned user, int unsigned other);
    return user * (Users - 1) + (other < user ? other : other - 1);
  endfunction

  function automatic soft_store_t soft_pack(soft_terms_t terms);
    soft_store_t store;
    for (int u = 0; u < Users; u++) begin
      for (int j = 0; j < Users; j++) begin
        if (j != u) begin
          store.t[coupling(u, j)] = terms.t[u][j];
        end
      end
    end
    store.n = terms.n;
    return store;
  endfunction

  function automatic soft_terms_t soft_unpack(soft_store_t store);
    soft_terms_t terms;
    terms = '0;
    for (int u = 0; u < Users; u++) begin
      for (int j = 0; j < Users; j++) begin
        if (j != u) begin
          terms.t[u][j] = store.t[coupling(u, j)];
        end
      end
    end
    terms.n = store.n;
    return terms;
  endfunction

endpackage
