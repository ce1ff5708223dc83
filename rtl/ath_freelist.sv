// Free slot list. After reset a seed counter hands out slots 0 to SLOTS - 1 in order. Freed slots
// gather in flip-flops three at a time and go as one word into a FIFO kept in three single-port
// macros, word n in macro n mod 3, and a small pop cache is refilled a word at a time from it.
// A read always wins its macro and a word write that meets it waits one cycle, which is safe
// because the next read goes to the next macro. While the FIFO is empty, freed slots skip the
// macros and go straight into the pop cache.
module ath_freelist
  import ath_pkg::*;
#(
    parameter  int unsigned SLOTS      = N_SLOTS,
    localparam int unsigned SLOT_ID_W  = $clog2(SLOTS),
    localparam int unsigned FREE_CNT_W = SLOT_ID_W + 1
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    input  logic                  i_free_valid,
    input  logic [ SLOT_ID_W-1:0] i_free_slot,
    output logic                  o_alloc_valid,
    input  logic                  i_alloc_ready,
    output logic [ SLOT_ID_W-1:0] o_alloc_slot,
    output logic [FREE_CNT_W-1:0] o_count
);

  localparam int unsigned WORD_SLOTS = 3;
  localparam int unsigned N_BANKS = 3;
  localparam int unsigned FIFO_WORDS = (SLOTS + WORD_SLOTS - 1) / WORD_SLOTS;
  localparam int unsigned BANK_DEPTH = 2 ** $clog2((FIFO_WORDS + N_BANKS - 1) / N_BANKS);
  localparam int unsigned WORD_W = WORD_SLOTS * SLOT_ID_W;
  // Words are padded to an even width, which gives the 256 x 34 macro of the default build
  localparam int unsigned BANK_W = WORD_W + WORD_W % 2;
  localparam int unsigned BANK_ADDR_W = $clog2(BANK_DEPTH);
  localparam int unsigned BANK_SEL_W = 2;
  localparam int unsigned WORDS_W = $clog2(N_BANKS * BANK_DEPTH + 1);
  localparam int unsigned CACHE_DEPTH = 8;
  localparam int unsigned CACHE_PTR_W = $clog2(CACHE_DEPTH);
  localparam int unsigned CACHE_CNT_W = CACHE_PTR_W + 1;
  localparam int unsigned GATHER_DEPTH = WORD_SLOTS - 1;
  localparam int unsigned GATHER_CNT_W = 2;
  localparam int unsigned FILL_CNT_W = 2;
  localparam int unsigned READ_STAGES = 2;
  localparam int unsigned PEND_W = 5;

  typedef logic [SLOT_ID_W-1:0] slot_id_t;
  typedef logic [WORD_SLOTS-1:0][SLOT_ID_W-1:0] word_t;
  typedef logic [BANK_SEL_W-1:0] bank_sel_t;
  typedef logic [BANK_ADDR_W-1:0] bank_addr_t;

  // The seed phase ends on the top bit of the seed counter and the bank pointers wrap freely,
  // so the slot count must be a power of two. Below 16 slots the banks would need no address.
  if (SLOTS != 2 ** SLOT_ID_W || SLOTS < 16) begin : g_bad_slots
    $error("ath_freelist: SLOTS must be a power of two and at least 16");
  end

  // Seed counter
  logic [FREE_CNT_W-1:0] seed_r;
  logic seeding;

  // Free count
  logic [FREE_CNT_W-1:0] count_r;

  // Pop cache
  slot_id_t cache_r[CACHE_DEPTH];
  logic [CACHE_PTR_W-1:0] cache_rd_r;
  logic [CACHE_PTR_W-1:0] cache_wr_r;
  logic [CACHE_CNT_W-1:0] cache_cnt_r;
  logic [CACHE_CNT_W-1:0] cache_cnt_nxt;

  // Push side
  slot_id_t gather_r[GATHER_DEPTH];
  logic [GATHER_CNT_W-1:0] gather_cnt_r;
  word_t word_r;
  logic word_valid_r;
  logic word_done;

  // Macro FIFO
  bank_sel_t wr_bank_r;
  bank_addr_t wr_addr_r;
  bank_sel_t rd_bank_r;
  bank_addr_t rd_addr_r;
  logic [WORDS_W-1:0] words_r;
  logic [N_BANKS-1:0] bank_ce_r;
  logic [N_BANKS-1:0] bank_we_r;
  bank_addr_t bank_addr_r[N_BANKS];
  logic [BANK_W-1:0] bank_wdata;
  logic [BANK_W-1:0] bank_rdata[N_BANKS];
  logic [READ_STAGES-1:0] rd_pipe_r;
  bank_sel_t rd_sel_r[READ_STAGES];

  logic pop;
  logic pop_cache;
  logic [PEND_W-1:0] pending;
  logic rd_issue;
  logic wr_issue;
  logic bypass;
  logic gather_push;
  logic [FILL_CNT_W-1:0] fill_cnt;
  slot_id_t fill_slot[WORD_SLOTS];
  word_t rd_word;

  // Pop side
  assign seeding = !seed_r[SLOT_ID_W];
  assign o_alloc_valid = seeding || (cache_cnt_r != '0);
  assign o_alloc_slot = seeding ? seed_r[SLOT_ID_W-1:0] : cache_r[cache_rd_r];
  assign pop = o_alloc_valid && i_alloc_ready;
  assign pop_cache = pop && !seeding;
  assign o_count = count_r;

  // Refill decisions
  // A read reserves cache room for its whole word, counting the words still in flight.
  assign pending = PEND_W'(cache_cnt_r) + PEND_W'(WORD_SLOTS) * (PEND_W'(rd_pipe_r[0]) + PEND_W'(rd_pipe_r[1]));
  assign rd_issue = (words_r != '0) && (pending <= PEND_W'(CACHE_DEPTH - WORD_SLOTS));
  assign wr_issue = word_valid_r && !(rd_issue && (rd_bank_r == wr_bank_r));
  assign bypass = (words_r == '0) && (rd_pipe_r == '0) && !word_valid_r
      && ((PEND_W'(cache_cnt_r) + PEND_W'(gather_cnt_r)) < PEND_W'(CACHE_DEPTH));
  assign gather_push = i_free_valid && !bypass;
  assign word_done = gather_push && (gather_cnt_r == GATHER_CNT_W'(GATHER_DEPTH));

  // Cache fill
  assign rd_word = word_t'(bank_rdata[rd_sel_r[READ_STAGES-1]][WORD_W-1:0]);

  always_comb begin
    fill_cnt = '0;
    for (int i = 0; i < WORD_SLOTS; i++) begin
      fill_slot[i] = rd_word[i];
    end
    if (rd_pipe_r[READ_STAGES-1]) begin
      fill_cnt = FILL_CNT_W'(WORD_SLOTS);
    end else if (bypass) begin
      fill_cnt = FILL_CNT_W'(gather_cnt_r) + FILL_CNT_W'(i_free_valid);
      fill_slot[0] = (gather_cnt_r >= 2'd1) ? gather_r[0] : i_free_slot;
      fill_slot[1] = (gather_cnt_r >= 2'd2) ? gather_r[1] : i_free_slot;
      fill_slot[2] = i_free_slot;
    end
  end

  assign cache_cnt_nxt = cache_cnt_r + CACHE_CNT_W'(fill_cnt) - CACHE_CNT_W'(pop_cache);

  // Control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_r <= '0;
      count_r <= FREE_CNT_W'(SLOTS);
      cache_rd_r <= '0;
      cache_wr_r <= '0;
      cache_cnt_r <= '0;
      gather_cnt_r <= '0;
      word_valid_r <= 1'b0;
      wr_bank_r <= '0;
      wr_addr_r <= '0;
      rd_bank_r <= '0;
      rd_addr_r <= '0;
      words_r <= '0;
      bank_ce_r <= '0;
      bank_we_r <= '0;
      rd_pipe_r <= '0;
    end else begin
      if (pop && seeding) begin
        seed_r <= seed_r + 1'b1;
      end
      count_r <= count_r + FREE_CNT_W'(i_free_valid) - FREE_CNT_W'(pop);

      if (pop_cache) begin
        cache_rd_r <= cache_rd_r + 1'b1;
      end
      cache_wr_r  <= cache_wr_r + CACHE_PTR_W'(fill_cnt);
      cache_cnt_r <= cache_cnt_nxt;

      if (bypass || word_done) begin
        gather_cnt_r <= '0;
      end else if (gather_push) begin
        gather_cnt_r <= gather_cnt_r + 1'b1;
      end
      word_valid_r <= (word_valid_r && !wr_issue) || word_done;

      if (wr_issue) begin
        if (wr_bank_r == BANK_SEL_W'(N_BANKS - 1)) begin
          wr_bank_r <= '0;
          wr_addr_r <= wr_addr_r + 1'b1;
        end else begin
          wr_bank_r <= wr_bank_r + 1'b1;
        end
      end
      if (rd_issue) begin
        if (rd_bank_r == BANK_SEL_W'(N_BANKS - 1)) begin
          rd_bank_r <= '0;
          rd_addr_r <= rd_addr_r + 1'b1;
        end else begin
          rd_bank_r <= rd_bank_r + 1'b1;
        end
      end
      words_r <= words_r + WORDS_W'(wr_issue) - WORDS_W'(rd_issue);

      for (int bank = 0; bank < N_BANKS; bank++) begin
        bank_ce_r[bank] <= (rd_issue && (rd_bank_r == BANK_SEL_W'(bank)))
            || (wr_issue && (wr_bank_r == BANK_SEL_W'(bank)));
        bank_we_r[bank] <= wr_issue && (wr_bank_r == BANK_SEL_W'(bank));
      end
      rd_pipe_r <= {rd_pipe_r[0], rd_issue};
    end
  end

  // Data path
  always_ff @(posedge i_clk) begin
    for (int i = 0; i < WORD_SLOTS; i++) begin
      if (FILL_CNT_W'(i) < fill_cnt) begin
        cache_r[cache_wr_r+CACHE_PTR_W'(i)] <= fill_slot[i];
      end
    end

    if (gather_push && !word_done) begin
      gather_r[gather_cnt_r[0]] <= i_free_slot;
    end
    if (word_done) begin
      word_r <= {i_free_slot, gather_r[1], gather_r[0]};
    end

    for (int bank = 0; bank < N_BANKS; bank++) begin
      bank_addr_r[bank] <= (wr_issue && (wr_bank_r == BANK_SEL_W'(bank))) ? wr_addr_r : rd_addr_r;
    end
    rd_sel_r[0] <= rd_bank_r;
    rd_sel_r[1] <= rd_sel_r[0];
  end

  // Macros
  // The write data comes straight from the word register, which holds still for the cycle
  // after the write is issued because the next word needs at least two more frees.
  assign bank_wdata = BANK_W'(word_r);

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    ath_spram #(
        .DEPTH(BANK_DEPTH),
        .WIDTH(BANK_W)
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (bank_ce_r[bank]),
        .i_we   (bank_we_r[bank]),
        .i_addr (bank_addr_r[bank]),
        .i_wdata(bank_wdata),
        .o_rdata(bank_rdata[bank])
    );
  end

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  logic [FREE_CNT_W-1:0] held_slots;

  always_comb begin
    held_slots = seeding ? FREE_CNT_W'(SLOTS) - seed_r : '0;
    held_slots += FREE_CNT_W'(WORD_SLOTS) * (FREE_CNT_W'(words_r) + FREE_CNT_W'(word_valid_r)
        + FREE_CNT_W'(rd_pipe_r[0]) + FREE_CNT_W'(rd_pipe_r[1]));
    held_slots += FREE_CNT_W'(gather_cnt_r) + FREE_CNT_W'(cache_cnt_r);
  end

  a_count_matches_contents :
  assert property (@(posedge i_clk) disable iff (in_reset) held_slots == count_r);
  a_count_in_range :
  assert property (@(posedge i_clk) disable iff (in_reset) count_r <= FREE_CNT_W'(SLOTS));
  a_cache_no_overflow :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (32'(cache_cnt_r) + 32'(fill_cnt)) <= CACHE_DEPTH + 32'(pop_cache));
  a_word_not_overwritten :
  assert property (@(posedge i_clk) disable iff (in_reset) word_done |-> !word_valid_r || wr_issue);
  a_words_in_range :
  assert property (@(posedge i_clk) disable iff (in_reset) 32'(words_r) <= N_BANKS * BANK_DEPTH);
  a_one_access_per_bank :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !(rd_issue && wr_issue && (rd_bank_r == wr_bank_r)));
  a_write_waits_one_cycle :
  assert property (@(posedge i_clk) disable iff (in_reset) word_valid_r && !wr_issue |=> wr_issue);
  a_no_free_overflow :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_free_valid |-> (count_r != FREE_CNT_W'(SLOTS)) || pop);
  a_alloc_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_alloc_valid && !i_alloc_ready |=> o_alloc_valid && $stable(
      o_alloc_slot
  ));

`endif

endmodule
