// Hit store: 256 records with their list links in a 1R1W register file
module ath_hit_store
  import ath_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  logic       i_wr_valid,
    input  hit_entry_t i_wr_entry,
    input  hit_rec_t   i_wr_data,
    input  hit_entry_t i_wr_link,
    input  logic       i_rd_valid,
    input  hit_entry_t i_rd_entry,
    output hit_rec_t   o_rd_data,
    output hit_entry_t o_rd_link
);

  typedef struct packed {
    hit_entry_t link;
    hit_rec_t   rec;
  } word_t;

  localparam int unsigned WORD_W = $bits(word_t);  // 178

  // Write register
  logic wr_valid_r;
  hit_entry_t wr_entry_r;
  word_t wr_word_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_valid_r <= 1'b0;
    end else begin
      wr_valid_r <= i_wr_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_wr_valid) begin
      wr_entry_r <= i_wr_entry;
      wr_word_r.link <= i_wr_link;
      wr_word_r.rec <= i_wr_data;
    end
  end

  // The read address is not registered here. The drain walks a list by feeding each link
  // read back into the next address, and a register would halve its rate.
  word_t rd_word;

  ath_rfram #(
      .DEPTH(HIT_ENTRIES),
      .WIDTH(WORD_W)
  ) u_ram (
      .i_clk    (i_clk),
      .i_rd_en  (i_rd_valid),
      .i_rd_addr(i_rd_entry),
      .o_rd_data(rd_word),
      .i_wr_en  (wr_valid_r),
      .i_wr_addr(wr_entry_r),
      .i_wr_data(wr_word_r)
  );

  assign o_rd_data = rd_word.rec;
  assign o_rd_link = rd_word.link;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  // A read that meets the write of its entry at the macros returns an undefined word, and
  // one that meets it at the write register returns the old record
  a_no_read_at_macro_write :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !(i_rd_valid && wr_valid_r && (i_rd_entry == wr_entry_r)));
  a_no_read_at_new_write :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !(i_rd_valid && i_wr_valid && (i_rd_entry == i_wr_entry)));
  a_rd_entry_known :
  assert property (@(posedge i_clk) disable iff (in_reset) i_rd_valid |-> !$isunknown(i_rd_entry));
  a_wr_known :
  assert property (@(posedge i_clk) disable iff (in_reset) i_wr_valid |-> !$isunknown(
      {i_wr_entry, i_wr_link}
  ));
`endif

endmodule
