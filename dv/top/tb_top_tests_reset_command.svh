// Top-level test of a command write placed against a reset that is low at one rising edge

localparam int EDGE_COMMANDS[5] = '{OP_ENABLE, OP_DISABLE, OP_ABORT, OP_SAVE, OP_HIT_FLUSH};
localparam int EDGE_TRAFFIC_RAYS = 40;
localparam int EDGE_TRAFFIC_HITS = 80;

function automatic string command_name(input int opcode);
  case (opcode)
    OP_ENABLE: return "ENABLE";
    OP_DISABLE: return "DISABLE";
    OP_ABORT: return "ABORT";
    OP_SAVE: return "SAVE";
    OP_HIT_FLUSH: return "HIT_FLUSH";
    default: return $sformatf("opcode %0d", opcode);
  endcase
endfunction

// From a block with every context DISABLED: owners on both inputs, every context enabled,
// and rays and hits checked to their end
task automatic command_edge_traffic(input string name);
  int first_beat, first_hit;
  random_owners();
  for (int c = 0; c < N_CTX; c++) begin
    set_ctx_port(c, owner[c]);
    enable(c);
  end
  hit_setup($urandom_range(16, 224));

  first_beat = u_sink.received.size();
  first_hit = u_hit_sink.received.size();
  u_sink.set_random(70);
  u_hit_sink.set_random(60);
  send_both(EDGE_TRAFFIC_RAYS);
  u_hit_source.send_random(EDGE_TRAFFIC_HITS);
  hit_flush_and_drain(20_000);
  dual_flush_and_drain(20_000);
  u_sink.set_default();
  u_hit_sink.set_always();

  if (u_sink.received.size() - first_beat != 2 * EDGE_TRAFFIC_RAYS)
    $fatal(1, "%s: %0d rays out, expected %0d", name, u_sink.received.size() - first_beat,
           2 * EDGE_TRAFFIC_RAYS);
  if (u_hit_sink.received.size() - first_hit != EDGE_TRAFFIC_HITS)
    $fatal(1, "%s: %0d hits out, expected %0d", name, u_hit_sink.received.size() - first_hit,
           EDGE_TRAFFIC_HITS);
  check_packet_dest(name, first_beat);
  check_hit_dest(name, first_hit);
endtask

// Hits of context c held in the open batch behind a batch at the drain, then the command to c
// with the reset edge at the end of its decode cycle (offset 0), at its PREADY edge (1) or one
// edge later (2). The context is disabled first for ENABLE. The reset leaves every context
// DISABLED, so hits sent before the next ENABLE are dropped at the input.
task automatic command_edge_round(input string name, input int opcode, input int offset);
  int c;
  int held[N_CTX];
  longint decode;
  c = $urandom % N_CTX;

  // Hits held for c
  hit_setup(HIT_HELD_MAX);
  u_hit_sink.set_never();
  u_hit_source.send_random(24);
  hit_flush_wait();
  for (int i = 0; i < 12; i++) u_hit_source.send(c, u_hit_source.pick_shader(c));
  u_hit_source.send_random(6);
  u_hit_source.wait_idle();
  repeat (40) @(posedge clk);
  if (opcode == OP_ENABLE) begin
    command(OP_DISABLE, c);
    repeat (40) @(posedge clk);
  end
  read_held(held);
  if (held[c] < 12)
    $fatal(1, "%s: context %0d holds %0d hits before the %s, at least 12 expected", name, c,
           held[c], command_name(opcode));

  // The drain outputs across the reset
  u_hit_sink.set_random(50);

  // Command against the reset edge
  write_to_reset_edge(REG_CMD, 32'(opcode) | (32'(c) << 8), 0, offset, decode);
  $display("%s: %s of context %0d decoded at cycle %0d with %0d hits held, reset %0d edges later",
           name, command_name(opcode), c, decode, held[c], offset);
  one_edge_reset(name, ctx_reg(c, REG_CTX_CFG), 0);

  // Nothing of the command is left
  u_apb.read_check(REG_HIT_STATUS, 32'(HIT_HELD_MAX) << 8);
  for (int d = 0; d < N_CTX; d++)
    for (int i = 0; i < 2; i++) u_hit_source.send(d, u_hit_source.pick_shader(d));
  u_hit_source.wait_idle();
  repeat (20) @(posedge clk);
  u_apb.read_check(REG_HIT_HELD, 0);
  expect_count(name, REG_CNT_HITS_IN, "CNT_HITS_IN", 0);
  expect_count(name, REG_CNT_HITS_DROPPED, "CNT_HITS_DROPPED", 1 + 2 * N_CTX);
endtask

task automatic test_reset_edge_command();
  string name;
  name = "reset_edge_command";
  start_test(60_000);
  next_id1 = 16'h8000;
  u_hit_source.new_shader_ids(6);

  foreach (EDGE_COMMANDS[k])
    for (int offset = 0; offset < 3; offset++) begin
      command_edge_traffic(name);
      command_edge_round(name, EDGE_COMMANDS[k], offset);
    end
  command_edge_traffic(name);
endtask
