// Top-level tests, selected by +test=NAME

task automatic test_smoke();
  start_test(50_000);
  configure_context(0, 2, 0, 0, 0);
  enable(0);
  repeat (4) @(posedge clk);
  for (int i = 0; i < 10; i++) u_source.push(make_ray(0));
  u_source.wait_idle();
  u_scoreboard.predicted_sizes.push_back(10);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain(20_000);
  if (u_scoreboard.total_beats != 10) $fatal(1, "smoke: %0d rays out, expected 10",
                                             u_scoreboard.total_beats);
endtask

task automatic test_random_traffic();
  int prefix;
  longint ends_before, prefix_ends, inside_before, bypass_inside;
  start_test(400_000);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end

  // Full rate, no backpressure
  send_random(6000);
  flush_and_drain();

  // Random backpressure and input gaps, with a Morton prefix
  u_scoreboard.bound_check = 0;
  u_sink.set_random(60);
  u_source.gap_percent = 20;
  prefix = $urandom_range(1, 9);
  reg_write(REG_PREFIX, prefix);
  ends_before = u_scoreboard.packet_ends[END_PREFIX];
  send_random(6000);
  flush_and_drain(200_000);
  prefix_ends = u_scoreboard.packet_ends[END_PREFIX] - ends_before;
  u_sink.set_default();
  u_source.gap_percent = 0;
  u_scoreboard.bound_check = 1;

  // One bypass context
  reg_write(ctx_reg(3, REG_CTX_CFG), 1);
  inside_before = u_scoreboard.bypass_packets_inside_batch;
  send_random(6000);
  flush_and_drain();
  bypass_inside = u_scoreboard.bypass_packets_inside_batch - inside_before;
  $display("random_traffic: %0d packets ended on a change of the top %0d Morton bits, %0d bypass packets began inside a sorted batch",
           prefix_ends, prefix, bypass_inside);
  $display("MEASURE random_traffic batches=%0d max_close_to_dispatch=%0d",
           u_scoreboard.batches_done, u_scoreboard.max_close_to_dispatch);
  if (prefix_ends == 0)
    $fatal(1, "random_traffic: no packet ended on a Morton prefix change at PREFIX %0d", prefix);
  if (bypass_inside == 0)
    $fatal(1, "random_traffic: no bypass packet began inside a sorted batch");
endtask

task automatic test_corner_octant();
  logic [31:0] components[8] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h0000_0001,
      32'h8000_0001
  };
  int count;
  count = 0;
  start_test(50_000);
  configure_context(0, 0, -512, -512, -512);
  configure_context(1, -3, 0, 0, 0);
  enable(0);
  enable(1);
  repeat (4) @(posedge clk);
  for (int n = 0; n < 512; n++) begin
    payload_t ray;
    ray = make_ray(n % 2);
    ray.data[32*LANE_DIR_X+:32] = components[n>>6];
    ray.data[32*LANE_DIR_Y+:32] = components[(n>>3)%8];
    ray.data[32*LANE_DIR_Z+:32] = components[n%8];
    u_source.push(ray);
    count++;
  end
  u_source.wait_idle();
  u_scoreboard.predicted_sizes.push_back(count);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain();
endtask

// Origins far off the grid, denormals, extreme exponents and bases, and NaN in every lane
task automatic test_corner_far();
  logic [31:0] origins[20] = '{
      32'h0000_0000,
      32'h8000_0000,
      32'h7149_F2CA,
      32'hF149_F2CA,
      32'h7F80_0000,
      32'hFF80_0000,
      32'h7F7F_FFFF,
      32'hFF7F_FFFF,
      32'h0000_0001,
      32'h8000_0001,
      32'h007F_FFFF,
      32'h807F_FFFF,
      32'h3F80_0000,
      32'hBF80_0000,
      32'h4B00_0000,
      32'hCB00_0000,
      32'h4B80_0001,
      32'h3EFF_FFFF,
      32'hBEFF_FFFF,
      32'h0080_0000
  };
  logic [31:0] nans[4] = '{32'h7FC0_0000, 32'h7F80_0001, 32'hFFC0_0000, 32'hFFFF_FFFF};
  int exponents[8] = '{-128, 127, 0, 0, -20, 3, 0, 1};
  int bases[8] = '{0, 0, 8388607, -8388608, 12345, -7, 0, -1000};
  int count;
  start_test(100_000);
  for (int round = 0; round < 2; round++) begin
    count = 0;
    for (int c = 0; c < N_CTX; c++) begin
      int k;
      k = round * 4 + c;
      configure_context(c, exponents[k], bases[k], -bases[k], bases[k] / 2);
      if (round == 0) enable(c);
    end
    repeat (4) @(posedge clk);
    for (int i = 0; i < 432; i++) begin
      payload_t ray;
      if (i < 400) begin
        ray = make_ray($urandom % N_CTX);
        for (int axis = 0; axis < 3; axis++)
          ray.data[32*(LANE_ORIGIN_X+axis)+:32] = origins[$urandom%20];
      end else begin
        // NaN of every kind in every lane
        int lane_index;
        lane_index = (i - 400) / 4;
        ray = make_ray(i % N_CTX);
        ray.data[32*lane_index+:32] = nans[i%4];
      end
      u_source.push(ray);
      count++;
    end
    u_source.wait_idle();
    u_scoreboard.predicted_sizes.push_back(count);
    u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
    command(OP_FLUSH, 0);
    drain();
  end
