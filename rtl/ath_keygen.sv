// Key generator: turns a ray's origin into a 35-bit sort key in four pipeline stages.
// Each coordinate is scaled by 2^-e with a right shifter on the float's mantissa, floored
// with a sticky-bit correction for negative values, offset by the context base and clamped
// to a 10-bit cell. Close markers ride the same pipeline with no key work.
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
    output logic o_valid,
    input logic i_ready,
    output kg_out_t o_data
);

  localparam int unsigned N_AXES = 3;
  localparam int unsigned N_STAGES = 4;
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

  typedef struct packed {
    logic marker;
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
    slot_t slot;
    logic nan;
    logic [OCTANT_W-1:0] octant;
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

  logic [N_STAGES-1:0] valid_r;
  logic [N_STAGES-1:0] stage_ready;

  tag_t tag1_r;
  tag_t tag2_r;
  tag_t tag3_r;
  logic [EXP_W-1:0] exp1_r;
  unpacked_t [N_AXES-1:0] axis1_nxt;
  unpacked_t [N_AXES-1:0] axis1_r;
  shifted_t [N_AXES-1:0] axis2_nxt;
  shifted_t [N_AXES-1:0] axis2_r;
  logic [N_AXES-1:0][SUM_W-1:0] sum3_nxt;
  logic [N_AXES-1:0][SUM_W-1:0] sum3_r;
  kg_out_t out_nxt;
  kg_out_t out_r;

  logic [FLOAT_W-1:0] origin[N_AXES];
  tag_t tag_in;

  // Handshake
  // Each stage moves when its successor has room, so bubbles collapse. The ready chain is
  // four gates from i_ready and never reaches o_valid.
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

  // Stage 1: unpack and classify
  assign origin[0] = i_data.origin_x;
  assign origin[1] = i_data.origin_y;
  assign origin[2] = i_data.origin_z;

  assign tag_in = '{
          marker: i_data.marker,
          cause: i_data.cause,
          ctx: i_data.ctx,
          slot: i_data.slot,
          nan: i_data.nan,
          octant: {i_data.dir_x[FLOAT_W-1], i_data.dir_y[FLOAT_W-1], i_data.dir_z[FLOAT_W-1]}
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

  always_ff @(posedge i_clk) begin
    if (stage_ready[0] && i_valid) begin
      tag1_r  <= tag_in;
      exp1_r  <= i_ctx_exp[i_data.ctx];
      axis1_r <= axis1_nxt;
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

  always_ff @(posedge i_clk) begin
    if (stage_ready[1] && valid_r[0]) begin
      tag2_r  <= tag1_r;
      axis2_r <= axis2_nxt;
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

  always_ff @(posedge i_clk) begin
    if (stage_ready[2] && valid_r[1]) begin
      tag3_r <= tag2_r;
      sum3_r <= sum3_nxt;
    end
  end

  // Stage 4: clamp, interleave and key assembly
  always_comb begin
    cell_t cells[N_AXES];
    logic [MORTON_W-1:0] morton;

    for (int axis = 0; axis < N_AXES; axis++) begin
      if (sum3_r[axis][SUM_W-1]) begin
        cells[axis] = '0;
      end else if (|sum3_r[axis][SUM_W-2:CELL_W]) begin
        cells[axis] = CELL_MAX;
      end else begin
        cells[axis] = sum3_r[axis][CELL_W-1:0];
      end
    end

    for (int bit_index = 0; bit_index < CELL_W; bit_index++) begin
      morton[3*bit_index+2] = cells[0][bit_index];
      morton[3*bit_index+1] = cells[1][bit_index];
      morton[3*bit_index]   = cells[2][bit_index];
    end

    out_nxt = '0;
    out_nxt.marker = tag3_r.marker;
    out_nxt.cause = tag3_r.cause;
    out_nxt.ctx = tag3_r.ctx;
    if (!tag3_r.marker) begin
      out_nxt.nan = tag3_r.nan;
      out_nxt.pair.slot = tag3_r.slot;
      out_nxt.pair.key.ctx = tag3_r.ctx;
      if (tag3_r.nan) begin
        out_nxt.pair.key.octant = '1;
        out_nxt.pair.key.morton = '1;
      end else begin
        out_nxt.pair.key.octant = tag3_r.octant;
        out_nxt.pair.key.morton = morton;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_ready[3] && valid_r[2]) begin
      out_r <= out_nxt;
    end
  end

`ifndef SYNTHESIS

  a_out_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));

  a_in_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !$isunknown({i_valid, o_valid}));

  a_out_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid |-> !$isunknown(o_data));

  a_ctx_known :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_valid && o_ready |-> !$isunknown(
      i_data.ctx
  ));

`endif

endmodule
