// Key generator: turns a ray into a 35-bit sort key in five pipeline stages. The origin path
// scales each coordinate by 2^-e with a shifter on the mantissa, floors and offsets it by the
// context base, clamps it to a 10-bit cell and interleaves the cells into a Morton code. Beside
// it the direction path finds the dominant axis and bins the two minor axes by restoring
// division, two steps per stage, and the clamp stage looks the cells up in the treelet table.
// The context's key mode picks the origin, direction or treelet key at the end.
module ath_keygen
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_valid,
    output logic o_ready,
    input kg_in_t i_data,
    input logic [EXP_W-1:0] i_ctx_exp[N_CTX],
    input logic [BASE_W-1:0] i_ctx_base[N_CTX][3],
    input key_mode_e i_ctx_key_mode[N_CTX],
    input logic [DIR_BITS_W-1:0] i_ctx_dir_bits[N_CTX],
    input treelet_entry_t i_treelets[N_TREELETS],
    output logic o_valid,
    input logic i_ready,
    output kg_out_t o_data
);

  localparam int unsigned N_MINORS = 2;
  localparam int unsigned N_STAGES = 5;
  localparam int unsigned FEXP_W = 8;
  localparam int unsigned FRAC_W = 23;
  localparam int unsigned MANT_W = FRAC_W + 1;
  localparam int unsigned MAG_W = MANT_W + 1;
  localparam int unsigned SHIFT_W = 5;
  localparam int unsigned DIFF_W = 10;
  localparam int unsigned NBASE_W = BASE_W + 1;
  localparam int unsigned SUM_W = MAG_W + 2;
  localparam logic [CELL_W-1:0] CELL_MAX = '1;

  // Right shift of {mantissa, 0} that gives floor(|o| * 2^-e): 127 bias + 23 fraction + 1
  localparam logic signed [DIFF_W-1:0] SHIFT_BIAS = 10'sd151;
  localparam logic signed [DIFF_W-1:0] SHIFT_MAX = 10'sd31;

  // Direction path
  localparam int unsigned MAGNITUDE_W = FLOAT_W - 1;
  localparam int unsigned QUOTIENT_W = DIR_BITS_MAX;
  localparam int unsigned REM_W = MANT_W + QUOTIENT_W;  // 29
  localparam int unsigned DIR_MAX_W = 2 * DIR_BITS_MAX;
  localparam int unsigned TAIL_W = MORTON_W - FACE_W;  // dir and Morton bits below the face
  localparam int unsigned TAIL_SHIFT_W = DIR_BITS_W + 1;
  localparam logic [FACE_W-1:0] FACE_X = 2'd0;
  localparam logic [FACE_W-1:0] FACE_Y = 2'd1;
  localparam logic [FACE_W-1:0] FACE_Z = 2'd2;

  typedef struct packed {
    logic marker;
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
    slot_t slot;
    logic nan;
    logic [OCTANT_W-1:0] octant;
    key_mode_e mode;
    logic [DIR_BITS_W-1:0] dir_bits;
  } tag_t;

  // Stage 1: unpacked float and negated base
  typedef struct packed {
    logic sign;
    logic special;
    logic [FEXP_W-1:0] exponent;
    logic [MANT_W-1:0] mantissa;
    logic [NBASE_W-1:0] base_neg;
  } unpacked_t;

  // Stage 2: floor magnitude before the sign is applied
  typedef struct packed {
    logic sign;
    logic sticky;
    logic [MAG_W-1:0] magnitude;
    logic [NBASE_W-1:0] base_neg;
  } shifted_t;

  // Stage 1: dominant axis
  typedef struct packed {
    logic [FACE_W-1:0] face;
    logic [N_AXES-1:0][MAGNITUDE_W-1:0] magnitude;
  } dominant_t;

  // Stages 2 to 4: one minor axis in division
  typedef enum logic [1:0] {
    BIN_DIVIDE,
    BIN_ZERO,
    BIN_FULL
  } bin_rule_e;

  typedef struct packed {
    bin_rule_e rule;
    logic [QUOTIENT_W-1:0] quotient;
    logic [REM_W-1:0] remainder;
  } bin_t;

  // Minor u at index 0, v at index 1
  typedef struct packed {
    logic [FACE_W-1:0]   face;
    logic [MANT_W-1:0]   divisor;
    bin_t [N_MINORS-1:0] minors;
  } divide_t;

  // One restoring division step. The divisor is the major significand times 2^5, whose low
  // five bits are zero, so the subtraction only spans the upper 25 bits of the doubled
  // remainder.
  function automatic bin_t divide_step(input bin_t bin, input logic [MANT_W-1:0] divisor);
    logic [REM_W:0] doubled;
    // Below the divisor whenever it fits, so the bit under the sign is never read
    /* verilator lint_off UNUSEDSIGNAL */
    logic [MANT_W+1:0] difference;
    /* verilator lint_on UNUSEDSIGNAL */
    logic fits;

    doubled = {bin.remainder, 1'b0};
    difference = {1'b0, doubled[REM_W:QUOTIENT_W]} - {2'b00, divisor};
    fits = !difference[MANT_W+1];

    divide_step = bin;
    divide_step.quotient = {bin.quotient[QUOTIENT_W-2:0], fits};
    divide_step.remainder = fits ? {difference[MANT_W-1:0], doubled[QUOTIENT_W-1:0]} :
        doubled[REM_W-1:0];
  endfunction

  logic [N_STAGES-1:0] valid_r;
  logic [N_STAGES-1:0] stage_ready;

  tag_t tag1_r;
  tag_t tag2_r;
  tag_t tag3_r;
  tag_t tag4_r;
  logic [EXP_W-1:0] exp1_r;
  unpacked_t [N_AXES-1:0] axis1_nxt;
  unpacked_t [N_AXES-1:0] axis1_r;
  shifted_t [N_AXES-1:0] axis2_nxt;
  shifted_t [N_AXES-1:0] axis2_r;
  logic [N_AXES-1:0][SUM_W-1:0] sum3_nxt;
  logic [N_AXES-1:0][SUM_W-1:0] sum3_r;
  logic [MORTON_W-1:0] morton4_nxt;
  logic [MORTON_W-1:0] morton4_r;
  logic [N_AXES-1:0] clamped;
  logic [N_TREELETS-1:0] entry_hit;
  logic [TREELET_W-1:0] treelet4_nxt;
  logic [TREELET_W-1:0] treelet4_r;
  dominant_t dominant1_nxt;
  dominant_t dominant1_r;
  divide_t divide2_nxt;
  divide_t divide2_r;
  divide_t divide3_nxt;
  divide_t divide3_r;
  divide_t divide4_nxt;
  divide_t divide4_r;
  key_t origin_key;
  key_t direction_key;
  key_t treelet_key;
  kg_out_t out_nxt;
  kg_out_t out_r;

  logic [FLOAT_W-1:0] origin[N_AXES];
  logic [FLOAT_W-1:0] direction[N_AXES];
  tag_t tag_in;

  // Stage 2 bin conditions, also read by the cover points
  logic major_infinite;
  logic major_zero;
  logic [N_MINORS-1:0] minor_equal;
  logic [N_MINORS-1:0] minor_far;

  // Handshake
  // Each stage moves when its successor has room, so bubbles collapse. The ready chain is
  // one gate per stage from i_ready and never reaches o_valid.
  assign stage_ready[N_STAGES-1] = !valid_r[N_STAGES-1] || i_ready;
  for (genvar stage = 0; stage < N_STAGES - 1; stage++) begin : g_ready
    assign stage_ready[stage] = !valid_r[stage] || stage_ready[stage+1];
  end

  assign o_ready = i_rst_n && stage_ready[0];
  assign o_valid = valid_r[N_STAGES-1];
  assign o_data  = out_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= '0;
    end else begin
      if (stage_ready[0]) begin
        valid_r[0] <= i_valid;
      end
      for (int stage = 1; stage < N_STAGES; stage++) begin
        if (stage_ready[stage]) begin
          valid_r[stage] <= valid_r[stage-1];
        end
      end
    end
  end

  // Stage 1: unpack, classify and compare magnitudes
  assign origin[0] = i_data.origin_x;
  assign origin[1] = i_data.origin_y;
  assign origin[2] = i_data.origin_z;
  assign direction[0] = i_data.dir_x;
  assign direction[1] = i_data.dir_y;
  assign direction[2] = i_data.dir_z;

  assign tag_in = '{
          marker: i_data.marker,
          cause: i_data.cause,
          ctx: i_data.ctx,
          slot: i_data.slot,
          nan: i_data.nan,
          octant: {i_data.dir_x[FLOAT_W-1], i_data.dir_y[FLOAT_W-1], i_data.dir_z[FLOAT_W-1]},
          mode: i_ctx_key_mode[i_data.ctx],
          dir_bits: i_ctx_dir_bits[i_data.ctx]
      };

  always_comb begin
    for (int axis = 0; axis < N_AXES; axis++) begin
      logic [FEXP_W-1:0] field_exp;
      logic [FRAC_W-1:0] field_frac;
      field_exp = origin[axis][FLOAT_W-2-:FEXP_W];
      field_frac = origin[axis][FRAC_W-1:0];
      axis1_nxt[axis].sign = origin[axis][FLOAT_W-1];
      // Infinity and NaN share the all-ones exponent; a NaN's key is replaced later
      axis1_nxt[axis].special = &field_exp;
      // Denormals scale like exponent 1 without the hidden bit
      axis1_nxt[axis].exponent = (field_exp == '0) ? FEXP_W'(1) : field_exp;
      axis1_nxt[axis].mantissa = {field_exp != '0, field_frac};
      axis1_nxt[axis].base_neg = -NBASE_W'($signed(i_ctx_base[i_data.ctx][axis]));
    end
  end

  // Float magnitudes order as their unsigned encodings, and the lower axis wins a tie
  always_comb begin
    logic x_beats_y;
    logic x_beats_z;
    logic y_beats_z;

    for (int axis = 0; axis < N_AXES; axis++) begin
      dominant1_nxt.magnitude[axis] = direction[axis][MAGNITUDE_W-1:0];
    end

    x_beats_y = dominant1_nxt.magnitude[0] >= dominant1_nxt.magnitude[1];
    x_beats_z = dominant1_nxt.magnitude[0] >= dominant1_nxt.magnitude[2];
    y_beats_z = dominant1_nxt.magnitude[1] >= dominant1_nxt.magnitude[2];

    if (x_beats_y && x_beats_z) begin
      dominant1_nxt.face = FACE_X;
    end else if (y_beats_z) begin
      dominant1_nxt.face = FACE_Y;
    end else begin
      dominant1_nxt.face = FACE_Z;
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_ready[0] && i_valid) begin
      tag1_r <= tag_in;
      exp1_r <= i_ctx_exp[i_data.ctx];
      axis1_r <= axis1_nxt;
      dominant1_r <= dominant1_nxt;
    end
  end

  // Stage 2: exponent difference and shift
  always_comb begin
    for (int axis = 0; axis < N_AXES; axis++) begin
      logic signed [DIFF_W-1:0] shift;
      logic [SHIFT_W-1:0] amount;
      logic [MAG_W-1:0] scaled;
      logic [MAG_W-1:0] lost_mask;
      shift = SHIFT_BIAS + DIFF_W'($signed(exp1_r)) - $signed({2'b00, axis1_r[axis].exponent});
      amount = (shift > SHIFT_MAX) ? SHIFT_W'(SHIFT_MAX) : shift[SHIFT_W-1:0];
      scaled = {axis1_r[axis].mantissa, 1'b0};
      lost_mask = ~({MAG_W{1'b1}} << amount);

      axis2_nxt[axis].sign = axis1_r[axis].sign;
      axis2_nxt[axis].base_neg = axis1_r[axis].base_neg;
      // A negative shift means |o * 2^-e| >= 2^25, far past any base, so saturate
      if (axis1_r[axis].special || shift < 0) begin
        axis2_nxt[axis].magnitude = '1;
        axis2_nxt[axis].sticky = 1'b0;
      end else begin
        axis2_nxt[axis].magnitude = scaled >> amount;
        axis2_nxt[axis].sticky = |(scaled & lost_mask);
      end
    end
  end

  // Stage 2: major and minor axes, bin rules and first remainders
  always_comb begin
    logic [MAGNITUDE_W-1:0] major;
    logic [MAGNITUDE_W-1:0] minor[N_MINORS];
    logic [FEXP_W-1:0] major_field;
    logic [FEXP_W-1:0] major_exp;

    case (dominant1_r.face)
      FACE_X: begin
        major = dominant1_r.magnitude[0];
        minor[0] = dominant1_r.magnitude[1];
        minor[1] = dominant1_r.magnitude[2];
      end
      FACE_Y: begin
        major = dominant1_r.magnitude[1];
        minor[0] = dominant1_r.magnitude[0];
        minor[1] = dominant1_r.magnitude[2];
      end
      default: begin
        major = dominant1_r.magnitude[2];
        minor[0] = dominant1_r.magnitude[0];
        minor[1] = dominant1_r.magnitude[1];
      end
    endcase

    major_field = major[MAGNITUDE_W-1-:FEXP_W];
    major_exp = (major_field == '0) ? FEXP_W'(1) : major_field;
    major_infinite = &major_field;
    major_zero = major == '0;

    divide2_nxt.face = dominant1_r.face;
    divide2_nxt.divisor = {major_field != '0, major[FRAC_W-1:0]};

    for (int index = 0; index < N_MINORS; index++) begin
      logic [FEXP_W-1:0] minor_field;
      logic [FEXP_W-1:0] minor_exp;
      logic [FEXP_W-1:0] delta;
      logic [MANT_W-1:0] dividend;

      minor_field = minor[index][MAGNITUDE_W-1-:FEXP_W];
      minor_exp = (minor_field == '0) ? FEXP_W'(1) : minor_field;
      dividend = {minor_field != '0, minor[index][FRAC_W-1:0]};
      delta = major_exp - minor_exp;

      minor_equal[index] = minor[index] == major;
      minor_far[index] = delta > FEXP_W'(tag1_r.dir_bits);

      // An infinite major goes first, because the division would give 1 for a minor of 2^(128-b)
      if (major_infinite) begin
        divide2_nxt.minors[index].rule = (&minor_field) ? BIN_FULL : BIN_ZERO;
      end else if (major_zero) begin
        divide2_nxt.minors[index].rule = BIN_ZERO;
      end else if (minor_equal[index]) begin
        divide2_nxt.minors[index].rule = BIN_FULL;
      end else if (minor_far[index]) begin
        divide2_nxt.minors[index].rule = BIN_ZERO;
      end else begin
        divide2_nxt.minors[index].rule = BIN_DIVIDE;
      end

      // We divide s_minor * 2^(5-delta) by s_major * 2^5, which has the quotient of s_minor
      // by s_major * 2^delta. Only the low bits of delta count, because a division has
      // delta <= b <= 5.
      divide2_nxt.minors[index].quotient  = '0;
      divide2_nxt.minors[index].remainder = {dividend, QUOTIENT_W'(0)} >> delta[DIR_BITS_W-1:0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_ready[1] && valid_r[0]) begin
      tag2_r <= tag1_r;
      axis2_r <= axis2_nxt;
      divide2_r <= divide2_nxt;
    end
  end

  // Stage 3: floor correction and base subtraction
  // For a negative value floor is -(magnitude + sticky), which is ~magnitude + !sticky. The
  // carry-in rides on an extra low bit so the whole step is a single adder.
  always_comb begin
    for (int axis = 0; axis < N_AXES; axis++) begin
      logic [SUM_W-1:0] value;
      logic carry_in;
      // Bit 0 of the sum only generates the carry-in
      /* verilator lint_off UNUSEDSIGNAL */
      logic [SUM_W:0] total;
      /* verilator lint_on UNUSEDSIGNAL */
      value = {2'b00, axis2_r[axis].magnitude};
      carry_in = 1'b0;
      if (axis2_r[axis].sign) begin
        value = ~value;
        carry_in = !axis2_r[axis].sticky;
      end
      total = {value, 1'b1} + {SUM_W'($signed(axis2_r[axis].base_neg)), carry_in};
      sum3_nxt[axis] = total[SUM_W:1];
    end
  end

  // Stage 3: division steps 1 and 2
  always_comb begin
    divide3_nxt = divide2_r;
    for (int index = 0; index < N_MINORS; index++) begin
      divide3_nxt.minors[index] =
          divide_step(divide_step(divide2_r.minors[index], divide2_r.divisor), divide2_r.divisor);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_ready[2] && valid_r[1]) begin
      tag3_r <= tag2_r;
      sum3_r <= sum3_nxt;
      divide3_r <= divide3_nxt;
    end
  end

  // Stage 4: clamp and interleave
  always_comb begin
    cell_t cells[N_AXES];

    for (int axis = 0; axis < N_AXES; axis++) begin
      clamped[axis] = sum3_r[axis][SUM_W-1] || |sum3_r[axis][SUM_W-2:CELL_W];
      if (sum3_r[axis][SUM_W-1]) begin
        cells[axis] = '0;
      end else if (clamped[axis]) begin
        cells[axis] = CELL_MAX;
      end else begin
        cells[axis] = sum3_r[axis][CELL_W-1:0];
      end
    end

    for (int bit_index = 0; bit_index < CELL_W; bit_index++) begin
      morton4_nxt[3*bit_index+2] = cells[0][bit_index];
      morton4_nxt[3*bit_index+1] = cells[1][bit_index];
      morton4_nxt[3*bit_index]   = cells[2][bit_index];
    end
  end

  // Stage 4: treelet match
  // The boxes are compared with the low ten bits of the sums rather than the clamped cells,
  // which keeps the clamp out of the compare path. The two agree on every ray that can match,
  // because a clamped ray matches no entry.
  always_comb begin
    for (int entry = 0; entry < N_TREELETS; entry++) begin
      entry_hit[entry] = i_treelets[entry].enable && i_treelets[entry].owner == tag3_r.ctx;
      for (int axis = 0; axis < N_AXES; axis++) begin
        entry_hit[entry] &= sum3_r[axis][CELL_W-1:0] >= i_treelets[entry].low[axis] &&
            sum3_r[axis][CELL_W-1:0] <= i_treelets[entry].high[axis];
      end
    end
  end

  // Lowest hit, by pairs of groups
  always_comb begin
    logic [N_TREELETS-1:0] found;
    logic [TREELET_INDEX_W-1:0] index[N_TREELETS];

    found = entry_hit;
    for (int group = 0; group < N_TREELETS; group++) begin
      index[group] = '0;
    end

    for (int level = 0; level < TREELET_INDEX_W; level++) begin
      for (int group = 0; group < (N_TREELETS >> (level + 1)); group++) begin
        index[group] = found[2*group] ? index[2*group] :
            index[2*group+1] | TREELET_INDEX_W'(1 << level);
        found[group] = found[2*group] || found[2*group+1];
      end
    end

    if (|clamped || !found[0]) begin
      treelet4_nxt = TREELET_NONE;
    end else begin
      treelet4_nxt = TREELET_W'(index[0]);
    end
  end

  // Stage 4: division steps 3 and 4
  always_comb begin
    divide4_nxt = divide3_r;
    for (int index = 0; index < N_MINORS; index++) begin
      divide4_nxt.minors[index] =
          divide_step(divide_step(divide3_r.minors[index], divide3_r.divisor), divide3_r.divisor);
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_ready[3] && valid_r[2]) begin
      tag4_r <= tag3_r;
      morton4_r <= morton4_nxt;
      treelet4_r <= treelet4_nxt;
      divide4_r <= divide4_nxt;
    end
  end

  // Stage 5: division step 5, bins and key assembly
  always_comb begin
    logic [QUOTIENT_W-1:0] quotient[N_MINORS];
    logic [DIR_MAX_W-1:0] interleaved;
    logic [TAIL_SHIFT_W-1:0] tail_shift;
    logic [TAIL_W-1:0] dir_mask;
    logic [TAIL_W-1:0] tail;

    for (int index = 0; index < N_MINORS; index++) begin
      // The last step only needs its quotient bit
      /* verilator lint_off UNUSEDSIGNAL */
      bin_t last;
      /* verilator lint_on UNUSEDSIGNAL */
      last = divide_step(divide4_r.minors[index], divide4_r.divisor);
      case (divide4_r.minors[index].rule)
        BIN_ZERO: quotient[index] = '0;
        BIN_FULL: quotient[index] = '1;
        default:  quotient[index] = last.quotient;
      endcase
    end

    for (int bit_index = 0; bit_index < QUOTIENT_W; bit_index++) begin
      interleaved[2*bit_index+1] = quotient[0][bit_index];
      interleaved[2*bit_index]   = quotient[1][bit_index];
    end

    // A b-bit bin is the top b bits of the five-bit quotient, so dir is the top 2b bits of
    // the interleaved pair and the Morton code fills the rest
    tail_shift = {tag4_r.dir_bits, 1'b0};
    dir_mask = ~({TAIL_W{1'b1}} >> tail_shift);
    tail = ({interleaved, {(TAIL_W - DIR_MAX_W){1'b0}}} & dir_mask) |
        (morton4_r[MORTON_W-1:FACE_W] >> tail_shift);

    origin_key = '{ctx: tag4_r.ctx, octant: tag4_r.octant, morton: morton4_r};
    direction_key = '{ctx: tag4_r.ctx, octant: tag4_r.octant, morton: {divide4_r.face, tail}};
    treelet_key = '{
        ctx: tag4_r.ctx,
        octant: tag4_r.octant,
        morton: {treelet4_r, morton4_r[MORTON_W-1:TREELET_W]}
    };

    out_nxt = '0;
    out_nxt.marker = tag4_r.marker;
    out_nxt.cause = tag4_r.cause;
    out_nxt.ctx = tag4_r.ctx;
    if (!tag4_r.marker) begin
      out_nxt.nan = tag4_r.nan;
      out_nxt.pair.slot = tag4_r.slot;
      if (tag4_r.nan) begin
        out_nxt.pair.key = '{ctx: tag4_r.ctx, octant: '1, morton: '1};
      end else if (tag4_r.mode == KEY_DIRECTION) begin
        out_nxt.pair.key = direction_key;
      end else if (tag4_r.mode == KEY_TREELET) begin
        out_nxt.pair.key = treelet_key;
      end else begin
        out_nxt.pair.key = origin_key;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_ready[4] && valid_r[3]) begin
      out_r <= out_nxt;
    end
  end

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  localparam int unsigned ORDER_DEPTH = 8;
  localparam int unsigned ORDER_W = $clog2(ORDER_DEPTH);
  localparam logic [FACE_W-1:0] FACE_NAN = 2'd3;

  typedef struct packed {
    logic marker;
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
    slot_t slot;
    logic nan;
    logic [OCTANT_W-1:0] octant;
  } order_t;

  logic stage2_direction;
  logic stage2_finite;
  logic stage5_ray;
  logic stage5_treelet;
  logic [N_AXES-1:0] clamped4_r;
  cell_t check_cells[N_AXES];
  logic [TREELET_W-1:0] check_treelet;
  logic [N_TREELETS-1:0] check_enabled;
  logic [N_TREELETS-1:0] check_owned;
  logic [N_TREELETS-1:0] check_inside;
  logic [N_TREELETS-1:0] check_hits;
  logic [N_TREELETS-1:0] check_below;
  logic [ORDER_W-1:0] order_in_r;
  logic [ORDER_W-1:0] order_out_r;
  order_t order_r[ORDER_DEPTH];
  order_t order_head;

  // Order check
  // Every accepted item is written to a small ring, and the item at the output must match
  // the oldest entry. The ring is deeper than the pipeline, so entries never alias.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      order_in_r  <= '0;
      order_out_r <= '0;
    end else begin
      if (i_valid && o_ready) begin
        order_in_r <= order_in_r + 1'b1;
      end
      if (o_valid && i_ready) begin
        order_out_r <= order_out_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid && o_ready) begin
      order_r[order_in_r] <= '{
          marker: tag_in.marker,
          cause: tag_in.cause,
          ctx: tag_in.ctx,
          slot: tag_in.slot,
          nan: tag_in.nan,
          octant: tag_in.octant
      };
    end
  end

  assign order_head = order_r[order_out_r];

  // Treelet check
  // The clamp flags ride along for the check only. The cells come back out of the Morton
  // code, and every entry is tested again against the table of the output stage, which
  // cannot change under a treelet-mode ray.
  always_ff @(posedge i_clk) begin
    if (stage_ready[3] && valid_r[2]) begin
      clamped4_r <= clamped;
    end
  end

  always_comb begin
    for (int bit_index = 0; bit_index < CELL_W; bit_index++) begin
      check_cells[0][bit_index] = morton4_r[3*bit_index+2];
      check_cells[1][bit_index] = morton4_r[3*bit_index+1];
      check_cells[2][bit_index] = morton4_r[3*bit_index];
    end

    check_treelet = out_nxt.pair.key.morton[MORTON_W-1-:TREELET_W];
    for (int entry = 0; entry < N_TREELETS; entry++) begin
      check_enabled[entry] = i_treelets[entry].enable;
      check_owned[entry]   = i_treelets[entry].owner == tag4_r.ctx;
      check_inside[entry]  = 1'b1;
      for (int axis = 0; axis < N_AXES; axis++) begin
        if (check_cells[axis] < i_treelets[entry].low[axis] ||
            check_cells[axis] > i_treelets[entry].high[axis]) begin
          check_inside[entry] = 1'b0;
        end
      end
      check_hits[entry] = check_enabled[entry] && check_owned[entry] && check_inside[entry] &&
          clamped4_r == '0;
      check_below[entry] = check_treelet == TREELET_NONE || entry < int'(check_treelet);
    end
  end

  assign stage2_direction = stage_ready[1] && valid_r[0] && !tag1_r.marker && !tag1_r.nan &&
      tag1_r.mode == KEY_DIRECTION;
  assign stage2_finite = stage2_direction && !major_infinite && !major_zero;
  assign stage5_ray = stage_ready[4] && valid_r[3] && !tag4_r.marker;
  assign stage5_treelet = stage5_ray && !tag4_r.nan && tag4_r.mode == KEY_TREELET;

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_in_hold :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (in_reset) !$isunknown({i_valid, o_valid}));

  a_out_known :
  assert property (@(posedge i_clk) disable iff (in_reset) o_valid |-> !$isunknown(o_data));

  a_ctx_known :
  assert property (@(posedge i_clk) disable iff (in_reset) i_valid && o_ready |-> !$isunknown(
      i_data.ctx
  ));

  a_dir_bits_legal :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_valid && o_ready && !i_data.marker && i_ctx_key_mode[i_data.ctx] == KEY_DIRECTION |->
      i_ctx_dir_bits[i_data.ctx] inside {[DIR_BITS_W'(DIR_BITS_MIN) : DIR_BITS_W'(DIR_BITS_MAX)]});

  a_mode_legal :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_valid && o_ready && !i_data.marker |->
      i_ctx_key_mode[i_data.ctx] inside {KEY_ORIGIN, KEY_DIRECTION, KEY_TREELET});

  a_order_depth :
  assert property (@(posedge i_clk) disable iff (in_reset)
      ORDER_W'(order_in_r - order_out_r) <= ORDER_W'(N_STAGES));

  a_order :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_valid |-> o_data.marker == order_head.marker && o_data.ctx == order_head.ctx);

  a_order_marker :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_valid && o_data.marker |-> o_data.cause == order_head.cause);

  a_order_ray :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_valid && !o_data.marker |-> o_data.pair.slot == order_head.slot &&
      o_data.nan == order_head.nan && o_data.pair.key.ctx == order_head.ctx &&
      o_data.pair.key.octant == (order_head.nan ? '1 : order_head.octant));

  a_face_not_nan :
  assert property (@(posedge i_clk) disable iff (in_reset)
      stage5_ray && !tag4_r.nan && tag4_r.mode == KEY_DIRECTION |->
      out_nxt.pair.key.morton[MORTON_W-1-:FACE_W] != FACE_NAN);

  a_modes_agree :
  assert property (@(posedge i_clk) disable iff (in_reset)
      stage5_ray |-> origin_key.ctx == direction_key.ctx &&
      origin_key.octant == direction_key.octant);

  a_treelet_hit :
  assert property (@(posedge i_clk) disable iff (in_reset)
      stage5_treelet && check_treelet != TREELET_NONE |->
      check_treelet < TREELET_W'(N_TREELETS) && check_hits[check_treelet[TREELET_INDEX_W-1:0]]);

  a_treelet_lowest :
  assert property (@(posedge i_clk) disable iff (in_reset)
      stage5_treelet |-> (check_hits & check_below) == '0);

  a_treelet_origin_bits :
  assert property (@(posedge i_clk) disable iff (in_reset)
      stage5_treelet |-> out_nxt.pair.key.morton[MORTON_W-TREELET_W-1:0] ==
      morton4_r[MORTON_W-1:TREELET_W]);

  cp_kg_face_x :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage2_direction && dominant1_r.face == FACE_X);

  cp_kg_face_y :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage2_direction && dominant1_r.face == FACE_Y);

  cp_kg_face_z :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage2_direction && dominant1_r.face == FACE_Z);

  cp_kg_dir_bits_1 :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage2_direction && tag1_r.dir_bits == DIR_BITS_W'(1));

  cp_kg_dir_bits_2 :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage2_direction && tag1_r.dir_bits == DIR_BITS_W'(2));

  cp_kg_dir_bits_3 :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage2_direction && tag1_r.dir_bits == DIR_BITS_W'(3));

  cp_kg_dir_bits_4 :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage2_direction && tag1_r.dir_bits == DIR_BITS_W'(4));

  cp_kg_dir_bits_5 :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage2_direction && tag1_r.dir_bits == DIR_BITS_W'(5));

  cp_kg_infinite_major :
  cover property (@(posedge i_clk) disable iff (in_reset) stage2_direction && major_infinite);

  cp_kg_equal_clamp :
  cover property (@(posedge i_clk) disable iff (in_reset) stage2_finite && |minor_equal);

  cp_kg_delta_shortcut :
  cover property (@(posedge i_clk) disable iff (in_reset) stage2_finite && |(minor_far & ~minor_equal));

  cp_kg_mode_origin :
  cover property (@(posedge i_clk) disable iff (in_reset) stage5_ray && tag4_r.mode == KEY_ORIGIN);

  cp_kg_mode_direction :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage5_ray && tag4_r.mode == KEY_DIRECTION);

  cp_kg_mode_treelet :
  cover property (@(posedge i_clk) disable iff (in_reset) stage5_ray && tag4_r.mode == KEY_TREELET);

  cp_kg_treelet_none :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage5_treelet && clamped4_r == '0 && check_hits == '0);

  cp_kg_treelet_one :
  cover property (@(posedge i_clk) disable iff (in_reset) stage5_treelet && $onehot(check_hits));

  cp_kg_treelet_overlap :
  cover property (@(posedge i_clk) disable iff (in_reset) stage5_treelet && !$onehot0(check_hits));

  cp_kg_treelet_entry_15 :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage5_treelet && check_treelet == TREELET_W'(N_TREELETS - 1));

  // Clamped onto the face of a box that would otherwise take it
  cp_kg_treelet_clamped :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage5_treelet && clamped4_r != '0 && |(check_enabled & check_owned & check_inside));

  cp_kg_treelet_disabled :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage5_treelet && clamped4_r == '0 && |(~check_enabled & check_owned & check_inside));

  cp_kg_treelet_other_owner :
  cover property (@(posedge i_clk) disable iff (in_reset)
      stage5_treelet && clamped4_r == '0 && |(check_enabled & ~check_owned & check_inside));

`endif

endmodule
