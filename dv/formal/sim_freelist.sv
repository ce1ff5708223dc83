// Random-stimulus run of the free-list proof rules, every slot tracked
module sim_freelist
  import ath_pkg::*;
#(
    parameter  int unsigned SLOTS       = N_SLOTS,
    parameter  int unsigned OFFER_BOUND = 3,
    parameter  int unsigned CYCLES      = 100000,
    localparam int unsigned SLOT_ID_W   = $clog2(SLOTS),
    localparam int unsigned FREE_CNT_W  = SLOT_ID_W + 1
);

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic draining = 1'b0;
  logic refill = 1'b0;

  logic free_valid;
  logic [SLOT_ID_W-1:0] free_slot;
  logic alloc_ready;
  logic alloc_valid;
  logic [SLOT_ID_W-1:0] alloc_slot;
  logic [FREE_CNT_W-1:0] free_count;
  logic alloc;

  logic [SLOTS-1:0] held_map;
  int unsigned held;
  logic [SLOT_ID_W-1:0] held_list[$];
  int unsigned offer_wait = 0;
  int unsigned allocs = 0;
  int unsigned frees = 0;

  always #5 clk = ~clk;

  assign alloc = alloc_valid && alloc_ready;

  ath_freelist #(
      .SLOTS(SLOTS)
  ) u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_free_valid (free_valid),
      .i_free_slot  (free_slot),
      .o_alloc_valid(alloc_valid),
      .i_alloc_ready(alloc_ready),
      .o_alloc_slot (alloc_slot),
      .o_count      (free_count)
  );

  // Slots outside the list, and a dispatch model that frees them in random order
  always_ff @(posedge clk) begin
    int unsigned pick;
    if (!rst_n) begin
      held_map <= '0;
      held = 0;
      held_list.delete();
      free_valid <= 1'b0;
      alloc_ready <= 1'b0;
    end else begin
      if (alloc) begin
        held_map[alloc_slot] <= 1'b1;
        held_list.push_back(alloc_slot);
        allocs <= allocs + 1;
      end
      if (free_valid) begin
        held_map[free_slot] <= 1'b0;
        frees <= frees + 1;
      end
      held = held + 32'(alloc) - 32'(free_valid);

      free_valid <= 1'b0;
      if (held_list.size() != 0 && !refill && (draining || $urandom_range(2) != 0)) begin
        pick = $urandom_range(held_list.size() - 1);
        free_valid <= 1'b1;
        free_slot <= held_list[pick];
        held_list.delete(pick);
      end
      alloc_ready <= refill || (!draining && $urandom_range(1) == 0);
    end
  end

  // Cycles without an offer while slots are free
  always_ff @(posedge clk) begin
    if (!rst_n || alloc_valid || free_count == '0) begin
      offer_wait <= 0;
    end else begin
      offer_wait <= offer_wait + 1;
    end
  end

  // Input rules
  m_free_held :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> held_map[free_slot]);

  // Conservation
  p_conserved :
  assert property (@(posedge clk) disable iff (!rst_n) 32'(free_count) + held == SLOTS);
  p_no_empty_alloc :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid |-> free_count != '0);
  p_no_duplicate :
  assert property (@(posedge clk) disable iff (!rst_n) alloc |-> !held_map[alloc_slot]);
  p_alloc_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      alloc_valid && !alloc_ready |=> alloc_valid && $stable(alloc_slot));
  p_offered :
  assert property (@(posedge clk) disable iff (!rst_n) offer_wait <= OFFER_BOUND);

  // Room for every free
  p_word_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      u_dut.word_done |-> !u_dut.word_valid_r || u_dut.wr_issue);
  p_cache_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_dut.cache_cnt_r) + 32'(u_dut.fill_cnt) <= u_dut.CACHE_DEPTH + 32'(u_dut.pop_cache));
  p_fifo_room :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(u_dut.words_r) <= u_dut.N_BANKS * u_dut.BANK_DEPTH);

  // Random traffic, then every slot freed and allocated again to show none was lost
  initial begin
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    draining <= 1'b1;
    wait (held == 0 && held_list.size() == 0 && !free_valid);
    repeat (20) @(posedge clk);
    draining <= 1'b0;
    refill <= 1'b1;
    @(posedge clk);
    wait (free_count == '0);
    repeat (2) @(posedge clk);
    $display("sim_freelist SLOTS=%0d: %0d allocations, %0d frees, %0d slots held at the end", SLOTS, allocs, frees, held);
    if (held != SLOTS || held_map != '1) begin
      $fatal(1, "sim_freelist: a slot was lost");
    end
    $finish;
  end

endmodule
