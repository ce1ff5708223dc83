// Tests of the second ray input, included in tb_top

// Input 1 numbers its rays on its own, as a second cluster does, so the same ray ID can be
// in flight on both inputs under different contexts
int unsigned next_id1 = 0;

function automatic payload_t make_ray1(input int c);
  payload_t ray;
  ray = random_ray(next_id1, c);
  next_id1++;
  if (next_id1 > 65535) $fatal(1, "testbench: input 1 ray IDs exhausted");
  return ray;
endfunction

// Owners of the four contexts, both inputs used
bit owner[N_CTX];

function automatic int owned_by(input bit port);
  int mask;
  mask = 0;
  for (int c = 0; c < N_CTX; c++) if (owner[c] == port) mask |= 1 << c;
  return mask;
endfunction

function automatic int random_owned(input bit port);
  int c;
  do c = $urandom % N_CTX; while (owner[c] != port);
  return c;
endfunction

task automatic random_owners();
  int mask;
  do mask = $urandom % 16; while (mask == 0 || mask == 15);
  for (int c = 0; c < N_CTX; c++) owner[c] = mask[c];
endtask

// PORT of every context as in owner; the contexts are disabled and empty
task automatic apply_owners();
  for (int c = 0; c < N_CTX; c++) set_ctx_port(c, owner[c]);
endtask

// count rays on each input, of that input's contexts
task automatic send_both(input int count, input int equal_percent = 10);
  for (int i = 0; i < count; i++) begin
    u_source.push(make_ray(random_owned(0), equal_percent));
    u_source1.push(make_ray1(random_owned(1)));
  end
endtask

task automatic wait_inputs_idle(input longint limit = 100_000);
  u_source.wait_idle(limit);
  u_source1.wait_idle(limit);
endtask

task automatic dual_flush_and_drain(input longint limit = 100_000);
  wait_inputs_idle(limit);
  command(OP_FLUSH, 0);
  drain(limit);
endtask

// Rays placed on an input head in cycles first to last
function automatic int moves_of(input int source, input longint first, input longint last);
  int count;
  count = 0;
  foreach (u_scoreboard.rays[i])
    if (u_scoreboard.rays[i].source == source && u_scoreboard.rays[i].head_cycle >= first &&
        u_scoreboard.rays[i].head_cycle <= last)
      count++;
  return count;
endfunction

// Every beat from first on carries its context's owner in TDEST
task automatic check_packet_dest(input string name, input int first);
  for (int i = first; i < u_sink.received.size(); i++)
    if (u_sink.received_dest[i] != owner[u_sink.received[i].user.ctx])
      $fatal(1, "%s: ray ID 0x%04h of context %0d left with TDEST %0d, PORT %0d", name,
             u_sink.received[i].user.ray_id, u_sink.received[i].user.ctx, u_sink.received_dest[i],
             owner[u_sink.received[i].user.ctx]);
endtask

task automatic check_hit_dest(input string name, input int first);
  for (int i = first; i < u_hit_sink.received.size(); i++)
    if (u_hit_sink.received_dest[i] != owner[u_hit_sink.received[i].user.ctx])
      $fatal(1, "%s: hit of ray ID 0x%04h, context %0d, left with TDEST %0d, PORT %0d", name,
             u_hit_sink.received[i].user.ray_id, u_hit_sink.received[i].user.ctx,
             u_hit_sink.received_dest[i], owner[u_hit_sink.received[i].user.ctx]);
endtask

