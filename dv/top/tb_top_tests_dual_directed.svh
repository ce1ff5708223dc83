// Directed tests of the second ray input, included in tb_top

// Input-side log, each entry named by the edge that ends its cycle as u_apb does. Reset
// clears it, and so does a test before the part it checks. Admissions still on their way
// to the key pipeline are kept, since only reset ends them.
typedef struct {
  longint cycle;
  bit marker;
  int ctx;
} directed_entry_t;

directed_entry_t directed_key_entries[$];
longint directed_joins[$];
longint directed_close_cycles[$];
int directed_close_causes[$];
longint directed_head_cycles[$];
bit directed_head_admitted[$];
bit directed_head_restored[$];
longint directed_stalls[2][$];
longint directed_admissions[$];
longint directed_input1_admissions[$];
longint directed_unpaired[$];
bit directed_unpaired_restored[$];

// PORT of each context as the tests set it, used to tell the input of an admitted ray
bit directed_port[N_CTX];

// The log runs only in these tests, so its own checks never stop another test
bit directed_log_on = 0;

function automatic void directed_log_clear();
  directed_key_entries.delete();
  directed_joins.delete();
  directed_close_cycles.delete();
  directed_close_causes.delete();
  directed_head_cycles.delete();
  directed_head_admitted.delete();
  directed_head_restored.delete();
  directed_stalls[0].delete();
  directed_stalls[1].delete();
  directed_admissions.delete();
  directed_input1_admissions.delete();
endfunction

