// Traversal-unit sink with programmable backpressure
`timescale 1ps / 1ps

module tb_packet_sink
  import ath_pkg::*;
#(
    parameter int unsigned SKEW = 200
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               tvalid,
    output logic               tready,
    input  logic [TDATA_W-1:0] tdata,
    input  logic [TUSER_W-1:0] tuser,
    input  logic               tlast,
    input  logic               tdest
);

  typedef enum int {
    READY_ALWAYS,
    READY_RANDOM,
    READY_NEVER
  } ready_mode_e;

  ready_mode_e mode = READY_ALWAYS;
  int unsigned ready_percent = 50;
  int unsigned run_percent = 0;
  longint stall_left = 0;
  longint cycle = 0;
  longint beats = 0;
  longint last_beat_cycle = 0;
  payload_t received[$];
  bit received_last[$];
  bit received_dest[$];

  // Stall for a number of cycles, then return to the current mode
  task automatic stall(input longint cycles);
    stall_left = cycles;
  endtask

  task automatic set_always();
    mode = READY_ALWAYS;
  endtask

  task automatic set_random(input int unsigned percent);
    mode = READY_RANDOM;
    ready_percent = percent;
  endtask

  task automatic set_never();
    mode = READY_NEVER;
  endtask

  // Back to the mode of the run, random when +pkt_ready_percent was given
  task automatic set_default();
    if (run_percent != 0) set_random(run_percent);
    else set_always();
  endtask

  initial tready = 1'b0;

  // Random TREADY for a whole run, until a test sets its own pattern
  initial begin
    int unsigned percent;
    if ($value$plusargs("pkt_ready_percent=%d", percent)) begin
      if (percent == 0 || percent > 100) $fatal(1, "sink: +pkt_ready_percent=%0d", percent);
      run_percent = percent;
      set_default();
    end
  end

  always @(posedge clk) cycle++;

  // Protocol checks on the held beat
  bit held;
  logic [TDATA_W-1:0] held_data;
  logic [TUSER_W-1:0] held_user;
  logic held_last;
  logic held_dest;
  bit fire;
  bit reset_edge;

  initial begin
    held = 0;
    forever begin
      @(negedge clk);
      if (rst_n === 1'b1) begin
        if ($isunknown(tvalid)) $fatal(1, "sink: o_pkt_tvalid is X at cycle %0d", cycle);
        if (held) begin
          if (tvalid !== 1'b1)
            $fatal(1, "sink: o_pkt_tvalid dropped before its transfer at cycle %0d", cycle);
          if (tdata !== held_data || tuser !== held_user || tlast !== held_last ||
              tdest !== held_dest)
            $fatal(1, "sink: packet beat changed while stalled at cycle %0d", cycle);
        end
        if (tvalid === 1'b1 && $isunknown({tdata, tuser, tlast, tdest}))
          $fatal(1, "sink: X on packet beat at cycle %0d", cycle);
      end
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
        last_beat_cycle = cycle;
      end
      if (rst_n !== 1'b1 || reset_edge) begin
        held = 0;
      end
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
