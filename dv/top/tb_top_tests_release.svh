// Top-level tests of disables, quota changes, batch close rules, reset edges, counter clears
// and interrupt causes

// Port events per cycle, named by the edge that ends the cycle as u_apb does. Each entry
// holds the running totals up to and including that cycle.
typedef struct {
  longint beats;
  longint packets;
  longint full_packets;
  longint out_stalls;
  longint in_stalls;
  bit irq;
} port_totals_t;

port_totals_t port_totals[longint];
port_totals_t port_running;
int port_packet_length = 0;
bit port_log_on = 0;

// Sorted-stream takes of one context, by cycle name
longint disable_takes[$];
int disable_watch = -1;

initial begin
  port_running = '{0, 0, 0, 0, 0, 0};
  forever begin
    @(negedge clk);
    if (rst_n === 1'b1 && port_log_on) begin
      if (pkt_tvalid === 1'b1 && pkt_tready === 1'b1) begin
        port_running.beats++;
        port_packet_length++;
        if (pkt_tlast === 1'b1) begin
          port_running.packets++;
          if (port_packet_length == PACKET_MAX) port_running.full_packets++;
          port_packet_length = 0;
        end
      end
      if (pkt_tvalid === 1'b1 && pkt_tready !== 1'b1) port_running.out_stalls++;
      if (ray_tvalid === 1'b1 && ray_tready !== 1'b1) port_running.in_stalls++;
      port_running.irq = irq === 1'b1;
      port_totals[cycle+1] = port_running;
    end
    if (rst_n === 1'b1 && disable_watch >= 0 && u_dut.sorted_valid === 1'b1 &&
        u_dut.sorted_ready === 1'b1 && int'(u_dut.sorted_data.pair.key.ctx) == disable_watch)
      disable_takes.push_back(cycle + 1);
  end
end

function automatic bit irq_in_cycle(input longint name);
  if (!port_totals.exists(name)) $fatal(1, "testbench: no port record for cycle %0d", name);
  return port_totals[name].irq;
endfunction

// A counter cleared in cycle clear_cycle and read in cycle read_cycle holds the events of the
// cycles between the two
task automatic check_cleared_counter(input string name, input logic [APB_ADDR_W-1:0] addr,
                                     input string counter, input longint clear_cycle);
  logic [31:0] value;
  longint read_cycle, expected;
  reg_read(addr, value);
  read_cycle = u_apb.first_access_cycle;
  case (addr)
    REG_CNT_RAYS_OUT:
    expected = port_totals[read_cycle-1].beats - port_totals[clear_cycle].beats;
    REG_CNT_PACKETS:
    expected = port_totals[read_cycle-1].packets - port_totals[clear_cycle].packets;
    REG_CNT_FULL_PACKETS:
    expected = port_totals[read_cycle-1].full_packets - port_totals[clear_cycle].full_packets;
    REG_CNT_OUT_STALL:
    expected = port_totals[read_cycle-1].out_stalls - port_totals[clear_cycle].out_stalls;
    default: expected = port_totals[read_cycle-1].in_stalls - port_totals[clear_cycle].in_stalls;
  endcase
  if (longint'(value) != expected) begin
    for (longint c = clear_cycle - 1; c <= read_cycle; c++)
      $display("%s: cycle %0d beats %0d packets %0d output stalls %0d input stalls %0d", name, c,
               port_totals[c].beats - port_totals[c-1].beats,
               port_totals[c].packets - port_totals[c-1].packets,
               port_totals[c].out_stalls - port_totals[c-1].out_stalls,
               port_totals[c].in_stalls - port_totals[c-1].in_stalls);
    $fatal(1, "%s: %s reads %0d in cycle %0d after a clear in cycle %0d, the ports show %0d events between them",
           name, counter, value, read_cycle, clear_cycle, expected);
  end
endtask

// DISABLE of an active context with sorted and bypass rays inside and the output stalled.
// Rays that dispatch takes after the DISABLE are dropped, counted and flagged with
// RAY_DROPPED, and their slots freed.
task automatic test_disable_inside();
  longint disable_cycle;
  int early, late, seen, first, context0;
  logic [31:0] dropped, dropped_at_clear;
  start_test(200_000);
  configure_context(0, 1, -300, -300, -300);
  configure_context(1, 2, 0, 0, 0);
  configure_context(2, 0, -100, -100, -100, 1);
  for (int c = 0; c < 3; c++) enable(c);
  u_scoreboard.bound_check = 0;

  // Bypass rays held in dispatch and the bypass FIFO, with no sorted batch around. Each is
  // either output, when dispatch took it before the DISABLE, or dropped and counted.
  u_sink.set_never();
  send_random(20, 4'b0100);
  u_source.wait_idle(5_000);
  repeat (100) @(posedge clk);
  command(OP_DISABLE, 2);
  send_random(10, 4'b0100);
  u_source.wait_idle(5_000);
  repeat (100) @(posedge clk);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED, 32'h3FFF);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);
  reg_read(REG_CNT_RAYS_DROPPED, dropped_at_clear);
  u_sink.set_always();
  drain(20_000);
  seen = 0;
  foreach (u_sink.received[i]) if (u_sink.received[i].user.ctx == 2) seen++;
  reg_read(REG_CNT_RAYS_DROPPED, dropped);
  if (dropped != 32'(10 + 20 - seen))
    $fatal(1, "disable_inside: CNT_RAYS_DROPPED reads %0d with 10 rays discarded at the input and %0d of 20 bypass rays output",
           dropped, seen);
  if (seen == 20) $fatal(1, "disable_inside: every bypass ray of the disabled context left");

  // Drops at dispatch after the clear set RAY_DROPPED again. Dispatch may have dropped every
  // one while the output was still stalled, and a drop close to the clear may have set the
  // bit without reaching the counter read after it, so only a rise is decisive.
  if (dropped > dropped_at_clear)
    u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED, 32'h3FFF);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);
  $display("MEASURE disable_inside bypass_output=%0d of 20", seen);

  // Every bypass ray was admitted long before the DISABLE, so the model counts the ones that
  // did not leave as dropped at dispatch and the later ten as discarded at the input
  u_apb.read_check(REG_CNT_RAYS_IN, 20);
  if (u_scoreboard.count_dispatch_dropped != 20 - seen || u_scoreboard.count_discarded != 10)
    $fatal(1, "disable_inside: the model counts %0d dropped at dispatch and %0d discarded, the ports show %0d and 10",
           u_scoreboard.count_dispatch_dropped, u_scoreboard.count_discarded, 20 - seen);
  reg_write(REG_CTRL, 1);

  // One full batch of contexts 0 and 1 stalls in pass 2 and a few hundred more wait in the
  // open batch. Context 0 sorts first in every batch, so the rays that dispatch holds at the
  // DISABLE are its own.
  u_sink.set_never();
  disable_takes.delete();
  disable_watch = 0;
  first = u_source.accepted.size();
  send_random(1300, 4'b0011);
  u_source.wait_idle(20_000);
  repeat (400) @(posedge clk);
  if (u_dut.occupancy[0] < 300)
    $fatal(1, "disable_inside: context 0 holds only %0d slots before the DISABLE",
           u_dut.occupancy[0]);

  command(OP_DISABLE, 0);
  disable_cycle = u_apb.first_access_cycle;
  u_apb.read_check(REG_STATUS, 32'(CTX_ACTIVE) << 2, 32'h3F, 0, 1);

  // Rays of the disabled context still arriving are discarded at the input
  for (int i = 0; i < 30; i++) u_source.push(make_ray(i % 2));
  u_source.wait_idle(5_000);
  repeat (100) @(posedge clk);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED, 32'h3FFF);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);

  u_sink.set_always();
  flush_and_drain(60_000);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED, 32'h3FFF);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);

  // Context 0 rays on the output: exactly those dispatch took up to the cycle after the
  // DISABLE's decode cycle, at most ten, since dispatch holds no more
  early = 0;
  late = 0;
  foreach (disable_takes[i])
    if (disable_takes[i] <= disable_cycle + 1) early++;
    else late++;
  seen = 0;
  foreach (u_sink.received[i]) if (u_sink.received[i].user.ctx == 0) seen++;
  if (early == 0 || late == 0)
    $fatal(1, "disable_inside: dispatch took %0d rays of context 0 before the DISABLE and %0d after it, expected some of each",
           early, late);
  if (seen != early || seen > 10)
    $fatal(1, "disable_inside: %0d rays of context 0 left, dispatch took %0d up to the cycle after the DISABLE and %0d later, at most 10 may leave",
           seen, early, late);
  disable_watch = -1;
  $display("MEASURE disable_inside taken_before=%0d after=%0d output=%0d", early, late, seen);

  // Every ray of context 0 that did not leave was dropped, and 15 more were discarded
  context0 = 0;
  for (int i = first; i < first + 1300; i++) if (u_source.accepted[i].user.ctx == 0) context0++;
  u_apb.read_check(REG_CNT_RAYS_IN, 1315);
  u_apb.read_check(REG_CNT_RAYS_DROPPED, 32'(context0 - seen + 15));

  // Both contexts work again. Sorted rays go first, because the scoreboard settles the
  // dropped rays at the end of the last batch only when the next sorted ray leaves.
  enable(0);
  enable(2);
  send_random(300, 4'b0001);
  flush_and_drain(30_000);
  send_random(100, 4'b0100);
  flush_and_drain(30_000);
endtask

// Quota writes while a context holds slots: a minimum given up frees the slots it reserved,
// a maximum written below the occupancy takes nothing away and stops growth, and raising it
// again lets the waiting ray in.
task automatic test_quota_lowered();
  longint start;
  start_test(200_000);
  random_configuration(0);
  random_configuration(1);
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(1000, 2048));
  enable(0);
  enable(1);
  u_scoreboard.reserve_check = 1;
  u_scoreboard.bound_check = 0;

  // Context 1 reserves 1000 slots, so context 0 stops at 1048
  u_sink.set_never();
  send_random(1300, 4'b0001);
  start = cycle;
  while (u_dut.occupancy[0] != 1048) begin
    @(posedge clk);
    if (cycle - start > 20_000)
      $fatal(1, "quota_lowered: context 0 holds %0d slots, expected to stop at 1048",
             u_dut.occupancy[0]);
  end
  repeat (300) @(negedge clk);
  if (u_dut.occupancy[0] > 1048 || !(ray_tvalid === 1'b1 && ray_tready === 1'b0))
    $fatal(1, "quota_lowered: context 0 holds %0d slots with the reservation, expected to wait at 1048",
           u_dut.occupancy[0]);

  // The reservation is given up. The waiting ray may still wait for room in front of the
  // sort memory, so growth is measured, not required.
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(0, 2048));
  repeat (500) @(posedge clk);
  $display("MEASURE quota_lowered context0_after_reservation_release=%0d", u_dut.occupancy[0]);
  u_sink.set_always();
  flush_and_drain(60_000);

  // Maximum below the occupancy, with rays of another context queued behind
  u_sink.set_never();
  send_random(600, 4'b0001);
  u_source.wait_idle(5_000);
  repeat (50) @(posedge clk);
  if (u_dut.occupancy[0] != 600)
    $fatal(1, "quota_lowered: context 0 holds %0d slots, expected 600", u_dut.occupancy[0]);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 200));
  send_random(50, 4'b0001);
  send_random(50, 4'b0010);
  // Dispatch frees the slots of the few rays it holds at the output, so the count may fall
  repeat (400) @(negedge clk);
  if (u_dut.occupancy[0] > 600 || u_dut.occupancy[1] != 0)
    $fatal(1, "quota_lowered: contexts hold %0d and %0d slots after the maximum fell to 200, expected at most 600 and 0",
           u_dut.occupancy[0], u_dut.occupancy[1]);
  if (!(ray_tvalid === 1'b1 && ray_tready === 1'b0))
    $fatal(1, "quota_lowered: the input does not wait behind the ray over its maximum");

  // Raised again: every queued ray gets a slot with the output still stalled
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 2048));
  start = cycle;
  while (!(u_source.pending.size() == 0 && ray_tvalid !== 1'b1 && u_dut.occupancy[1] == 50 &&
           u_dut.occupancy[0] > 600)) begin
    @(posedge clk);
    if (cycle - start > 10_000)
      $fatal(1, "quota_lowered: contexts hold %0d and %0d slots with %0d rays pending after the maximum was raised",
             u_dut.occupancy[0], u_dut.occupancy[1], u_source.pending.size());
  end

  // Lowered below the occupancy once more, then steady traffic never exceeds it
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 200));
  u_sink.set_always();
  send_random(1500, 4'b0011);
  flush_and_drain(80_000);
  if (u_scoreboard.max_occupancy[0] < 640)
    $fatal(1, "quota_lowered: context 0 peaked at %0d slots", u_scoreboard.max_occupancy[0]);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 2048));
endtask

// THRESHOLD written below the open count, a marker behind the THRESHOLD-th ray, and a key
// configuration change while rays of the context are inside
task automatic test_batch_close_rules();
  int closes;
  logic [31:0] count;
  start_test(100_000);
  configure_context(0, 1, -300, -300, -300);
  enable(0);
  repeat (4) @(posedge clk);

  // The open batch holds 300 rays when THRESHOLD falls to 64, and closes with its next ray
  for (int i = 0; i < 300; i++) u_source.push(make_ray(0, 20));
  u_source.wait_idle();
  repeat (100) @(posedge clk);
  closes = u_scoreboard.closes_seen;
  reg_write(REG_THRESHOLD, 64);
  repeat (300) @(posedge clk);
  if (u_scoreboard.closes_seen != closes)
    $fatal(1, "batch_close_rules: the batch closed after the THRESHOLD write without a new ray");
  u_apb.read_check(REG_STATUS, 32'h400, 32'h400);
  u_scoreboard.predicted_sizes.push_back(301);
  u_scoreboard.predicted_causes.push_back(CLOSE_FILL);
  u_source.push(make_ray(0));
  drain(20_000);

  // A flush right behind the 64th ray: FILL closes the batch and the marker is dropped
  u_scoreboard.predicted_sizes.push_back(64);
  u_scoreboard.predicted_causes.push_back(CLOSE_FILL);
  for (int i = 0; i < 64; i++) u_source.push(make_ray(0, 20));
  command_after_last(OP_FLUSH, 0);
  drain(20_000);
  reg_read(REG_CNT_CLOSE_MARKER, count);
  if (count != 0)
    $fatal(1, "batch_close_rules: %0d closes by MARKER after a marker that met the 64th ray", count);

  // The dropped marker must not close the next batch
  closes = u_scoreboard.closes_seen;
  for (int i = 0; i < 10; i++) u_source.push(make_ray(0, 20));
  u_source.wait_idle();
  repeat (600) @(posedge clk);
  if (u_scoreboard.closes_seen != closes)
    $fatal(1, "batch_close_rules: a batch closed with no cause after the dropped marker");
  u_scoreboard.predicted_sizes.push_back(10);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain(20_000);

  // New exponent and base while 200 rays of the context wait in the open batch
  reg_write(REG_THRESHOLD, 1024);
  for (int i = 0; i < 200; i++) u_source.push(make_ray(0, 20));
  u_source.wait_idle();
  repeat (100) @(posedge clk);
  configure_context(0, 3, 40, -20, 7);
  repeat (4) @(posedge clk);
  for (int i = 0; i < 200; i++) u_source.push(make_ray(0, 20));
  u_source.wait_idle();
  u_scoreboard.predicted_sizes.push_back(400);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  command(OP_FLUSH, 0);
  drain(20_000);
  if (u_scoreboard.total_beats != 775)
    $fatal(1, "batch_close_rules: %0d rays out, expected 775", u_scoreboard.total_beats);
endtask

// Background APB reader of reset_edge
bit edge_reads_stop;
logic [31:0] edge_read_value;

// Every register at its specified reset value, read straight from the register table
typedef struct {
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] value;
} reset_value_t;

task automatic check_reset_values(input string name, input logic [31:0] timeout_value);
  reset_value_t table_values[$];
  table_values = '{
      '{12'h000, ID_RELEASE},
      '{12'h004, 32'h0},
      '{12'h008, 32'd1024},
      '{12'h00C, timeout_value},
      '{12'h010, 32'd64},
      '{12'h014, 32'h0},
      '{12'h020, 32'h0},
      '{12'h024, 32'h0},
      '{12'h028, 32'h0},
      '{12'h02C, 32'h0},
      '{12'h030, 32'h0},
      '{12'h034, 32'h0},
      '{12'h040, 32'h0},
      '{12'h044, 32'(1) << IRQ_RAY_DROPPED},
      '{12'h048, 32'h0},
      '{12'h04C, 32'd2048}
  };
  for (int c = 0; c < N_CTX; c++) begin
    table_values.push_back('{12'h100 + 12'(32 * c), 32'h0});
    table_values.push_back('{12'h104 + 12'(32 * c), 32'h0});
    table_values.push_back('{12'h108 + 12'(32 * c), 32'h0});
    table_values.push_back('{12'h10C + 12'(32 * c), 32'h0});
    table_values.push_back('{12'h110 + 12'(32 * c), 32'h0});
    table_values.push_back('{12'h114 + 12'(32 * c), 32'h0800_0000});
    table_values.push_back('{12'h118 + 12'(32 * c), 32'h0});
    table_values.push_back('{12'h11C + 12'(32 * c), 32'h30});
  end
  for (int a = 'h200; a <= 'h238; a += 4)
    table_values.push_back('{12'(a), (a == 'h210) ? 32'd1 : 32'd0});
  foreach (table_values[i]) begin
    logic [31:0] value;
    reg_read(table_values[i].addr, value);
    if (value !== table_values[i].value)
      $fatal(1, "%s: register 0x%03h reads 0x%08h after reset, its reset value is 0x%08h", name,
             table_values[i].addr, value, table_values[i].value);
  end
  if (irq !== 1'b0) $fatal(1, "%s: o_irq high after reset", name);
endtask

// Reset falls with a ray, a packet beat and an APB access all completing at the first edge
// with i_rst_n low. All three transfers take place, everything they carried is lost, every
// register returns to its reset value, and a write in the first cycle after reset lands.
task automatic test_reset_edge();
  longint edge_cycle, release_cycle;
  int accepted_before;
  longint beats_before;
  bit ports_before;
  start_test(120_000);

  // Registers away from their reset values, interrupts pending and enabled
  reg_write(REG_THRESHOLD, 512);
  reg_write(REG_TIMEOUT, 3000);
  reg_write(REG_WATERMARK, 100);
  reg_write(REG_PREFIX, 4);
  reg_write(REG_SAVE_ADDR, 32'h1234_5670);
  reg_write(REG_RESTORE_ADDR, 32'h0ABC_DEF0);
  reg_write(REG_RESTORE_COUNT, 77);
  command(OP_ABORT, 3);
  for (int c = 0; c < N_CTX; c++) begin
    configure_context(c, c + 1, -10 * c - 5, 20 * c + 3, -7, c == 3);
    reg_write(ctx_reg(c, REG_CTX_QUOTA), quota(100, 1500));
    reg_write(ctx_reg(c, REG_CTX_KEY), 32'h50);
    enable(c);
  end
  reg_write(REG_IRQ_ENABLE, 32'h3FFF);
  u_sink.set_random(70);
  u_scoreboard.bound_check = 0;
  for (int i = 0; i < 3000; i++) begin
    payload_t ray;
    ray = make_ray($urandom % N_CTX, 10);
    if (i % 97 == 5) ray.data[32*LANE_TMAX+:32] = 32'h7FC0_0001;
    u_source.push(ray);
  end
  wait (u_sink.beats > 200);
  if (irq !== 1'b1) $fatal(1, "reset_edge: o_irq low with CMD_ERROR pending and enabled");

  // Back-to-back APB reads until one ends in a cycle where both streams transfer too
  edge_reads_stop = 0;
  fork
    while (!edge_reads_stop) u_apb.read(REG_ID, edge_read_value);
  join_none
  forever begin
    @(negedge clk);
    if (ray_tvalid === 1'b1 && ray_tready === 1'b1 && pkt_tvalid === 1'b1 && pkt_tready === 1'b1 &&
        psel === 1'b1 && penable === 1'b1 && pready === 1'b1)
      break;
    if (cycle > 100_000) $fatal(1, "reset_edge: the three transfers never met in one cycle");
  end
  accepted_before = u_source.accepted.size();
  beats_before = u_sink.beats;
  #(RESET_SKEW);
  rst_n = 1'b0;
  edge_reads_stop = 1;
  edge_cycle = cycle + 1;

  // The block registers its reset, so the ports cannot see i_rst_n before the edge
  #(HALF_PERIOD - 2 * RESET_SKEW);
  ports_before = ray_tready === 1'b1 && pkt_tvalid === 1'b1 && pready === 1'b1;
  if (!ports_before)
    $fatal(1, "reset_edge: TREADY %b, TVALID %b, PREADY %b just before the first edge in reset, with i_rst_n low for part of the cycle",
           ray_tready, pkt_tvalid, pready);
  @(posedge clk);
  #(SKEW + 10);
  u_source.clear();
  u_sink.set_default();
  if (u_source.accepted.size() != accepted_before + 1 || u_source.accept_cycle[$] != edge_cycle)
    $fatal(1, "reset_edge: the ray on the input at the reset edge %0d was not transferred", edge_cycle);
  if (u_sink.beats != beats_before + 1 || u_sink.last_beat_cycle != edge_cycle)
    $fatal(1, "reset_edge: the packet beat at the reset edge %0d was not transferred", edge_cycle);
  if (u_apb.last_access_cycle != edge_cycle || edge_read_value !== ID_RELEASE)
    $fatal(1, "reset_edge: the APB read due at the reset edge %0d ended at %0d and read 0x%08h",
           edge_cycle, u_apb.last_access_cycle, edge_read_value);

  // A ray and an APB write offered in the first cycle after reset
  repeat (5) @(posedge clk);
  u_source.push(make_ray(0));
  fork
    begin
      #(SKEW / 2);
      u_apb.write(REG_TIMEOUT, 32'd77, 0, 4'hF, 1);
    end
  join_none
  @(posedge clk);
  #(RESET_SKEW);
  rst_n = 1'b1;
  release_cycle = cycle;
  u_source.wait_idle(10);
  wait fork;
  if (u_source.accept_cycle[$] != release_cycle + 2)
    $fatal(1, "reset_edge: first ray accepted at cycle %0d, reset released at %0d",
           u_source.accept_cycle[$], release_cycle);
  if (u_apb.first_access_cycle != release_cycle + 1 || u_apb.last_access_cycle != release_cycle + 3)
    $fatal(1, "reset_edge: APB write from cycle %0d to %0d, reset released at %0d",
           u_apb.first_access_cycle, u_apb.last_access_cycle, release_cycle);
  repeat (20) @(posedge clk);

  // Only the write and the probe ray, discarded for its disabled context, left a trace
  check_reset_values("reset_edge", 32'd77);
  if (u_sink.beats != beats_before + 1)
    $fatal(1, "reset_edge: %0d beats left the block after reset", u_sink.beats - beats_before - 1);

  // The model counts the probe's wait as an input stall, so both restart their counters
  reg_write(REG_CTRL, 1);
  reg_write(REG_TIMEOUT, 0);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 1;
  send_random(1200);
  flush_and_drain();
endtask

// COUNTER_CLEAR while events happen in every cycle: with both streams stalled, and with the
// output streaming under random backpressure
// Every ray counter, each read checked by the scoreboard against its count of the cycles
// before the read's decode cycle
task automatic read_ray_counters();
  logic [31:0] value;
  for (logic [APB_ADDR_W-1:0] a = REG_CNT_RAYS_IN; a <= REG_CNT_RAYS_RESTORED; a += 4)
    reg_read(a, value);
endtask

task automatic test_counter_clear_traffic();
  int waited;
  longint clear_cycle;
  longint beats_start;
  int stalled;
  longint start;
  start_test(200_000);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  port_log_on = 1;

  // Both streams stalled behind a full sort memory
  u_sink.set_never();
  send_random(2600, 4'b0011);
  start = cycle;
  stalled = 0;
  while (stalled < 64) begin
    @(negedge clk);
    if (ray_tvalid === 1'b1 && ray_tready === 1'b0 && pkt_tvalid === 1'b1 && pkt_tready === 1'b0)
      stalled++;
    else stalled = 0;
    if (cycle - start > 30_000) $fatal(1, "counter_clear_traffic: the input never stalled");
  end
  reg_write(REG_CTRL, 1);
  clear_cycle = u_apb.first_access_cycle;
  check_cleared_counter("counter_clear_traffic", REG_CNT_IN_STALL, "CNT_IN_STALL", clear_cycle);
  check_cleared_counter("counter_clear_traffic", REG_CNT_OUT_STALL, "CNT_OUT_STALL", clear_cycle);
  u_apb.read_check(REG_CNT_RAYS_OUT, 0);
  u_apb.read_check(REG_CNT_CLOSE_FILL, 0);
  if (port_totals[u_apb.first_access_cycle].in_stalls - port_totals[clear_cycle].in_stalls !=
      u_apb.first_access_cycle - clear_cycle)
    $fatal(1, "counter_clear_traffic: the input did not stay stalled through the checks");
  read_ray_counters();

  // Clears while rays wait at the input for the store and the output frees slots
  u_sink.set_always();
  waited = 0;
  for (int round = 0; round < 4; round++) begin
    repeat ($urandom_range(5, 60)) @(posedge clk);
    reg_write(REG_CTRL, 1);
    if (u_scoreboard.waiting_input[0].size() != 0) waited++;
    read_ray_counters();
  end
  flush_and_drain(80_000);

  // Clears while rays of context 2 wait on its maximum and rays of disabled context 3 are
  // discarded at the input head
  command(OP_DISABLE, 3);
  reg_write(ctx_reg(2, REG_CTX_QUOTA), quota(0, 16));
  u_sink.set_random(30);
  send_random(600, 4'b1100, 10);
  for (int round = 0; round < 6; round++) begin
    repeat ($urandom_range(20, 200)) @(posedge clk);
    reg_write(REG_CTRL, 1);
    if (u_scoreboard.waiting_input[0].size() != 0) waited++;
    read_ray_counters();
  end
  if (waited < 5)
    $fatal(1, "counter_clear_traffic: only %0d of 10 clears found rays waiting at the input", waited);
  u_sink.set_always();
  flush_and_drain(80_000);
  reg_write(ctx_reg(2, REG_CTX_QUOTA), quota(0, N_SLOTS));
  enable(3);
  read_ray_counters();

  // Output streaming with random backpressure and the input idle, so the port events are
  // the only counter events
  u_sink.set_random(60);
  beats_start = u_sink.beats;
  send_random(2500);
  u_source.wait_idle(40_000);
  command(OP_FLUSH, 0);
  repeat (100) @(posedge clk);
  for (int round = 0; round < 6; round++) begin
    repeat ($urandom_range(50, 300)) @(posedge clk);
    if (u_sink.beats - beats_start == 2500) $fatal(1, "counter_clear_traffic: the output finished before clear %0d", round);
    reg_write(REG_CTRL, 1);
    clear_cycle = u_apb.first_access_cycle;
    if (port_totals[clear_cycle].beats == port_totals[clear_cycle-1].beats &&
        port_totals[clear_cycle].out_stalls == port_totals[clear_cycle-1].out_stalls)
      $display("counter_clear_traffic: clear %0d met no port event in its cycle", round);
    check_cleared_counter("counter_clear_traffic", REG_CNT_RAYS_OUT, "CNT_RAYS_OUT", clear_cycle);
    check_cleared_counter("counter_clear_traffic", REG_CNT_OUT_STALL, "CNT_OUT_STALL",
                          clear_cycle);
    check_cleared_counter("counter_clear_traffic", REG_CNT_PACKETS, "CNT_PACKETS", clear_cycle);
    check_cleared_counter("counter_clear_traffic", REG_CNT_FULL_PACKETS, "CNT_FULL_PACKETS",
                          clear_cycle);
  end
  drain(80_000);
  port_log_on = 0;
endtask

// One IRQ_STATUS bit alone: it raises o_irq only through its own enable, exactly one cycle
// after the enable lands, and writing 1 clears it with o_irq following one cycle later
task automatic check_irq_bit(input int index, input string cause);
  logic [31:0] bit_mask;
  longint write_cycle;
  bit_mask = 32'(1) << index;
  u_apb.read_check(REG_IRQ_STATUS, bit_mask, 32'hFFFF_FFFF);
  reg_write(REG_IRQ_ENABLE, 32'h3FFF & ~bit_mask);
  repeat (3) @(posedge clk);
  if (irq !== 1'b0) $fatal(1, "irq_causes: o_irq high for %s with its enable bit clear", cause);

  reg_write(REG_IRQ_ENABLE, bit_mask);
  write_cycle = u_apb.first_access_cycle;
  repeat (3) @(posedge clk);
  if (irq_in_cycle(write_cycle + 1) !== 1'b0 || irq_in_cycle(write_cycle + 2) !== 1'b1)
    $fatal(1, "irq_causes: o_irq %b, %b in the two cycles after the enable of %s was written in cycle %0d",
           irq_in_cycle(write_cycle + 1), irq_in_cycle(write_cycle + 2), cause, write_cycle);

  // Ones on the other bits and zero on this one leave it set
  reg_write(REG_IRQ_STATUS, 32'h3FFF & ~bit_mask);
  u_apb.read_check(REG_IRQ_STATUS, bit_mask, 32'hFFFF_FFFF);
  if (irq !== 1'b1) $fatal(1, "irq_causes: o_irq fell for %s without a clear of its bit", cause);

  reg_write(REG_IRQ_STATUS, bit_mask);
  write_cycle = u_apb.first_access_cycle;
  repeat (3) @(posedge clk);
  if (irq_in_cycle(write_cycle + 1) !== 1'b1 || irq_in_cycle(write_cycle + 2) !== 1'b0)
    $fatal(1, "irq_causes: o_irq %b, %b in the two cycles after %s was cleared in cycle %0d",
           irq_in_cycle(write_cycle + 1), irq_in_cycle(write_cycle + 2), cause, write_cycle);
  u_apb.read_check(REG_IRQ_STATUS, 0, 32'hFFFF_FFFF);
  reg_write(REG_IRQ_ENABLE, 0);
endtask

task automatic wait_irq_status(input int index, input string cause, input longint limit);
  logic [31:0] value;
  longint start;
  start = cycle;
  do begin
    reg_read(REG_IRQ_STATUS, value);
    if (cycle - start > limit) $fatal(1, "irq_causes: %s not set within %0d cycles", cause, limit);
  end while (!value[index]);
endtask

// Every interrupt cause, one at a time
task automatic test_irq_causes();
  logic [31:0] restore_area;
  payload_t ray;
  start_test(100_000);
  port_log_on = 1;

  // RAY_DROPPED: a ray of a disabled context
  u_source.push(make_ray(0));
  u_source.wait_idle(100);
  repeat (50) @(posedge clk);
  check_irq_bit(IRQ_RAY_DROPPED, "RAY_DROPPED");

  // NAN_RAY: an admitted ray with a NaN
  configure_context(0, 1, 0, 0, 0);
  enable(0);
  ray = make_ray(0);
  ray.data[32*LANE_ORIGIN_Y+:32] = 32'hFFC0_0000;
  u_source.push(ray);
  u_source.wait_idle(100);
  repeat (50) @(posedge clk);
  check_irq_bit(IRQ_NAN_RAY, "NAN_RAY");

  // CMD_ERROR: SAVE of a disabled context
  command(OP_SAVE, 1);
  check_irq_bit(IRQ_CMD_ERROR, "CMD_ERROR");

  // ABORT_DONE: abort of an empty active context
  enable(1);
  command(OP_ABORT, 1);
  wait_irq_status(IRQ_ABORT_DONE_LSB + 1, "ABORT_DONE[1]", 5_000);
  u_scoreboard.note_abort_done(1);
  check_irq_bit(IRQ_ABORT_DONE_LSB + 1, "ABORT_DONE[1]");

  // SAVE_DONE: save of an empty context, which writes nothing, so the memory stays idle
  enable(2);
  start_save(2, 32'h0003_0000);
  wait_irq_status(IRQ_SAVE_DONE_LSB + 2, "SAVE_DONE[2]", 5_000);
  check_irq_bit(IRQ_SAVE_DONE_LSB + 2, "SAVE_DONE[2]");
  u_apb.read_check(REG_SAVE_RECORDS, 0);

  // RESTORE_DONE: RESTORE_COUNT 0 completes in the cycle after the command, so the access
  // right after it already reads the end
  enable(3);
  start_restore(3, 32'h0003_1000, 0);
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RESTORE_DONE, 32'(1) << IRQ_RESTORE_DONE, 0, 1);
  u_apb.read_check(REG_STATUS, 32'(CTX_ACTIVE) << 6, 32'h3C0);
  u_apb.read_check(REG_RESTORE_RECORDS, 0);
  check_irq_bit(IRQ_RESTORE_DONE, "RESTORE_DONE");

  // SAVE_ERROR: SLVERR on the first write burst
  u_memory.expect_idle = 0;
  u_memory.reset_counts();
  u_memory.inject_write_error(0, AXI_RESP_SLVERR);
  enable(2);
  for (int i = 0; i < 10; i++) u_source.push(make_ray(2));
  u_source.wait_idle(1_000);
  repeat (20) @(posedge clk);
  start_save(2, 32'h0003_2000);
  wait_irq_status(IRQ_SAVE_ERROR, "SAVE_ERROR", 10_000);
  check_irq_bit(IRQ_SAVE_ERROR, "SAVE_ERROR");
  check_state(2, CTX_DISABLED);

  // RESTORE_ERROR: DECERR on the first read beat
  restore_area = 32'h0003_4000;
  for (int n = 0; n < 6; n++) write_record(restore_area, n, make_ray(1));
  u_memory.reset_counts();
  u_memory.clear_errors();
  u_memory.inject_read_error(0, AXI_RESP_DECERR);
  start_restore(3, restore_area, 6);
  wait_irq_status(IRQ_RESTORE_ERROR, "RESTORE_ERROR", 10_000);
  check_irq_bit(IRQ_RESTORE_ERROR, "RESTORE_ERROR");
  u_apb.read_check(REG_RESTORE_RECORDS, 0);
  u_memory.clear_errors();

  flush_and_drain(20_000);
  port_log_on = 0;
endtask
