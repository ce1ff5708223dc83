// Top-level tests of the cycle-exact rules of the specification

// A read decoded two cycles after a stray response's handshake finds its bit set, so o_irq,
// registered from the bit, is high by the cycle after that
localparam int STRAY_READ_DELAY = 2;

// Waits for the injected stray response on one channel and reads IRQ_STATUS in an access
// decoded exactly STRAY_READ_DELAY cycles after its handshake. The response is seen at the
// falling edge before its handshake, and an immediate access started in the next cycle is
// decoded in the cycle after.
task automatic read_after_stray(input string name, input int bit_index, output longint stray_cycle);
  do @(negedge clk);
  while (!(bit_index == IRQ_STRAY_B ? bvalid === 1'b1 && bready === 1'b1 && u_memory.b_stray_now :
           rvalid === 1'b1 && rready === 1'b1 && u_memory.r_stray_now));
  stray_cycle = cycle + 1;
  @(posedge clk);
  #(SKEW / 2);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << bit_index, 32'(1) << bit_index, 0, 1);
  if (u_apb.first_access_cycle != stray_cycle + STRAY_READ_DELAY)
    $fatal(1, "%s: IRQ_STATUS read decoded at cycle %0d for the stray response at cycle %0d",
           name, u_apb.first_access_cycle, stray_cycle);
endtask

