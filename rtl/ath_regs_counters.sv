// Event counters of the register file, 32 bits each, with their read mux. Every counter counts
// the events of the cycles after a clear's decode cycle, and a read returns the events of the
// cycles before its own. The output and save events reach us one cycle after they happen, so we
// drop theirs in the cycle after a clear, and a read of their counters adds the event arriving
// in its cycle.
module ath_regs_counters
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,
    // read port, word index within 0x200 to 0x27C
    input logic [REG_CNT_INDEX_W-1:0] i_rd_index,
    output logic o_rd_mapped,
    output logic [APB_DATA_W-1:0] o_rd_data,
    // ray path events, in the cycle they happen
    input logic i_ev_ray_in,
    input logic i_ev_ray_in1,
    input logic i_ev_drop_in,
    input logic i_ev_drop_out,
    input logic i_ev_nan,
    input logic i_ev_close,
    input close_cause_e i_ev_close_cause,
    input logic i_ev_in_stall,
    input logic i_ev_in1_stall,
    input logic i_ev_restored,
    // ray path events, one cycle after they happen
    input logic i_ev_ray_out,
    input logic i_ev_packet,
    input logic i_ev_full_packet,
    input logic i_ev_out_stall,
    input logic i_ev_saved,
    // hit path events, in the cycle they happen
    input logic i_ev_hit_in,
    input logic i_ev_hit_out,
    input logic i_ev_hit_packet,
    input logic i_ev_hit_drop_in,
    input logic i_ev_hit_drop_out,
    input logic i_ev_hit_close,
    input hit_close_e i_ev_hit_close_cause,
    input logic i_ev_hit_out_stall
);

  localparam int unsigned CNT_W = 32;
  localparam int unsigned INC_W = 2;

  // Word index from the counter address
  function automatic int unsigned index_of(input logic [APB_ADDR_W-1:0] addr);
    return (int'(addr) - int'(REG_CNT_RAYS_IN)) >> 2;
  endfunction

  // Ray path counters take words 0 to 14, hit path counters words 16 to 26 and the second
  // input's counters words 27 and 28. Word 24 (0x260) is reserved and holds no counter. The
  // second input's counters are stored after the other ray path counters, so the hit path's
  // storage keeps its place.
  localparam int unsigned RAY_WORDS = 15;
  localparam int unsigned HIT_FIRST = index_of(REG_CNT_HITS_IN);
  localparam int unsigned HIT_LAST = index_of(REG_CNT_HIT_OUT_STALL);
  localparam int unsigned RESERVED = index_of(REG_CNT_HIT_CLOSE_BINS) + 1;
  localparam int unsigned HIT_WORDS = HIT_LAST - HIT_FIRST;
  localparam int unsigned IN1_FIRST = index_of(REG_CNT_RAYS_IN1);
  localparam int unsigned IN1_LAST = index_of(REG_CNT_IN1_STALL);
  localparam int unsigned RAY_STORE = RAY_WORDS + IN1_LAST - IN1_FIRST + 1;
  localparam int unsigned N_CNT = RAY_STORE + HIT_WORDS;

  // Storage position of a counter word, for the positions below and the read mux alike
  function automatic int unsigned slot_of(input int unsigned index);
    if (index >= IN1_FIRST) return RAY_WORDS + index - IN1_FIRST;
    if (index > RESERVED) return RAY_STORE + index - HIT_FIRST - 1;
    if (index >= HIT_FIRST) return RAY_STORE + index - HIT_FIRST;
    return index;
  endfunction

  // Storage positions
  localparam int unsigned CNT_RAYS_IN = index_of(REG_CNT_RAYS_IN);
  localparam int unsigned CNT_RAYS_OUT = index_of(REG_CNT_RAYS_OUT);
  localparam int unsigned CNT_PACKETS = index_of(REG_CNT_PACKETS);
  localparam int unsigned CNT_FULL_PACKETS = index_of(REG_CNT_FULL_PACKETS);
  localparam int unsigned CNT_RAYS_DROPPED = index_of(REG_CNT_RAYS_DROPPED);
  localparam int unsigned CNT_NAN_RAYS = index_of(REG_CNT_NAN_RAYS);
  localparam int unsigned CNT_CLOSE_FILL = index_of(REG_CNT_CLOSE_FILL);
  localparam int unsigned CNT_CLOSE_MARKER = index_of(REG_CNT_CLOSE_MARKER);
  localparam int unsigned CNT_CLOSE_TIMEOUT = index_of(REG_CNT_CLOSE_TIMEOUT);
  localparam int unsigned CNT_CLOSE_PRESSURE = index_of(REG_CNT_CLOSE_PRESSURE);
  localparam int unsigned CNT_CLOSE_STANDING = index_of(REG_CNT_CLOSE_STANDING);
  localparam int unsigned CNT_IN_STALL = index_of(REG_CNT_IN_STALL);
  localparam int unsigned CNT_OUT_STALL = index_of(REG_CNT_OUT_STALL);
  localparam int unsigned CNT_RAYS_SAVED = index_of(REG_CNT_RAYS_SAVED);
  localparam int unsigned CNT_RAYS_RESTORED = index_of(REG_CNT_RAYS_RESTORED);
  localparam int unsigned CNT_RAYS_IN1 = slot_of(index_of(REG_CNT_RAYS_IN1));
  localparam int unsigned CNT_IN1_STALL = slot_of(index_of(REG_CNT_IN1_STALL));
  localparam int unsigned CNT_HITS_IN = slot_of(index_of(REG_CNT_HITS_IN));
  localparam int unsigned CNT_HITS_OUT = slot_of(index_of(REG_CNT_HITS_OUT));
  localparam int unsigned CNT_HIT_PACKETS = slot_of(index_of(REG_CNT_HIT_PACKETS));
  localparam int unsigned CNT_HITS_DROPPED = slot_of(index_of(REG_CNT_HITS_DROPPED));
  localparam int unsigned CNT_HIT_CLOSE_FILL = slot_of(index_of(REG_CNT_HIT_CLOSE_FILL));
  localparam int unsigned CNT_HIT_CLOSE_FLUSH = slot_of(index_of(REG_CNT_HIT_CLOSE_FLUSH));
  localparam int unsigned CNT_HIT_CLOSE_STANDING = slot_of(index_of(REG_CNT_HIT_CLOSE_STANDING));
  localparam int unsigned CNT_HIT_CLOSE_BINS = slot_of(index_of(REG_CNT_HIT_CLOSE_BINS));
  localparam int unsigned CNT_HIT_CLOSE_TIMEOUT = slot_of(index_of(REG_CNT_HIT_CLOSE_TIMEOUT));
  localparam int unsigned CNT_HIT_OUT_STALL = slot_of(index_of(REG_CNT_HIT_OUT_STALL));

  // Increments
  logic [INC_W-1:0] inc_now [N_CNT];
  logic [INC_W-1:0] inc_late[N_CNT];

  always_comb begin
    inc_now = '{default: '0};
    inc_now[CNT_RAYS_IN] = INC_W'(i_ev_ray_in);
    inc_now[CNT_RAYS_DROPPED] = INC_W'(i_ev_drop_in) + INC_W'(i_ev_drop_out);
    inc_now[CNT_NAN_RAYS] = INC_W'(i_ev_nan);
    inc_now[CNT_IN_STALL] = INC_W'(i_ev_in_stall);
    inc_now[CNT_IN1_STALL] = INC_W'(i_ev_in1_stall);
    inc_now[CNT_RAYS_IN1] = INC_W'(i_ev_ray_in1);
    inc_now[CNT_RAYS_RESTORED] = INC_W'(i_ev_restored);
    if (i_ev_close) begin
      case (i_ev_close_cause)
        CLOSE_FILL: inc_now[CNT_CLOSE_FILL] = 1;
        CLOSE_MARKER: inc_now[CNT_CLOSE_MARKER] = 1;
        CLOSE_TIMEOUT: inc_now[CNT_CLOSE_TIMEOUT] = 1;
        CLOSE_PRESSURE: inc_now[CNT_CLOSE_PRESSURE] = 1;
        CLOSE_STANDING: inc_now[CNT_CLOSE_STANDING] = 1;
        default: ;
      endcase
    end
    inc_now[CNT_HITS_IN] = INC_W'(i_ev_hit_in);
    inc_now[CNT_HITS_OUT] = INC_W'(i_ev_hit_out);
    inc_now[CNT_HIT_PACKETS] = INC_W'(i_ev_hit_packet);
    inc_now[CNT_HITS_DROPPED] = INC_W'(i_ev_hit_drop_in) + INC_W'(i_ev_hit_drop_out);
    inc_now[CNT_HIT_OUT_STALL] = INC_W'(i_ev_hit_out_stall);
    if (i_ev_hit_close) begin
      case (i_ev_hit_close_cause)
        HIT_CLOSE_FILL: inc_now[CNT_HIT_CLOSE_FILL] = 1;
        HIT_CLOSE_FLUSH: inc_now[CNT_HIT_CLOSE_FLUSH] = 1;
        HIT_CLOSE_STANDING: inc_now[CNT_HIT_CLOSE_STANDING] = 1;
        HIT_CLOSE_BINS: inc_now[CNT_HIT_CLOSE_BINS] = 1;
        HIT_CLOSE_TIMEOUT: inc_now[CNT_HIT_CLOSE_TIMEOUT] = 1;
        default: ;
      endcase
    end
  end

  always_comb begin
    inc_late = '{default: '0};
    inc_late[CNT_RAYS_OUT] = INC_W'(i_ev_ray_out);
    inc_late[CNT_PACKETS] = INC_W'(i_ev_packet);
    inc_late[CNT_FULL_PACKETS] = INC_W'(i_ev_full_packet);
    inc_late[CNT_OUT_STALL] = INC_W'(i_ev_out_stall);
    inc_late[CNT_RAYS_SAVED] = INC_W'(i_ev_saved);
  end

  // Counters, and their values with the late event of this cycle. The hit path's counters are
  // stored apart, so their flip-flops carry a name of their own in the netlist.
  logic [CNT_W-1:0] ray_cnt_r[RAY_STORE];
  logic [CNT_W-1:0] hit_cnt_r[HIT_WORDS];
  logic [CNT_W-1:0] view[N_CNT];
  logic clear_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      clear_r <= 1'b0;
    end else begin
      clear_r <= i_clear;
    end
  end

  always_comb begin
    for (int i = 0; i < RAY_STORE; i++) begin
      view[i] = ray_cnt_r[i] + (clear_r ? '0 : CNT_W'(inc_late[i]));
    end
    for (int i = 0; i < HIT_WORDS; i++) begin
      view[RAY_STORE+i] = hit_cnt_r[i] + (clear_r ? '0 : CNT_W'(inc_late[RAY_STORE+i]));
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || i_clear) begin
      ray_cnt_r <= '{default: '0};
      hit_cnt_r <= '{default: '0};
    end else begin
      for (int i = 0; i < RAY_STORE; i++) begin
        ray_cnt_r[i] <= view[i] + CNT_W'(inc_now[i]);
      end
      for (int i = 0; i < HIT_WORDS; i++) begin
        hit_cnt_r[i] <= view[RAY_STORE+i] + CNT_W'(inc_now[RAY_STORE+i]);
      end
    end
  end

  // Read mux, with the hole at 0x23C and the reserved word, which reads 0
  logic rd_counter;
  logic [REG_CNT_INDEX_W-1:0] rd_slot;

  assign o_rd_mapped = (i_rd_index < REG_CNT_INDEX_W'(RAY_WORDS)) ||
      ((i_rd_index >= REG_CNT_INDEX_W'(HIT_FIRST)) && (i_rd_index <= REG_CNT_INDEX_W'(HIT_LAST))) ||
      ((i_rd_index >= REG_CNT_INDEX_W'(IN1_FIRST)) && (i_rd_index <= REG_CNT_INDEX_W'(IN1_LAST)));
  assign rd_counter = o_rd_mapped && (i_rd_index != REG_CNT_INDEX_W'(RESERVED));

  assign rd_slot = REG_CNT_INDEX_W'(slot_of(32'(i_rd_index)));

  assign o_rd_data = rd_counter ? view[rd_slot] : '0;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  a_rd_slot_range :
  assert property (@(posedge i_clk) disable iff (in_reset)
      rd_counter |-> rd_slot < REG_CNT_INDEX_W'(N_CNT));

  // Code 4 is no longer a hand-over cause
  a_hit_close_cause :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_ev_hit_close |-> i_ev_hit_close_cause inside {HIT_CLOSE_FILL, HIT_CLOSE_FLUSH,
      HIT_CLOSE_STANDING, HIT_CLOSE_BINS, HIT_CLOSE_TIMEOUT});

  for (genvar i = 0; i < N_CNT; i++) begin : g_one_kind
    a_one_kind :
    assert property (@(posedge i_clk) disable iff (in_reset)
        (inc_now[i] == '0) || (inc_late[i] == '0));
  end

  // Every counter in one array, and an explicit previous value, because $past of an unpacked
  // array element misbehaves in Verilator
  logic [CNT_W-1:0] count[N_CNT];

  always_comb begin
    for (int i = 0; i < RAY_STORE; i++) count[i] = ray_cnt_r[i];
    for (int i = 0; i < HIT_WORDS; i++) count[RAY_STORE+i] = hit_cnt_r[i];
  end

  for (genvar i = 0; i < N_CNT; i++) begin : g_cnt_step
    logic [CNT_W-1:0] count_prev_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        count_prev_r <= '0;
      end else begin
        count_prev_r <= count[i];
      end
    end

    a_cnt_step :
    assert property (@(posedge i_clk) disable iff (in_reset)
        (count[i] == '0) || ((count[i] - count_prev_r) <= CNT_W'(2)));
  end
`endif

endmodule
