// Ray source: AXI4-Stream master standing in for the shaders
`timescale 1ps / 1ps

module tb_ray_source
  import ath_pkg::*;
#(
    parameter int unsigned SKEW = 200
) (
    input  logic               clk,
    input  logic               rst_n,
    output logic               tvalid,
    input  logic               tready,
    output logic [TDATA_W-1:0] tdata,
    output logic [TUSER_W-1:0] tuser
);

  // Pending and accepted rays
  payload_t pending[$];
  payload_t accepted[$];
  longint accept_cycle[$];

  // Gap control: percentage of idle cycles between rays, 0 for full rate
  int unsigned gap_percent = 0;
  longint cycle = 0;

  task automatic push(input payload_t ray);
    pending.push_back(ray);
  endtask

  task automatic clear();
    pending.delete();
  endtask

  function automatic int unsigned backlog();
    return pending.size() + (tvalid ? 1 : 0);
  endfunction

  task automatic wait_idle(input longint limit = 1_000_000);
    longint start;
    start = cycle;
    while (pending.size() != 0 || tvalid) begin
      @(posedge clk);
      if (cycle - start > limit) $fatal(1, "ray source: %0d rays still pending after %0d cycles",
                                        backlog(), limit);
    end
  endtask

  always @(posedge clk) cycle++;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tuser  = '0;
  end

  // Handshakes sampled at the falling edge, outputs driven just after the rising edge
  bit fire;
  bit in_reset;
  bit reset_edge;
  initial begin
    forever begin
      @(negedge clk);
      fire = (tvalid === 1'b1) && (tready === 1'b1) && (rst_n === 1'b1);
      in_reset = (rst_n !== 1'b1);
      @(posedge clk);
      reset_edge = rst_n !== 1'b1;
      #(SKEW);
      // After a clear() the queue no longer starts with the ray on the bus
      if (fire) begin
        accepted.push_back(payload_t'({tuser, tdata}));
        accept_cycle.push_back(cycle);
        if (pending.size() != 0 && pending[0] === payload_t'({tuser, tdata}))
          void'(pending.pop_front());
        tvalid = 1'b0;
      end

      // A reset low at one edge only is over before SKEW, so the edge itself is sampled too
      if (rst_n !== 1'b1 || reset_edge) tvalid = 1'b0;
      if (rst_n === 1'b1 && !tvalid && pending.size() != 0) begin
        if (gap_percent == 0 || ($urandom % 100) >= gap_percent) begin
          tvalid = 1'b1;
          {tuser, tdata} = pending[0];
        end
      end
    end
  end

endmodule
