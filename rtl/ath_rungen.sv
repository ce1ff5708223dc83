// Run generator: four cascaded 2:1 merge stages that turn the arrival stream into sorted
// runs of 16, aligned from the batch start, at one pair per cycle. A batch-last flag makes
// every stage close its partial runs, so the last run of a batch can be shorter.
module ath_rungen
  import ath_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_valid,
    output logic       o_ready,
    input  sort_elem_t i_data,
    output logic       o_valid,
    input  logic       i_ready,
    output sort_elem_t o_data
);

  localparam int unsigned N_STAGES = $clog2(RUN_LEN);

  logic       stage_valid [N_STAGES+1];
  logic       stage_ready [N_STAGES+1];
  sort_elem_t stage_data  [N_STAGES+1];
  logic       out_valid_r;
  sort_elem_t out_data_r;

  // Input, quiet in reset
  assign stage_valid[0] = i_valid;
  assign stage_data[0] = i_data;
  assign o_ready = i_rst_n && stage_ready[0];

  // Merge stages, runs of 1, 2, 4 and 8 in
  for (genvar stage = 0; stage < N_STAGES; stage++) begin : g_stage
    ath_rungen_stage #(
        .RUN_IN(2 ** stage)
    ) u_stage (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_valid(stage_valid[stage]),
        .o_ready(stage_ready[stage]),
        .i_data (stage_data[stage]),
        .o_valid(stage_valid[stage+1]),
        .i_ready(stage_ready[stage+1]),
        .o_data (stage_data[stage+1])
    );
  end

  // Output register toward bank 0
  assign stage_ready[N_STAGES] = !out_valid_r || i_ready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      out_valid_r <= 1'b0;
    end else if (stage_ready[N_STAGES]) begin
      out_valid_r <= stage_valid[N_STAGES];
    end
  end

  always_ff @(posedge i_clk) begin
    if (stage_valid[N_STAGES] && stage_ready[N_STAGES]) begin
      out_data_r <= stage_data[N_STAGES];
    end
  end

  assign o_valid = i_rst_n && out_valid_r;
  assign o_data  = out_data_r;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  localparam int unsigned RUN_POS_W = $clog2(RUN_LEN);
  localparam int unsigned LEN_FIFO_DEPTH = 64;
  localparam int unsigned LEN_PTR_W = $clog2(LEN_FIFO_DEPTH);

  logic in_fire;
  logic out_fire;
  logic [RUN_POS_W-1:0] run_pos_r;
  logic [KEY_W-1:0] prev_key_r;
  logic [BATCH_LEN_W:0] in_len_r;
  logic [BATCH_LEN_W:0] out_len_r;
  logic [BATCH_LEN_W:0] len_fifo_r[LEN_FIFO_DEPTH];
  logic [LEN_PTR_W-1:0] len_wr_r;
  logic [LEN_PTR_W-1:0] len_rd_r;
  logic [LEN_PTR_W:0] len_count_r;

  assign in_fire  = i_valid && o_ready;
  assign out_fire = o_valid && i_ready;

  // Aligned run position and batch lengths, checker state only
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_pos_r <= '0;
      in_len_r <= '0;
      out_len_r <= '0;
      len_wr_r <= '0;
      len_rd_r <= '0;
      len_count_r <= '0;
    end else begin
      if (out_fire) begin
        prev_key_r <= o_data.pair.key;
        run_pos_r  <= o_data.batch_last ? '0 : run_pos_r + 1'b1;
        out_len_r  <= o_data.batch_last ? '0 : out_len_r + 1'b1;
        if (o_data.batch_last) begin
          len_rd_r <= len_rd_r + 1'b1;
        end
      end
      if (in_fire) begin
        in_len_r <= i_data.batch_last ? '0 : in_len_r + 1'b1;
        if (i_data.batch_last) begin
          len_fifo_r[len_wr_r] <= in_len_r + 1'b1;
          len_wr_r <= len_wr_r + 1'b1;
        end
      end
      len_count_r <= len_count_r + (in_fire && i_data.batch_last) - (out_fire && o_data.batch_last);
    end
  end

  a_in_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_valid && !o_ready |=> i_valid && $stable(
      i_data
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ));
  a_run_sorted :
  assert property (@(posedge i_clk) disable iff (in_reset)
      out_fire && (run_pos_r != '0) |-> o_data.pair.key >= prev_key_r);
  a_batch_len_max :
  assert property (@(posedge i_clk) disable iff (in_reset)
      in_fire |-> in_len_r < (BATCH_LEN_W + 1)'(BATCH_MAX));
  a_batch_count :
  assert property (@(posedge i_clk) disable iff (in_reset)
      out_fire && o_data.batch_last |->
      len_count_r != '0 && len_fifo_r[len_rd_r] == out_len_r + 1'b1);
  a_out_within_batch :
  assert property (@(posedge i_clk) disable iff (in_reset)
      out_fire && len_count_r != '0 |-> out_len_r < len_fifo_r[len_rd_r]);
  a_out_behind_in :
  assert property (@(posedge i_clk) disable iff (in_reset)
      out_fire && len_count_r == '0 |-> out_len_r < in_len_r);
  a_len_fifo_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      len_count_r < (LEN_PTR_W + 1)'(LEN_FIFO_DEPTH));
`endif

endmodule