// Both inputs at full rate, or input 0 alone, 16,384 rays from random contexts
task automatic test_dual_throughput(input bit input1_idle);
  string name;
  real rate, share0, share1;
  longint span, both_end;
  int moves0, moves1;
  name = input1_idle ? "dual_input1_idle" : "dual_throughput";
  start_test(300_000);
  if (input1_idle) owner = '{0, 0, 0, 0};
  else random_owners();
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    set_ctx_port(c, owner[c]);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  u_scoreboard.clear_measurements();

  if (input1_idle) send_random(16384, 4'hF, 10);
  else send_both(8192);

  // Shares count the moves while both inputs still had rays to send
  both_end = -1;
  fork
    begin
      while (u_source.backlog() != 0 && (input1_idle || u_source1.backlog() != 0))
        @(posedge clk);
      both_end = cycle;
    end
  join_none
  dual_flush_and_drain(100_000);
  wait fork;

  span = u_scoreboard.last_output_cycle - u_scoreboard.first_accept_cycle + 1;
  rate = real'(u_scoreboard.total_beats) / real'(span);
  moves0 = moves_of(0, u_scoreboard.first_accept_cycle, both_end);
  moves1 = moves_of(1, u_scoreboard.first_accept_cycle, both_end);
  share0 = real'(moves0) / real'(moves0 + moves1);
  share1 = real'(moves1) / real'(moves0 + moves1);
  $display("MEASURE %s rays_per_cycle=%0.3f share_input0=%0.3f share_input1=%0.3f max_close_to_dispatch=%0d rays=%0d cycles=%0d batches=%0d pressure=%0d owners=%0d%0d%0d%0d placed_by_move=%0d",
           name, rate, share0, share1, u_scoreboard.max_close_to_dispatch,
           u_scoreboard.total_beats, span, u_scoreboard.batches_done,
           u_scoreboard.count_close[CLOSE_PRESSURE], owner[0], owner[1], owner[2], owner[3],
           u_scoreboard.placed_by_move);
  if (u_scoreboard.total_beats != 16384)
    $fatal(1, "%s: %0d rays out, expected 16384", name, u_scoreboard.total_beats);
  if (rate < 0.45) $fatal(1, "%s: %0.3f rays per cycle, target at least 0.45", name, rate);
  if (u_scoreboard.max_close_to_dispatch > 3500)
    $fatal(1, "%s: %0d cycles from close to last dispatch, bound 3500", name,
           u_scoreboard.max_close_to_dispatch);
  if (input1_idle) begin
    if (moves1 != 0 || u_scoreboard.count_in1 != 0)
      $fatal(1, "%s: %0d moves of the idle input 1", name, moves1);
  end else if (share0 < 0.45 || share1 < 0.45) begin
    $fatal(1, "%s: input 0 took %0.3f and input 1 %0.3f of %0d moves, each at least 0.45", name,
           share0, share1, moves0 + moves1);
  end
endtask

// TDEST of every context on both outputs, rays and hits, then with the owners swapped
task automatic test_dual_tdest();
  string name;
  int first_ray, first_hit, bypass_ctx, bypass_out;
  name = "dual_tdest";
  start_test(300_000);
  random_owners();
  bypass_ctx = $urandom % N_CTX;
  hit_setup(32, 200);
  u_hit_source.new_shader_ids(8);
  u_sink.set_random(80);
  u_hit_sink.set_random(80);
  for (int round = 0; round < 2; round++) begin
    for (int c = 0; c < N_CTX; c++) begin
      random_configuration(c, c == bypass_ctx);
      set_ctx_port(c, owner[c]);
      u_apb.read_check(ctx_reg(c, REG_CTX_CFG), (32'(owner[c]) << CTX_CFG_PORT_BIT) |
                       32'(c == bypass_ctx));
      enable(c);
    end

    // An active context keeps its owner
    for (int c = 0; c < N_CTX; c++) expect_port_refused(c, !owner[c]);

    first_ray = u_sink.received.size();
    first_hit = u_hit_sink.received.size();
    send_both(800);
    u_hit_source.send_random(1500, 4'hF);
    dual_flush_and_drain(100_000);
    hit_flush_and_drain(50_000);
    check_packet_dest(name, first_ray);
    check_hit_dest(name, first_hit);
    for (int c = 0; c < N_CTX; c++)
      if (hits_out_of(c, first_hit) == 0)
        $fatal(1, "%s: round %0d sent no hit of context %0d out", name, round, c);
    bypass_out = 0;
    for (int i = first_ray; i < u_sink.received.size(); i++)
      if (int'(u_sink.received[i].user.ctx) == bypass_ctx) bypass_out++;
    if (bypass_out == 0)
      $fatal(1, "%s: round %0d sent no ray of bypass context %0d out", name, round, bypass_ctx);
    if (u_sink.received.size() - first_ray != 1600)
      $fatal(1, "%s: round %0d, %0d rays out of 1600", name, round,
             u_sink.received.size() - first_ray);
    $display("%s: round %0d, owners %0d%0d%0d%0d, bypass context %0d with %0d rays, %0d rays and %0d hits out",
             name, round, owner[0], owner[1], owner[2], owner[3], bypass_ctx, bypass_out,
             u_sink.received.size() - first_ray, u_hit_sink.received.size() - first_hit);

    // Disabled and empty, so every context changes owner
    for (int c = 0; c < N_CTX; c++) command(OP_DISABLE, c);
    repeat (40) @(posedge clk);
    for (int c = 0; c < N_CTX; c++) owner[c] = !owner[c];
  end
  u_sink.set_default();
  u_hit_sink.set_always();
endtask

// FLUSH, ABORT and SAVE with both inputs at full rate. Each round aborts a context of one
// input and saves one of the other, while both inputs keep sending rays of every context.
task automatic test_dual_commands_full_rate();
  string name;
  bit error;
  name = "dual_commands_full_rate";
  start_test(600_000);
  memory_setup(5, 30, 80, 0);
  owner = '{0, 1, 0, 1};
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    set_ctx_port(c, owner[c]);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  for (int round = 0; round < 4; round++) begin
    int aborted, saved;
    aborted = (round % 2 == 0) ? random_owned(0) : random_owned(1);
    saved = (round % 2 == 0) ? random_owned(1) : random_owned(0);
    send_both(2500);
    repeat ($urandom_range(200, 1200)) @(posedge clk);
    command(OP_FLUSH, 0);
    repeat ($urandom_range(0, 60)) @(posedge clk);
    command(OP_ABORT, aborted);
    repeat ($urandom_range(0, 60)) @(posedge clk);
    start_save(saved, 32'h0010_0000 + 32'h0002_0000 * round);
    repeat ($urandom_range(0, 60)) @(posedge clk);
    command(OP_FLUSH, 0);
    if (u_source.backlog() == 0 || u_source1.backlog() == 0)
      $fatal(1, "%s: round %0d, an input ran dry before the last command", name, round);
    wait_irq_bit(IRQ_ABORT_DONE_LSB + aborted, 60_000);
    u_scoreboard.note_abort_done(aborted);
    reg_write(REG_IRQ_STATUS, 32'(1) << (IRQ_ABORT_DONE_LSB + aborted));
    wait_save_end(saved, 60_000, error);
    if (error) $fatal(1, "%s: SAVE_ERROR in round %0d", name, round);
    enable(aborted);
    enable(saved);
    dual_flush_and_drain(100_000);
    $display("%s: round %0d aborted context %0d (input %0d) and saved context %0d (input %0d), %0d rays out",
             name, round, aborted, owner[aborted], saved, owner[saved], u_sink.received.size());
  end
endtask

// A restore into a context of each input while both inputs send
task automatic test_dual_restore_running();
  string name;
  int count = 300;
  bit error;
  name = "dual_restore_running";
  start_test(300_000);
  memory_setup(5, 40, 80, 10);
  random_owners();
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    set_ctx_port(c, owner[c]);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  for (int port = 0; port < N_RAY_INPUTS; port++) begin
    int target;
    logic [31:0] base;
    target = random_owned(port);
    base = 32'h0020_0000 + 32'h0001_0000 * port;
    for (int n = 0; n < count; n++)
      write_record(base, n, make_ray($urandom % N_CTX), {$urandom, $urandom, $urandom, 6'($urandom)});
    send_both(2000);
    repeat ($urandom_range(100, 600)) @(posedge clk);
    start_restore(target, base, count);
    wait_restore_end(40_000, error);
    if (error) $fatal(1, "%s: RESTORE_ERROR into context %0d", name, target);
    u_apb.read_check(REG_RESTORE_RECORDS, count);
    if (u_source.backlog() == 0 || u_source1.backlog() == 0)
      $fatal(1, "%s: an input ran dry before the restore into context %0d ended", name, target);
    dual_flush_and_drain(100_000);
    $display("%s: restore of %0d records into context %0d on input %0d, %0d rays out", name,
             count, target, port, u_sink.received.size());
  end
endtask

// Reset in mid-traffic on both inputs, with a ray offered on each input in the first cycle
// after reset. Both are taken at the second edge after reset and discarded, the one on
// input 1 also for its owner, since every PORT is 0 again.
task automatic test_dual_reset_mid();
  string name;
  longint release_cycle;
  payload_t probe0, probe1;
  name = "dual_reset_mid";
  start_test(200_000);
  random_owners();
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    set_ctx_port(c, owner[c]);
    enable(c);
  end
  u_sink.set_random(70);
  u_scoreboard.bound_check = 0;
  send_both(1500);
  repeat (1200 + $urandom_range(0, 200)) @(posedge clk);
  if (u_source.backlog() == 0 || u_source1.backlog() == 0)
    $fatal(1, "%s: an input was idle before the reset", name);

  @(negedge clk);
  #(RESET_SKEW);
  rst_n = 1'b0;
  u_source.clear();
  u_source1.clear();
  u_sink.set_default();
  repeat (5) @(posedge clk);
  probe0 = make_ray(0);
  probe1 = make_ray1(1);
  u_source.push(probe0);
  u_source1.push(probe1);
  @(posedge clk);
  #(RESET_SKEW);
  rst_n = 1'b1;
  release_cycle = cycle;
  @(negedge clk);
  if (ray_tvalid !== 1'b1 || ray1_tvalid !== 1'b1 || ray_tready !== 1'b0 || ray1_tready !== 1'b0)
    $fatal(1, "%s: in the first cycle after reset TVALID is %b%b and TREADY %b%b (input 1, input 0)",
           name, ray1_tvalid, ray_tvalid, ray1_tready, ray_tready);
  wait_inputs_idle(10);
  if (u_source.accept_cycle[$] != release_cycle + 2 || u_source1.accept_cycle[$] != release_cycle + 2)
    $fatal(1, "%s: probes accepted at cycles %0d and %0d, reset released at %0d", name,
           u_source.accept_cycle[$], u_source1.accept_cycle[$], release_cycle);

  // Registers at reset values, both probes discarded, no stall counted in the first cycle
  repeat (4) @(posedge clk);
  u_apb.read_check(REG_ID, ID_RELEASE);
  u_apb.read_check(REG_FREE_COUNT, N_SLOTS, 32'hFFF);
  for (int c = 0; c < N_CTX; c++) u_apb.read_check(ctx_reg(c, REG_CTX_CFG), 0);
  u_apb.read_check(REG_IRQ_STATUS, (32'(1) << IRQ_RAY_DROPPED) | (32'(1) << IRQ_WRONG_PORT),
                   32'h1FFFF);
  u_apb.read_check(REG_CNT_RAYS_DROPPED, 2);
  u_apb.read_check(REG_CNT_RAYS_IN, 0);
  u_apb.read_check(REG_CNT_RAYS_IN1, 0);
  u_apb.read_check(REG_CNT_IN_STALL, 0);
  u_apb.read_check(REG_CNT_IN1_STALL, 0);
  if (u_scoreboard.count_wrong_port != 1)
    $fatal(1, "%s: the model counts %0d wrong-input discards, expected 1", name,
           u_scoreboard.count_wrong_port);
  reg_write(REG_IRQ_STATUS, (32'(1) << IRQ_RAY_DROPPED) | (32'(1) << IRQ_WRONG_PORT));

  // Traffic again
  u_scoreboard.bound_check = 1;
  random_owners();
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    set_ctx_port(c, owner[c]);
    enable(c);
  end
  send_both(1000);
  dual_flush_and_drain();
endtask

// Store full and every input stalled while pass 2 streams into a stalled output, then an
// ABORT of input 0's context, and later a SAVE of input 1's context in the same corner
task automatic dual_fill_store(input string name);
  longint start;
  int stalled;
  logic [31:0] status;
  u_sink.set_never();
  for (int i = 0; i < 1300; i++) begin
    u_source.push(make_ray(0, 10));
    u_source1.push(make_ray1(1));
  end
  start = cycle;
  stalled = 0;
  while (stalled < 64) begin
    @(negedge clk);
    if (ray_tvalid === 1'b1 && ray_tready === 1'b0 && ray1_tvalid === 1'b1 &&
        ray1_tready === 1'b0 && u_dut.free_count == 0)
      stalled++;
    else stalled = 0;
    if (cycle - start > 30_000) $fatal(1, "%s: the store never filled with both inputs stalled", name);
  end
  reg_read(REG_STATUS, status);
  if (!status[12]) $fatal(1, "%s: pass 2 not busy with a full store (STATUS 0x%08h)", name, status);
endtask

task automatic test_dual_pass2_stalled();
  string name;
  bit error;
  name = "dual_pass2_stalled";
  start_test(300_000);
  memory_setup(5, 30, 90, 0);
  owner = '{0, 1, 0, 1};
  for (int c = 0; c < 2; c++) begin
    random_configuration(c);
    set_ctx_port(c, owner[c]);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  reg_write(REG_WATERMARK, 0);

  dual_fill_store(name);
  command(OP_ABORT, 0);
  repeat (400) @(posedge clk);
  u_sink.set_default();
  wait_irq_bit(IRQ_ABORT_DONE_LSB, 60_000);
  u_scoreboard.note_abort_done(0);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_ABORT_DONE_LSB);
  dual_flush_and_drain(60_000);

  enable(0);
  dual_fill_store(name);
  start_save(1, 32'h0030_0000);
  repeat (400) @(posedge clk);
  u_sink.set_default();
  wait_save_end(1, 60_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR", name);
  dual_flush_and_drain(60_000);
  if (u_scoreboard.count_saved == 0) $fatal(1, "%s: the save wrote no record", name);
endtask

// FP16 build: both inputs at full rate, rounding corners in a third of input 1's lanes.
// Input 1's IDs start at 0x8000 so that each input's rays can be checked by ID.
task automatic test_dual_fp16_full_rate();
  string name;
  logic [31:0] corners[$];
  payload_t rays0[$], rays1[$];
  int first;
  name = "dual_fp16_full_rate";
  fp16_start(300_000);
  fp16_configure(0, KEY_ORIGIN, 3, -24, 0, 0, 0);
  fp16_configure(1, KEY_ORIGIN, 3, 0, -512, -512, -512);
  fp16_configure(2, KEY_DIRECTION, 3, 6, -512, -512, -512);
  fp16_configure(3, KEY_ORIGIN, 3, -10, -512, -512, -512);
  owner = '{0, 1, 0, 1};
  apply_owners();
  for (int c = 0; c < N_CTX; c++) enable(c);
  u_scoreboard.bound_check = 0;
  fp16_corner_floats(corners);
  next_id1 = 16'h8000;
  first = u_sink.received.size();
  for (int i = 0; i < 3000; i++) begin
    payload_t ray;
    ray = make_ray1(random_owned(1));
    for (int k = 0; k < N_LANES; k++)
      if (i < corners.size()) ray.data[32*k+:32] = corners[(i + 29 * k) % corners.size()];
      else if (($urandom % 3) == 0) ray.data[32*k+:32] = corners[$urandom%corners.size()];
    rays1.push_back(ray);
    rays0.push_back(make_ray(random_owned(0), 10));
  end
  foreach (rays0[i]) begin
    u_source.push(rays0[i]);
    u_source1.push(rays1[i]);
  end
  dual_flush_and_drain(100_000);
  fp16_check_output(name, rays0, first, 0);
  fp16_check_output(name, rays1, first, 0);
  check_packet_dest(name, first);
  $display("MEASURE %s rays=%0d corners=%0d lanes_changed_input1=%0d", name,
           rays0.size() + rays1.size(), corners.size(), fp16_changed_lanes(rays1));
endtask

task automatic run_dual_test(input string name);
  case (name)
    "dual_throughput": fork test_dual_throughput(0); join
    "dual_input1_idle": fork test_dual_throughput(1); join
    "dual_tdest": fork test_dual_tdest(); join
    "dual_commands_full_rate": fork test_dual_commands_full_rate(); join
    "dual_restore_running": fork test_dual_restore_running(); join
    "dual_reset_mid": fork test_dual_reset_mid(); join
    "dual_pass2_stalled": fork test_dual_pass2_stalled(); join
    "dual_fp16_full_rate": fork test_dual_fp16_full_rate(); join
    default: run_dual_directed_test(name);
  endcase
endtask
