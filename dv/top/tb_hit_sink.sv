// Shader-side hit packet sink with programmable backpressure
`timescale 1ps / 1ps

module tb_hit_sink
  import ath_pkg::*;
#(
    parameter int unsigned SKEW = 200
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  tvalid,
    output logic                  tready,
    input  logic [HIT_DATA_W-1:0] tdata,
    input  logic [HIT_USER_W-1:0] tuser,
    input  logic                  tlast,
    input  logic                  tdest
);

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_NEVER
  } ready_mode_e;

  ready_mode_e mode = READY_ALWAYS;
  int unsigned ready_percent = 50;
  // In random mode, a long stall of stall_min to stall_max cycles starts in stall_permille of
  // the cycles
  int unsigned stall_permille = 0;
  int unsigned stall_min = 50;
  int unsigned stall_max = 300;
  longint stall_left = 0;
  longint cycle = 0;
  longint beats = 0;
  longint packets = 0;
  longint last_beat_cycle = 0;
  hit_rec_t received[$];
  bit received_last[$];
  bit received_dest[$];

  task automatic stall(input longint cycles);
    stall_left = cycles;
  endtask

  task automatic set_always();
    mode = READY_ALWAYS;
    stall_permille = 0;
  endtask

  task automatic set_random(input int unsigned percent, input int unsigned long_stalls = 0);
    mode = READY_RANDOM;
    ready_percent = percent;
    stall_permille = long_stalls;
  endtask

  task automatic set_never();
    mode = READY_NEVER;
  endtask

  initial tready = 1'b0;

  always @(posedge clk) cycle++;

  // Protocol checks on the held beat
  bit held;
  logic [HIT_DATA_W-1:0] held_data;
  logic [HIT_USER_W-1:0] held_user;
  logic held_last;
  logic held_dest;
  bit fire;
  bit reset_edge;
  bit reset_seen = 0;

  initial begin
    held = 0;
    forever begin
      @(negedge clk);
      if (rst_n === 1'b1) begin
        if ($isunknown(tvalid)) $fatal(1, "hit sink: o_hitpkt_tvalid is X at cycle %0d", cycle);
        if (held) begin
          if (tvalid !== 1'b1)
            $fatal(1, "hit sink: o_hitpkt_tvalid dropped before its transfer at cycle %0d", cycle);
          if (tdata !== held_data || tuser !== held_user || tlast !== held_last ||
              tdest !== held_dest)
            $fatal(1, "hit sink: hit packet beat changed while stalled at cycle %0d", cycle);
        end
        if (tvalid === 1'b1 && $isunknown({tdata, tuser, tlast, tdest}))
          $fatal(1, "hit sink: X on hit packet beat at cycle %0d", cycle);
      end
      if (reset_seen && tvalid !== 1'b1 && tlast !== 1'b0)
        $fatal(1, "hit sink: o_hitpkt_tlast is not low while o_hitpkt_tvalid is low at cycle %0d",
               cycle);
      fire = (tvalid === 1'b1) && (tready === 1'b1) && (rst_n === 1'b1);
      held = (tvalid === 1'b1) && (tready !== 1'b1) && (rst_n === 1'b1);
      held_data = tdata;
      held_user = tuser;
      held_last = tlast;
      held_dest = tdest;
      @(posedge clk);
      reset_edge = rst_n !== 1'b1;
      #(SKEW);
      if (fire) begin
        received.push_back({held_user, held_data});
        received_last.push_back(held_last);
        received_dest.push_back(held_dest);
        beats++;
        if (held_last) packets++;
        last_beat_cycle = cycle;
      end
      if (rst_n !== 1'b1 || reset_edge) begin
        held = 0;
        reset_seen = 1;
      end
      if (stall_left == 0 && mode == READY_RANDOM && stall_permille != 0 &&
          ($urandom % 1000) < stall_permille)
        stall_left = $urandom_range(stall_min, stall_max);
      if (stall_left > 0) begin
        stall_left--;
        tready = 1'b0;
      end else begin
        case (mode)
          READY_ALWAYS: tready = 1'b1;
          READY_RANDOM: tready = (($urandom % 100) < ready_percent);
          default: tready = 1'b0;
        endcase
      end
    end
  end

endmodule
