// Hit source: AXI4-Stream master standing in for the traversal unit
`timescale 1ps / 1ps

module tb_hit_source
  import ath_pkg::*;
#(
    parameter int unsigned SKEW = 200
) (
    input  logic                  clk,
    input  logic                  rst_n,
    output logic                  tvalid,
    input  logic                  tready,
    output logic [HIT_DATA_W-1:0] tdata,
    output logic [HIT_USER_W-1:0] tuser
);

  // Pending and accepted hits
  hit_rec_t pending[$];
  hit_rec_t accepted[$];
  longint accept_cycle[$];
  longint cycle = 0;
  int unsigned next_id = 0;

  // Rate: idle cycles between hits in gap_percent of the gaps, and bursts of burst_length
  // hits separated by burst_gap idle cycles when burst_length is not 0
  int unsigned gap_percent = 0;
  int unsigned burst_length = 0;
  int unsigned burst_gap = 0;
  int unsigned burst_count = 0;
  int unsigned gap_left = 0;

  // Shader IDs: ids_per_context distinct IDs for each context, picked uniformly or skewed,
  // where skewed halves the chance of each next ID. ID k of context c is base + k * step with
  // an odd step, so the IDs of a context never repeat.
  logic [SHADER_W-1:0] shader_base[N_CTX];
  logic [SHADER_W-1:0] shader_step[N_CTX];
  int unsigned ids_per_context = 8;
  bit skewed = 0;

  task automatic push(input hit_rec_t hit);
    pending.push_back(hit);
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
      if (cycle - start > limit)
        $fatal(1, "hit source: %0d hits still pending after %0d cycles", backlog(), limit);
    end
  endtask

  // A new set of shader IDs for every context
  function automatic void new_shader_ids(input int unsigned per_context, input bit skew = 0);
    if (per_context == 0 || per_context > 1024)
      $fatal(1, "hit source: %0d shader IDs per context, 1 to 1024 allowed", per_context);
    ids_per_context = per_context;
    skewed = skew;
    for (int c = 0; c < N_CTX; c++) begin
      shader_base[c] = SHADER_W'($urandom);
      shader_step[c] = SHADER_W'($urandom) | SHADER_W'(1);
    end
  endfunction

  function automatic logic [SHADER_W-1:0] shader_id(input int c, input int unsigned index);
    return shader_base[c] + SHADER_W'(index) * shader_step[c];
  endfunction

  function automatic logic [SHADER_W-1:0] pick_shader(input int c);
    int unsigned index;
    index = 0;
    if (!skewed) index = $urandom % ids_per_context;
    else while (index + 1 < ids_per_context && ($urandom % 2) == 1) index++;
    return shader_id(c, index);
  endfunction

  // Hit with a fresh ray ID and random attributes and flags
  function automatic hit_rec_t make_hit(input int c, input logic [SHADER_W-1:0] shader);
    hit_rec_t hit;
    hit.data = {$urandom, $urandom, $urandom, $urandom};
    hit.user.ray_id = RAY_ID_W'(next_id);
    hit.user.ctx = CTX_W'(c);
    hit.user.shader = shader;
    hit.user.flags = FLAGS_W'($urandom);
    next_id++;
    return hit;
  endfunction

  // Directed single hit
  task automatic send(input int c, input logic [SHADER_W-1:0] shader);
    push(make_hit(c, shader));
  endtask

  // Hits of random contexts from context_mask, shader IDs from the table
  task automatic send_random(input int count, input int context_mask = 4'hF);
    for (int i = 0; i < count; i++) begin
      int c;
      do c = $urandom % N_CTX; while (!context_mask[c]);
      push(make_hit(c, pick_shader(c)));
    end
  endtask

  function automatic bit gap_now();
    if (burst_length != 0) begin
      if (gap_left != 0) begin
        gap_left--;
        return 1;
      end
      if (burst_count == burst_length) begin
        burst_count = 0;
        gap_left = burst_gap;
        if (gap_left != 0) begin
          gap_left--;
          return 1;
        end
      end
    end
    return gap_percent != 0 && ($urandom % 100) < gap_percent;
  endfunction

  always @(posedge clk) cycle++;

  initial begin
    tvalid = 1'b0;
    tdata  = '0;
    tuser  = '0;
    new_shader_ids(8);
  end

  // Handshakes sampled at the falling edge, outputs driven just after the rising edge
  bit fire;
  bit reset_edge;
  initial begin
    forever begin
      @(negedge clk);
      fire = (tvalid === 1'b1) && (tready === 1'b1) && (rst_n === 1'b1);
      @(posedge clk);
      reset_edge = rst_n !== 1'b1;
      #(SKEW);

      // After a clear() the queue no longer starts with the hit on the bus
      if (fire) begin
        accepted.push_back(hit_rec_t'({tuser, tdata}));
        accept_cycle.push_back(cycle);
        if (pending.size() != 0 && pending[0] === hit_rec_t'({tuser, tdata}))
          void'(pending.pop_front());
        tvalid = 1'b0;
      end

      // A reset low at one edge only is over before SKEW, so the edge itself is sampled too
      if (rst_n !== 1'b1 || reset_edge) tvalid = 1'b0;
      if (rst_n === 1'b1 && !tvalid && pending.size() != 0 && !gap_now()) begin
        tvalid = 1'b1;
        {tuser, tdata} = pending[0];
        burst_count++;
      end
    end
  end

endmodule