initial begin
  longint now;
  forever begin
    @(negedge clk);
    if (!directed_log_on) continue;
    if (rst_n !== 1'b1) begin
      directed_log_clear();
      directed_unpaired.delete();
      directed_unpaired_restored.delete();
      for (int c = 0; c < N_CTX; c++) directed_port[c] = 0;
      continue;
    end
    now = cycle + 1;

    // Stalls, never in the first cycle after reset
    if (!reset_at_edge) begin
      if (ray_tvalid === 1'b1 && ray_tready !== 1'b1) directed_stalls[0].push_back(now);
      if (ray1_tvalid === 1'b1 && ray1_tready !== 1'b1) directed_stalls[1].push_back(now);
    end

    // Head decisions
    if (u_dut.ev_ray_in === 1'b1 || u_dut.ev_drop_in === 1'b1) begin
      directed_head_cycles.push_back(now);
      directed_head_admitted.push_back(u_dut.ev_ray_in === 1'b1);
      directed_head_restored.push_back(u_dut.ev_restored === 1'b1);
    end
    if (u_dut.ev_ray_in === 1'b1) begin
      directed_admissions.push_back(now);
      directed_unpaired.push_back(now);
      directed_unpaired_restored.push_back(u_dut.ev_restored === 1'b1);
    end

    // Rays reach the key pipeline in the order of their admissions, which gives each
    // admission its context and so its input
    if (u_dut.kg_in_valid === 1'b1 && u_dut.kg_in_ready === 1'b1) begin
      directed_entry_t entry;
      entry.cycle = now;
      entry.marker = u_dut.kg_in_data.marker;
      entry.ctx = int'(u_dut.kg_in_data.ctx);
      directed_key_entries.push_back(entry);
      if (!entry.marker) begin
        if (directed_unpaired.size() == 0)
          $fatal(1, "testbench: a ray enters the key pipeline at cycle %0d with no admission", now);
        if (!directed_unpaired_restored[0] && directed_port[entry.ctx])
          directed_input1_admissions.push_back(directed_unpaired[0]);
        void'(directed_unpaired.pop_front());
        void'(directed_unpaired_restored.pop_front());
      end
    end

    // Rays joining the open batch, and closes
    if (u_dut.kg_out_valid === 1'b1 && u_dut.kg_out_ready === 1'b1 && !u_dut.kg_out_data.marker)
      directed_joins.push_back(now);
    if (u_dut.ev_close === 1'b1) begin
      directed_close_cycles.push_back(now);
      directed_close_causes.push_back(int'(u_dut.ev_close_cause));
    end
  end
end

// Events of a log in cycles first to last
function automatic int directed_count(input longint events[$], input longint first,
                                      input longint last);
  int count;
  count = 0;
  foreach (events[i]) if (events[i] >= first && events[i] <= last) count++;
  return count;
endfunction

function automatic longint directed_last_join_before(input longint when);
  for (int i = directed_joins.size() - 1; i >= 0; i--)
    if (directed_joins[i] < when) return directed_joins[i];
  return -1;
endfunction

function automatic string directed_cause_name(input int cause);
  close_cause_e value;
  value = close_cause_e'(cause);
  return value.name();
endfunction

// Closes pulsed in cycles after first up to last. A wait closes the batch in the 16th cycle
// without a join, so every PRESSURE pulse comes 17 cycles after the batch's last join.
// Causes outside allowed_mask fail.
task automatic directed_check_closes(input string name, input longint first, input longint last,
                                     input int allowed_mask, output int pressure_closes);
  pressure_closes = 0;
  foreach (directed_close_cycles[i]) begin
    longint pulse, joined;
    int cause;
    pulse = directed_close_cycles[i];
    cause = directed_close_causes[i];
    if (pulse <= first || pulse > last) continue;
    if (!allowed_mask[cause])
      $fatal(1, "%s: a batch closed by %s at cycle %0d", name, directed_cause_name(cause), pulse);
    if (cause != CLOSE_PRESSURE) continue;
    pressure_closes++;
    joined = directed_last_join_before(pulse);
    if (pulse != joined + 17)
      $fatal(1, "%s: PRESSURE pulse at cycle %0d, the last ray joined the batch at %0d, expected the pulse at %0d",
             name, pulse, joined, joined + 17);
  end
endtask

task automatic directed_set_port(input int c, input bit port);
  set_ctx_port(c, port);
  directed_port[c] = port;
endtask

task automatic directed_send(input int input_index, input int context_mask, input int count);
  for (int i = 0; i < count; i++) begin
    int c;
    do c = $urandom % N_CTX; while (!context_mask[c]);
    if (input_index == 0) u_source.push(make_ray(c, 20));
    else u_source1.push(make_ray(c, 20));
  end
endtask

task automatic directed_push(input int input_index, input payload_t ray);
  if (input_index == 0) u_source.push(ray);
  else u_source1.push(ray);
endtask

task automatic directed_wait_sources(input longint limit = 200_000);
  u_source.wait_idle(limit);
  u_source1.wait_idle(limit);
endtask

task automatic directed_flush_and_drain(input longint limit = 100_000);
  directed_wait_sources(limit);
  command(OP_FLUSH, 0);
  drain(limit);
endtask

// An immediate CMD write, decoded in the next cycle
task automatic directed_command_now(input int opcode, input int c, output longint decode);
  @(posedge clk);
  #(SKEW / 2);
  command(opcode, c, 1);
  decode = u_apb.first_access_cycle;
endtask

task automatic directed_command_at(input string name, input int opcode, input int c,
                                   input longint decode);
  if (decode - 2 <= cycle)
    $fatal(1, "testbench: %s cannot place opcode %0d at cycle %0d", name, opcode, decode);
  do begin
    @(posedge clk);
    #(SKEW / 2);
  end while (cycle < decode - 2);
  command(opcode, c, 1);
  if (u_apb.first_access_cycle != decode)
    $fatal(1, "testbench: %s decoded opcode %0d at cycle %0d, expected %0d", name, opcode,
           u_apb.first_access_cycle, decode);
endtask

// Cycle from which context c shows the given state, waiting at most limit cycles
task automatic directed_wait_state(input string name, input int c, input ctx_state_e state,
                                   input longint limit, output longint seen);
  longint start;
  start = cycle;
  forever begin
    @(negedge clk);
    if (u_dut.ctx_state[c] == state) break;
    if (cycle - start > limit)
      $fatal(1, "%s: context %0d not %s within %0d cycles", name, c, state.name(), limit);
  end
  seen = cycle + 1;
endtask

function automatic bit directed_marker_since(input longint from);
  foreach (directed_key_entries[i])
    if (directed_key_entries[i].cycle > from && directed_key_entries[i].marker) return 1;
  return 0;
endfunction

function automatic bit directed_left(input payload_t ray);
  foreach (u_sink.received[i])
    if (u_sink.received[i].user.ray_id == ray.user.ray_id &&
        u_sink.received[i].user.ctx == ray.user.ctx)
      return 1;
  return 0;
endfunction

localparam real DIRECTED_INPUT1_RATE = 0.45;

// Context 0 on input 0 held at a maximum of 64 slots, contexts 1 to 3 on input 1. While input
// 1 runs, every batch grows and closes on FILL. With input 1 stopped, each batch stops
// growing once context 0 waits again, and closes 16 cycles after its last ray.
task automatic dual_test_pressure_other_input();
  string name;
  longint phase_start, phase_end, quiet_end, first_accept, last_accept;
  int accepted_before, accepted1, fills, pressure_closes;
  real rate;
  logic [31:0] value;
  name = "dual_pressure_other_input";
  start_test(400_000);
  for (int c = 0; c < N_CTX; c++) random_configuration(c);
  for (int c = 1; c < N_CTX; c++) directed_set_port(c, 1);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 64));
  for (int c = 0; c < N_CTX; c++) enable(c);
  directed_log_clear();

  // Both inputs at full rate
  accepted_before = u_source1.accept_cycle.size();
  phase_start = cycle;
  directed_send(0, 4'b0001, 1000);
  directed_send(1, 4'b1110, 8000);
  u_source1.wait_idle(100_000);
  phase_end = cycle;
  reg_read(REG_CNT_CLOSE_PRESSURE, value);
  if (value != 0) $fatal(1, "%s: CNT_CLOSE_PRESSURE reads %0d while input 1 runs", name, value);
  directed_check_closes(name, phase_start, phase_end, 1 << CLOSE_FILL, pressure_closes);
  fills = directed_count(directed_close_cycles, phase_start + 1, phase_end);
  if (fills < 4) $fatal(1, "%s: %0d batches closed while input 1 ran", name, fills);
  if (u_scoreboard.max_occupancy[0] != 64 || directed_count(directed_stalls[0], phase_start + 1,
                                                             phase_end) == 0)
    $fatal(1, "testbench: context 0 peaked at %0d slots and input 0 never stalled",
           u_scoreboard.max_occupancy[0]);
  accepted1 = u_source1.accept_cycle.size() - accepted_before;
  first_accept = u_source1.accept_cycle[accepted_before];
  last_accept = u_source1.accept_cycle[$];
  rate = real'(accepted1) / real'(last_accept - first_accept + 1);
  $display("MEASURE %s input1_rays_per_cycle=%0.3f input1_rays=%0d cycles=%0d fill_closes=%0d input0_stalls=%0d min_free=%0d",
           name, rate, accepted1, last_accept - first_accept + 1, fills,
           directed_count(directed_stalls[0], phase_start + 1, phase_end),
           u_scoreboard.min_free_count);
  if (rate < DIRECTED_INPUT1_RATE)
    $fatal(1, "%s: input 1 took %0.3f rays per cycle with context 0 at its maximum, expected at least %0.2f",
           name, rate, DIRECTED_INPUT1_RATE);

  // Input 1 stopped: context 0 alone, each batch closed 16 cycles after its last ray
  u_source.wait_idle(100_000);
  repeat (2_000) @(posedge clk);
  quiet_end = cycle;
  directed_check_closes(name, phase_end, quiet_end, (1 << CLOSE_PRESSURE) | (1 << CLOSE_FILL),
                        pressure_closes);
  if (pressure_closes < 3)
    $fatal(1, "%s: %0d PRESSURE closes after input 1 stopped, expected one per 64 rays", name,
           pressure_closes);
  foreach (directed_close_cycles[i])
    if (directed_close_cycles[i] > phase_end && directed_close_cycles[i] <= quiet_end &&
        directed_close_causes[i] == CLOSE_FILL &&
        directed_count(directed_close_cycles, phase_end + 1, directed_close_cycles[i]) != 1)
      $fatal(1, "%s: a FILL close at cycle %0d after the first batch of context 0 alone", name,
             directed_close_cycles[i]);
  $display("%s: %0d PRESSURE closes after input 1 stopped, each 17 cycles after its last join",
           name, pressure_closes);
  flush_and_drain(50_000);
endtask

// One input: context 0 at a maximum of 64 slots waits at input 0 and its batch closes 16
// cycles after its last ray, not at once. The watermark still closes a batch in the cycle
// after FREE_COUNT reaches it, even while rays join in every cycle.
task automatic dual_test_pressure_single();
  string name;
  longint start, decode, crossing, pulse;
  int pressure_closes, closes;
  int free_now, mark;
  name = "dual_pressure_single";
  start_test(200_000);
  random_configuration(0);
  random_configuration(1);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 64));
  enable(0);
  enable(1);
  directed_log_clear();

  // Four waits of 64 rays, then 44 rays that do not wait
  for (int i = 0; i < 4; i++) begin
    u_scoreboard.predicted_sizes.push_back(64);
    u_scoreboard.predicted_causes.push_back(CLOSE_PRESSURE);
  end
  start = cycle;
  directed_send(0, 4'b0001, 300);
  u_source.wait_idle(50_000);
  repeat (1_000) @(posedge clk);
  directed_check_closes(name, start, cycle, 1 << CLOSE_PRESSURE, pressure_closes);
  if (pressure_closes != 4)
    $fatal(1, "%s: %0d PRESSURE closes for 300 rays at a maximum of 64, expected 4", name,
           pressure_closes);
  $display("%s: 4 PRESSURE closes, each 17 cycles after its last join", name);
  u_scoreboard.predicted_sizes.push_back(44);
  u_scoreboard.predicted_causes.push_back(CLOSE_MARKER);
  flush_and_drain(20_000);

  // Watermark one below and then at FREE_COUNT, with 100 rays waiting in the open batch
  directed_send(0, 4'b0010, 100);
  u_source.wait_idle(5_000);
  repeat (100) @(posedge clk);
  free_now = int'(u_dut.free_count);
  if (free_now != N_SLOTS - 100)
    $fatal(1, "testbench: %0d slots free with 100 rays in the open batch", free_now);
  closes = directed_close_cycles.size();
  reg_write(REG_WATERMARK, 32'(free_now - 1));
  repeat (200) @(posedge clk);
  if (directed_close_cycles.size() != closes)
    $fatal(1, "%s: the batch closed with FREE_COUNT %0d above WATERMARK %0d", name, free_now,
           free_now - 1);
  @(posedge clk);
  #(SKEW / 2);
  u_scoreboard.predicted_sizes.push_back(100);
  u_scoreboard.predicted_causes.push_back(CLOSE_PRESSURE);
  u_apb.write(REG_WATERMARK, 32'(free_now), 0, 4'hF, 1);
  decode = u_apb.first_access_cycle;
  repeat (10) @(posedge clk);
  if (directed_close_cycles.size() != closes + 1 || directed_close_cycles[$] != decode + 2 ||
      directed_close_causes[$] != CLOSE_PRESSURE)
    $fatal(1, "%s: WATERMARK %0d decoded at cycle %0d, expected one PRESSURE pulse at %0d, saw %0d pulses, the last at %0d",
           name, free_now, decode, decode + 2, directed_close_cycles.size() - closes,
           directed_close_cycles.size() == 0 ? -1 : directed_close_cycles[$]);
  drain(20_000);
  $display("%s: WATERMARK %0d decoded at cycle %0d, PRESSURE pulse at %0d", name, free_now, decode,
           directed_close_cycles[closes]);

  // Watermark met while rays join in every cycle
  mark = N_SLOTS - 150;
  reg_write(REG_WATERMARK, 32'(mark));
  closes = directed_close_cycles.size();
  directed_send(0, 4'b0010, 300);
  crossing = -1;
  start = cycle;
  while (crossing < 0) begin
    @(negedge clk);
    if (int'(u_dut.free_count) <= mark) crossing = cycle + 1;
    if (cycle - start > 5_000) $fatal(1, "testbench: FREE_COUNT never reached %0d", mark);
  end
  repeat (4) @(posedge clk);
  if (directed_close_cycles.size() <= closes)
    $fatal(1, "%s: FREE_COUNT at WATERMARK %0d from cycle %0d and no close", name, mark,
           crossing);
  pulse = directed_close_cycles[closes];
  if (pulse != crossing + 1 || directed_close_causes[closes] != CLOSE_PRESSURE)
    $fatal(1, "%s: FREE_COUNT at WATERMARK %0d from cycle %0d, close by %s at %0d, expected PRESSURE at %0d",
           name, mark, crossing, directed_cause_name(directed_close_causes[closes]), pulse,
           crossing + 1);
  if (directed_last_join_before(pulse) < pulse - 3)
    $fatal(1, "testbench: no ray joined in the cycles before the watermark close at %0d", pulse);
  $display("%s: FREE_COUNT at WATERMARK %0d from cycle %0d, PRESSURE pulse at %0d", name, mark,
           crossing, pulse);
  flush_and_drain(20_000);
  reg_write(REG_WATERMARK, 64);
endtask

// Context 0's 64 slots in closed batches held at the stalled output. Dispatch frees the slot
// of every ray it has read, also with the output stalled, so the held batches are topped up
// until no slot comes free.
task automatic directed_hold_context0(input string name);
  longint start;
  u_sink.set_never();
  start = cycle;
  forever begin
    directed_send(0, 4'b0001, 64 - int'(u_dut.occupancy[0]));
    u_source.wait_idle(2_000);
    command(OP_FLUSH, 0);
    repeat (300) @(posedge clk);
    if (u_dut.occupancy[0] == 64) break;
    if (cycle - start > 20_000)
      $fatal(1, "testbench: %s holds %0d slots of context 0 at the stalled output", name,
             u_dut.occupancy[0]);
  end
endtask

// A second FLUSH decoded while the first flush marker waits in the marker head for ray a,
// which its quota holds at input 0, and ray b accepted between the two behind a. The first
// marker closes the batch with a, the second the batch with b, with the timeout off.
task automatic dual_test_flush_twice();
  string name;
  payload_t ray_a, ray_b, early, passing;
  longint first_decode, second_decode;
  directed_entry_t seen[$];
  name = "dual_flush_twice";
  start_test(100_000);
  random_configuration(0);
  random_configuration(1);
  random_configuration(2);
  directed_set_port(1, 1);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 64));
  enable(0);
  enable(1);
  enable(2);
  u_scoreboard.bound_check = 0;

  directed_hold_context0(name);

  // Ray a waits for its quota, a ray of input 1 goes in ahead of it
  early = make_ray(1);
  u_source1.push(early);
  ray_a = make_ray(0);
  u_source.push(ray_a);
  u_source.wait_idle(100);
  u_source1.wait_idle(100);
  repeat (20) @(posedge clk);
  if (u_dut.occupancy[0] != 64 || u_dut.occupancy[1] != 1)
    $fatal(1, "testbench: contexts 0 and 1 hold %0d and %0d slots before the first FLUSH",
           u_dut.occupancy[0], u_dut.occupancy[1]);

  // First FLUSH, then a ray of input 1 that passes the waiting marker, then b and the
  // second FLUSH
  directed_log_clear();
  directed_command_now(OP_FLUSH, 0, first_decode);
  repeat (6) @(posedge clk);
  passing = make_ray(1);
  u_source1.push(passing);
  ray_b = make_ray(2);
  u_source.push(ray_b);
  u_source.wait_idle(100);
  u_source1.wait_idle(100);
  repeat (10) @(posedge clk);
  directed_command_now(OP_FLUSH, 0, second_decode);
  if (directed_marker_since(first_decode) || u_dut.occupancy[0] != 64)
    $fatal(1, "testbench: the first flush marker moved before the second FLUSH at cycle %0d",
           second_decode);
  if (u_source.accept_cycle[$] <= first_decode + 2)
    $fatal(1, "testbench: ray b accepted at cycle %0d, the first FLUSH decoded at %0d",
           u_source.accept_cycle[$], first_decode);
  repeat (200) @(posedge clk);
  if (directed_key_entries.size() != 1 || directed_key_entries[0].marker ||
      directed_key_entries[0].ctx != 1)
    $fatal(1, "%s: %0d hand-overs to the key pipeline while ray a waits, expected the ray of input 1 alone",
           name, directed_key_entries.size());

  // Release: a, the first marker, b, the second marker
  u_sink.set_always();
  drain(20_000);
  seen = directed_key_entries;
  if (seen.size() != 5 || seen[1].marker || seen[1].ctx != 0 || !seen[2].marker ||
      seen[3].marker || seen[3].ctx != 2 || !seen[4].marker)
    $fatal(1, "%s: %0d hand-overs to the key pipeline after the first FLUSH, expected ray of context 1, a, marker, b, marker",
           name, seen.size());
  if (!directed_left(ray_a) || !directed_left(ray_b) || !directed_left(passing))
    $fatal(1, "%s: ray a left %0d, ray b %0d, the passing ray %0d", name, directed_left(ray_a),
           directed_left(ray_b), directed_left(passing));
  if (directed_close_cycles.size() != 2 || directed_close_causes[0] != CLOSE_MARKER ||
      directed_close_causes[1] != CLOSE_MARKER)
    $fatal(1, "%s: %0d closes after the first FLUSH, expected two by MARKER", name,
           directed_close_cycles.size());
endtask

// Restores of the same records into context 1 with the memory at a fixed latency, so each
// record is loaded into the restore head on the same cycle of every round
localparam int DIRECTED_TARGET = 1;

task automatic directed_restore_start(input logic [31:0] area, input int count,
                                      output longint start, output payload_t records[$]);
  fill_area(area, count, records);
  reg_write(REG_IRQ_STATUS, '1);
  clear_bus_log();
  reg_write(REG_RESTORE_ADDR, area);
  reg_write(REG_RESTORE_COUNT, 32'(count));
  directed_log_clear();
  command(OP_RESTORE, DIRECTED_TARGET);
  start = u_apb.first_access_cycle;
endtask

// With nothing else at the heads and slots free, a record is judged and moves in the cycle
// after its load, so each head event gives its load one cycle earlier
function automatic void directed_loads(input longint start, output longint loads[$],
                                       output bit admitted[$]);
  loads.delete();
  admitted.delete();
  foreach (directed_head_cycles[i]) begin
    loads.push_back(directed_head_cycles[i] - 1 - start);
    admitted.push_back(directed_head_admitted[i]);
  end
endfunction

// ABORT decoded offset cycles after the RESTORE and decided one cycle later. A record loaded
// by then is taken, and of those only the one loaded in the decision cycle is discarded.
task automatic directed_abort_round(input string name, input logic [31:0] area, input int count,
                                    input longint calibrated[$], input longint offset,
                                    output int discarded);
  payload_t records[$];
  longint start, loads[$];
  bit admitted[$];
  logic [31:0] value, in_before, restored_before, dropped_before;
  logic [31:0] in_after, restored_after, dropped_after;
  int taken, expected_admitted;

  taken = 0;
  expected_admitted = 0;
  foreach (calibrated[i]) begin
    if (calibrated[i] <= offset + 1) taken++;
    if (calibrated[i] <= offset) expected_admitted++;
  end
  discarded = taken - expected_admitted;
  reg_read(REG_CNT_RAYS_IN, in_before);
  reg_read(REG_CNT_RAYS_RESTORED, restored_before);
  reg_read(REG_CNT_RAYS_DROPPED, dropped_before);

  directed_restore_start(area, count, start, records);
  directed_command_at(name, OP_ABORT, DIRECTED_TARGET, start + offset);
  wait_irq_bit(IRQ_ABORT_DONE_LSB + DIRECTED_TARGET, 20_000);
  u_scoreboard.note_abort_done(DIRECTED_TARGET);
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_RESTORE_DONE] || value[IRQ_RESTORE_ERROR])
    $fatal(1, "%s: ABORT at offset %0d, IRQ_STATUS 0x%08h ends a stopped restore", name, offset,
           value);

  // Loads and fates against the calibration
  directed_loads(start, loads, admitted);
  foreach (calibrated[i])
    if (calibrated[i] < offset && (i >= loads.size() || loads[i] != calibrated[i]))
      $fatal(1, "testbench: ABORT at offset %0d, record %0d not loaded at %0d as calibrated", offset,
             i, calibrated[i]);
  if (loads.size() != taken)
    $fatal(1, "%s: ABORT decided at offset %0d, %0d records reached the restore head, expected %0d",
           name, offset + 1, loads.size(), taken);
  foreach (loads[i])
    if (admitted[i] != (loads[i] <= offset))
      $fatal(1, "%s: ABORT decided at offset %0d, record %0d loaded at %0d was %s", name,
             offset + 1, i, loads[i], admitted[i] ? "admitted" : "discarded");

  // Counters
  expect_count(name, REG_RESTORE_RECORDS, $sformatf("RESTORE_RECORDS, ABORT at offset %0d", offset),
               taken);
  reg_read(REG_CNT_RAYS_IN, in_after);
  reg_read(REG_CNT_RAYS_RESTORED, restored_after);
  reg_read(REG_CNT_RAYS_DROPPED, dropped_after);
  if (in_after - in_before != 32'(expected_admitted) ||
      restored_after - restored_before != 32'(expected_admitted) ||
      dropped_after - dropped_before != 32'(taken))
    $fatal(1, "%s: ABORT at offset %0d, CNT_RAYS_IN +%0d, CNT_RAYS_RESTORED +%0d, CNT_RAYS_DROPPED +%0d, expected +%0d, +%0d and +%0d",
           name, offset, in_after - in_before, restored_after - restored_before,
           dropped_after - dropped_before, expected_admitted, expected_admitted, taken);
  $display("%s: ABORT decoded at offset %0d, %0d records taken, %0d admitted, %0d discarded", name,
           offset, taken, expected_admitted, discarded);
  reg_write(REG_IRQ_STATUS, '1);
  enable(DIRECTED_TARGET);
endtask

task automatic dual_test_abort_restore();
  string name;
  payload_t records[$];
  logic [31:0] area;
  longint start, calibrated[$];
  bit admitted[$];
  int count, middle, discarded, rounds_discarding, rounds_clean;
  bit error;
  name = "dual_abort_restore";
  area = 32'h0003_0000;
  count = 24;
  start_test(200_000);
  random_configuration(DIRECTED_TARGET);
  enable(DIRECTED_TARGET);
  memory_setup(12, 12, 100, 0);
  u_scoreboard.bound_check = 0;

  // Calibration
  directed_restore_start(area, count, start, records);
  wait_restore_end(5_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR with a memory that answers OKAY", name);
  directed_loads(start, calibrated, admitted);
  if (calibrated.size() != count)
    $fatal(1, "%s: %0d records reached the restore head, expected %0d", name, calibrated.size(),
           count);
  foreach (admitted[i]) if (!admitted[i]) $fatal(1, "%s: record %0d discarded", name, i);
  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, records, DIRECTED_TARGET, 0, count);
  $display("%s: records loaded at %p cycles from the RESTORE", name, calibrated);

  // ABORTs around the load of a record in the middle
  middle = count / 2;
  rounds_discarding = 0;
  rounds_clean = 0;
  for (longint offset = calibrated[middle] - 3; offset <= calibrated[middle] + 1; offset++) begin
    directed_abort_round(name, area + 32'h1000 * (32'(offset - calibrated[middle]) + 4), count,
                         calibrated, offset, discarded);
    if (discarded != 0) rounds_discarding++;
    else rounds_clean++;
  end
  if (rounds_discarding == 0 || rounds_clean == 0)
    $fatal(1, "%s: %0d rounds discarded a record and %0d did not, the sweep missed a load", name,
           rounds_discarding, rounds_clean);
  directed_flush_and_drain(20_000);
endtask

// The same ABORT with both inputs at full rate. Records now wait for the round robin, so
// the loads are not known. A record judged up to the decision cycle is admitted and one
// judged later is discarded, and RESTORE_RECORDS counts both.
task automatic dual_test_abort_restore_traffic();
  string name;
  payload_t records[$];
  logic [31:0] area, taken, value;
  longint start, decode, wait_start;
  int admitted, discarded, before_abort;
  name = "dual_abort_restore_traffic";
  area = 32'h0004_0000;
  start_test(300_000);
  for (int c = 0; c < N_CTX; c++) random_configuration(c);
  directed_set_port(DIRECTED_TARGET, 1);
  directed_set_port(2, 1);
  directed_set_port(3, 1);
  // The target holds at most 40 slots, so record 41 is still waiting at the restore head
  // for one when the ABORT is decided, and must be discarded
  reg_write(ctx_reg(DIRECTED_TARGET, REG_CTX_QUOTA), quota(0, 40));
  for (int c = 0; c < N_CTX; c++) enable(c);
  memory_setup(20, 40, 100, 0);
  u_scoreboard.bound_check = 0;
  reg_write(REG_IRQ_STATUS, '1);
  fill_area(area, 200, records);

  directed_send(0, 4'b0001, 3000);
  directed_send(1, 4'b1100, 3000);
  repeat (300) @(posedge clk);
  reg_write(REG_RESTORE_ADDR, area);
  reg_write(REG_RESTORE_COUNT, 200);
  directed_log_clear();
  command(OP_RESTORE, DIRECTED_TARGET);
  start = u_apb.first_access_cycle;

  // ABORT once 40 records are in
  wait_start = cycle;
  do begin
    @(posedge clk);
    admitted = 0;
    foreach (directed_head_restored[i]) admitted += directed_head_restored[i];
    if (cycle - wait_start > 20_000) $fatal(1, "testbench: the restore took no 40 records");
  end while (admitted < 40);
  before_abort = admitted;
  directed_command_now(OP_ABORT, DIRECTED_TARGET, decode);
  wait_irq_bit(IRQ_ABORT_DONE_LSB + DIRECTED_TARGET, 30_000);
  u_scoreboard.note_abort_done(DIRECTED_TARGET);
  reg_read(REG_IRQ_STATUS, value);
  if (value[IRQ_RESTORE_DONE] || value[IRQ_RESTORE_ERROR])
    $fatal(1, "%s: IRQ_STATUS 0x%08h ends the stopped restore", name, value);

  // Every other context is active on its own input, so every discard at a head is a record
  admitted = 0;
  discarded = 0;
  foreach (directed_head_cycles[i]) begin
    if (directed_head_admitted[i] && !directed_head_restored[i]) continue;
    if (directed_head_admitted[i]) begin
      admitted++;
      if (directed_head_cycles[i] > decode + 1)
        $fatal(1, "%s: a record admitted at cycle %0d, the ABORT decided at %0d", name,
               directed_head_cycles[i], decode + 1);
    end else begin
      discarded++;
      if (directed_head_cycles[i] <= decode + 1)
        $fatal(1, "%s: a ray discarded at cycle %0d, before the ABORT decided at %0d took effect",
               name, directed_head_cycles[i], decode + 1);
    end
  end
  if (discarded == 0)
    $fatal(1, "%s: no record was discarded after the ABORT, %0d admitted", name, admitted);
  reg_read(REG_RESTORE_RECORDS, taken);
  if (taken != 32'(admitted + discarded) || taken >= 200)
    $fatal(1, "%s: RESTORE_RECORDS reads %0d, %0d records admitted and %0d discarded", name,
           taken, admitted, discarded);
  expect_count(name, REG_CNT_RAYS_RESTORED, "CNT_RAYS_RESTORED", admitted);
  $display("%s: ABORT decoded at cycle %0d with %0d records admitted, then %0d admitted and %0d discarded in all",
           name, decode, before_abort, admitted, discarded);

  // Both inputs kept going past the restore and the abort
  repeat (200) @(posedge clk);
  if (directed_count(u_source.accept_cycle, decode + 1, cycle) == 0 ||
      directed_count(u_source1.accept_cycle, decode + 1, cycle) == 0)
    $fatal(1, "%s: an input took no ray after the ABORT", name);
  reg_write(REG_IRQ_STATUS, '1);
  directed_flush_and_drain(100_000);
endtask

// Input 0's head waits for context 0's quota while its slots sit at the stalled output. ABORT
// and SAVE of input 1's contexts complete at once, a FLUSH waits for the held rays, and a
// later ABORT waits behind the FLUSH.
localparam longint DIRECTED_COMMAND_BOUND = 100;

task automatic directed_expect_held(input string name, input string moment);
  if (u_dut.occupancy[0] != 64 || ray_tready !== 1'b0 || ray_tvalid !== 1'b1)
    $fatal(1, "%s: %s, context 0 holds %0d slots and input 0 is not stalled", name, moment,
           u_dut.occupancy[0]);
endtask

task automatic dual_test_abort_save_other_waits();
  string name;
  longint decode, done, flush_decode, abort_decode, release_cycle, start;
  int held_rays, context0_entries;
  bit error, marker_seen;
  name = "dual_abort_save_other_waits";
  start_test(100_000);
  for (int c = 0; c < N_CTX; c++) random_configuration(c);
  for (int c = 1; c < N_CTX; c++) directed_set_port(c, 1);
  reg_write(ctx_reg(0, REG_CTX_QUOTA), quota(0, 64));
  for (int c = 0; c < N_CTX; c++) enable(c);
  memory_setup(10, 20, 100, 0);
  u_scoreboard.bound_check = 0;

  // Context 0's slots at the stalled output, two rays in input 0's buffer and one offered
  directed_hold_context0(name);
  directed_send(0, 4'b0001, 3);
  start = cycle;
  while (u_dut.occupancy[0] != 64 || ray_tready !== 1'b0) begin
    @(posedge clk);
    if (cycle - start > 2_000) $fatal(1, "testbench: input 0 never stalled on context 0's quota");
  end

  // Input 1 goes past
  directed_send(1, 4'b0010, 5);
  u_source1.wait_idle(200);
  repeat (20) @(posedge clk);
  if (u_dut.occupancy[1] != 5)
    $fatal(1, "%s: context 1 on input 1 holds %0d slots of 5 rays sent", name, u_dut.occupancy[1]);

  // ABORT of context 2
  directed_command_now(OP_ABORT, 2, decode);
  directed_wait_state(name, 2, CTX_DISABLED, DIRECTED_COMMAND_BOUND, done);
  directed_expect_held(name, "at ABORT_DONE");
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 2, 100);
  u_scoreboard.note_abort_done(2);
  reg_write(REG_IRQ_STATUS, 32'(1) << (IRQ_ABORT_DONE_LSB + 2));
  $display("%s: ABORT of context 2 decoded at cycle %0d, DISABLED from %0d", name, decode, done);

  // SAVE of context 3
  reg_write(REG_SAVE_ADDR, 32'h0002_0000);
  directed_command_now(OP_SAVE, 3, decode);
  wait_save_end(3, DIRECTED_COMMAND_BOUND, error);
  if (error) $fatal(1, "%s: SAVE_ERROR on the save of context 3", name);
  if (cycle - decode > DIRECTED_COMMAND_BOUND)
    $fatal(1, "%s: SAVE_DONE of context 3 seen %0d cycles after its SAVE", name, cycle - decode);
  directed_expect_held(name, "at SAVE_DONE");
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 0);
  $display("%s: SAVE of context 3 decoded at cycle %0d, SAVE_DONE read by %0d", name, decode, cycle);
  enable(2);
  enable(3);

  // FLUSH and a later ABORT wait for the two rays in input 0's buffer
  directed_log_clear();
  directed_command_now(OP_FLUSH, 0, flush_decode);
  directed_command_now(OP_ABORT, 2, abort_decode);
  repeat (400) @(posedge clk);
  if (directed_marker_since(flush_decode))
    $fatal(1, "%s: a marker passed while the FLUSH's rays wait for their quota", name);
  if (u_dut.ctx_state[2] != CTX_ABORTING)
    $fatal(1, "%s: context 2 is %s while its marker waits behind the FLUSH", name,
           u_dut.ctx_state[2].name());
  directed_expect_held(name, "with the FLUSH waiting");

  // Release
  release_cycle = cycle;
  u_sink.set_always();
  directed_wait_state(name, 2, CTX_DISABLED, 20_000, done);
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 2, 1_000);
  u_scoreboard.note_abort_done(2);
  context0_entries = 0;
  marker_seen = 0;
  foreach (directed_key_entries[i]) begin
    if (directed_key_entries[i].marker) begin
      marker_seen = 1;
      break;
    end
    if (directed_key_entries[i].ctx == 0) context0_entries++;
  end
  held_rays = 2;
  if (!marker_seen || context0_entries < held_rays)
    $fatal(1, "%s: the flush marker passed after %0d of the %0d rays it follows", name,
           context0_entries, held_rays);
  reg_write(REG_IRQ_STATUS, '1);
  $display("%s: output released at cycle %0d, the second ABORT completed at %0d", name,
           release_cycle, done);
  directed_flush_and_drain(20_000);
endtask

// Hits take TDEST from PORT at the drain. A hit admitted after the context moved to input 1
// leaves with TDEST 1, and the change is refused while hits of the context are held.
// Hits of context c out since index first, against those accepted since index sent_first
task automatic directed_check_hit_dest(input string name, input int first, input int sent_first,
                                       input int c, input bit port);
  int seen, expected;
  seen = 0;
  expected = 0;
  for (int i = sent_first; i < u_hit_source.accepted.size(); i++)
    if (u_hit_source.accepted[i].user.ctx == c) expected++;
  for (int i = first; i < u_hit_sink.received.size(); i++) begin
    if (u_hit_sink.received[i].user.ctx != c) continue;
    seen++;
    if (u_hit_sink.received_dest[i] !== port)
      $fatal(1, "%s: hit %0d of context %0d left with TDEST %0d, PORT is %0d", name, i, c,
             u_hit_sink.received_dest[i], port);
  end
  if (seen != expected)
    $fatal(1, "%s: %0d hits of context %0d left, expected %0d", name, seen, c, expected);
endtask

task automatic directed_check_ray_dest(input string name, input int first);
  for (int i = first; i < u_sink.received.size(); i++)
    if (u_sink.received_dest[i] !== directed_port[u_sink.received[i].user.ctx])
      $fatal(1, "%s: ray %0d of context %0d left with TDEST %0d, PORT is %0d", name, i,
             u_sink.received[i].user.ctx, u_sink.received_dest[i],
             directed_port[u_sink.received[i].user.ctx]);
endtask

task automatic dual_test_hit_port_change();
  string name;
  int first, sent_first, rays_first;
  name = "dual_hit_port_change";
  start_test(100_000);
  random_configuration(0);
  random_configuration(2);
  enable(0);
  enable(2);
  hit_setup(224);
  u_hit_source.new_shader_ids(3);

  // Both contexts on input 0
  first = u_hit_sink.received.size();
  sent_first = u_hit_source.accepted.size();
  u_hit_source.send_random(20, 4'b0101);
  hit_flush_and_drain(10_000);
  directed_check_hit_dest(name, first, sent_first, 2, 0);
  directed_check_hit_dest(name, first, sent_first, 0, 0);

  // Held hits block the change
  u_hit_source.send_random(12, 4'b0100);
  u_hit_source.wait_idle();
  repeat (40) @(posedge clk);
  command(OP_DISABLE, 2);
  repeat (4) @(posedge clk);
  if (u_dut.hits_held[2] == 0) $fatal(1, "testbench: context 2 holds no hit after the DISABLE");
  expect_port_refused(2, 1);
  command(OP_HIT_FLUSH, 0);
  hit_drain(10_000);

  // Moved to input 1 and enabled: new hits and rays leave with TDEST 1
  directed_set_port(2, 1);
  enable(2);
  first = u_hit_sink.received.size();
  sent_first = u_hit_source.accepted.size();
  u_hit_source.send_random(30, 4'b0101);
  hit_flush_and_drain(10_000);
  directed_check_hit_dest(name, first, sent_first, 2, 1);
  directed_check_hit_dest(name, first, sent_first, 0, 0);
  if (hits_out_of(2, first) == 0 || hits_out_of(0, first) == 0)
    $fatal(1, "testbench: the random hits missed a context");

  rays_first = u_sink.received.size();
  directed_send(0, 4'b0001, 20);
  directed_send(1, 4'b0100, 20);
  directed_flush_and_drain(20_000);
  if (u_sink.received.size() - rays_first != 40)
    $fatal(1, "%s: %0d of 40 rays left", name, u_sink.received.size() - rays_first);
  directed_check_ray_dest(name, rays_first);
endtask

// Input discards and their flags
localparam logic [31:0] DIRECTED_DROP_BITS = (32'(1) << IRQ_RAY_DROPPED) |
                                             (32'(1) << IRQ_WRONG_PORT);

task automatic directed_expect_drops(input string name, input string moment,
                                     input int drops, input logic [31:0] irq_bits,
                                     input bit irq_level);
  repeat (30) @(posedge clk);
  expect_count(name, REG_CNT_RAYS_DROPPED, $sformatf("CNT_RAYS_DROPPED %s", moment), drops);
  u_apb.read_check(REG_IRQ_STATUS, irq_bits, DIRECTED_DROP_BITS);
  if (irq !== irq_level)
    $fatal(1, "%s: o_irq is %0d %s with IRQ_ENABLE 0x%05h, expected %0d", name, irq, moment,
           32'(1) << IRQ_WRONG_PORT, irq_level);
  reg_write(REG_IRQ_STATUS, DIRECTED_DROP_BITS);
  repeat (4) @(posedge clk);
  if (irq !== 1'b0) $fatal(1, "%s: o_irq stays high %s after the clear", name, moment);
endtask

// PORT writes refused while the context is not DISABLED, holds slots or holds hits, and
// taken while it is idle. A write that keeps PORT may change BYPASS, also while saving.
task automatic dual_test_port_writes();
  string name;
  longint start;
  int rays_first;
  payload_t saved[$];
  logic [31:0] value, irq_before, dropped_before, saved_before;
  longint empty;
  bit error;
  name = "dual_port_writes";
  start_test(150_000);
  for (int c = 0; c < N_CTX; c++) begin
    u_apb.read_check(ctx_reg(c, REG_CTX_CFG), 0, 32'h33);
    random_configuration(c);
  end

  // Idle context, both ways and with BYPASS in the same write
  directed_set_port(1, 1);
  directed_set_port(1, 0);
  reg_write(ctx_reg(1, REG_CTX_CFG), 32'h3);
  u_apb.read_check(ctx_reg(1, REG_CTX_CFG), 32'h3, 32'h33);
  directed_port[1] = 1;
  reg_write(ctx_reg(1, REG_CTX_CFG), 32'h2);
  u_apb.read_check(ctx_reg(1, REG_CTX_CFG), 32'h2, 32'h33);

  // ACTIVE
  enable(1);
  expect_port_refused(1, 0);
  reg_write(ctx_reg(1, REG_CTX_CFG), 32'h3);
  u_apb.read_check(ctx_reg(1, REG_CTX_CFG), 32'h13, 32'h33);
  reg_write(ctx_reg(1, REG_CTX_CFG), 32'h2);
  u_apb.read_check(ctx_reg(1, REG_CTX_CFG), 32'h12, 32'h33);

  // DISABLED with slots held in the open batch
  directed_send(1, 4'b0010, 20);
  u_source1.wait_idle(1_000);
  repeat (40) @(posedge clk);
  command(OP_DISABLE, 1);
  repeat (4) @(posedge clk);
  if (u_dut.occupancy[1] != 20)
    $fatal(1, "testbench: context 1 holds %0d slots after its DISABLE", u_dut.occupancy[1]);
  expect_port_refused(1, 0);
  reg_write(ctx_reg(1, REG_CTX_CFG), 32'h3);
  u_apb.read_check(ctx_reg(1, REG_CTX_CFG), 32'h3, 32'h33);
  reg_write(ctx_reg(1, REG_CTX_CFG), 32'h2);
  command(OP_FLUSH, 0);
  drain(20_000);
  directed_set_port(1, 0);

  // DISABLED with hits held
  enable(1);
  hit_setup(224);
  u_hit_source.new_shader_ids(2);
  u_hit_source.send_random(10, 4'b0010);
  u_hit_source.wait_idle();
  repeat (40) @(posedge clk);
  command(OP_DISABLE, 1);
  repeat (4) @(posedge clk);
  if (u_dut.hits_held[1] == 0 || u_dut.occupancy[1] != 0)
    $fatal(1, "testbench: context 1 holds %0d hits and %0d slots after its DISABLE",
           u_dut.hits_held[1], u_dut.occupancy[1]);
  expect_port_refused(1, 1);
  command(OP_HIT_FLUSH, 0);
  hit_drain(10_000);
  directed_set_port(1, 1);

  // ABORTING while its rays wait behind the stalled output
  u_scoreboard.bound_check = 0;
  enable(3);
  u_sink.set_never();
  directed_send(0, 4'b1000, 40);
  u_source.wait_idle(1_000);
  command(OP_FLUSH, 0);
  start = cycle;
  while (pkt_tvalid !== 1'b1) begin
    @(posedge clk);
    if (cycle - start > 2_000) $fatal(1, "testbench: no packet offered");
  end
  repeat (20) @(posedge clk);
  command(OP_ABORT, 3);
  repeat (4) @(posedge clk);
  if (u_dut.ctx_state[3] != CTX_ABORTING)
    $fatal(1, "testbench: context 3 is %s after the ABORT", u_dut.ctx_state[3].name());
  expect_port_refused(3, 1);
  u_sink.set_always();
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 3, 20_000);
  u_scoreboard.note_abort_done(3);
  reg_write(REG_IRQ_STATUS, '1);
  drain(20_000);
  directed_set_port(3, 1);

  // SAVING, first with its rays held behind the stalled output. Write responses come 600
  // cycles after the last beat, so the save still runs once its last ray has left its slot.
  memory_setup(600, 600, 100, 0);
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_WRONG_PORT);
  directed_set_port(2, 1);
  enable(0);
  enable(2);
  u_sink.set_never();
  directed_send(0, 4'b0001, 20);
  u_source.wait_idle(1_000);
  command(OP_FLUSH, 0);
  start = cycle;
  while (pkt_tvalid !== 1'b1) begin
    @(posedge clk);
    if (cycle - start > 2_000) $fatal(1, "testbench: no packet offered");
  end
  saved.delete();
  for (int i = 0; i < 20; i++) begin
    saved.push_back(make_ray(2, 20));
    u_source1.push(saved[$]);
  end
  u_source1.wait_idle(1_000);
  repeat (20) @(posedge clk);
  command(OP_FLUSH, 0);
  repeat (20) @(posedge clk);
  reg_read(REG_CNT_RAYS_DROPPED, dropped_before);
  reg_read(REG_CNT_RAYS_SAVED, saved_before);
  reg_write(REG_IRQ_STATUS, '1);
  start_save(2, 32'h0002_0000);
  repeat (4) @(posedge clk);
  if (u_dut.ctx_state[2] != CTX_SAVING || u_dut.occupancy[2] != 20)
    $fatal(1, "testbench: context 2 is %s with %0d slots after the SAVE, expected 20",
           u_dut.ctx_state[2].name(), u_dut.occupancy[2]);
  reg_read(REG_IRQ_STATUS, irq_before);
  expect_port_refused(2, 0);
  u_apb.read_check(REG_IRQ_STATUS, irq_before);
  u_apb.read_check(ctx_reg(2, REG_CTX_CFG), 32'h32, 32'h33);
  reg_write(ctx_reg(2, REG_CTX_CFG), 32'h3);
  u_apb.read_check(ctx_reg(2, REG_CTX_CFG), 32'h33, 32'h33);

  // PORT is still 1: input 0 discards a ray of context 2, input 1 admits one for the save
  u_source.push(make_ray(2));
  u_source.wait_idle(100);
  directed_expect_drops(name, "after a ray of saving context 2 on input 0", dropped_before + 1,
                        DIRECTED_DROP_BITS, 1);
  saved.push_back(make_ray(2));
  u_source1.push(saved[$]);
  u_source1.wait_idle(100);
  repeat (20) @(posedge clk);
  u_apb.read_check(ctx_reg(2, REG_CTX_OCC), 21, 32'hFFF);
  u_apb.read_check(REG_IRQ_STATUS, 0, DIRECTED_DROP_BITS);
  expect_count(name, REG_CNT_RAYS_DROPPED, "CNT_RAYS_DROPPED after a ray of saving context 2 on input 1",
               dropped_before + 1);

  // Still SAVING with every ray diverted, while the last write responses are due
  u_sink.set_always();
  start = cycle;
  do begin
    @(negedge clk);
    if (u_dut.ctx_state[2] != CTX_SAVING || cycle - start > 5_000)
      $fatal(1, "testbench: context 2 is %s with %0d slots, no cycle found SAVING with none",
             u_dut.ctx_state[2].name(), u_dut.occupancy[2]);
  end while (u_dut.occupancy[2] != 0);
  empty = cycle;
  expect_port_refused(2, 0);
  reg_write(ctx_reg(2, REG_CTX_CFG), 32'h2);
  if (u_dut.ctx_state[2] != CTX_SAVING)
    $fatal(1, "testbench: the save of context 2 ended before the writes to its CTX_CFG");
  u_apb.read_check(ctx_reg(2, REG_CTX_CFG), 32'h32, 32'h33);

  // The save holds every ray of input 1, and none left on the packet output
  wait_save_end(2, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR on the save of context 2", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 21);
  reg_read(REG_CNT_RAYS_SAVED, value);
  if (value - saved_before != 21)
    $fatal(1, "%s: CNT_RAYS_SAVED rose by %0d over the save of context 2, expected 21", name,
           value - saved_before);
  expect_count(name, REG_CNT_RAYS_DROPPED, "CNT_RAYS_DROPPED after the save of context 2",
               dropped_before + 1);
  check_area(name, 32'h0002_0000, 21, saved);
  foreach (saved[i])
    if (directed_left(saved[i]))
      $fatal(1, "%s: ray ID 0x%04h of saving context 2 left on the packet output", name,
             saved[i].user.ray_id);
  $display("%s: PORT refused while context 2 was SAVING with 20 slots and again with none from cycle %0d, 21 records saved by cycle %0d",
           name, empty, cycle);
  reg_write(REG_IRQ_ENABLE, 0);
  reg_write(REG_IRQ_STATUS, '1);
  drain(20_000);
  directed_set_port(2, 0);

  // The moved contexts take rays on their new inputs and send them out with that TDEST
  enable(1);
  enable(2);
  enable(3);
  rays_first = u_sink.received.size();
  directed_send(1, 4'b1010, 40);
  directed_send(0, 4'b0100, 20);
  directed_flush_and_drain(20_000);
  if (u_sink.received.size() - rays_first != 60)
    $fatal(1, "%s: %0d of 60 rays left after the moves", name, u_sink.received.size() - rays_first);
  directed_check_ray_dest(name, rays_first);
endtask

// Wrong-input discards on both inputs, for an active, a disabled, a saving and an aborting
// context
task automatic dual_test_wrong_port();
  string name;
  payload_t wrong, right, held[$];
  logic [31:0] in_before, in1_before;
  int drops, heads;
  longint start;
  bit error;
  name = "dual_wrong_port";
  start_test(100_000);
  for (int c = 0; c < N_CTX; c++) random_configuration(c);
  directed_set_port(1, 1);
  directed_set_port(3, 1);
  enable(0);
  enable(1);
  enable(3);
  memory_setup(10, 20, 100, 0);
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_WRONG_PORT);
  drops = 0;

  // Active context 1 on input 0, between rays of context 0
  directed_log_clear();
  directed_send(0, 4'b0001, 5);
  wrong = make_ray(1);
  u_source.push(wrong);
  directed_send(0, 4'b0001, 5);
  directed_send(1, 4'b0010, 5);
  directed_wait_sources(1_000);
  drops++;
  directed_expect_drops(name, "after a ray of context 1 on input 0", drops, DIRECTED_DROP_BITS, 1);
  heads = 0;
  foreach (directed_head_admitted[i]) heads += directed_head_admitted[i];
  if (heads != 15 || directed_head_cycles.size() != 16)
    $fatal(1, "%s: %0d rays admitted of %0d decided, expected 15 of 16", name, heads,
           directed_head_cycles.size());

  // Active context 0 on input 1, between rays of context 3
  directed_send(1, 4'b1000, 5);
  u_source1.push(make_ray(0));
  directed_send(1, 4'b1000, 5);
  directed_send(0, 4'b0001, 5);
  directed_wait_sources(1_000);
  drops++;
  directed_expect_drops(name, "after a ray of context 0 on input 1", drops, DIRECTED_DROP_BITS, 1);

  // Disabled context 2 on input 1 is a wrong-input discard, on input 0 an ordinary one
  u_source1.push(make_ray(2));
  u_source1.wait_idle(100);
  drops++;
  directed_expect_drops(name, "after a ray of disabled context 2 on input 1", drops,
                        DIRECTED_DROP_BITS, 1);
  u_source.push(make_ray(2));
  u_source.wait_idle(100);
  drops++;
  directed_expect_drops(name, "after a ray of disabled context 2 on input 0", drops,
                        32'(1) << IRQ_RAY_DROPPED, 0);
  directed_flush_and_drain(10_000);

  // Saving context 3 held behind the stalled output: on input 0 discarded, on input 1 saved
  u_scoreboard.bound_check = 0;
  u_sink.set_never();
  directed_send(0, 4'b0001, 20);
  u_source.wait_idle(1_000);
  command(OP_FLUSH, 0);
  start = cycle;
  while (pkt_tvalid !== 1'b1) begin
    @(posedge clk);
    if (cycle - start > 2_000) $fatal(1, "testbench: no packet offered");
  end
  directed_send(1, 4'b1000, 10);
  u_source1.wait_idle(1_000);
  repeat (20) @(posedge clk);
  command(OP_FLUSH, 0);
  repeat (20) @(posedge clk);
  start_save(3, 32'h0002_0000);
  repeat (4) @(posedge clk);
  if (u_dut.ctx_state[3] != CTX_SAVING)
    $fatal(1, "testbench: context 3 is %s after the SAVE", u_dut.ctx_state[3].name());
  u_source.push(make_ray(3));
  u_source.wait_idle(100);
  u_source1.push(make_ray(3));
  u_source1.wait_idle(100);
  drops++;
  directed_expect_drops(name, "after a ray of saving context 3 on input 0", drops,
                        DIRECTED_DROP_BITS, 1);
  if (u_dut.ctx_state[3] != CTX_SAVING || u_dut.occupancy[3] != 11)
    $fatal(1, "%s: saving context 3 is %s with %0d slots, expected 11 with the ray of input 1",
           name, u_dut.ctx_state[3].name(), u_dut.occupancy[3]);
  u_sink.set_always();
  wait_save_end(3, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR on the save of context 3", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 11);
  directed_flush_and_drain(20_000);

  // Aborting context 3 held behind the stalled output: discarded on either input, and
  // flagged WRONG_PORT only on input 0
  enable(3);
  u_sink.set_never();
  directed_send(0, 4'b0001, 20);
  u_source.wait_idle(1_000);
  command(OP_FLUSH, 0);
  start = cycle;
  while (pkt_tvalid !== 1'b1) begin
    @(posedge clk);
    if (cycle - start > 2_000) $fatal(1, "testbench: no packet offered");
  end
  held.delete();
  for (int i = 0; i < 12; i++) begin
    held.push_back(make_ray(3, 20));
    u_source1.push(held[$]);
  end
  u_source1.wait_idle(1_000);
  repeat (20) @(posedge clk);
  command(OP_FLUSH, 0);
  repeat (20) @(posedge clk);
  command(OP_ABORT, 3);
  repeat (4) @(posedge clk);
  if (u_dut.ctx_state[3] != CTX_ABORTING || u_dut.occupancy[3] != 12)
    $fatal(1, "testbench: context 3 is %s with %0d slots after the ABORT, expected 12",
           u_dut.ctx_state[3].name(), u_dut.occupancy[3]);
  reg_read(REG_CNT_RAYS_IN, in_before);
  reg_read(REG_CNT_RAYS_IN1, in1_before);
  directed_log_clear();
  wrong = make_ray(3);
  u_source.push(wrong);
  u_source.wait_idle(100);
  drops++;
  directed_expect_drops(name, "after a ray of aborting context 3 on input 0", drops,
                        DIRECTED_DROP_BITS, 1);
  right = make_ray(3);
  u_source1.push(right);
  u_source1.wait_idle(100);
  drops++;
  directed_expect_drops(name, "after a ray of aborting context 3 on input 1", drops,
                        32'(1) << IRQ_RAY_DROPPED, 0);

  // Both discards move within four cycles and take no slot
  if (directed_head_cycles.size() != 2 || directed_head_admitted[0] || directed_head_admitted[1])
    $fatal(1, "%s: %0d head decisions for the two rays of aborting context 3, expected two discards",
           name, directed_head_cycles.size());
  if (directed_head_cycles[0] - u_source.accept_cycle[$] > 4 ||
      directed_head_cycles[1] - u_source1.accept_cycle[$] > 4)
    $fatal(1, "%s: rays of aborting context 3 accepted at cycles %0d and %0d, discarded at %0d and %0d",
           name, u_source.accept_cycle[$], u_source1.accept_cycle[$], directed_head_cycles[0],
           directed_head_cycles[1]);
  u_apb.read_check(ctx_reg(3, REG_CTX_OCC), 12, 32'hFFF);
  expect_count(name, REG_CNT_RAYS_IN, "CNT_RAYS_IN after the discards of context 3", in_before);
  expect_count(name, REG_CNT_RAYS_IN1, "CNT_RAYS_IN1 after the discards of context 3", in1_before);
  $display("%s: rays of aborting context 3 discarded at cycles %0d (input 0, WRONG_PORT) and %0d (input 1)",
           name, directed_head_cycles[0], directed_head_cycles[1]);

  // The held rays are dropped at dispatch, which sets RAY_DROPPED but not WRONG_PORT
  u_sink.set_always();
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 3, 20_000);
  u_scoreboard.note_abort_done(3);
  drops += 12;
  directed_expect_drops(name, "after the abort of context 3", drops, 32'(1) << IRQ_RAY_DROPPED, 0);
  held.push_back(wrong);
  held.push_back(right);
  foreach (held[i])
    if (directed_left(held[i]))
      $fatal(1, "%s: ray ID 0x%04h of aborting context 3 left on the packet output", name,
             held[i].user.ray_id);
  reg_write(REG_IRQ_STATUS, '1);
  reg_write(REG_IRQ_ENABLE, 0);
  directed_flush_and_drain(20_000);
endtask

// The four ray counters against the ports and the observation points, with a
// COUNTER_CLEAR and reads in mid-traffic, and a restore whose records count only in
// CNT_RAYS_IN
typedef struct {
  logic [APB_ADDR_W-1:0] addr;
  string label;
  longint decode;
  logic [31:0] value;
} directed_read_t;

function automatic longint directed_expected(input logic [APB_ADDR_W-1:0] addr, input longint first,
                                             input longint last);
  case (addr)
    REG_CNT_RAYS_IN: return directed_count(directed_admissions, first, last);
    REG_CNT_RAYS_IN1: return directed_count(directed_input1_admissions, first, last);
    REG_CNT_IN_STALL: return directed_count(directed_stalls[0], first, last);
    default: return directed_count(directed_stalls[1], first, last);
  endcase
endfunction

task automatic directed_read_counters(input string moment, inout directed_read_t reads[$]);
  logic [APB_ADDR_W-1:0] addrs[4] = '{REG_CNT_RAYS_IN, REG_CNT_RAYS_IN1, REG_CNT_IN_STALL,
                                      REG_CNT_IN1_STALL};
  string labels[4] = '{"CNT_RAYS_IN", "CNT_RAYS_IN1", "CNT_IN_STALL", "CNT_IN1_STALL"};
  foreach (addrs[i]) begin
    directed_read_t entry;
    @(posedge clk);
    #(SKEW / 2);
    u_apb.read(addrs[i], entry.value, 0, 1);
    entry.addr = addrs[i];
    entry.label = {labels[i], " ", moment};
    entry.decode = u_apb.first_access_cycle;
    reads.push_back(entry);
  end
endtask

task automatic dual_test_counters();
  string name;
  directed_read_t reads[$];
  payload_t records[$];
  longint clear_decode, start;
  bit error;
  name = "dual_counters";

  // A ray on each input in the first cycle after reset, both discarded, no stall counted
  watchdog_limit = 200_000;
  u_source.push(make_ray(0));
  u_source1.push(make_ray(2));
  apply_reset(8);
  directed_wait_sources(100);
  repeat (20) @(posedge clk);
  expect_count(name, REG_CNT_IN_STALL, "CNT_IN_STALL after reset", directed_stalls[0].size());
  expect_count(name, REG_CNT_IN1_STALL, "CNT_IN1_STALL after reset", directed_stalls[1].size());
  $display("%s: %0d and %0d stall cycles after reset, rays accepted at cycles %0d and %0d", name,
           directed_stalls[0].size(), directed_stalls[1].size(), u_source.accept_cycle[$],
           u_source1.accept_cycle[$]);
  expect_count(name, REG_CNT_RAYS_DROPPED, "CNT_RAYS_DROPPED after reset", 2);
  u_apb.read_check(REG_IRQ_STATUS, DIRECTED_DROP_BITS, DIRECTED_DROP_BITS);
  reg_write(REG_IRQ_STATUS, '1);

  // Contexts 0 and 1 on input 0, 2 and 3 on input 1. Both inputs together offer far more
  // than the sort path takes, so both stall, and input 0 also waits for context 1's quota.
  for (int c = 0; c < N_CTX; c++) random_configuration(c);
  directed_set_port(2, 1);
  directed_set_port(3, 1);
  reg_write(ctx_reg(1, REG_CTX_QUOTA), quota(0, 200));
  for (int c = 0; c < N_CTX; c++) enable(c);
  memory_setup(20, 40, 100, 0);
  u_scoreboard.bound_check = 0;
  u_sink.set_random(70);
  u_source.gap_percent = 10;
  u_source1.gap_percent = 10;
  fill_area(32'h0005_0000, 30, records);
  reg_write(REG_CTRL, 32'd1);

  // Traffic with wrong-input rays, then a restore into context 2
  for (int i = 0; i < 6; i++) begin
    directed_send(0, 4'b0011, 250);
    u_source.push(make_ray(2));
    directed_send(1, 4'b1100, 250);
    u_source1.push(make_ray(1));
  end
  repeat (600) @(posedge clk);
  start_restore(2, 32'h0005_0000, 30);

  // Clear and reads in mid-traffic
  repeat (200) @(posedge clk);
  @(posedge clk);
  #(SKEW / 2);
  u_apb.write(REG_CTRL, 32'd1, 0, 4'hF, 1);
  clear_decode = u_apb.first_access_cycle;
  repeat (50) @(posedge clk);
  directed_read_counters("in mid-traffic", reads);
  repeat (500) @(posedge clk);
  directed_read_counters("later in mid-traffic", reads);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR", name);
  directed_wait_sources(200_000);
  u_sink.set_always();
  command(OP_FLUSH, 0);
  drain(50_000);
  directed_read_counters("after the drain", reads);

  // Every read holds the events after the clear's cycle and before its own
  foreach (reads[i]) begin
    longint expected;
    expected = directed_expected(reads[i].addr, clear_decode + 1, reads[i].decode - 1);
    $display("%s: %s read at cycle %0d gives %0d, expected %0d", name, reads[i].label,
             reads[i].decode, reads[i].value, expected);
    if (longint'(reads[i].value) != expected)
      $fatal(1, "%s: %s reads %0d at cycle %0d after a clear at %0d, expected %0d", name,
             reads[i].label, reads[i].value, reads[i].decode, clear_decode, expected);
  end
  start = reads[$].decode;
  if (directed_expected(REG_CNT_IN_STALL, clear_decode + 1, start) == 0 ||
      directed_expected(REG_CNT_IN1_STALL, clear_decode + 1, start) == 0 ||
      directed_expected(REG_CNT_RAYS_IN1, clear_decode + 1, start) == 0 ||
      directed_expected(REG_CNT_RAYS_IN, clear_decode + 1, start) <=
      directed_expected(REG_CNT_RAYS_IN1, clear_decode + 1, start) + 30)
    $fatal(1, "testbench: the traffic after the clear did not reach every counter");
  check_record_output(name, records, 2, 0, 30);
  u_source.gap_percent = 0;
  u_source1.gap_percent = 0;
endtask

task automatic run_dual_directed_test(input string name);
  directed_log_on = 1;
  case (name)
    "dual_pressure_other_input": dual_test_pressure_other_input();
    "dual_pressure_single": dual_test_pressure_single();
    "dual_flush_twice": dual_test_flush_twice();
    "dual_abort_restore": dual_test_abort_restore();
    "dual_abort_restore_traffic": dual_test_abort_restore_traffic();
    "dual_abort_save_other_waits": dual_test_abort_save_other_waits();
    "dual_hit_port_change": dual_test_hit_port_change();
    "dual_port_writes": dual_test_port_writes();
    "dual_wrong_port": dual_test_wrong_port();
    "dual_counters": dual_test_counters();
    default: $fatal(1, "unknown test %s", name);
  endcase
endtask