endtask

task automatic test_identical_1024();
  payload_t ray;
  start_test(50_000);
  configure_context(1, 1, -100, -100, -100);
  enable(1);
  repeat (4) @(posedge clk);
  for (int i = 0; i < 1024; i++) begin
    ray = make_ray(1);
    ray.data[95:0] = {32'h4280_0000, 32'hC1A0_0000, 32'h4120_0000};
    ray.data[32*LANE_DIR_X+31] = 1'b1;
    ray.data[32*LANE_DIR_Y+31] = 1'b0;
    ray.data[32*LANE_DIR_Z+31] = 1'b1;
    u_source.push(ray);
  end
  u_scoreboard.predicted_sizes.push_back(1024);
  u_scoreboard.predicted_causes.push_back(CLOSE_FILL);
  u_source.wait_idle();
  drain();
  if (u_scoreboard.count_full != 64)
    $fatal(1, "identical_1024: %0d full packets, expected 64", u_scoreboard.count_full);
endtask

task automatic test_timeout_one();
  int timeouts[2] = '{200, 1};
  start_test(50_000);
  configure_context(2, 0, 0, 0, 0);
  enable(2);
  for (int round = 0; round < 2; round++) begin
    longint accepted, closed;
    reg_write(REG_TIMEOUT, timeouts[round]);
    repeat (4) @(posedge clk);
    u_scoreboard.predicted_sizes.push_back(1);
    u_scoreboard.predicted_causes.push_back(CLOSE_TIMEOUT);
    u_source.push(make_ray(2));
    u_source.wait_idle();
    accepted = u_source.accept_cycle[$];
    drain(20_000);
    closed = u_scoreboard.batches[$].close_cycle;
    // The key pipeline sits between acceptance and the batch, so allow its latency
    if (closed - accepted < timeouts[round] || closed - accepted > timeouts[round] + 64)
      $fatal(1, "timeout_one: batch closed %0d cycles after its ray, timeout %0d",
             closed - accepted, timeouts[round]);
    $display("MEASURE timeout_one timeout=%0d accept_to_close=%0d", timeouts[round],
             closed - accepted);
  end
  repeat (500) @(posedge clk);
  if (u_scoreboard.closes_seen != 2)
    $fatal(1, "timeout_one: %0d closes, expected 2", u_scoreboard.closes_seen);
endtask

// Flush or abort written in the cycle after the last accepted ray
task automatic command_after_last(input int opcode, input int c);
  forever begin
    @(negedge clk);
    if (u_source.pending.size() == 1 && ray_tvalid === 1'b1 && ray_tready === 1'b1) break;
  end
  command(opcode, c, 1);
  if (u_apb.first_access_cycle != u_source.accept_cycle[$] + 1)
    $fatal(1, "testbench: command landed at cycle %0d, last ray at %0d", u_apb.first_access_cycle,
           u_source.accept_cycle[$]);
endtask

task automatic test_flush_after_last();
  start_test(50_000);
  configure_context(0, 1, -300, -300, -300);
  configure_context(1, 2, 0, 0, 0);
  enable(0);
  enable(1);
  repeat (4) @(posedge clk);
  for (int round = 0; round < 2; round++) begin
    int count;
    count = round == 0 ? 100 : 333;
    for (int i = 0; i < count; i++) u_source.push(make_ray(round == 0 ? 0 : i % 2, 30));
    u_scoreboard.predicted_sizes.push_back(count);
    u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
    command_after_last(OP_FLUSH, 0);
    drain(20_000);
  end
  if (u_scoreboard.total_beats != 433)
    $fatal(1, "flush_after_last: %0d rays out, expected 433", u_scoreboard.total_beats);
endtask

task automatic test_abort_after_last();
  logic [31:0] value;
  start_test(60_000);
  configure_context(0, 1, -300, -300, -300);
  enable(0);
  repeat (4) @(posedge clk);
  for (int i = 0; i < 100; i++) u_source.push(make_ray(0, 30));
  command_after_last(OP_ABORT, 0);
  wait_irq_bit(IRQ_ABORT_DONE_LSB, 20_000);
  u_scoreboard.note_abort_done(0);
  drain(20_000);
  if (u_scoreboard.total_beats != 0)
    $fatal(1, "abort_after_last: %0d rays of the aborted context left", u_scoreboard.total_beats);
  u_apb.read_check(ctx_reg(0, REG_CTX_CFG), 32'(CTX_DISABLED) << 4, 32'h30);
  u_apb.read_check(REG_IRQ_STATUS, 32'h1, 32'h0801);
  reg_write(REG_IRQ_STATUS, 32'h1);
  u_apb.read_check(REG_IRQ_STATUS, 32'h0, 32'h0001);

  // The context works again after the abort
  enable(0);
  repeat (4) @(posedge clk);
  for (int i = 0; i < 40; i++) u_source.push(make_ray(0));
  u_source.wait_idle();
  u_scoreboard.predicted_sizes.push_back(40);
  command(OP_FLUSH, 0);
  drain(20_000);
  if (u_scoreboard.total_beats != 40)
    $fatal(1, "abort_after_last: %0d rays out after re-enable, expected 40",
           u_scoreboard.total_beats);
endtask

task automatic test_abort_pass2_stalled();
  logic [31:0] status;
  longint start;
  int stalled;
  start_test(200_000);
  random_configuration(0);
  random_configuration(1);
  enable(0);
  enable(1);
  u_scoreboard.bound_check = 0;

  // Watermark 0, so pressure cannot close the second batch before every slot is taken
  reg_write(REG_WATERMARK, 0);
  u_sink.set_never();
  send_random(2600, 4'b0011);

  // Store full, input stalled, pass 2 busy
  start = cycle;
  stalled = 0;
  while (stalled < 64) begin
    @(negedge clk);
    if (ray_tvalid === 1'b1 && ray_tready === 1'b0 && u_dut.free_count == 0) stalled++;
    else stalled = 0;
    if (cycle - start > 30_000) $fatal(1, "abort_pass2_stalled: the store never filled");
  end
  reg_read(REG_STATUS, status);
  if (!status[12]) $fatal(1, "abort_pass2_stalled: pass 2 not busy with a full store (STATUS 0x%08h)", status);
  command(OP_ABORT, 0);
  repeat (400) @(posedge clk);
  u_sink.set_default();
  wait_irq_bit(IRQ_ABORT_DONE_LSB, 50_000);
  u_scoreboard.note_abort_done(0);
  flush_and_drain(50_000);
endtask

// Abort of a context whose last rays sit in dispatch with their slots already freed.
// ABORT_DONE must wait until they have left, or a re-enabled context would get them.
task automatic test_abort_output_held();
  logic [31:0] value;
  longint start;
  start_test(60_000);
  configure_context(1, 1, -300, -300, -300);
  enable(1);
  u_sink.set_never();
  repeat (4) @(posedge clk);
  for (int i = 0; i < 3; i++) u_source.push(make_ray(1));
  u_source.wait_idle();
  u_scoreboard.predicted_sizes.push_back(3);
  command(OP_FLUSH, 0);

  // Slots freed, rays still held at the output
  start = cycle;
  while (!(u_dut.occupancy[1] == 0 && pkt_tvalid === 1'b1)) begin
    @(negedge clk);
    if (cycle - start > 10_000) $fatal(1, "abort_output_held: the rays never reached the output");
  end
  command(OP_ABORT, 1);
  repeat (300) begin
    @(negedge clk);
    if (pkt_tvalid !== 1'b1) $fatal(1, "abort_output_held: the held beat vanished");
  end
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_ABORT_DONE_LSB + 1])
    $fatal(1, "abort_output_held: ABORT_DONE with a beat of the context still at the output");
  u_apb.read_check(ctx_reg(1, REG_CTX_CFG), 32'(CTX_ABORTING) << 4, 32'h30);

  // The held rays leave as the old owner's, then the abort completes
  u_sink.set_always();
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 1, 20_000);
  u_scoreboard.note_abort_done(1);
  if (u_scoreboard.total_beats != 3)
    $fatal(1, "abort_output_held: %0d rays out before ABORT_DONE, expected 3",
           u_scoreboard.total_beats);
  drain(20_000);
endtask

function automatic logic [31:0] quota(input int minimum, input int maximum);
  return (32'(maximum) << 16) | 32'(minimum);
endfunction

task automatic test_quota_max();
  longint start;
  start_test(150_000);
  for (int c = 0; c < N_CTX; c++) random_configuration(c);

  // Refused quota writes
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(1024, 2048));
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(1, 2048), 1);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(1025, 2048), 1);
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(0, 0), 1);
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(0, 2049), 1);
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(0, 4095), 1);
  reg_write(ctx_reg(2, REG_CTX_QUOTA), quota(0, 0), 1);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 0), 1, 4'b1100);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 1000), 1, 4'b1100);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 0), 0, 4'b0011);
  reg_write(ctx_reg(3, REG_CTX_QUOTA), quota(100, 50), 1);

  // Maximal legal reservations
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(256, 2048));
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(256, 256));
  reg_write(ctx_reg(2, REG_CTX_QUOTA), quota(256, 512));
  reg_write(ctx_reg(3, REG_CTX_QUOTA), quota(256, 2048));
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(257, 2048), 1);
  for (int c = 0; c < N_CTX; c++) begin
    u_apb.read_check(ctx_reg(c, REG_CTX_QUOTA), 0, 0);
    enable(c);
  end
  u_scoreboard.reserve_check = 1;
  u_scoreboard.bound_check = 0;

  // One busy context with the output stalled stops at 2048 - 3 x 256 slots
  u_sink.set_never();
  send_random(1500, 4'b0001);
  start = cycle;
  while (u_dut.occupancy[0] != 1280) begin
    @(posedge clk);
    if (cycle - start > 20_000)
      $fatal(1, "quota_max: context 0 holds %0d slots, expected to reach 1280",
             u_dut.occupancy[0]);
  end
  repeat (300) @(posedge clk);
  u_sink.set_always();
  flush_and_drain(50_000);
  if (u_scoreboard.max_occupancy[0] != 1280)
    $fatal(1, "quota_max: context 0 peaked at %0d slots", u_scoreboard.max_occupancy[0]);

  // A context at its maximum waits for its own slots
  u_sink.set_never();
  send_random(600, 4'b0010);
  start = cycle;
  while (u_dut.occupancy[1] != 256) begin
    @(posedge clk);
    if (cycle - start > 20_000)
      $fatal(1, "quota_max: context 1 holds %0d slots, expected to reach 256", u_dut.occupancy[1]);
  end
  repeat (300) @(posedge clk);
  u_sink.set_always();
  flush_and_drain(50_000);
  $display("MEASURE quota_max peak_context0=%0d peak_context1=%0d",
           u_scoreboard.max_occupancy[0], u_scoreboard.max_occupancy[1]);
endtask

task automatic test_pressure_stall();
  logic [31:0] closes[5];
  start_test(150_000);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;

  // The stall starts with the first output beat, while pass 2 of the first batch holds
  // nearly all of its slots and the next batch fills bank 0, so the store runs short
  send_random(8000);
  wait (u_sink.beats > 0);
  u_sink.stall(1500);
  flush_and_drain(100_000);
  reg_read(REG_CNT_CLOSE_FILL, closes[CLOSE_FILL]);
  reg_read(REG_CNT_CLOSE_MARKER, closes[CLOSE_MARKER]);
  reg_read(REG_CNT_CLOSE_TIMEOUT, closes[CLOSE_TIMEOUT]);
  reg_read(REG_CNT_CLOSE_PRESSURE, closes[CLOSE_PRESSURE]);
  reg_read(REG_CNT_CLOSE_STANDING, closes[CLOSE_STANDING]);
  $display("MEASURE pressure_stall fill=%0d marker=%0d timeout=%0d pressure=%0d standing=%0d min_free=%0d",
           closes[CLOSE_FILL], closes[CLOSE_MARKER], closes[CLOSE_TIMEOUT],
           closes[CLOSE_PRESSURE], closes[CLOSE_STANDING], u_scoreboard.min_free_count);
  if (closes[CLOSE_PRESSURE] == 0)
    $fatal(1, "pressure_stall: no batch closed by store pressure, the fewest free slots were %0d",
           u_scoreboard.min_free_count);

  // One pressure episode closes one batch, never a string of small ones
  if (closes[CLOSE_PRESSURE] != 1)
    $fatal(1, "pressure_stall: %0d batches closed by pressure in one stall", closes[CLOSE_PRESSURE]);
endtask

// Reset in mid-traffic, then a ray and an APB read offered in the first cycle after reset. The
// ports stay quiet in that cycle and take both from the second.
task automatic test_reset_mid();
  longint release_cycle;
  logic [31:0] id_value;
  payload_t probe;
  start_test(150_000);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_sink.set_random(70);
  u_scoreboard.bound_check = 0;
  send_random(3000);
  repeat (1500 + $urandom_range(0, 200)) @(posedge clk);

  // Reset; the source forgets its backlog and the model resets with the block. Reset is raised
  // after a falling edge because the scoreboard checks the ports at every falling edge with
  // rst_n low, and the ports only fall at the next rising edge.
  @(negedge clk);
  #(RESET_SKEW);
  rst_n = 1'b0;
  u_source.clear();
  u_sink.set_default();
  repeat (5) @(posedge clk);
  probe = make_ray(0);
  u_source.push(probe);
  fork
    begin
      #(SKEW / 2);
      u_apb.read(REG_ID, id_value, 0, 1);
    end
  join_none
  @(posedge clk);
  #(RESET_SKEW);
  rst_n = 1'b1;
  release_cycle = cycle;
  u_source.wait_idle(10);
  wait fork;
  if (u_source.accept_cycle[$] != release_cycle + 2)
    $fatal(1, "reset_mid: first ray accepted at cycle %0d, reset released at %0d",
           u_source.accept_cycle[$], release_cycle);

  // The access phase starts in the first cycle after reset, is decoded in the second and ends
  // with PREADY in the third
  if (u_apb.first_access_cycle != release_cycle + 1 || u_apb.last_waits != 2 ||
      u_apb.last_access_cycle != release_cycle + 3 || id_value !== ID_RELEASE)
    $fatal(1, "reset_mid: APB access from cycle %0d to %0d with %0d wait states (reset released at %0d) read 0x%08h",
           u_apb.first_access_cycle, u_apb.last_access_cycle, u_apb.last_waits, release_cycle,
           id_value);

  // Registers are back at reset values, the ray was discarded
  u_apb.read_check(REG_THRESHOLD, 1024);
  u_apb.read_check(REG_FREE_COUNT, N_SLOTS, 32'hFFF);
  u_apb.read_check(REG_STATUS, 0, 32'h1FFF);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED, 32'h3FFF);

  // The block is still in reset in the first cycle after it, so the wait of the probe there is
  // no input stall
  u_apb.read_check(REG_CNT_IN_STALL, 0);
  reg_write(REG_CTRL, 1);

  // Traffic again
  u_scoreboard.bound_check = 1;
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  send_random(1500);
  flush_and_drain();
endtask

// With dir_bits above 0 every context sorts by direction keys of that many bits per bin
task automatic test_throughput(input bit with_bypass, input int timeout_cycles,
                               input int dir_bits = 0);
  real rate;
  longint span;
  string name;
  name = with_bypass ? "throughput_bypass" : (timeout_cycles != 0 ? "throughput_timeout" : "throughput");
  if (dir_bits != 0) name = "throughput_direction";
  start_test(300_000);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c, with_bypass && c == 3);
    if (dir_bits != 0) set_direction_keys(c, dir_bits);
    enable(c);
  end
  if (timeout_cycles != 0) reg_write(REG_TIMEOUT, timeout_cycles);
  u_scoreboard.bound_check = 0;
  u_scoreboard.clear_measurements();
  if (dir_bits != 0) send_sphere(16384, 10);
  else send_random(16384, 4'hF, 10, with_bypass ? 4'b1000 : 4'b0000);
  flush_and_drain(100_000);
  span = u_scoreboard.last_output_cycle - u_scoreboard.first_accept_cycle + 1;
  rate = real'(u_scoreboard.total_beats) / real'(span);
  $display("MEASURE %s rays_per_cycle=%0.3f max_close_to_dispatch=%0d rays=%0d cycles=%0d batches=%0d fill=%0d marker=%0d timeout=%0d pressure=%0d",
           name, rate, u_scoreboard.max_close_to_dispatch, u_scoreboard.total_beats, span,
           u_scoreboard.batches_done, u_scoreboard.count_close[CLOSE_FILL],
           u_scoreboard.count_close[CLOSE_MARKER], u_scoreboard.count_close[CLOSE_TIMEOUT],
           u_scoreboard.count_close[CLOSE_PRESSURE]);
  if (u_scoreboard.total_beats != 16384)
    $fatal(1, "%s: %0d rays out, expected 16384", name, u_scoreboard.total_beats);
  if (rate < 0.45) $fatal(1, "%s: %0.3f rays per cycle, target at least 0.45", name, rate);
  if (u_scoreboard.max_close_to_dispatch > 3500)
    $fatal(1, "%s: %0d cycles from close to last dispatch, bound 3500", name,
           u_scoreboard.max_close_to_dispatch);
endtask

// Register map: reset values, access rules, strobes, refused commands and the interrupt
task automatic test_registers();
  logic [APB_ADDR_W-1:0] unmapped[7] = '{12'h058, 12'h03C, 12'h274, 12'h27C, 12'h0FC, 12'h180, 12'h23C};
  logic [APB_ADDR_W-1:0] read_only[9] = '{REG_ID, REG_SAVE_RECORDS, REG_RESTORE_RECORDS,
                                          REG_STATUS, REG_FREE_COUNT, REG_CNT_RAYS_IN,
                                          REG_CNT_RAYS_RESTORED, REG_CNT_RAYS_IN1,
                                          REG_CNT_IN1_STALL};
  logic [31:0] value;
  start_test(20_000);
  u_apb.read_check(REG_ID, ID_RELEASE);
  u_apb.read_check(REG_THRESHOLD, 1024);
  u_apb.read_check(REG_TIMEOUT, 0);
  u_apb.read_check(REG_WATERMARK, 64);
  u_apb.read_check(REG_PREFIX, 0);
  u_apb.read_check(REG_CTRL, 0);
  u_apb.read_check(REG_CMD, 0);
  u_apb.read_check(ctx_reg(2, REG_CTX_QUOTA), 32'h0800_0000);
  for (int c = 0; c < N_CTX; c++) u_apb.read_check(ctx_reg(c, REG_CTX_KEY), 32'h30);
  foreach (unmapped[i]) begin
    u_apb.read_check(unmapped[i], 0, 0, 1);
    reg_write(unmapped[i], 32'h1, 1);
  end
  foreach (read_only[i]) reg_write(read_only[i], 32'h0, 1);

  // An address that is not a multiple of 4 is unmapped: PSLVERR and no effect, also where
  // the aligned word would take the write
  for (int offset = 1; offset < 4; offset++) begin
    u_apb.read_check(REG_ID + offset, 0, 0, 1);
    u_apb.read_check(REG_THRESHOLD + offset, 0, 0, 1);
    reg_write(REG_THRESHOLD + offset, 32'h0000_0100, 1);
    reg_write(REG_PREFIX + offset, 32'h0000_0003, 1);
    reg_write(REG_CMD + offset, 32'(OP_ENABLE) | (32'(2) << 8), 1);
    reg_write(ctx_reg(3, REG_CTX_QUOTA) + offset, quota(0, 100), 1);
  end
  u_apb.read_check(REG_THRESHOLD, 1024);
  u_apb.read_check(REG_PREFIX, 0);
  u_apb.read_check(REG_STATUS, 0, 32'hFF);
  u_apb.read_check(ctx_reg(3, REG_CTX_QUOTA), 32'h0800_0000);
  if (u_scoreboard.cmd_errors != 0)
    $fatal(1, "registers: unaligned CMD writes counted as %0d commands", u_scoreboard.cmd_errors);

  // A discarded ray counts, and an unaligned COUNTER_CLEAR or W1C leaves it and its
  // interrupt bit alone
  u_source.push(make_ray(2));
  u_source.wait_idle(100);
  repeat (20) @(posedge clk);
  reg_write(REG_CTRL + 1, 32'h0000_0101, 1);
  reg_write(REG_IRQ_STATUS + 1, 32'hFFFF_FFFF, 1);
  u_apb.read_check(REG_CNT_RAYS_DROPPED, 1);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED, 32'h3FFF);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);

  // Legal ranges and byte strobes
  reg_write(REG_THRESHOLD, 63, 1);
  reg_write(REG_THRESHOLD, 1025, 1);
  reg_write(REG_THRESHOLD, 64);
  reg_write(REG_THRESHOLD, 32'h0000_0500, 1, 4'b0010);
  reg_write(REG_THRESHOLD, 32'h0000_0300, 0, 4'b0010);
  u_apb.read_check(REG_THRESHOLD, 32'h340);
  reg_write(REG_WATERMARK, 2049, 1);
  reg_write(REG_WATERMARK, 2048);
  reg_write(REG_PREFIX, 31, 1);
  reg_write(REG_PREFIX, 30);
  reg_write(REG_SAVE_ADDR, 32'hDEAD_BEEF);
  reg_write(REG_RESTORE_COUNT, 32'h1234_5678);
  reg_write(ctx_reg(1, REG_CTX_EXP), 32'hFFFF_FF80);
  reg_write(ctx_reg(1, REG_CTX_BASE_Y), 32'hFF80_0000);
  reg_write(ctx_reg(1, REG_CTX_CFG), 32'hFFFF_FFFF);

  // CTX_KEY of each context, reserved bits, DIR_BITS outside 1 to 5 and the strobe merge
  // into lane 0, which holds both fields
  reg_write(ctx_reg(0, REG_CTX_KEY), 32'hFFFF_FF91);
  reg_write(ctx_reg(1, REG_CTX_KEY), 32'h0000_0020);
  reg_write(ctx_reg(2, REG_CTX_KEY), 32'h0000_0041);
  reg_write(ctx_reg(3, REG_CTX_KEY), 32'h0000_0051);
  u_apb.read_check(ctx_reg(0, REG_CTX_KEY), 32'h11);
  u_apb.read_check(ctx_reg(1, REG_CTX_KEY), 32'h20);
  u_apb.read_check(ctx_reg(2, REG_CTX_KEY), 32'h41);
  u_apb.read_check(ctx_reg(3, REG_CTX_KEY), 32'h51);
  reg_write(ctx_reg(1, REG_CTX_KEY), 32'h0000_0001, 1);
  reg_write(ctx_reg(1, REG_CTX_KEY), 32'h0000_0061, 1);
  reg_write(ctx_reg(1, REG_CTX_KEY), 32'h0000_0070, 1);
  reg_write(ctx_reg(1, REG_CTX_KEY), 32'hFFFF_FF0F, 1, 4'b0001);
  reg_write(ctx_reg(1, REG_CTX_KEY), 32'h0000_0000, 0, 4'b1110);
  u_apb.read_check(ctx_reg(1, REG_CTX_KEY), 32'h20);
  reg_write(ctx_reg(1, REG_CTX_KEY), 32'h1234_5651, 0, 4'b0001);
  u_apb.read_check(ctx_reg(1, REG_CTX_KEY), 32'h51);

  // Refused while the context is ACTIVE, from the access right after the ENABLE, and taken
  // in the access right after the DISABLE, since the context holds no slot
  command(OP_ENABLE, 3);
  u_apb.write(ctx_reg(3, REG_CTX_KEY), 32'h0000_0030, 1, 4'hF, 1);
  u_apb.read_check(ctx_reg(3, REG_CTX_KEY), 32'h51);
  reg_write(ctx_reg(3, REG_CTX_KEY), 32'h0000_0030, 1);
  reg_write(ctx_reg(2, REG_CTX_KEY), 32'h0000_0050);
  u_apb.read_check(ctx_reg(2, REG_CTX_KEY), 32'h50);
  command(OP_DISABLE, 3);
  u_apb.write(ctx_reg(3, REG_CTX_KEY), 32'h0000_0021, 0, 4'hF, 1);
  u_apb.read_check(ctx_reg(3, REG_CTX_KEY), 32'h21);
  for (int a = 'h000; a < 'h240; a += 4) begin
    bit read_only_flag, write_only_flag;
    if (u_scoreboard.mapped(12'(a), read_only_flag, write_only_flag)) u_apb.read(12'(a), value);
  end

  // Illegal and refused commands
  reg_write(REG_CMD, 32'h0000_0000, 1);
  reg_write(REG_CMD, 32'h0000_0008, 1);
  // A command's effect can be read in the access right after it, each with one wait state
  command(OP_SAVE, 0);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR, 32'h3FFF, 0, 1);
  if (u_apb.last_waits != 1)
    $fatal(1, "registers: %0d wait states, the slave has one", u_apb.last_waits);
  if (irq !== 1'b0) $fatal(1, "registers: o_irq high with IRQ_ENABLE 0");
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_CMD_ERROR);
  repeat (2) @(posedge clk);
  if (irq !== 1'b1) $fatal(1, "registers: o_irq low with CMD_ERROR enabled");
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR);
  repeat (2) @(posedge clk);
  if (irq !== 1'b0) $fatal(1, "registers: o_irq high after CMD_ERROR was cleared");
  command(OP_ABORT, 1);
  command(OP_RESTORE, 1);
  command(OP_ENABLE, 1);
  u_apb.read_check(REG_STATUS, 32'(CTX_ACTIVE) << 2, 32'h0C, 0, 1);
  command(OP_ENABLE, 1);
  command(OP_DISABLE, 1);
  u_apb.read_check(ctx_reg(1, REG_CTX_CFG), 32'(CTX_DISABLED) << 4, 32'h30, 0, 1);
  command(OP_DISABLE, 1);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR, 32'h3FFF);
  if (u_scoreboard.cmd_errors != 3)
    $fatal(1, "registers: model counts %0d refused commands", u_scoreboard.cmd_errors);
  reg_write(REG_IRQ_STATUS, 32'h3FFF);
  reg_write(REG_IRQ_ENABLE, 0);
  for (int c = 0; c < N_CTX; c++) reg_write(ctx_reg(c, REG_CTX_KEY), 32'h30);
endtask

// Words of a line, split at spaces, tabs and the line end
function automatic void split_words(input string line, ref string words[$]);
  string word;
  words.delete();
  word = "";
  for (int i = 0; i < line.len(); i++) begin
    if (line[i] inside {" ", "\t", "\n", "\r"}) begin
      if (word.len() != 0) words.push_back(word);
      word = "";
    end else word = {word, string'(line[i])};
  end
  if (word.len() != 0) words.push_back(word);
endfunction

// Directed vector file against the keys and order written by the independent script
task automatic test_cells();
  string name, directory, path, expected_path, line, keyword;
  int file, status, line_number, c, exponent, bx, by, bz, index, nan_flag, dir_bits, owner;
  string words[$];
  key_mode_e mode;
  logic [31:0] lanes[8];
  logic [63:0] key_value;
  payload_t vectors[$];
  grid_t grids[N_CTX];
  bit configured[N_CTX];
  bit keyed[N_CTX];
  int entry_line[N_TREELETS];
  int entry_owner[N_TREELETS];
  bit entry_box[N_TREELETS];
  bit entry_enable[N_TREELETS];
  logic [31:0] entry_first[N_TREELETS][3];
  logic [31:0] entry_second[N_TREELETS][3];
  int order[$];
  longint expected_keys[$];
  int expected_nan[$];

  if (!$value$plusargs("case=%s", name)) $fatal(1, "cells: no +case=NAME given");
  if (!$value$plusargs("cases=%s", directory)) directory = "dv/tests/cases";
  path = {directory, "/", name, ".vec"};
  start_test(60_000);
  foreach (configured[i]) configured[i] = 0;
  foreach (entry_line[i]) entry_line[i] = 0;
  file = $fopen(path, "r");
  if (file == 0) $fatal(1, "cells: cannot open %s", path);
  line_number = 0;
  while (!$feof(file)) begin
    status = $fgets(line, file);
    if (status == 0) continue;
    line_number++;
    if (line.len() < 2 || line[0] == "#") continue;
    if ($sscanf(line, "%s", keyword) != 1) continue;
    split_words(line, words);
    if (keyword == "context") begin
      // Optional key clause: key origin [B], key direction B or key treelet [B]
      if ($sscanf(line, "context %d exp %d base %d %d %d", c, exponent, bx, by, bz) != 5 ||
          !(words.size() inside {8, 10, 11}) || c < 0 || c >= N_CTX)
        $fatal(1, "cells: bad line: %s", line);
      mode = KEY_ORIGIN;
      dir_bits = int'(DIR_BITS_RESET);
      if (words.size() > 8) begin
        if (words[8] != "key" ||
            (words[9] != "origin" && words[9] != "direction" && words[9] != "treelet") ||
            (words[9] == "direction" && words.size() != 11))
          $fatal(1, "cells: bad key clause: %s", line);
        if (words.size() == 11 && $sscanf(words[10], "%d", dir_bits) != 1)
          $fatal(1, "cells: bad DIR_BITS: %s", line);
        if (dir_bits < int'(DIR_BITS_MIN) || dir_bits > int'(DIR_BITS_MAX))
          $fatal(1, "cells: DIR_BITS outside 1 to 5: %s", line);
        if (words[9] == "direction") mode = KEY_DIRECTION;
        if (words[9] == "treelet") mode = KEY_TREELET;
      end
      grids[c].exponent = exponent;
      grids[c].base[0] = bx;
      grids[c].base[1] = by;
      grids[c].base[2] = bz;
      grids[c].mode = mode;
      grids[c].dir_bits = dir_bits;
      configured[c] = 1;
      keyed[c] = words.size() > 8;
    end else if (keyword == "treelet" || keyword == "box") begin
      // treelet I owner C low X Y Z high X Y Z [disabled], or box I owner C min X Y Z max X Y Z
      // with float32 words
      string first_name, second_name;
      first_name = keyword == "treelet" ? "low" : "min";
      second_name = keyword == "treelet" ? "high" : "max";
      if (!(words.size() inside {12, 13}) || (words.size() == 13 && (keyword == "box" ||
          words[12] != "disabled")) || words[2] != "owner" || words[4] != first_name ||
          words[8] != second_name || $sscanf(words[1], "%d", index) != 1 ||
          $sscanf(words[3], "%d", owner) != 1 || index < 0 || index >= N_TREELETS || owner < 0 ||
          owner >= N_CTX)
        $fatal(1, "cells: bad line: %s", line);
      if (entry_line[index] != 0)
        $fatal(1, "cells: entry %0d given on lines %0d and %0d", index, entry_line[index],
               line_number);
      for (int axis = 0; axis < 3; axis++) begin
        int low_cell, high_cell;
        if (keyword == "box") begin
          if ($sscanf(words[5+axis], "%h", entry_first[index][axis]) != 1 ||
              $sscanf(words[9+axis], "%h", entry_second[index][axis]) != 1)
            $fatal(1, "cells: bad box bound: %s", line);
        end else begin
          if ($sscanf(words[5+axis], "%d", low_cell) != 1 ||
              $sscanf(words[9+axis], "%d", high_cell) != 1 || low_cell < 0 || low_cell > 1023 ||
              high_cell < 0 || high_cell > 1023)
            $fatal(1, "cells: bad treelet cell: %s", line);
          entry_first[index][axis] = 32'(low_cell);
          entry_second[index][axis] = 32'(high_cell);
        end
      end
      entry_line[index] = line_number;
      entry_owner[index] = owner;
      entry_box[index] = keyword == "box";
      entry_enable[index] = words.size() == 12;
    end else if (keyword == "ray") begin
      payload_t ray;
      if ($sscanf(line, "ray %d %h %h %h %h %h %h %h %h", c, lanes[0], lanes[1], lanes[2],
                  lanes[3], lanes[4], lanes[5], lanes[6], lanes[7]) != 9)
        $fatal(1, "cells: bad line: %s", line);
      ray.user.ray_id = 16'(vectors.size());
      ray.user.ctx = 2'(c);
      ray.user.flags = 8'($urandom);
      for (int i = 0; i < N_LANES; i++) ray.data[32*i+:32] = lanes[i];
      vectors.push_back(ray);
    end else $fatal(1, "cells: bad line: %s", line);
  end
  $fclose(file);

  // Contexts stay disabled until their entries are written, since an enabled treelet-mode
  // context locks the entries it owns
  for (c = 0; c < N_CTX; c++)
    if (configured[c]) begin
      configure_context(c, grids[c].exponent, grids[c].base[0], grids[c].base[1],
                        grids[c].base[2]);
      if (keyed[c])
        reg_write(ctx_reg(c, REG_CTX_KEY), (32'(grids[c].dir_bits) << 4) | 32'(grids[c].mode));
    end

  // Treelet entries, boxes converted on the grid of their owner as the driver does
  for (int i = 0; i < N_TREELETS; i++) begin
    int unsigned low[3], high[3];
    bit enabled;
    if (entry_line[i] == 0) continue;
    enabled = entry_enable[i];
    if (entry_box[i]) begin
      if (!configured[entry_owner[i]])
        $fatal(1, "cells: box %0d of context %0d has no context line", i, entry_owner[i]);
      treelet_box(entry_first[i], entry_second[i], grids[entry_owner[i]], enabled, low, high);
    end else begin
      for (int axis = 0; axis < 3; axis++) begin
        low[axis] = entry_first[i][axis];
        high[axis] = entry_second[i][axis];
      end
    end
    write_treelet_entry(i, entry_owner[i], low[0], low[1], low[2], high[0], high[1], high[2],
                        enabled);
  end
  for (c = 0; c < N_CTX; c++) if (configured[c]) enable(c);

  // Expected file: header, then index, key and NaN flag in sorted order
  expected_path = {path.substr(0, path.len() - 5), ".expected"};
  file = $fopen(expected_path, "r");
  if (file == 0) $fatal(1, "cells: cannot open %s", expected_path);
  status = $fgets(line, file);
  if (line.len() < 20 || line.substr(0, 19) != "# generated by cells")
    $fatal(1, "cells: %s lacks the generator line", expected_path);
  while ($fscanf(file, "%d %h %d", index, key_value, nan_flag) == 3) begin
    order.push_back(index);
    expected_keys.push_back(longint'(key_value));
    expected_nan.push_back(nan_flag);
  end
  $fclose(file);
  if (order.size() != vectors.size() || vectors.size() == 0 || vectors.size() > 1024)
    $fatal(1, "cells: %0d rays but %0d expected lines", vectors.size(), order.size());

  // The model, with the grids and the table it learned from the writes, agrees with the script
  foreach (order[i]) begin
    key_t key;
    if (!configured[vectors[order[i]].user.ctx])
      $fatal(1, "cells: ray %0d of context %0d, which has no context line", order[i],
             vectors[order[i]].user.ctx);
    key = u_scoreboard.key_now(vectors[order[i]]);
    if (longint'(key) != expected_keys[i] || ray_has_nan(vectors[order[i]].data) != expected_nan[i])
      $fatal(1, "cells: model key 0x%09h for ray %0d, the script gives 0x%09h", key, order[i],
             expected_keys[i]);
  end

  repeat (4) @(posedge clk);
  foreach (vectors[i]) u_source.push(vectors[i]);
  u_source.wait_idle();
  if (vectors.size() < 1024) begin
    u_scoreboard.predicted_sizes.push_back(vectors.size());
    command(OP_FLUSH, 0);
  end
  drain(30_000);

  // Output order and octant against the script
  if (u_sink.received.size() != order.size())
    $fatal(1, "cells: %0d rays out, expected %0d", u_sink.received.size(), order.size());
  foreach (order[i]) begin
    payload_t seen;
    seen = u_sink.received[i];
    if (seen.user.ray_id != 16'(order[i]))
      $fatal(1, "cells: position %0d holds ray %0d, the script orders ray %0d", i, seen.user.ray_id,
             order[i]);
    if (seen.user.flags[7:5] != 3'(expected_keys[i] >> 30) || seen.user.flags[4] != expected_nan[i])
      $fatal(1, "cells: ray %0d left with flags %08b, the script gives key 0x%09h", order[i],
             seen.user.flags, expected_keys[i]);
  end
  test_name = {"cells_", name};
endtask
