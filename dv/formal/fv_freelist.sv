// Formal harness of the ingest free list
// HELD_START is the number of slots the harness holds when reset ends. It must match the
// seed counter start that the proof script sets. The proof from the true reset leaves it at 0.
module fv_freelist
  import ath_pkg::*;
#(
    parameter  int unsigned SLOTS       = N_SLOTS,
    parameter  int unsigned HELD_START  = 0,
    parameter  int unsigned OFFER_BOUND = 3,
    parameter  bit          SLOT_RULES  = 1'b1,
    parameter  bit          OFFER_RULE  = 1'b1,
    parameter  bit          HELPERS     = 1'b0,
    localparam int unsigned SLOT_ID_W   = $clog2(SLOTS),
    localparam int unsigned FREE_CNT_W  = SLOT_ID_W + 1
) (
    input logic                 i_clk,
    input logic                 i_free_valid,
    input logic [SLOT_ID_W-1:0] i_free_slot,
    input logic                 i_alloc_ready,
    input logic [SLOT_ID_W-1:0] i_tracked
);

  localparam int unsigned WAIT_W = 4;

  // Free-list sizes, as the RTL derives them
  localparam int unsigned CACHE_DEPTH = 8;
  localparam int unsigned BANKS = 3;
  localparam int unsigned FIFO_WORDS = (SLOTS + 2) / 3;
  localparam int unsigned DEPTH = 2 ** $clog2((FIFO_WORDS + BANKS - 1) / BANKS);
  localparam int unsigned BANK_W = 3 * SLOT_ID_W + (3 * SLOT_ID_W) % 2;

  logic init_r = 1'b1;
  logic rst_n;
  logic [SLOT_ID_W-1:0] tracked;
  logic [SLOT_ID_W-1:0] tracked_r;

  logic alloc_valid;
  logic [SLOT_ID_W-1:0] alloc_slot;
  logic [FREE_CNT_W-1:0] free_count;
  logic alloc;

  logic [FREE_CNT_W-1:0] held_r;
  logic tracked_held_r;
  logic alloc_stall_r;
  logic [SLOT_ID_W-1:0] alloc_slot_r;
  logic [WAIT_W-1:0] offer_wait_r;

  always_ff @(posedge i_clk) begin
    init_r <= 1'b0;
    tracked_r <= tracked;
  end

  assign tracked = i_tracked;

  assign rst_n = !init_r;
  assign alloc = alloc_valid && i_alloc_ready;

  ath_freelist #(
      .SLOTS(SLOTS)
  ) u_dut (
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
      held_r <= FREE_CNT_W'(HELD_START);
      tracked_held_r <= 32'(tracked) < HELD_START;
      alloc_stall_r <= 1'b0;
      offer_wait_r <= '0;
    end else begin
      held_r <= held_r + FREE_CNT_W'(alloc) - FREE_CNT_W'(i_free_valid);
      if (alloc && alloc_slot == tracked) begin
        tracked_held_r <= 1'b1;
      end else if (i_free_valid && i_free_slot == tracked) begin
        tracked_held_r <= 1'b0;
      end
      alloc_stall_r <= alloc_valid && !i_alloc_ready;
      if (alloc_valid || free_count == '0) begin
        offer_wait_r <= '0;
      end else if (offer_wait_r != '1) begin
        offer_wait_r <= offer_wait_r + 1'b1;
      end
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

  // Conservation
  always_comb begin
    if (rst_n) begin
      p_conserved : assert (32'(free_count) + 32'(held_r) == SLOTS);
      p_no_empty_alloc : assert (!alloc_valid || free_count != '0);
      p_alloc_held : assert (!alloc_stall_r || (alloc_valid && alloc_slot == alloc_slot_r));
    end
  end

  // Followed slot
  always_comb begin
    if (rst_n && SLOT_RULES) begin
      p_no_duplicate : assert (!alloc || alloc_slot != tracked || !tracked_held_r);
    end
  end

  // Bounded wait for an offer
  always_comb begin
    if (rst_n && OFFER_RULE) begin
      p_offered : assert (offer_wait_r <= WAIT_W'(OFFER_BOUND));
    end
  end

  // Room for every free
  always_comb begin
    if (rst_n) begin
      p_word_room : assert (!u_dut.word_done || !u_dut.word_valid_r || u_dut.wr_issue);
      p_cache_room : assert (32'(u_dut.cache_cnt_r) + 32'(u_dut.fill_cnt)
          <= CACHE_DEPTH + 32'(u_dut.pop_cache));
      p_fifo_room : assert (32'(u_dut.words_r) <= BANKS * DEPTH);
    end
  end

  // Induction helpers
  // The followed slot is stored exactly once while it is free and nowhere while it is held.
  // A macro word is in the FIFO when its position lies within words_r of the read pointer.
  // The macro takes a word one cycle after the write is issued, so until then we read that
  // location from the word register.
  if (HELPERS) begin : g_helpers
    localparam int unsigned COPIES_W = 5;

    logic [BANK_W-1:0] bank_mem[BANKS][DEPTH];
    logic [COPIES_W-1:0] copies;
    int unsigned stored;
    int unsigned read_pos;
    int unsigned write_pos;
    int unsigned last_write_pos;
    int unsigned last_read_pos;
    int unsigned bank_pos[BANKS];

    for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
      for (genvar addr = 0; addr < DEPTH; addr++) begin : g_addr
        assign bank_mem[bank][addr] = u_dut.g_bank[bank].u_ram.mem_r[addr];
      end
    end

    function automatic logic [1:0] word_copies(input logic [BANK_W-1:0] data,
                                               input logic [SLOT_ID_W-1:0] slot);
      logic [1:0] found;
      found = '0;
      for (int i = 0; i < 3; i++) begin
        found += 2'(data[i*SLOT_ID_W+:SLOT_ID_W] == slot);
      end
      return found;
    endfunction

    always_comb begin
      int unsigned offset;
      logic [BANK_W-1:0] data;

      copies = '0;
      if (u_dut.seeding && tracked >= u_dut.seed_r[SLOT_ID_W-1:0]) begin
        copies += 1'b1;
      end
      for (int i = 0; i < CACHE_DEPTH; i++) begin
        if (4'(i) < u_dut.cache_cnt_r && u_dut.cache_r[u_dut.cache_rd_r+3'(i)] == tracked) begin
          copies += 1'b1;
        end
      end
      for (int i = 0; i < 2; i++) begin
        if (2'(i) < u_dut.gather_cnt_r && u_dut.gather_r[i] == tracked) begin
          copies += 1'b1;
        end
      end
      if (u_dut.word_valid_r) begin
        copies += COPIES_W'(word_copies(BANK_W'(u_dut.word_r), tracked));
      end

      for (int bank = 0; bank < BANKS; bank++) begin
        for (int addr = 0; addr < DEPTH; addr++) begin
          offset = addr * BANKS + bank + BANKS * DEPTH - read_pos;
          if (offset >= BANKS * DEPTH) begin
            offset -= BANKS * DEPTH;
          end
          data = bank_mem[bank][addr];
          if (u_dut.bank_we_r[bank] && 32'(u_dut.bank_addr_r[bank]) == addr) begin
            data = BANK_W'(u_dut.word_r);
          end
          if (offset < 32'(u_dut.words_r)) begin
            copies += COPIES_W'(word_copies(data, tracked));
          end
        end
        if (u_dut.rd_pipe_r[0] && 32'(u_dut.rd_sel_r[0]) == bank) begin
          copies += COPIES_W'(word_copies(bank_mem[bank][u_dut.bank_addr_r[bank]], tracked));
        end
      end
      if (u_dut.rd_pipe_r[1]) begin
        copies += COPIES_W'(word_copies(BANK_W'(u_dut.rd_word), tracked));
      end
    end

    // FIFO positions count bank first, then address
    always_comb begin
      read_pos = 32'(u_dut.rd_addr_r) * BANKS + 32'(u_dut.rd_bank_r);
      write_pos = read_pos + 32'(u_dut.words_r);
      if (write_pos >= BANKS * DEPTH) begin
        write_pos -= BANKS * DEPTH;
      end
      last_write_pos = ((write_pos == 0) ? BANKS * DEPTH : write_pos) - 1;
      last_read_pos = ((read_pos == 0) ? BANKS * DEPTH : read_pos) - 1;
      for (int bank = 0; bank < BANKS; bank++) begin
        bank_pos[bank] = 32'(u_dut.bank_addr_r[bank]) * BANKS + bank;
      end
    end

    always_comb begin
      stored = u_dut.seeding ? SLOTS - 32'(u_dut.seed_r) : 0;
      stored += 3 * (32'(u_dut.words_r) + 32'(u_dut.word_valid_r) + 32'(u_dut.rd_pipe_r[0])
          + 32'(u_dut.rd_pipe_r[1]));
      stored += 32'(u_dut.gather_cnt_r) + 32'(u_dut.cache_cnt_r);
    end

    always_comb begin
      if (rst_n) begin
        h_copies : assert (!SLOT_RULES || copies == COPIES_W'(!tracked_held_r));
        h_stored : assert (stored == 32'(free_count));
        h_seed : assert (u_dut.seed_r <= FREE_CNT_W'(SLOTS));
        h_cache_ptr : assert (u_dut.cache_wr_r == u_dut.cache_rd_r + u_dut.cache_cnt_r[2:0]);
        h_cache_reserved : assert (32'(u_dut.pending) <= CACHE_DEPTH);
        h_gather : assert (u_dut.gather_cnt_r <= 2'd2);
        h_word_gather : assert (!u_dut.word_valid_r || u_dut.gather_cnt_r <= 2'd1);
        h_write_once : assert (!(|u_dut.bank_we_r) || !u_dut.word_valid_r);
        h_bank_sel : assert (u_dut.rd_bank_r < 2'd3 && u_dut.wr_bank_r < 2'd3
            && (!u_dut.rd_pipe_r[0] || u_dut.rd_sel_r[0] < 2'd3)
            && (!u_dut.rd_pipe_r[1] || u_dut.rd_sel_r[1] < 2'd3));
        h_fifo_ptr : assert (write_pos == 32'(u_dut.wr_addr_r) * BANKS + 32'(u_dut.wr_bank_r));
        h_fifo_words : assert (32'(u_dut.words_r) < BANKS * DEPTH);
        h_write_one : assert ((u_dut.bank_we_r & (u_dut.bank_we_r - 1'b1)) == '0);
      end
    end

    // Macro accesses issued at the last edge
    for (genvar bank = 0; bank < BANKS; bank++) begin : g_access
      always_comb begin
        if (rst_n) begin
          h_write_access : assert (!u_dut.bank_we_r[bank] || (u_dut.bank_ce_r[bank]
              && u_dut.words_r != '0 && bank_pos[bank] == last_write_pos));
          h_read_access : assert (!u_dut.rd_pipe_r[0] || 32'(u_dut.rd_sel_r[0]) != bank
              || (u_dut.bank_ce_r[bank] && !u_dut.bank_we_r[bank] && bank_pos[bank] == last_read_pos));
          h_access : assert (!u_dut.bank_ce_r[bank] || u_dut.bank_we_r[bank]
              || (u_dut.rd_pipe_r[0] && 32'(u_dut.rd_sel_r[0]) == bank));
        end
      end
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
