// Payload store: four single-port banks interleaved on slot[1:0]. A read request is
// registered and owns its bank in the next cycle. In the cycle after that, the bank and
// forwarding muxes pick the macro output or a waiting skid entry into one read register,
// so data returns exactly three cycles after the request. A write that finds its bank busy
// waits in that bank's one-entry skid, which drains ahead of any newer write to the bank and
// is forwarded to a read that finds it still waiting.
module ath_store
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_wr_valid,
    output logic o_wr_ready,
    input slot_t i_wr_slot,
    input logic [store_width(PAYLOAD_FP16)-1:0] i_wr_data,
    input logic i_rd_valid,
    input slot_t i_rd_slot,
    output logic o_rd_valid,
    output logic [store_width(PAYLOAD_FP16)-1:0] o_rd_data
);

  localparam int unsigned N_BANKS = 4;
  localparam int unsigned BANK_W = $clog2(N_BANKS);
  localparam int unsigned BANK_DEPTH = N_SLOTS / N_BANKS;
  localparam int unsigned ADDR_W = SLOT_W - BANK_W;
  typedef logic [BANK_W-1:0] bank_t;
  typedef logic [ADDR_W-1:0] addr_t;
  typedef struct packed {
    tuser_t user;
    logic [store_width(PAYLOAD_FP16)-TUSER_W-1:0] data;
  } word_t;  // fields of payload_t, which name the registers in the FP32 netlist

  // Read pipeline and register
  logic rd_valid_r;
  bank_t rd_bank_r;
  addr_t rd_addr_r;
  logic access_valid_r;
  bank_t access_bank_r;
  logic access_hit_r;
  logic out_valid_r;
  word_t rd_data_r;

  // Skid entries and bank control
  logic [N_BANKS-1:0] skid_valid_r;
  addr_t skid_addr_r[N_BANKS];
  word_t skid_data_r[N_BANKS];
  logic [N_BANKS-1:0] bank_read;
  logic [N_BANKS-1:0] bank_write_in;
  logic [N_BANKS-1:0] skid_load;
  logic [N_BANKS-1:0] skid_drain;
  logic [N_BANKS-1:0] macro_ce;
  addr_t macro_addr[N_BANKS];
  word_t macro_wdata[N_BANKS];
  word_t macro_rdata[N_BANKS];
  bank_t wr_bank;
  addr_t wr_addr;
  logic wr_take;
  logic rd_hit;

  assign wr_bank = i_wr_slot[BANK_W-1:0];
  assign wr_addr = i_wr_slot[SLOT_W-1:BANK_W];

  // Read request stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rd_valid_r <= 1'b0;
    end else begin
      rd_valid_r <= i_rd_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rd_valid) begin
      rd_bank_r <= i_rd_slot[BANK_W-1:0];
      rd_addr_r <= i_rd_slot[SLOT_W-1:BANK_W];
    end
  end

  // Write acceptance
  // The registered read is the only reader of a bank this cycle, so ready needs nothing
  // from the read port or from i_wr_valid.
  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      bank_read[bank] = rd_valid_r && (rd_bank_r == bank_t'(bank));
    end
  end

  assign o_wr_ready = i_rst_n && !(skid_valid_r[wr_bank] && bank_read[wr_bank]);
  assign wr_take = i_wr_valid && o_wr_ready;

  // Bank arbitration
  // A waiting skid entry always writes before a newer write to its bank, and the newer
  // write then takes the skid in the same cycle.
  always_comb begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      bank_write_in[bank] = wr_take && (wr_bank == bank_t'(bank));
      skid_drain[bank] = skid_valid_r[bank] && !bank_read[bank];
      skid_load[bank] = bank_write_in[bank] && (bank_read[bank] || skid_valid_r[bank]);
      macro_ce[bank] = bank_read[bank] || skid_valid_r[bank] || bank_write_in[bank];

      if (bank_read[bank]) begin
        macro_addr[bank] = rd_addr_r;
      end else if (skid_valid_r[bank]) begin
        macro_addr[bank] = skid_addr_r[bank];
      end else begin
        macro_addr[bank] = wr_addr;
      end

      macro_wdata[bank] = skid_valid_r[bank] ? skid_data_r[bank] : i_wr_data;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      skid_valid_r <= '0;
    end else begin
      skid_valid_r <= skid_load | (skid_valid_r & ~skid_drain);
    end
  end

  always_ff @(posedge i_clk) begin
    for (int bank = 0; bank < N_BANKS; bank++) begin
      if (skid_load[bank]) begin
        skid_addr_r[bank] <= wr_addr;
        skid_data_r[bank] <= i_wr_data;
      end
    end
  end

  // Banks
  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_bank
    ath_spram #(
        .DEPTH(BANK_DEPTH),
        .WIDTH($bits(word_t))
    ) u_ram (
        .i_clk  (i_clk),
        .i_ce   (macro_ce[bank]),
        .i_we   (!bank_read[bank]),
        .i_addr (macro_addr[bank]),
        .i_wdata(macro_wdata[bank]),
        .o_rdata(macro_rdata[bank])
    );
  end

  // Macro access stage
  // The skid of the bank being read cannot drain or refill this cycle, so a hit found now
  // still holds the right data in the next cycle, when it reaches the read register.
  assign rd_hit = skid_valid_r[rd_bank_r] && (skid_addr_r[rd_bank_r] == rd_addr_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      access_valid_r <= 1'b0;
      out_valid_r <= 1'b0;
    end else begin
      access_valid_r <= rd_valid_r;
      out_valid_r <= access_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (rd_valid_r) begin
      access_bank_r <= rd_bank_r;
      access_hit_r  <= rd_hit;
    end
  end

  // Data stage
  // The macro data arrives about 0.22 ns after the clock, which leaves room for both muxes
  // ahead of the read register.
  always_ff @(posedge i_clk) begin
    if (access_valid_r) begin
      rd_data_r <= access_hit_r ? skid_data_r[access_bank_r] : macro_rdata[access_bank_r];
    end
  end

  assign o_rd_valid = out_valid_r;
  assign o_rd_data  = rd_data_r;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  a_rd_latency :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_rd_valid |-> ##STORE_RD_LAT o_rd_valid);

  a_rd_no_extra :
  assert property (@(posedge i_clk) disable iff (in_reset) o_rd_valid |-> $past(
      i_rd_valid, STORE_RD_LAT
  ));

  a_wr_hold :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_wr_valid && !o_wr_ready |=> i_wr_valid && $stable(
      i_wr_slot
  ) && $stable(
      i_wr_data
  ));

  for (genvar bank = 0; bank < N_BANKS; bank++) begin : g_assert
    a_skid_no_overwrite :
    assert property (@(posedge i_clk) disable iff (in_reset)
        skid_load[bank] |-> !skid_valid_r[bank] || skid_drain[bank]);
  end

  a_fwd_source_held :
  assert property (@(posedge i_clk) disable iff (in_reset)
      rd_valid_r && rd_hit |-> !skid_load[rd_bank_r]);

  a_valid_known :
  assert property (@(posedge i_clk) disable iff (in_reset) !$isunknown({i_rd_valid, i_wr_valid}));

  a_rd_slot_known :
  assert property (@(posedge i_clk) disable iff (in_reset) i_rd_valid |-> !$isunknown(i_rd_slot));

  a_wr_slot_known :
  assert property (@(posedge i_clk) disable iff (in_reset) i_wr_valid |-> !$isunknown(i_wr_slot));

  // Word width of the build
  localparam int unsigned BUILD_W = PAYLOAD_FP16 ? HALF_PAYLOAD_W : PAYLOAD_W;
  localparam int unsigned WORD_W = $bits(word_t);
  localparam int unsigned STRUCT_W = PAYLOAD_FP16 ? $bits(half_payload_t) : $bits(payload_t);
  localparam int unsigned WRITE_PORT_W = $bits(i_wr_data);
  localparam int unsigned READ_PORT_W = $bits(o_rd_data);

  if (WORD_W != BUILD_W || STRUCT_W != BUILD_W || WRITE_PORT_W != BUILD_W || READ_PORT_W != BUILD_W)
  begin : g_width_error
    $error("ath_store: %0d-bit word in a build of %0d-bit payloads", WORD_W, BUILD_W);
  end

`endif

endmodule
