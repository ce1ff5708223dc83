// Formal harness of the ingest free list
// HELD_START is the number of slots the harness holds when reset ends. It must match the
// seed counter start that the proof script sets, because the free list has no size
// parameter and a proof from the true reset never leaves the seed phase.
module fv_freelist
  import ath_pkg::*;
#(
    parameter int unsigned HELD_START = 0
) (
    input logic  i_clk,
    input logic  i_free_valid,
    input slot_t i_free_slot,
    input logic  i_alloc_ready,
    input slot_t i_tracked
);

  logic init_r = 1'b1;
  logic rst_n;
  slot_t tracked;
  slot_t tracked_r;

  logic alloc_valid;
  slot_t alloc_slot;
  logic [COUNT_W-1:0] free_count;
  logic alloc;

  logic [COUNT_W-1:0] held_r;
  logic tracked_held_r;
  logic alloc_stall_r;
  slot_t alloc_slot_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    tracked_r <= tracked;
  end

  assign tracked = i_tracked;

  assign rst_n = !init_r;
  assign alloc = alloc_valid && i_alloc_ready;

  ath_freelist u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (rst_n),
      .i_free_valid (i_free_valid),
      .i_free_slot  (i_free_slot),
      .o_alloc_valid(alloc_valid),
      .i_alloc_ready(i_alloc_ready),
      .o_alloc_slot (alloc_slot),
      .o_count      (free_count)
  );

  // Slots outside the list
  always_ff @(posedge i_clk) begin
    if (!rst_n) begin
      held_r <= COUNT_W'(HELD_START);
      tracked_held_r <= 32'(tracked) < HELD_START;
      alloc_stall_r <= 1'b0;
    end else begin
      held_r <= held_r + COUNT_W'(alloc) - COUNT_W'(i_free_valid);
      if (alloc && alloc_slot == tracked) begin
        tracked_held_r <= 1'b1;
      end else if (i_free_valid && i_free_slot == tracked) begin
        tracked_held_r <= 1'b0;
      end
      alloc_stall_r <= alloc_valid && !i_alloc_ready;
    end
    alloc_slot_r <= alloc_slot;
  end

  // Dispatch frees only slots it holds
  always_comb begin
    if (rst_n) begin
      m_tracked_held : assume (tracked == tracked_r);
      m_free_held : assume (!i_free_valid || held_r != '0);
      m_free_tracked : assume (!i_free_valid || i_free_slot != tracked || tracked_held_r);
    end
  end

  always_comb begin
    if (rst_n) begin
      p_conserved : assert (32'(free_count) + 32'(held_r) == N_SLOTS);
      p_no_empty_alloc : assert (!alloc_valid || free_count != '0);
      p_no_duplicate : assert (!alloc || alloc_slot != tracked || !tracked_held_r);
      p_alloc_held : assert (!alloc_stall_r || (alloc_valid && alloc_slot == alloc_slot_r));
    end
  end

  // Traffic
  always_comb begin
    if (rst_n) begin
      c_macro_read : cover (!tracked_held_r && u_dut.rd_pipe_r[1] && (u_dut.rd_word[0] == tracked
          || u_dut.rd_word[1] == tracked || u_dut.rd_word[2] == tracked));
    end
  end

endmodule
