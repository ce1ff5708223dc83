// Run memory: the two key banks, the read scheduler and the eight leaf buffers of the tree.
// Rungen fills bank 0 with runs of 16, pass 1 merges them eight at a time into runs of 128 in
// bank 1, and pass 2 merges those onto the output. One bank read per cycle refills a leaf
// buffer, and the root output is routed by a small FIFO of pass destinations pushed when each
// pass starts.
module ath_runmem
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // bank 0 fill
    input logic i_fill_valid,
    output logic o_fill_ready,
    input sort_elem_t i_fill_data,
    // pass sequencing
    input logic i_bank0_open,
    input logic i_pass1_start,
    input logic i_pass2_start,
    output logic o_bank0_written,
    output logic o_pass1_read_done,
    output logic o_pass1_write_done,
    output logic o_pass2_read_done,
    // merge tree leaves
    output logic [MERGE_WAYS-1:0] o_leaf_valid,
    input logic [MERGE_WAYS-1:0] i_leaf_ready,
    output merge_elem_t o_leaf_data[MERGE_WAYS],
    // merge tree root
    input logic i_root_valid,
    output logic o_root_ready,
    input merge_elem_t i_root_data,
    // pass-2 output
    output logic o_out_valid,
    input logic i_out_ready,
    output sort_elem_t o_out_data
);

  localparam int unsigned ADDR_W = $clog2(BATCH_MAX);
  localparam int unsigned LEAF_W = $clog2(MERGE_WAYS);
  localparam int unsigned PASS1_RUN_W = $clog2(PASS1_RUN_LEN);
  localparam int unsigned GROUP_W = ADDR_W - PASS1_RUN_W;
  localparam int unsigned ELEM_W = $bits(merge_elem_t);
  localparam int unsigned OUT_W = $bits(sort_elem_t);
  localparam int unsigned DEST_DEPTH = 2;
  localparam int unsigned DEST_CNT_W = $clog2(DEST_DEPTH + 1);

  // A pop frees a credit at the next edge, the pick registers the bank address, the bank
  // answers a cycle later, the data is registered and then pushed. That loop is five cycles
  // from a pop to the refilled entry, so five entries let one leaf drain every cycle.
  localparam int unsigned LEAF_DEPTH = 5;
  localparam int unsigned CREDIT_W = $clog2(LEAF_DEPTH + 1);

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [LEAF_W-1:0] leaf_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  typedef struct packed {
    logic   pass2;
    group_t last_group;
  } dest_t;

  localparam int unsigned DEST_W = $bits(dest_t);

  // Fill
  logic fill_fire;
  addr_t fill_addr_r;
  addr_t bank0_last_r;

  // Pass jobs
  logic job_start;
  addr_t start_last;
  addr_t pass1_last_r;
  logic reads_done;
  logic job_pass2;
  // Read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  addr_t job_last;
  /* verilator lint_on UNUSEDSIGNAL */

  // Leaves
  credit_t leaf_count[MERGE_WAYS];
  logic [MERGE_WAYS-1:0] leaf_mark;
  logic [MERGE_WAYS-1:0] leaf_pop;
  logic [MERGE_WAYS-1:0] leaf_push;
  // Read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic [MERGE_WAYS-1:0] leaf_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  merge_elem_t leaf_push_data[MERGE_WAYS];
  logic [ELEM_W-1:0] leaf_pop_data[MERGE_WAYS];
  logic [MERGE_WAYS-1:0] leaf_valid;

  // Pick
  logic pick_valid;
  logic pick_bank0;
  logic pick_bank1;
  addr_t pick_addr;
  leaf_t pick_leaf;
  logic pick_last;

  // Read pipeline: bank access, bank data, registered data
  logic rd_access_valid_r;
  logic rd_access_bank1_r;
  leaf_t rd_access_leaf_r;
  logic rd_access_last_r;
  logic rd_data_valid_r;
  logic rd_data_bank1_r;
  leaf_t rd_data_leaf_r;
  logic rd_data_last_r;
  logic rd_push_valid_r;
  leaf_t rd_push_leaf_r;
  logic rd_push_last_r;
  pair_t rd_push_pair_r;

  // Banks
  logic bank0_ce_r;
  logic bank0_we_r;
  addr_t bank0_addr_r;
  pair_t bank0_wdata_r;
  pair_t bank0_rdata;
  logic bank1_ce_r;
  logic bank1_we_r;
  addr_t bank1_addr_r;
  pair_t bank1_wdata_r;
  pair_t bank1_rdata;

  // Root routing
  // Read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic dest_push_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dest_valid;
  logic [DEST_W-1:0] dest_pop_data;
  dest_t dest;
  dest_t dest_push_data;
  // Read only by the assertions
  /* verilator lint_off UNUSEDSIGNAL */
  logic [DEST_CNT_W-1:0] dest_count;
  /* verilator lint_on UNUSEDSIGNAL */
  logic dest_pop;
  logic root_fire;
  logic root_write;
  group_t root_group_r;
  addr_t bank1_wr_addr_r;
  logic write_done_r;
  logic slice_valid;
  logic slice_ready;
  sort_elem_t slice_data;
  logic out_valid;
  logic [OUT_W-1:0] out_data;

  // Fill handshake
  assign o_fill_ready = i_rst_n && i_bank0_open;
  assign fill_fire = i_fill_valid && o_fill_ready;
  assign o_bank0_written = fill_fire && i_fill_data.batch_last;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fill_addr_r  <= '0;
      bank0_last_r <= '0;
    end else if (fill_fire) begin
      fill_addr_r <= i_fill_data.batch_last ? '0 : fill_addr_r + 1'b1;
      if (i_fill_data.batch_last) begin
        bank0_last_r <= fill_addr_r;
      end
    end
  end

  // Pass starts
  assign job_start = i_pass1_start || i_pass2_start;
  assign start_last = i_pass2_start ? pass1_last_r : bank0_last_r;
  assign o_pass1_read_done = i_rst_n && reads_done && !job_pass2;
  assign o_pass2_read_done = i_rst_n && reads_done && job_pass2;
  assign pick_bank0 = pick_valid && !job_pass2;
  assign pick_bank1 = pick_valid && job_pass2;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass1_last_r <= '0;
    end else if (i_pass1_start) begin
      pass1_last_r <= bank0_last_r;
    end
  end

  ath_runmem_sched #(
      .LEAF_DEPTH(LEAF_DEPTH)
  ) u_sched (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_pass1_start(i_pass1_start),
      .i_pass2_start(i_pass2_start),
      .i_start_last (start_last),
      .i_leaf_pop   (leaf_pop),
      .i_leaf_count (leaf_count),
      .o_leaf_mark  (leaf_mark),
      .o_pick_valid (pick_valid),
      .o_pick_addr  (pick_addr),
      .o_pick_leaf  (pick_leaf),
      .o_pick_last  (pick_last),
      .o_reads_done (reads_done),
      .o_job_pass2  (job_pass2),
      .o_job_last   (job_last)
  );


  // Read pipeline control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_access_valid_r <= 1'b0;
      rd_data_valid_r   <= 1'b0;
      rd_push_valid_r   <= 1'b0;
    end else begin
      rd_access_valid_r <= pick_valid;
      rd_data_valid_r   <= rd_access_valid_r;
      rd_push_valid_r   <= rd_data_valid_r;
    end
  end

  // Read pipeline tags and data
  always_ff @(posedge i_clk) begin
    if (pick_valid) begin
      rd_access_bank1_r <= job_pass2;
      rd_access_leaf_r  <= pick_leaf;
      rd_access_last_r  <= pick_last;
    end
    if (rd_access_valid_r) begin
      rd_data_bank1_r <= rd_access_bank1_r;
      rd_data_leaf_r  <= rd_access_leaf_r;
      rd_data_last_r  <= rd_access_last_r;
    end
    if (rd_data_valid_r) begin
      rd_push_leaf_r <= rd_data_leaf_r;
      rd_push_last_r <= rd_data_last_r;
      rd_push_pair_r <= rd_data_bank1_r ? bank1_rdata : bank0_rdata;
    end
  end

  // Leaf buffers
  for (genvar leaf = 0; leaf < MERGE_WAYS; leaf++) begin : g_leaf_buffer
    assign leaf_push[leaf] = (rd_push_valid_r && (rd_push_leaf_r == leaf_t'(leaf))) ||
        leaf_mark[leaf];
    assign o_leaf_valid[leaf] = i_rst_n && leaf_valid[leaf];
    assign leaf_pop[leaf] = o_leaf_valid[leaf] && i_leaf_ready[leaf];
    assign o_leaf_data[leaf] = merge_elem_t'(leaf_pop_data[leaf]);

    always_comb begin
      leaf_push_data[leaf].empty = leaf_mark[leaf];
      leaf_push_data[leaf].run_last = leaf_mark[leaf] || rd_push_last_r;
      leaf_push_data[leaf].pair = rd_push_pair_r;
    end

    ath_fifo #(
        .WIDTH(ELEM_W),
        .DEPTH(LEAF_DEPTH)
    ) u_leaf_buffer (
        .i_clk       (i_clk),
        .i_rst_n     (i_rst_n),
        .i_push_valid(leaf_push[leaf]),
        .o_push_ready(leaf_push_ready[leaf]),
        .i_push_data (leaf_push_data[leaf]),
        .o_pop_valid (leaf_valid[leaf]),
        .i_pop_ready (i_leaf_ready[leaf]),
        .o_pop_data  (leaf_pop_data[leaf]),
        .o_count     (leaf_count[leaf])
    );
  end

  // Bank 0: fill writes, pass-1 reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank0_ce_r <= 1'b0;
      bank0_we_r <= 1'b0;
    end else begin
      bank0_ce_r <= fill_fire || pick_bank0;
      bank0_we_r <= fill_fire;
    end
  end

  always_ff @(posedge i_clk) begin
    if (fill_fire) begin
      bank0_addr_r  <= fill_addr_r;
      bank0_wdata_r <= i_fill_data.pair;
    end else if (pick_bank0) begin
      bank0_addr_r <= pick_addr;
    end
  end

  ath_spram #(
      .DEPTH(BATCH_MAX),
      .WIDTH(PAIR_W)
  ) u_bank0 (
      .i_clk  (i_clk),
      .i_ce   (bank0_ce_r),
      .i_we   (bank0_we_r),
      .i_addr (bank0_addr_r),
      .i_wdata(bank0_wdata_r),
      .o_rdata(bank0_rdata)
  );

  // Bank 1: pass-1 writes, pass-2 reads
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      bank1_ce_r <= 1'b0;
      bank1_we_r <= 1'b0;
    end else begin
      bank1_ce_r <= root_write || pick_bank1;
      bank1_we_r <= root_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (root_write) begin
      bank1_addr_r  <= bank1_wr_addr_r;
      bank1_wdata_r <= i_root_data.pair;
    end else if (pick_bank1) begin
      bank1_addr_r <= pick_addr;
    end
  end

  ath_spram #(
      .DEPTH(BATCH_MAX),
      .WIDTH(PAIR_W)
  ) u_bank1 (
      .i_clk  (i_clk),
      .i_ce   (bank1_ce_r),
      .i_we   (bank1_we_r),
      .i_addr (bank1_addr_r),
      .i_wdata(bank1_wdata_r),
      .o_rdata(bank1_rdata)
  );

  // Pass destinations in tree order
  assign dest_push_data.pass2 = i_pass2_start;
  assign dest_push_data.last_group = i_pass2_start ? '0 : start_last[ADDR_W-1-:GROUP_W];
  assign dest = dest_t'(dest_pop_data);

  ath_fifo #(
      .WIDTH(DEST_W),
      .DEPTH(DEST_DEPTH)
  ) u_dest (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(job_start),
      .o_push_ready(dest_push_ready),
      .i_push_data (dest_push_data),
      .o_pop_valid (dest_valid),
      .i_pop_ready (dest_pop),
      .o_pop_data  (dest_pop_data),
      .o_count     (dest_count)
  );

  // Root handshake
  assign o_root_ready = i_rst_n && dest_valid && (!dest.pass2 || slice_ready);
  assign root_fire = i_root_valid && o_root_ready;
  assign root_write = root_fire && !dest.pass2 && !i_root_data.empty;
  assign dest_pop = root_fire && i_root_data.run_last && (root_group_r == dest.last_group);
  assign o_pass1_write_done = i_rst_n && write_done_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      root_group_r    <= '0;
      bank1_wr_addr_r <= '0;
      write_done_r    <= 1'b0;
    end else begin
      if (root_fire && i_root_data.run_last) begin
        root_group_r <= dest_pop ? '0 : root_group_r + 1'b1;
      end
      if (root_write) begin
        bank1_wr_addr_r <= dest_pop ? '0 : bank1_wr_addr_r + 1'b1;
      end
      write_done_r <= dest_pop && !dest.pass2;
    end
  end

  // Pass-2 output slice
  assign slice_valid = i_root_valid && dest_valid && dest.pass2;
  assign slice_data.batch_last = i_root_data.run_last;
  assign slice_data.pair = i_root_data.pair;
  assign o_out_valid = i_rst_n && out_valid;
  assign o_out_data = sort_elem_t'(out_data);

  ath_reg_slice #(
      .WIDTH(OUT_W)
  ) u_out_slice (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(slice_valid),
      .o_ready(slice_ready),
      .i_data (slice_data),
      .o_valid(out_valid),
      .i_ready(i_out_ready),
      .o_data (out_data)
  );

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  // While the output is held, small batches can finish pass 1 behind a batch tail that sits in
  // the output slice, so up to three batches lie between pass-2 start and output. We queue
  // their last addresses rather than keep one.
  localparam int unsigned PASS2_LAST_DEPTH = 4;
  localparam int unsigned PASS2_LAST_PTR_W = $clog2(PASS2_LAST_DEPTH);

  logic out_fire;
  logic out_batch_end;
  logic [BATCH_LEN_W-1:0] pass1_reads_r;
  logic [BATCH_LEN_W-1:0] pass2_reads_r;
  logic [BATCH_LEN_W-1:0] pass2_outs_r;
  addr_t pass2_last_r[PASS2_LAST_DEPTH];
  logic [PASS2_LAST_PTR_W-1:0] pass2_last_wr_r;
  logic [PASS2_LAST_PTR_W-1:0] pass2_last_rd_r;
  logic [PASS2_LAST_PTR_W:0] pass2_last_count_r;
  key_t bank1_prev_key_r;
  key_t out_prev_key_r;
  logic out_first_r;
  logic [PASS1_RUN_W-1:0] leaf_run_count_r[MERGE_WAYS];
  logic rd_push_bank1_r;

  assign out_fire = o_out_valid && i_out_ready;
  assign out_batch_end = out_fire && o_out_data.batch_last;

  // Element counts and previous keys
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass1_reads_r <= '0;
      pass2_reads_r <= '0;
      pass2_outs_r  <= '0;
      out_first_r   <= 1'b1;
    end else begin
      if (i_pass1_start) begin
        pass1_reads_r <= '0;
      end else if (pick_bank0) begin
        pass1_reads_r <= pass1_reads_r + 1'b1;
      end
      if (i_pass2_start) begin
        pass2_reads_r <= '0;
      end else if (pick_bank1) begin
        pass2_reads_r <= pass2_reads_r + 1'b1;
      end
      if (out_fire) begin
        pass2_outs_r <= o_out_data.batch_last ? '0 : pass2_outs_r + 1'b1;
        out_first_r  <= o_out_data.batch_last;
      end
    end
  end

  // Last addresses of the batches between pass-2 start and output
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pass2_last_wr_r <= '0;
      pass2_last_rd_r <= '0;
      pass2_last_count_r <= '0;
    end else begin
      if (i_pass2_start) begin
        pass2_last_wr_r <= pass2_last_wr_r + 1'b1;
      end
      if (out_batch_end) begin
        pass2_last_rd_r <= pass2_last_rd_r + 1'b1;
      end
      pass2_last_count_r <= pass2_last_count_r + i_pass2_start - out_batch_end;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_pass2_start) begin
      pass2_last_r[pass2_last_wr_r] <= pass1_last_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (root_write) begin
      bank1_prev_key_r <= i_root_data.pair.key;
    end
    if (out_fire) begin
      out_prev_key_r <= o_out_data.pair.key;
    end
    if (rd_data_valid_r) begin
      rd_push_bank1_r <= rd_data_bank1_r;
    end
  end

  for (genvar leaf = 0; leaf < MERGE_WAYS; leaf++) begin : g_leaf_check
    // Stall tracked by hand, because $stable of an unpacked array element misbehaves here
    logic stall_r;
    logic [ELEM_W-1:0] stall_head_r;

    always_ff @(posedge i_clk) begin
      stall_r <= i_rst_n && o_leaf_valid[leaf] && !i_leaf_ready[leaf];
      stall_head_r <= leaf_pop_data[leaf];
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        leaf_run_count_r[leaf] <= '0;
      end else if (rd_push_valid_r && (rd_push_leaf_r == leaf_t'(leaf))) begin
        leaf_run_count_r[leaf] <= rd_push_last_r ? '0 : leaf_run_count_r[leaf] + 1'b1;
      end
    end

    a_leaf_stable :
    assert property (@(posedge i_clk) disable iff (in_reset)
        stall_r |-> o_leaf_valid[leaf] && leaf_pop_data[leaf] == stall_head_r);
    a_leaf_push_room :
    assert property (@(posedge i_clk) disable iff (in_reset)
        leaf_push[leaf] |-> leaf_push_ready[leaf]);
    a_leaf_run_bound :
    assert property (@(posedge i_clk) disable iff (in_reset)
        rd_push_valid_r && rd_push_leaf_r == leaf_t'(leaf) && !rd_push_last_r |->
        leaf_run_count_r[leaf] < (rd_push_bank1_r ? PASS1_RUN_W'(PASS1_RUN_LEN - 1) :
                                                     PASS1_RUN_W'(RUN_LEN - 1)));
  end

  // Handshakes
  a_fill_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_fill_valid && !o_fill_ready |=> i_fill_valid && $stable(
      i_fill_data
  ));
  a_root_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_root_valid && !o_root_ready |=> i_root_valid && $stable(
      i_root_data
  ));
  a_out_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_out_valid && !i_out_ready |=> o_out_valid && $stable(
      o_out_data
  ));

  // One access per bank
  a_bank0_one_access :
  assert property (@(posedge i_clk) disable iff (in_reset) !(fill_fire && pick_bank0));
  a_bank1_one_access :
  assert property (@(posedge i_clk) disable iff (in_reset) !(root_write && pick_bank1));

  // Sequencing
  a_fill_length :
  assert property (@(posedge i_clk) disable iff (in_reset)
      fill_fire && !i_fill_data.batch_last |-> fill_addr_r != addr_t'(BATCH_MAX - 1));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (in_reset) job_start |-> dest_push_ready);
  a_root_has_dest :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_root_valid |-> dest_valid && dest_count != '0);
  a_root_not_empty :
  assert property (@(posedge i_clk) disable iff (in_reset) root_fire |-> !i_root_data.empty);

  // Reads equal writes per pass
  a_pass1_reads :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pass1_read_done |-> pass1_reads_r == BATCH_LEN_W'(job_last) + 1'b1);
  a_pass1_writes :
  assert property (@(posedge i_clk) disable iff (in_reset)
      root_write && dest_pop |-> bank1_wr_addr_r == pass1_last_r);
  a_pass2_reads :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_pass2_read_done |-> pass2_reads_r == BATCH_LEN_W'(job_last) + 1'b1);
  a_pass2_last_room :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_pass2_start |-> pass2_last_count_r < (PASS2_LAST_PTR_W + 1)'(PASS2_LAST_DEPTH));
  a_pass2_outs :
  assert property (@(posedge i_clk) disable iff (in_reset)
      out_fire |-> pass2_last_count_r != '0 && o_out_data.batch_last ==
      (pass2_outs_r == BATCH_LEN_W'(pass2_last_r[pass2_last_rd_r])));

  // Run bounds and order
  a_bank1_run_last :
  assert property (@(posedge i_clk) disable iff (in_reset)
      root_write |-> i_root_data.run_last ==
      ((&bank1_wr_addr_r[PASS1_RUN_W-1:0]) || bank1_wr_addr_r == pass1_last_r));
  a_bank1_sorted :
  assert property (@(posedge i_clk) disable iff (in_reset)
      root_write && bank1_wr_addr_r[PASS1_RUN_W-1:0] != '0 |->
      i_root_data.pair.key >= bank1_prev_key_r);
  a_out_sorted :
  assert property (@(posedge i_clk) disable iff (in_reset)
      out_fire && !out_first_r |-> o_out_data.pair.key >= out_prev_key_r);

`endif

endmodule