// One stray response: its interrupt bit read as soon as the specification sets it, o_irq
// high from the cycle after, nothing else in IRQ_STATUS, STATUS unchanged, then the bit cleared
task automatic check_stray(input string name, input int bit_index, input logic [31:0] status_before);
  longint stray_cycle;
  read_after_stray(name, bit_index, stray_cycle);
  repeat (3) @(posedge clk);
  if (irq_in_cycle(stray_cycle) || !irq_in_cycle(stray_cycle + STRAY_READ_DELAY + 1))
    $fatal(1, "%s: o_irq is %0d in cycle %0d of the stray response and %0d in cycle %0d",
           name, irq_in_cycle(stray_cycle), stray_cycle,
           irq_in_cycle(stray_cycle + STRAY_READ_DELAY + 1), stray_cycle + STRAY_READ_DELAY + 1);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << bit_index, 32'hFFFF);
  u_apb.read_check(REG_STATUS, status_before, 32'h3FF);
  reg_write(REG_IRQ_STATUS, 32'(1) << bit_index);
  u_apb.read_check(REG_IRQ_STATUS, 0, 32'hFFFF);
endtask

// A B response with no write response due: with the save engine idle, with a restore
// running, with a save whose first AW waits for AWREADY, and after that AW but before its
// WLAST. Each sets STRAY_B alone, and the save or restore around it ends as if it had not
// come.
task automatic test_stray_b();
  string name;
  payload_t records[$], sent[$];
  logic [31:0] status;
  bit error;
  name = "stray_b";
  start_test(80_000);
  port_log_on = 1;
  random_configuration(0);
  random_configuration(1);
  enable(0);
  enable(1);
  memory_setup(20, 20, 100, 0);
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_STRAY_B);

  // Nothing running
  reg_read(REG_STATUS, status);
  u_memory.reset_counts();
  u_memory.inject_stray_b(AXI_RESP_OKAY);
  check_stray(name, IRQ_STRAY_B, status);

  // SLVERR with a restore running, which neither fails nor stops
  fill_area(32'h0005_0000, 40, records);
  start_restore(1, 32'h0005_0000, 40);
  wait (u_memory.read_bursts >= 2);
  reg_read(REG_STATUS, status);
  u_memory.inject_stray_b(AXI_RESP_SLVERR);
  check_stray(name, IRQ_STRAY_B, status);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR after a stray B", name);
  flush_and_drain(20_000);

  // DECERR while the save's first AW waits, so no write burst is outstanding
  send_context_rays(0, 60, sent);
  u_memory.aw_ready_percent = 0;
  start_save(0, 32'h0006_0000);
  wait (awvalid === 1'b1);
  repeat (5) @(posedge clk);
  if (writes_outstanding() != 0 || bus_writes.size() != 0)
    $fatal(1, "%s: a write burst was accepted with AWREADY low", name);
  reg_read(REG_STATUS, status);
  u_memory.inject_stray_b(AXI_RESP_DECERR);
  check_stray(name, IRQ_STRAY_B, status);
  u_memory.aw_ready_percent = 100;
  wait_save_end(0, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR after a stray DECERR on B", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 60);
  check_area(name, 32'h0006_0000, 60, sent);

  // SLVERR after the first AW handshake but before its WLAST, which AXI4 does not allow to
  // answer the burst
  enable(0);
  send_context_rays(0, 60, sent);
  u_memory.w_ready_percent = 0;
  clear_bus_log();
  start_save(0, 32'h0006_8000);
  wait (bus_writes.size() != 0 && wvalid === 1'b1);
  repeat (5) @(posedge clk);
  if (bus_w_beats != 0) $fatal(1, "%s: a W beat was taken with WREADY low", name);
  reg_read(REG_STATUS, status);
  u_memory.inject_stray_b(AXI_RESP_SLVERR);
  check_stray(name, IRQ_STRAY_B, status);
  u_memory.w_ready_percent = 100;
  wait_save_end(0, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR after a stray SLVERR on B before WLAST", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 60);
  check_area(name, 32'h0006_8000, 60, sent);
  reg_write(REG_IRQ_ENABLE, 0);
  port_log_on = 0;
endtask

// An R beat with no read burst due: with the restore engine idle, with a save running, and
// with a restore whose first AR waits for ARREADY
task automatic test_stray_r();
  string name;
  payload_t records[$], sent[$];
  logic [31:0] status;
  bit error;
  name = "stray_r";
  start_test(80_000);
  port_log_on = 1;
  random_configuration(0);
  random_configuration(1);
  enable(0);
  enable(1);
  memory_setup(20, 20, 100, 0);
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_STRAY_R);

  // Nothing running
  reg_read(REG_STATUS, status);
  u_memory.reset_counts();
  u_memory.inject_stray_r(AXI_RESP_OKAY);
  check_stray(name, IRQ_STRAY_R, status);

  // SLVERR with a save running, which neither fails nor loses a record
  send_context_rays(0, 60, sent);
  start_save(0, 32'h0007_0000);
  wait (u_memory.write_bursts >= 1);
  reg_read(REG_STATUS, status);
  u_memory.inject_stray_r(AXI_RESP_SLVERR);
  check_stray(name, IRQ_STRAY_R, status);
  wait_save_end(0, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR after a stray R", name);
  check_area(name, 32'h0007_0000, 60, sent);

  // DECERR while the restore's first AR waits, so no read burst is outstanding
  enable(0);
  fill_area(32'h0008_0000, 30, records);
  u_memory.ar_ready_percent = 0;
  start_restore(1, 32'h0008_0000, 30);
  wait (arvalid === 1'b1);
  repeat (5) @(posedge clk);
  if (bus_reads.size() != 0) $fatal(1, "%s: a read burst was accepted with ARREADY low", name);
  reg_read(REG_STATUS, status);
  u_memory.inject_stray_r(AXI_RESP_DECERR);
  check_stray(name, IRQ_STRAY_R, status);
  u_memory.ar_ready_percent = 100;
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR after a stray DECERR on R", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 30);
  flush_and_drain(20_000);
  check_record_output(name, records, 1, 0, 30);
  reg_write(REG_IRQ_ENABLE, 0);
  port_log_on = 0;
endtask

// RAY_DROPPED and NAN_RAY: a NaN ray discarded at the input sets RAY_DROPPED only, an admitted
// NaN ray sets NAN_RAY, and a drop at dispatch sets RAY_DROPPED
task automatic test_drop_flags();
  string name;
  payload_t ray;
  logic [31:0] value;
  int discarded_before, seen;
  name = "drop_flags";
  start_test(60_000);

  // Discarded NaN ray
  ray = make_ray(1);
  ray.data[32*LANE_DIR_Z+:32] = 32'h7FC0_0000;
  u_source.push(ray);
  u_source.wait_idle(100);
  repeat (20) @(posedge clk);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED, 32'hFFFF);
  expect_count(name, REG_CNT_NAN_RAYS, "CNT_NAN_RAYS", 0);
  expect_count(name, REG_CNT_RAYS_DROPPED, "CNT_RAYS_DROPPED", 1);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);

  // Admitted NaN ray
  configure_context(1, 1, 0, 0, 0);
  enable(1);
  u_source.push(ray);
  u_source.wait_idle(100);
  repeat (20) @(posedge clk);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_NAN_RAY, 32'hFFFF);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_NAN_RAY);
  flush_and_drain(10_000);

  // Sorted rays held behind a stalled output when their context is disabled, with no ray
  // arriving after it, so every drop is one at dispatch
  u_scoreboard.bound_check = 0;
  u_sink.set_never();
  for (int i = 0; i < 80; i++) u_source.push(make_ray(1));
  u_source.wait_idle(1_000);
  command(OP_FLUSH, 0);
  wait (pkt_tvalid === 1'b1);
  repeat (50) @(posedge clk);
  u_apb.read_check(REG_IRQ_STATUS, 0, 32'hFFFF);
  discarded_before = u_scoreboard.count_discarded;
  command(OP_DISABLE, 1);
  repeat (50) @(posedge clk);
  u_sink.set_always();
  drain(10_000);
  seen = 0;
  foreach (u_sink.received[i]) if (u_sink.received[i].user.ctx == 1) seen++;
  if (seen >= 81) $fatal(1, "%s: every ray of the disabled context left", name);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED, 32'hFFFF);
  reg_read(REG_CNT_RAYS_DROPPED, value);
  if (value != 32'(1 + 81 - seen) || u_scoreboard.count_discarded != discarded_before)
    $fatal(1, "%s: CNT_RAYS_DROPPED reads %0d with %0d of 81 rays out, expected %0d, all at dispatch",
           name, value, seen, 1 + 81 - seen);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);
  $display("MEASURE drop_flags output_after_disable=%0d dropped_at_dispatch=%0d", seen, 81 - seen);
endtask

// The marker of a FLUSH, ABORT or SAVE decoded in cycle d is taken into the marker head in
// d + 2, so every ray accepted up to d + 1 is ahead of it, and TREADY stays high. With input 0
// the last winner, the round robin moves the marker in d + 3 ahead of a probe accepted in d + 2.
localparam int MARKER_OFFER = 2;

// A register write is decoded in cycle decode and the probe ray offered from decode + offset.
// Both start just after a rising edge: an immediate APB access has its setup phase in the
// current cycle and is decoded in the next, and the source raises TVALID at the next edge, so
// a probe pushed now is offered in the cycle before the decode.
task automatic write_around_ray(input string name, input logic [APB_ADDR_W-1:0] addr,
                                input logic [31:0] data, input payload_t probe, input int offset,
                                output longint decode, output longint accept);
  if (u_source.backlog() != 0 || u_apb.requests.size() != 0)
    $fatal(1, "%s: the source or the APB master is busy before the probe", name);
  @(posedge clk);
  #(SKEW / 2);
  fork
    u_apb.write(addr, data, 0, 4'hF, 1);
  join_none
  repeat (offset + 1) @(posedge clk);
  if (offset >= 0) #(SKEW / 2);
  u_source.push(probe);
  u_source.wait_idle(100);
  wait fork;
  decode = u_apb.first_access_cycle;
  accept = u_source.accept_cycle[$];
endtask

task automatic command_around_ray(input string name, input int opcode, input int c,
                                  input payload_t probe, input int offset, output longint decode,
                                  output longint accept);
  write_around_ray(name, REG_CMD, 32'(opcode) | (32'(c) << 8), probe, offset, decode, accept);
endtask

// Accesses back to back from just after a rising edge, each decoded three cycles after the one
// before: a write decoded in cycle decode, then a read of CNT_RAYS_IN decoded in decode + 3
task automatic quota_write_then_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                     output longint decode, output logic [31:0] count);
  @(posedge clk);
  #(SKEW / 2);
  decode = cycle + 2;
  fork
    u_apb.write(addr, data, 0, 4'hF, 1);
    begin
      #1;
      u_apb.read(REG_CNT_RAYS_IN, count, 0, 1);
    end
  join
  if (u_apb.first_access_cycle != decode + 3)
    $fatal(1, "testbench: read decoded at cycle %0d after the write decoded at %0d",
           u_apb.first_access_cycle, decode);
endtask

// A read of CNT_RAYS_IN decoded in decode - 3, the write in decode, a read in decode + 3
task automatic quota_read_write_read(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                     output longint decode, output logic [31:0] before_count,
                                     output logic [31:0] after_count);
  @(posedge clk);
  #(SKEW / 2);
  decode = cycle + 5;
  fork
    u_apb.read(REG_CNT_RAYS_IN, before_count, 0, 1);
    begin
      #1;
      u_apb.write(addr, data, 0, 4'hF, 1);
    end
    begin
      #2;
      u_apb.read(REG_CNT_RAYS_IN, after_count, 0, 1);
    end
  join
  if (u_apb.first_access_cycle != decode + 3)
    $fatal(1, "testbench: read decoded at cycle %0d, the write at %0d", u_apb.first_access_cycle,
           decode);
endtask

// Probe output seen
function automatic bit probe_left(input payload_t probe);
  foreach (u_sink.received[i])
    if (u_sink.received[i].user.ray_id == probe.user.ray_id &&
        u_sink.received[i].data == as_built(probe).data)
      return 1;
  return 0;
endfunction

// For each command and each offset of the probe: ten rays of context 0 and ten of context 1
// wait in the open batch. A FLUSH marker closes the batch with the probe only if the probe was
// accepted before the marker's cycle at the input. An ABORT or SAVE can close the batch by
// STANDING before its marker arrives, and the marker then closes the batch holding the probe,
// so there the probe must leave without another FLUSH exactly when it is ahead.
task automatic test_marker_cycle();
  string name;
  int opcodes[3] = '{OP_FLUSH, OP_ABORT, OP_SAVE};
  bit error;
  name = "marker_cycle";
  start_test(150_000);
  memory_setup(10, 10, 100, 0);
  configure_context(0, 1, -300, -300, -300);
  configure_context(1, 2, 0, 0, 0);
  enable(0);
  enable(1);
  foreach (opcodes[k])
    for (int offset = -1; offset <= 3; offset++) begin
      longint decode, accept, expected;
      bit ahead;
      payload_t probe;
      for (int i = 0; i < 20; i++) u_source.push(make_ray(i % 2, 20));
      u_source.wait_idle(1_000);
      repeat (40) @(posedge clk);
      // An ABORT changes the contexts that reserve slots, so the probe's context, above its
      // minimum, gets no slot in the two cycles from d + 2 and the marker goes first
      ahead = (offset < MARKER_OFFER) && !((opcodes[k] == OP_ABORT) && (offset == MARKER_OFFER - 1));
      if (opcodes[k] == OP_FLUSH) begin
        u_scoreboard.predicted_sizes.push_back(ahead ? 21 : 20);
        u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
      end
      probe = make_ray(1);
      command_around_ray(name, opcodes[k], 0, probe, offset, decode, accept);
      expected = decode + offset;
      if (accept != expected)
        $fatal(1, "%s: opcode %0d, probe offered from cycle %0d was accepted at %0d, expected %0d (decode at %0d)",
               name, opcodes[k], decode + offset, accept, expected, decode);
      case (opcodes[k])
        OP_ABORT: begin
          wait_irq_bit(IRQ_ABORT_DONE_LSB, 20_000);
          u_scoreboard.note_abort_done(0);
          reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_ABORT_DONE_LSB);
          enable(0);
        end
        OP_SAVE: begin
          wait_save_end(0, 20_000, error);
          if (error) $fatal(1, "%s: SAVE_ERROR", name);
          enable(0);
        end
        default: ;
      endcase
      if (opcodes[k] != OP_FLUSH) begin
        longint start;
        start = cycle;
        while (!probe_left(probe) && cycle - start < 4_000) @(posedge clk);
        if (probe_left(probe) != ahead) begin
          int seq;
          seq = u_scoreboard.rays.size() - 1;
          while (seq > 0 && u_scoreboard.rays[seq].payload.user.ray_id != probe.user.ray_id) seq--;
          $fatal(1, "%s: opcode %0d decoded at cycle %0d, the probe accepted at %0d is %s the marker, but it %0s without a FLUSH (probe moved at %0d and entered the key pipeline at %0d, the marker entered it at %0d)",
                 name, opcodes[k], decode, accept, ahead ? "ahead of" : "behind",
                 probe_left(probe) ? "left" : "stayed", u_scoreboard.rays[seq].head_cycle,
                 u_scoreboard.rays[seq].key_cycle, u_scoreboard.marker_cycle[0]);
        end
      end
      if (!ahead) begin
        u_scoreboard.predicted_sizes.push_back(1);
        u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
        command(OP_FLUSH, 0);
      end
      drain(20_000);
      if (u_scoreboard.predicted_sizes.size() != 0)
        $fatal(1, "%s: a predicted batch did not close", name);
      if (ahead)
        $display("%s: opcode %0d decoded at cycle %0d, probe accepted at %0d, ahead of the marker",
                 name, opcodes[k], decode, accept);
      else
        $display("%s: opcode %0d decoded at cycle %0d, probe accepted at %0d, behind the marker",
                 name, opcodes[k], decode, accept);
    end
endtask

// Dispatch decides a ray's fate from the state STATUS shows in the cycle it takes the ray from
// the sorted stream. A DISABLE decoded in cycle d shows from d + 2, so the last ray that
// leaves is one taken in d + DISABLE_LAST_TAKE.
localparam int DISABLE_LAST_TAKE = 1;

// DISABLE of context 1 while a batch of contexts 0 and 1 streams through dispatch at full rate:
// every ray of context 1 taken up to the boundary leaves and every later one is dropped
task automatic test_disable_boundary();
  string name;
  int exercised;
  name = "disable_boundary";
  start_test(200_000);
  configure_context(0, 1, -300, -300, -300);
  configure_context(1, 2, 0, 0, 0);
  enable(0);
  enable(1);
  u_scoreboard.bound_check = 0;
  exercised = 0;
  for (int round = 0; round < 4; round++) begin
    longint decode;
    int first, taken_before, taken_after, seen;
    bit before_edge, after_edge;
    first = u_sink.received.size();
    disable_takes.delete();
    disable_watch = 1;
    send_random(1100, 4'b0011, 10);
    wait (disable_takes.size() > 40 + $urandom_range(0, 200));
    @(negedge clk);
    command(OP_DISABLE, 1, 1);
    decode = u_apb.first_access_cycle;
    flush_and_drain(40_000);
    disable_watch = -1;

    taken_before = 0;
    taken_after = 0;
    before_edge = 0;
    after_edge = 0;
    foreach (disable_takes[i]) begin
      if (disable_takes[i] <= decode + DISABLE_LAST_TAKE) taken_before++;
      else taken_after++;
      if (disable_takes[i] == decode + DISABLE_LAST_TAKE) before_edge = 1;
      if (disable_takes[i] == decode + DISABLE_LAST_TAKE + 1) after_edge = 1;
    end
    seen = 0;
    for (int i = first; i < u_sink.received.size(); i++)
      if (u_sink.received[i].user.ctx == 1) seen++;
    if (seen != taken_before)
      $fatal(1, "%s: round %0d, %0d rays of context 1 left, dispatch took %0d up to cycle %0d and %0d after it (DISABLE decoded at %0d)",
             name, round, seen, taken_before, decode + DISABLE_LAST_TAKE, taken_after, decode);
    if (before_edge && after_edge) exercised++;
    $display("%s: round %0d, DISABLE at cycle %0d, %0d rays of context 1 taken before, %0d after, takes at the boundary %0d%0d",
             name, round, decode, taken_before, taken_after, before_edge, after_edge);
    enable(1);
  end
  if (exercised == 0)
    $fatal(1, "%s: no round had takes of context 1 on both sides of the boundary", name);
endtask

// ev_close is registered and pulses in the cycle after the close decision (batch unit notes,
// Close rules), so a batch that closes in cycle d + 1 pulses in d + 2
localparam int CLOSE_PULSE_LAG = 1;

// Ray accepted in cycle when, or -1
function automatic int accepted_in(input longint when);
  foreach (u_source.accept_cycle[i]) if (u_source.accept_cycle[i] == when) return i;
  return -1;
endfunction

// Configuration writes while rays of the context are inside take effect at the cycles of the
// specification's table. The scoreboard keys rays accepted from the cycle before a CTX_EXP or
// CTX_BASE write's decode cycle with the new value, sorts rays by the BYPASS value their
// acceptance cycle gives, and judges every TLAST by the PREFIX of the ray behind it.
task automatic test_config_timing();
  string name;
  logic [31:0] before_count, after_count;
  longint decode, accept, start;
  payload_t probe;
  name = "config_timing";
  start_test(200_000);
  configure_context(0, 1, -300, -300, -300);
  configure_context(1, 2, 0, 0, 0);
  enable(0);
  enable(1);
  u_scoreboard.bound_check = 0;

  // Exponent and bases written while rays stream in at full rate
  for (int round = 0; round < 4; round++) begin
    send_random(300, 4'b0001, 10);
    repeat ($urandom_range(60, 200)) @(posedge clk);
    case (round)
      0: reg_write(ctx_reg(0, REG_CTX_EXP), 32'h03);
      1: reg_write(ctx_reg(0, REG_CTX_BASE_X), 32'hFF_FF00);
      2: reg_write(ctx_reg(0, REG_CTX_BASE_Y), 32'h00_0040);
      default: reg_write(ctx_reg(0, REG_CTX_BASE_Z), 32'hFF_FFC0);
    endcase
    decode = u_apb.first_access_cycle;
    if (accepted_in(decode - 2) < 0 || accepted_in(decode - 1) < 0)
      $fatal(1, "%s: no ray accepted in the two cycles before the write at cycle %0d", name,
             decode);
    flush_and_drain(20_000);
  end

  // BYPASS: the first ray accepted after the decode cycle follows the new value
  for (int value = 1; value >= 0; value--) begin
    send_random(40, 4'b0010, 10);
    u_source.wait_idle(1_000);
    repeat (40) @(posedge clk);
    probe = make_ray(1);
    write_around_ray(name, ctx_reg(1, REG_CTX_CFG), 32'(value), probe, 1, decode, accept);
    if (accept != decode + 1)
      $fatal(1, "%s: BYPASS probe accepted at cycle %0d, the write decoded at %0d", name, accept,
             decode);
    send_random(40, 4'b0010, 10);
    flush_and_drain(20_000);
  end

  // CTX_QUOTA raised while a ray waits at the input head on the maximum: the first new slot is
  // granted in d + 2, so CNT_RAYS_IN read in d + 3 holds exactly one more
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 100));
  u_sink.set_never();
  send_random(150, 4'b0001, 10);
  start = cycle;
  while (!(u_dut.occupancy[0] == 100 && ray_tvalid === 1'b1 && ray_tready === 1'b0)) begin
    @(posedge clk);
    if (cycle - start > 5_000) $fatal(1, "%s: context 0 never stopped at its maximum", name);
  end
  repeat (20) @(posedge clk);
  reg_read(REG_CNT_RAYS_IN, before_count);
  quota_write_then_read(ctx_reg(0, REG_CTX_QUOTA), quota(0, 2048), decode, after_count);
  if (after_count != before_count + 1)
    $fatal(1, "%s: CNT_RAYS_IN went from %0d to %0d by the read three cycles after the quota was raised at cycle %0d, expected one slot granted in the second cycle after it",
           name, before_count, after_count, decode);
  u_sink.set_always();
  flush_and_drain(20_000);

  // CTX_QUOTA lowered below the occupancy while rays get a slot in every cycle: the grant in
  // d + 1 still follows the old maximum and none follows from d + 2, so a read decoded three
  // cycles before the write and one three cycles after it differ by five grants
  u_sink.set_never();
  send_random(400, 4'b0001, 10);
  wait (u_dut.occupancy[0] > 60);
  quota_read_write_read(ctx_reg(0, REG_CTX_QUOTA), quota(0, 20), decode, before_count, after_count);
  if (after_count != before_count + 5)
    $fatal(1, "%s: CNT_RAYS_IN went from %0d to %0d across a quota lowered at cycle %0d, expected five grants up to the cycle after it",
           name, before_count, after_count, decode);
  repeat (100) @(posedge clk);
  u_apb.read_check(REG_CNT_RAYS_IN, after_count);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 2048));
  u_sink.set_always();
  flush_and_drain(20_000);

  // TIMEOUT written below the cycles a one-ray batch has waited closes it in d + 1, and 0
  // stops a running timeout at once
  u_source.push(make_ray(1));
  u_source.wait_idle(100);
  repeat (500) @(posedge clk);
  u_scoreboard.predicted_sizes.push_back(1);
  u_scoreboard.predicted_causes.push_back(CLOSE_TIMEOUT);
  reg_write(REG_TIMEOUT, 100);
  decode = u_apb.first_access_cycle;
  drain(10_000);
  if (u_scoreboard.batches[$].close_cycle != decode + 1 + CLOSE_PULSE_LAG)
    $fatal(1, "%s: TIMEOUT written at cycle %0d, close pulse at cycle %0d, expected %0d", name,
           decode, u_scoreboard.batches[$].close_cycle, decode + 1 + CLOSE_PULSE_LAG);
  reg_write(REG_TIMEOUT, 300);
  u_source.push(make_ray(1));
  u_source.wait_idle(100);
  repeat (200) @(posedge clk);
  reg_write(REG_TIMEOUT, 0);
  start = u_scoreboard.closes_seen;
  repeat (600) @(posedge clk);
  if (u_scoreboard.closes_seen != start)
    $fatal(1, "%s: a batch closed after TIMEOUT was written to 0", name);
  u_scoreboard.predicted_sizes.push_back(1);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain(10_000);

  // WATERMARK written above the free count closes the open batch by PRESSURE in d + 1
  for (int i = 0; i < 30; i++) u_source.push(make_ray(1));
  u_source.wait_idle(1_000);
  repeat (100) @(posedge clk);
  u_scoreboard.predicted_sizes.push_back(30);
  u_scoreboard.predicted_causes.push_back(CLOSE_PRESSURE);
  reg_write(REG_WATERMARK, 2040);
  decode = u_apb.first_access_cycle;
  drain(10_000);
  if (u_scoreboard.batches[$].close_cycle != decode + 1 + CLOSE_PULSE_LAG)
    $fatal(1, "%s: WATERMARK written at cycle %0d, close pulse at cycle %0d, expected %0d", name,
           decode, u_scoreboard.batches[$].close_cycle, decode + 1 + CLOSE_PULSE_LAG);
  reg_write(REG_WATERMARK, 64);

  // PREFIX rewritten again and again while a full batch streams through dispatch
  send_random(1100, 4'b0011, 30);
  wait (u_sink.beats > 200);
  for (int i = 0; i < 12; i++) begin
    reg_write(REG_PREFIX, $urandom_range(0, 12));
    repeat ($urandom_range(0, 40)) @(posedge clk);
  end
  flush_and_drain(40_000);
  reg_write(REG_PREFIX, 0);
endtask

// Bypass rays of context 0 stream in, beside sorted rays of context 1, when a
// DISABLE, an ABORT or a save write error changes context 0. Over the rounds of each kind,
// every one of the 32 cycles before the change must have accepted a bypass ray, and the
// rounds with random output backpressure add rays that wait at the input and in the bypass
// FIFO across the change. The scoreboard decides each ray at the input head and
// at dispatch, and checks every counter read.
localparam int STATE_CHANGE_REACH = 32;

task automatic test_bypass_state_change();
  string name;
  bit error;
  logic [31:0] value;
  logic [STATE_CHANGE_REACH:1] covered[3];
  bit empty_save;
  int empty_saves;
  name = "bypass_state_change";
  empty_saves = 0;
  start_test(800_000);
  configure_context(0, 1, -300, -300, -300, 1);
  configure_context(1, 2, 0, 0, 0);
  enable(0);
  enable(1);
  u_scoreboard.bound_check = 0;
  for (int kind = 0; kind < 3; kind++) covered[kind] = 0;
  for (int round = 0; round < 30; round++) begin
    int kind;
    int first;
    longint change;
    bit backpressure;
    kind = round < 6 ? round % 2 : 2;
    backpressure = round == 4 || round == 5 || round % 7 == 6;
    if (kind == 2) memory_setup(4 + round % 5, 8 + round % 5, 100, 0);
    else memory_setup(10 + round, 40 + round, 80, 0);
    // A saving context's bypass rays leave one every three cycles, which would lock the
    // input's stalls to the writer's beats, so most save rounds send at a lower rate
    u_source.gap_percent = (kind == 2 && round % 3 != 0) ? 70 : 0;
    if (backpressure) u_sink.set_random(60);
    else u_sink.set_always();
    clear_bus_log();
    first = u_source.accept_cycle.size();
    send_random(700, 4'b0001, 10);
    send_random(100, 4'b0010, 10);
    wait (u_source.accept_cycle.size() > first + 200 + $urandom_range(0, 100));
    @(posedge clk);
    #(SKEW / 2);
    case (kind)
      0: begin
        command(OP_DISABLE, 0, 1);
        change = u_apb.first_access_cycle;
      end
      1: begin
        command(OP_ABORT, 0, 1);
        change = u_apb.first_access_cycle;
      end
      default: begin
        longint start;
        u_memory.inject_write_error(0, AXI_RESP_SLVERR);
        start_save(0, 32'h0001_0000);
        start = cycle;
        while (bus_write_error_cycle < 0 && u_scoreboard.state[0] != CTX_DISABLED) begin
          @(posedge clk);
          if (cycle - start > 20_000)
            $fatal(1, "%s: round %0d, the save of context 0 neither wrote a burst with a response nor ended within 20000 cycles",
                   name, round);
        end
        change = bus_write_error_cycle;
      end
    endcase

    // With the input idle between rays, the context's rays can all leave through dispatch
    // before the SAVE shows and drain before the next one arrives. That save has no record
    // and no burst to fail, so it must end with SAVE_DONE.
    empty_save = kind == 2 && change < 0;
    if (empty_save) begin
      if (bus_writes.size() != 0)
        $fatal(1, "%s: round %0d, the save ended after %0d bursts without the write error on its first",
               name, round, bus_writes.size());
      $display("%s: round %0d, the save drained before any ray of the context was diverted", name,
               round);
      empty_saves++;
    end
    for (int i = first; i < u_source.accept_cycle.size() && !empty_save; i++)
      if (u_source.accept_cycle[i] < change && u_source.accept_cycle[i] >= change - STATE_CHANGE_REACH)
        covered[kind][change-u_source.accept_cycle[i]] = 1;
    $display("%s: round %0d, change of kind %0d at cycle %0d, cycles before it with an accepted ray so far %b",
             name, round, kind, change, covered[kind]);

    // Counters read while the rest of the rays stream in and are discarded
    reg_read(REG_CNT_RAYS_IN, value);
    reg_read(REG_CNT_RAYS_DROPPED, value);
    u_source.wait_idle(40_000);
    case (kind)
      1: begin
        wait_irq_bit(IRQ_ABORT_DONE_LSB, 40_000);
        u_scoreboard.note_abort_done(0);
        reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_ABORT_DONE_LSB);
      end
      2: begin
        wait_save_end(0, 40_000, error);
        if (error == empty_save)
          $fatal(1, "%s: round %0d, the save ended %s SAVE_ERROR after %0d bursts", name, round,
                 error ? "with" : "without", bus_writes.size());
      end
      default: ;
    endcase
    u_sink.set_always();
    flush_and_drain(40_000);
    reg_read(REG_CNT_RAYS_IN, value);
    reg_read(REG_CNT_RAYS_DROPPED, value);
    reg_read(REG_CNT_RAYS_SAVED, value);
    enable(0);
  end
  u_source.gap_percent = 0;
  if (empty_saves > 4)
    $fatal(1, "%s: %0d of 24 save rounds had nothing to save", name, empty_saves);
  for (int kind = 0; kind < 3; kind++)
    if (covered[kind] != '1)
      $fatal(1, "%s: change of kind %0d never met accepted rays in the cycles %b before it", name,
             kind, ~covered[kind]);
endtask

// Sorted rays of context 0 with bypass rays of context 1 among them. The bypass rays all point
// into octant 0, so that the FIFO builds packets of several rays.
task automatic send_share_mix(input int count, input int bypass_percent);
  for (int i = 0; i < count; i++) begin
    payload_t ray;
    if (($urandom % 100) < bypass_percent) begin
      ray = make_ray(1);
      for (int axis = 0; axis < 3; axis++) ray.data[32*(LANE_DIR_X+axis)+31] = 1'b0;
    end else ray = make_ray(0, 10);
    u_source.push(ray);
  end
endtask

// DISABLE, ABORT and SAVE of a bypass context while another context's batches stream
task automatic test_bypass_share_drop();
  string name;
  bit error;
  int skipped[3], after[3];
  name = "bypass_share_drop";
  start_test(600_000);
  memory_setup(2, 8, 100, 0);
  configure_context(0, 1, -300, -300, -300);
  configure_context(1, 2, 0, 0, 0, 1);
  reg_write(REG_THRESHOLD, 256);
  enable(0);
  enable(1);
  u_scoreboard.bound_check = 0;
  u_sink.set_random(30);
  foreach (skipped[kind]) begin
    skipped[kind] = 0;
    after[kind] = 0;
  end

  for (int round = 0; round < 12; round++) begin
    int kind;
    int tail;
    int skipped_before, after_before;
    longint start;
    kind = round % 3;

    // The burst of bypass rays is more than one packet can take, so the FIFO still holds
    // some once it has arrived. Software stops the bypass rays before a SAVE, so that the
    // save can drain. An ABORT completes only once the FIFO has drained, so it is issued
    // with at most two rays there, which leaves the batch streaming after the last drop.
    tail = 1500;
    send_share_mix(600, 20);
    if (kind != 1) send_share_mix(24, 100);
    if (kind == 2) send_random(tail, 4'b0001, 10);
    else send_share_mix(tail, 20);

    // Command with bypass rays in the FIFO while a batch is on the sorted stream
    start = cycle;
    while (u_scoreboard.in_bypass.size() < (kind == 1 ? 1 : 4) ||
           (kind == 1 && u_scoreboard.in_bypass.size() > 2) || u_scoreboard.observed.size() == 0 ||
           u_source.pending.size() > tail) begin
      @(posedge clk);
      if (cycle - start > 20_000)
        $fatal(1, "%s: round %0d, no bypass rays waited in the FIFO beside a streaming batch within 20000 cycles",
               name, round);
    end
    skipped_before = u_scoreboard.share_dropped + u_scoreboard.share_diverted;
    after_before = u_scoreboard.share_packets_after;
    case (kind)
      0: begin
        command(OP_DISABLE, 1);
        repeat (150) @(posedge clk);
      end
      1: begin
        command(OP_ABORT, 1);
        wait_irq_bit(IRQ_ABORT_DONE_LSB + 1, 40_000);
        u_scoreboard.note_abort_done(1);
        reg_write(REG_IRQ_STATUS, 32'(1) << (IRQ_ABORT_DONE_LSB + 1));
      end
      default: begin
        start_save(1, 32'h0002_0000 + 32'(round) * 32'h1000);
        wait_save_end(1, 40_000, error);
        if (error) $fatal(1, "%s: round %0d, SAVE_ERROR with a memory that answers OKAY", name, round);
      end
    endcase

    // Bypass rays are output again
    enable(1);
    send_share_mix(600, 20);
    u_source.wait_idle(100_000);
    repeat (200) @(posedge clk);
    skipped[kind] += u_scoreboard.share_dropped + u_scoreboard.share_diverted - skipped_before;
    after[kind] += u_scoreboard.share_packets_after - after_before;
    $display("%s: round %0d, kind %0d, bypass rays dropped %0d and diverted %0d inside a batch, bypass packets after one %0d",
             name, round, kind, u_scoreboard.share_dropped, u_scoreboard.share_diverted,
             u_scoreboard.share_packets_after);
  end
  u_sink.set_always();
  flush_and_drain(100_000);

  $display("MEASURE %s dropped=%0d diverted=%0d packets_after=%0d after_disable=%0d after_abort=%0d after_save=%0d",
           name, u_scoreboard.share_dropped, u_scoreboard.share_diverted,
           u_scoreboard.share_packets_after, after[0], after[1], after[2]);
  if (u_scoreboard.share_dropped == 0 || u_scoreboard.share_diverted == 0 ||
      u_scoreboard.share_packets_after == 0)
    $fatal(1, "%s: %0d bypass rays dropped and %0d diverted while a batch streamed, %0d bypass packets started inside a batch after one",
           name, u_scoreboard.share_dropped, u_scoreboard.share_diverted,
           u_scoreboard.share_packets_after);
  foreach (skipped[kind])
    if (skipped[kind] == 0)
      $fatal(1, "%s: command kind %0d dropped or diverted no bypass ray inside a batch", name, kind);
endtask

// Two register writes from just after a rising edge, the second decoded exactly gap cycles
// after the first
task automatic write_pair(input logic [APB_ADDR_W-1:0] first_addr, input logic [31:0] first_data,
                          input logic [APB_ADDR_W-1:0] second_addr,
                          input logic [31:0] second_data, input int gap, output longint first,
                          output longint second);
  longint start;
  @(posedge clk);
  #(SKEW / 2);
  start = cycle;
  fork
    u_apb.write(first_addr, first_data, 0, 4'hF, 1);
  join_none
  repeat (gap) @(posedge clk);
  #(SKEW / 2);
  u_apb.write(second_addr, second_data, 0, 4'hF, 1);
  wait fork;
  first = start + 2;
  second = u_apb.first_access_cycle;
  if (second - first != gap)
    $fatal(1, "testbench: writes decoded at cycles %0d and %0d, %0d apart, expected %0d", first,
           second, second - first, gap);
endtask

// Two probes wait in the input buffer on their context's maximum of 8 slots, which eight rays
// hold in the open batch. A quota write lets them take slots from two cycles after its
// decode cycle, and CTX_EXP or a CTX_BASE is written from three to twelve cycles later, so
// the probes enter the key pipeline in the cycles around that write, on both sides of it. Then BYPASS is
// flipped while rays stream at full rate, so rays accepted before the write leave the key
// pipeline on both sides of it. The scoreboard keys each ray with the value of the cycle it
// enters the key pipeline, checks the key as it leaves, and routes it by BYPASS of that
// cycle.
task automatic test_config_window();
  string name;
  int early, late, straddled;
  logic [APB_ADDR_W-1:0] targets[4];
  name = "config_window";
  targets = '{REG_CTX_EXP, REG_CTX_BASE_X, REG_CTX_BASE_Y, REG_CTX_BASE_Z};
  start_test(400_000);
  configure_context(0, 1, -300, -300, -300);
  configure_context(1, 2, 0, 0, 0);
  enable(0);
  enable(1);
  u_scoreboard.bound_check = 0;
  early = 0;
  late = 0;
  for (int round = 0; round < 20; round++) begin
    longint grant, decode, start;
    payload_t probes[2];
    int gap;
    logic [31:0] value;
    gap = 3 + round % 10;
    reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 8));
    for (int i = 0; i < 8; i++) u_source.push(make_ray(0));
    foreach (probes[p]) begin
      probes[p] = make_ray(0);
      u_source.push(probes[p]);
    end
    start = cycle;
    while (!(u_dut.occupancy[0] == 12'd8 && u_source.backlog() == 0)) begin
      @(posedge clk);
      if (cycle - start > 2_000) $fatal(1, "%s: round %0d, the probe never waited", name, round);
    end
    repeat (10) @(posedge clk);
    value = round < 10 ? 32'($urandom_range(0, 6)) : 32'($urandom) & 32'hFF_FFFF;
    write_pair(ctx_reg(0, REG_CTX_QUOTA), quota(0, 2048), ctx_reg(0, targets[round % 4]), value,
               gap, grant, decode);
    foreach (probes[p]) begin
      int seq;
      seq = u_scoreboard.ray_by_id(int'(probes[p].user.ray_id));
      start = cycle;
      while (u_scoreboard.rays[seq].key_cycle < 0) begin
        @(posedge clk);
        if (cycle - start > 2_000)
          $fatal(1, "%s: round %0d, probe %0d never entered the key pipeline", name, round, p);
      end
      if (u_scoreboard.rays[seq].accept_cycle > decode - 2)
        $fatal(1, "%s: round %0d, probe %0d was accepted at cycle %0d, too late for the write at %0d",
               name, round, p, u_scoreboard.rays[seq].accept_cycle, decode);
      if (u_scoreboard.rays[seq].key_cycle <= decode) early++;
      else late++;
      $display("%s: round %0d, quota at cycle %0d, write at %0d, probe %0d accepted at %0d enters the key pipeline at %0d",
               name, round, grant, decode, p, u_scoreboard.rays[seq].accept_cycle,
               u_scoreboard.rays[seq].key_cycle);
    end
    command(OP_FLUSH, 0);
    drain(20_000);
  end
  if (early == 0 || late == 0)
    $fatal(1, "%s: probes entered the key pipeline %0d times up to the write cycle and %0d times after it, both are needed",
           name, early, late);

  // BYPASS flipped while rays stream in at full rate
  straddled = 0;
  for (int round = 0; round < 8; round++) begin
    longint decode;
    int first;
    first = u_scoreboard.rays.size();
    send_random(200, 4'b0011, 10);
    repeat ($urandom_range(40, 120)) @(posedge clk);
    reg_write(ctx_reg(round % 2, REG_CTX_CFG), 32'(round % 4 < 2));
    decode = u_apb.first_access_cycle;
    u_source.wait_idle(10_000);
    repeat (40) @(posedge clk);
    for (int i = first; i < u_scoreboard.rays.size(); i++)
      if (u_scoreboard.rays[i].payload.user.ctx == round % 2 &&
          u_scoreboard.rays[i].accept_cycle <= decode && u_scoreboard.rays[i].exit_cycle > decode)
        straddled++;
    flush_and_drain(20_000);
  end
  if (straddled == 0)
    $fatal(1, "%s: no ray accepted up to a BYPASS write left the key pipeline after it", name);
  $display("%s: %0d rays accepted up to a BYPASS write left the key pipeline after it", name,
           straddled);
endtask
