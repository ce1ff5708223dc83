// Top-level tests of save and restore errors, refused commands, 4 KB boundaries and reset

typedef struct {
  longint offer_cycle;
  longint cycle;
  logic [AXI_ADDR_W-1:0] addr;
  int beats;
} bus_burst_t;

// AXI4 and interrupt log, cleared by reset and by clear_bus_log()
bus_burst_t bus_writes[$];
bus_burst_t bus_reads[$];
logic [1:0] bus_responses[$];
longint bus_response_cycles[$];
int bus_w_beats;
int bus_r_beats;
longint bus_last_r_cycle;
longint bus_write_error_cycle;
int bus_write_error_burst;
int bus_write_error_outstanding;
longint bus_read_error_cycle;
longint bus_valid_cycles;
longint irq_rises[$];
bit bus_aw_offered;
bit bus_ar_offered;
longint bus_aw_offer_cycle;
longint bus_ar_offer_cycle;
bit irq_was_high;
bit bus_armed = 0;

// Cycles with RREADY low outside reset, cleared only by a test
longint rready_low_cycles = 0;

function automatic void clear_bus_log();
  bus_writes.delete();
  bus_reads.delete();
  bus_responses.delete();
  bus_response_cycles.delete();
  bus_w_beats = 0;
  bus_r_beats = 0;
  bus_last_r_cycle = -1;
  bus_write_error_cycle = -1;
  bus_write_error_burst = -1;
  bus_write_error_outstanding = 0;
  bus_read_error_cycle = -1;
  bus_valid_cycles = 0;
  irq_rises.delete();
  bus_aw_offered = 0;
  bus_ar_offered = 0;
  irq_was_high = 0;
endfunction

initial clear_bus_log();

// Offer cycles count from the edge after which VALID was first seen, transfer cycles from
// the edge of the handshake, as u_apb.last_access_cycle does.
initial begin
  forever begin
    @(negedge clk);
    if (rst_n !== 1'b1) begin
      bus_armed = 1;
      clear_bus_log();
      continue;
    end

    // A reset low at one edge only is over by this falling edge
    if (reset_at_edge) clear_bus_log();
    if (!bus_armed) continue;

    if (awvalid === 1'b1 && !bus_aw_offered) begin
      bus_aw_offered = 1;
      bus_aw_offer_cycle = cycle;
    end
    if (awvalid === 1'b1 && awready === 1'b1) begin
      bus_burst_t burst;
      burst.offer_cycle = bus_aw_offer_cycle;
      burst.cycle = cycle + 1;
      burst.addr = awaddr;
      burst.beats = int'(awlen) + 1;
      bus_writes.push_back(burst);
      bus_aw_offered = 0;
    end

    if (arvalid === 1'b1 && !bus_ar_offered) begin
      bus_ar_offered = 1;
      bus_ar_offer_cycle = cycle;
    end
    if (arvalid === 1'b1 && arready === 1'b1) begin
      bus_burst_t burst;
      burst.offer_cycle = bus_ar_offer_cycle;
      burst.cycle = cycle + 1;
      burst.addr = araddr;
      burst.beats = int'(arlen) + 1;
      bus_reads.push_back(burst);
      bus_ar_offered = 0;
    end

    if (wvalid === 1'b1 && wready === 1'b1) bus_w_beats++;
    // Responses that answer no burst are the stray tests' own
    if (bvalid === 1'b1 && bready === 1'b1 && !u_memory.b_stray_now) begin
      if (bresp[1] && bus_write_error_cycle < 0) begin
        bus_write_error_cycle = cycle + 1;
        bus_write_error_burst = bus_responses.size();
        bus_write_error_outstanding = bus_writes.size() - bus_responses.size();
      end
      bus_responses.push_back(bresp);
      bus_response_cycles.push_back(cycle + 1);
    end
    if (rvalid === 1'b1 && rready === 1'b1 && !u_memory.r_stray_now) begin
      if (rresp[1] && bus_read_error_cycle < 0) bus_read_error_cycle = cycle + 1;
      bus_r_beats++;
      bus_last_r_cycle = cycle + 1;
    end

    if (rready !== 1'b1) rready_low_cycles++;
    if (awvalid === 1'b1 || wvalid === 1'b1 || arvalid === 1'b1) bus_valid_cycles++;
    if (irq === 1'b1 && !irq_was_high) irq_rises.push_back(cycle);
    irq_was_high = irq === 1'b1;
  end
end

function automatic int writes_outstanding();
  return bus_writes.size() - bus_responses.size();
endfunction

function automatic int read_beats_issued();
  int beats;
  beats = 0;
  foreach (bus_reads[i]) beats += bus_reads[i].beats;
  return beats;
endfunction

function automatic int reads_outstanding();
  int beats, bursts;
  beats = 0;
  bursts = 0;
  foreach (bus_reads[i]) begin
    beats += bus_reads[i].beats;
    if (beats > bus_r_beats) bursts++;
  end
  return bursts;
endfunction

// A write burst still takes data, or its response is not due for horizon cycles, so the
// failing save cannot end before then. The scoreboard learns of an engine end only from an
// IRQ_STATUS read, so a command that could meet the end is not tried.
function automatic bit write_responses_due(input longint horizon);
  if (u_memory.w_queue.size() != 0) return 1;
  foreach (u_memory.b_queue[i]) if (u_memory.b_queue[i].due > cycle + horizon) return 1;
  return 0;
endfunction

// The reader may keep a single burst out if its buffer is small, so after a while one will do
task automatic wait_reads_outstanding(input string name);
  longint start;
  start = cycle;
  while (reads_outstanding() < 2 && !(cycle - start > 2_000 && reads_outstanding() == 1)) begin
    @(posedge clk);
    if (cycle - start > 10_000) $fatal(1, "%s: no read burst outstanding", name);
  end
  $display("%s: %0d read bursts outstanding at cycle %0d", name, reads_outstanding(), cycle);
endtask

// Cycle in which the first enabled IRQ_STATUS bit was set, one before o_irq rose
function automatic longint irq_set_cycle();
  return irq_rises.size() == 0 ? -1 : irq_rises[0] - 1;
endfunction

task automatic memory_setup(input int unsigned latency_low, input int unsigned latency_high,
                            input int unsigned ready_percent, input int unsigned gap_percent);
  u_memory.latency_min = latency_low;
  u_memory.latency_max = latency_high;
  u_memory.aw_ready_percent = ready_percent;
  u_memory.w_ready_percent = ready_percent;
  u_memory.ar_ready_percent = ready_percent;
  u_memory.r_gap_percent = gap_percent;
  u_memory.expect_idle = 0;
  u_memory.clear_errors();
  u_memory.reset_counts();
endtask

// Commands with their CMD_ERROR outcome

task automatic issue_command(input int opcode, input int c, input logic [31:0] addr,
                             input int count, output bit refused, output longint when);
  logic [31:0] value;
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR);
  case (opcode)
    OP_SAVE: start_save(c, addr);
    OP_RESTORE: start_restore(c, addr, count);
    default: command(opcode, c);
  endcase
  when = u_apb.last_access_cycle;
  reg_read(REG_IRQ_STATUS, value);
  refused = value[IRQ_CMD_ERROR];
endtask

task automatic expect_command(input string name, input string what, input int opcode,
                              input int c, input logic [31:0] addr, input int count,
                              input bit refusal);
  bit refused;
  longint when;
  issue_command(opcode, c, addr, count, refused, when);
  if (refused != refusal)
    $fatal(1, "%s: %s was %s at cycle %0d, expected %s", name, what,
           refused ? "refused" : "accepted", when, refusal ? "a refusal" : "it accepted");
endtask

// Register checks

task automatic expect_count(input string name, input logic [APB_ADDR_W-1:0] addr,
                            input string register, input longint expected);
  logic [31:0] value;
  reg_read(addr, value);
  if (value !== 32'(expected))
    $fatal(1, "%s: %s reads %0d, expected %0d", name, register, value, expected);
endtask

task automatic expect_state(input string name, input int c, input ctx_state_e expected,
                            input string moment);
  logic [31:0] status;
  ctx_state_e seen;
  reg_read(REG_STATUS, status);
  seen = ctx_state_e'(status[2*c+:2]);
  if (seen != expected)
    $fatal(1, "%s: context %0d is %s %s, expected %s (STATUS 0x%08h)", name, c, seen.name(),
           moment, expected.name(), status);
endtask

task automatic expect_busy(input string name, input int bit_index, input bit expected,
                           input string moment);
  logic [31:0] status;
  reg_read(REG_STATUS, status);
  if (status[bit_index] !== expected)
    $fatal(1, "%s: %s engine %s %s, expected %s (STATUS 0x%08h)", name,
           bit_index == 8 ? "save" : "restore", status[bit_index] ? "busy" : "idle", moment,
           expected ? "busy" : "idle", status);
endtask

task automatic expect_irq_clear(input string name, input logic [31:0] bits, input string moment);
  logic [31:0] value;
  reg_read(REG_IRQ_STATUS, value);
  if ((value & bits) != 0)
    $fatal(1, "%s: IRQ_STATUS 0x%08h %s, expected bits 0x%08h clear", name, value, moment, bits);
endtask

task automatic wait_nonzero(input string name, input logic [APB_ADDR_W-1:0] addr,
                            input string register, input longint limit);
  logic [31:0] value;
  longint start;
  start = cycle;
  do begin
    reg_read(addr, value);
    if (cycle - start > limit) $fatal(1, "%s: %s still 0 after %0d cycles", name, register, limit);
  end while (value == 0);
endtask

// Rays of one context, left in the open batch
task automatic send_context_rays(input int c, input int count, output payload_t sent[$]);
  sent.delete();
  for (int i = 0; i < count; i++) begin
    payload_t ray;
    ray = make_ray(c, 20);
    sent.push_back(ray);
    u_source.push(ray);
  end
  u_source.wait_idle();
  repeat (40) @(posedge clk);
endtask

// Restore area of fresh rays, with random context fields and random bits above TUSER
task automatic fill_area(input logic [31:0] base, input int count, output payload_t records[$]);
  records.delete();
  for (int n = 0; n < count; n++) begin
    payload_t ray;
    logic [AXI_DATA_W-1:0] padding;
    longint unsigned addr;
    ray = make_ray($urandom % N_CTX);
    padding = {$urandom, $urandom, $urandom, $urandom};
    addr = longint'(base) + longint'(RECORD_BYTES) * n;
    u_memory.write_line(addr, ray.data[127:0]);
    u_memory.write_line(addr + 16, ray.data[255:128]);
    u_memory.write_line(addr + 32, {padding[AXI_DATA_W-1:TUSER_W], ray.user});
    records.push_back(ray);
  end
endtask

// Records 0 to count - 1 at base each hold a distinct ray of sent, as it was received
task automatic check_area(input string name, input logic [31:0] base, input int count,
                          input payload_t sent[$]);
  int index[int];
  bit used[int];
  index.delete();
  used.delete();
  foreach (sent[i]) index[int'(sent[i].user.ray_id)] = i;
  for (int n = 0; n < count; n++) begin
    longint unsigned addr;
    logic [AXI_DATA_W-1:0] beats[RECORD_BEATS];
    payload_t expected;
    int id;
    addr = longint'(base) + longint'(RECORD_BYTES) * n;
    for (int b = 0; b < RECORD_BEATS; b++) beats[b] = u_memory.read_line(addr + 16 * b);
    id = int'(beats[2][15:0]);
    if (!index.exists(id))
      $fatal(1, "%s: record %0d at 0x%08h holds ray ID 0x%04h, which is not a saved ray", name,
             n, addr, id);
    if (used.exists(id)) $fatal(1, "%s: record %0d repeats ray ID 0x%04h", name, n, id);
    used[id] = 1;
    expected = sent[index[id]];
    if ({beats[1], beats[0]} !== expected.data)
      $fatal(1, "%s: record %0d (ray ID 0x%04h) holds TDATA 0x%h, the ray carried 0x%h", name, n,
             id, {beats[1], beats[0]}, expected.data);
    if (beats[2] !== AXI_DATA_W'(expected.user))
      $fatal(1, "%s: record %0d (ray ID 0x%04h) beat 2 is 0x%h, expected TUSER 0x%07h and zeros",
             name, n, id, beats[2], expected.user);
  end
endtask

// Records first to first + count - 1 leave once as context target, the others never
task automatic check_record_output(input string name, input payload_t records[$],
                                   input int target, input int first, input int count);
  int times[int];
  int where[int];
  times.delete();
  where.delete();
  foreach (u_sink.received[i]) begin
    int id;
    id = int'(u_sink.received[i].user.ray_id);
    times[id] = times.exists(id) ? times[id] + 1 : 1;
    where[id] = i;
  end
  foreach (records[n]) begin
    int id, seen, expected;
    payload_t beat;
    id = int'(records[n].user.ray_id);
    seen = times.exists(id) ? times[id] : 0;
    expected = (n >= first && n < first + count) ? 1 : 0;
    if (seen != expected)
      $fatal(1, "%s: record %0d (ray ID 0x%04h) left %0d times, expected %0d", name, n, id, seen,
             expected);
    if (seen == 0) continue;
    beat = u_sink.received[where[id]];
    if (beat.user.ctx != CTX_W'(target) || beat.data !== as_built(records[n]).data ||
        beat.user.flags[3:0] !== records[n].user.flags[3:0])
      $fatal(1, "%s: record %0d left as context %0d flags %04b TDATA 0x%h, expected context %0d flags %04b TDATA 0x%h",
             name, n, beat.user.ctx, beat.user.flags[3:0], beat.data, target,
             records[n].user.flags[3:0], as_built(records[n]).data);
  end
endtask

// Bursts first to last of one engine run cover [base, base + bytes) in order. A write burst
// shorter than 16 beats must end at a 4 KB boundary, unless it is the last of its save.
task automatic check_burst_run(input string name, input bit write, input int first,
                               input int last, input logic [31:0] base, input longint bytes);
  longint next;
  bus_burst_t burst;
  next = longint'(base);
  for (int i = first; i <= last; i++) begin
    if (write) burst = bus_writes[i];
    else burst = bus_reads[i];
    if (longint'(burst.addr) != next)
      $fatal(1, "%s: %s burst %0d at 0x%08h, expected 0x%08h", name, write ? "write" : "read", i,
             burst.addr, next);
    if (burst.beats > AXI_BURST_MAX || int'(burst.addr[11:0]) + 16 * burst.beats > AXI_PAGE_BYTES)
      $fatal(1, "%s: %s burst %0d at 0x%08h has %0d beats", name, write ? "write" : "read", i,
             burst.addr, burst.beats);
    if (write && i != last && burst.beats != AXI_BURST_MAX &&
        ((next + 16 * burst.beats) & (AXI_PAGE_BYTES - 1)) != 0)
      $fatal(1, "%s: write burst %0d at 0x%08h has %0d beats and ends short of a 4 KB boundary",
             name, i, burst.addr, burst.beats);
    next += 16 * burst.beats;
  end
  if (next != longint'(base) + bytes)
    $fatal(1, "%s: %s bursts %0d to %0d cover 0x%08h to 0x%08h, expected %0d bytes", name,
           write ? "write" : "read", first, last, base, next, bytes);
endtask

// Save errors: SLVERR on the first write burst, or DECERR on a middle one with four out

task automatic test_save_error(input bit middle);
  string name;
  payload_t rays_a[$], rays_b[$], records[$];
  logic [31:0] save_a, save_b, restore_area, value, status;
  int error_burst, expected_records, attempts, failed_bursts, beats;
  bit error;
  longint start, when, response_cycle, error_set;

  name = middle ? "save_error_middle" : "save_error_first";
  save_a = 32'h0001_0000;
  save_b = 32'h0002_0000;
  restore_area = 32'h0003_0000;
  error_burst = middle ? 5 : 0;
  start_test(150_000);
  for (int c = 0; c < 3; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  reg_write(REG_IRQ_ENABLE, (32'(1) << IRQ_SAVE_ERROR) | (32'(1) << IRQ_ABORT_DONE_LSB) |
            (32'(1) << IRQ_SAVE_DONE_LSB));
  fill_area(restore_area, 40, records);
  send_context_rays(0, 300, rays_a);

  // Save of context 0 with an error, rays of context 1 behind its marker. The latency spread
  // is kept below the time a burst takes, so later responses stay due well after the error.
  if (middle) memory_setup(170, 185, 90, 0);
  else memory_setup(80, 80, 70, 0);
  u_memory.inject_write_error(error_burst, middle ? AXI_RESP_DECERR : AXI_RESP_SLVERR);
  clear_bus_log();
  expect_command(name, "SAVE of context 0", OP_SAVE, 0, save_a, 0, 0);
  reg_write(REG_SAVE_ADDR, save_b);
  send_context_rays(1, 80, rays_b);

  start = cycle;
  while (bus_write_error_cycle < 0) begin
    @(posedge clk);
    if (cycle - start > 20_000) $fatal(1, "%s: no error response within 20000 cycles", name);
  end
  response_cycle = bus_write_error_cycle;
  if (bus_write_error_burst != error_burst)
    $fatal(1, "%s: first error response on burst %0d, injected on burst %0d", name,
           bus_write_error_burst, error_burst);
  if (middle && bus_write_error_outstanding != AXI_OUTSTANDING)
    $fatal(1, "%s: %0d write bursts outstanding at the error response, expected %0d", name,
           bus_write_error_outstanding, AXI_OUTSTANDING);
  if (!middle && bus_write_error_outstanding < 2)
    $fatal(1, "%s: only %0d write burst outstanding at the error response, so no response was left due",
           name, bus_write_error_outstanding);
  expected_records = 0;
  for (int i = 0; i < error_burst; i++) expected_records += bus_writes[i].beats;
  expected_records /= RECORD_BEATS;

  // At once, SAVE of context 1 is refused while responses are due
  attempts = 0;
  forever begin
    reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_CMD_ERROR);
    if (!write_responses_due(8)) break;
    command(OP_SAVE, 1);
    when = u_apb.last_access_cycle;
    reg_read(REG_IRQ_STATUS, value);
    if (!value[IRQ_CMD_ERROR])
      $fatal(1, "%s: SAVE of context 1 accepted at cycle %0d, %0d cycles after the error response, with write responses due",
             name, when, when - response_cycle);
    attempts++;
    reg_read(REG_STATUS, status);
    if (write_responses_due(0) && (ctx_state_e'(status[1:0]) != CTX_ABORTING || !status[8]))
      $fatal(1, "%s: STATUS 0x%08h with write responses due after the error, expected context 0 ABORTING and the save engine busy",
             name, status);
    expect_state(name, 1, CTX_ACTIVE, "after a refused SAVE");
    expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", expected_records);
  end
  if (attempts == 0)
    $fatal(1, "%s: the responses were all in before a SAVE could be tried", name);
  expect_command(name, "RESTORE into the failing context 0", OP_RESTORE, 0, restore_area, 40, 1);
  expect_command(name, "RESTORE into context 2 during the failed save", OP_RESTORE, 2,
                 restore_area, 40, 0);
  expect_busy(name, 9, 1, "after the RESTORE");

  // SAVE_ERROR alone, then the SAVE is accepted
  do begin
    reg_read(REG_IRQ_STATUS, value);
    if (cycle - start > 40_000) $fatal(1, "%s: no SAVE_ERROR", name);
  end while (!value[IRQ_SAVE_ERROR]);
  if (value[IRQ_ABORT_DONE_LSB] || value[IRQ_SAVE_DONE_LSB])
    $fatal(1, "%s: IRQ_STATUS 0x%08h after the failed save, expected SAVE_ERROR alone", name,
           value);
  expect_command(name, "SAVE of context 1 after SAVE_ERROR", OP_SAVE, 1, save_b, 0, 0);
  failed_bursts = bus_writes.size();
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS after the new SAVE", 0);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_SAVE_ERROR);
  error_set = irq_set_cycle();
  $display("%s: error response at cycle %0d with %0d bursts out, %0d SAVE refused, SAVE_ERROR at %0d",
           name, response_cycle, bus_write_error_outstanding, attempts, error_set);

  // The failed save
  if (bus_responses.size() < failed_bursts)
    $fatal(1, "%s: SAVE_ERROR at cycle %0d with %0d of %0d write responses in", name, error_set,
           bus_responses.size(), failed_bursts);
  if (bus_response_cycles[failed_bursts-1] > error_set)
    $fatal(1, "%s: SAVE_ERROR at cycle %0d, before the last response at cycle %0d", name,
           error_set, bus_response_cycles[failed_bursts-1]);
  beats = 0;
  for (int i = 0; i < failed_bursts; i++) begin
    beats += bus_writes[i].beats;
    if (bus_writes[i].offer_cycle >= response_cycle + 2)
      $fatal(1, "%s: write burst %0d at 0x%08h offered at cycle %0d, after the error response at cycle %0d",
             name, i, bus_writes[i].addr, bus_writes[i].offer_cycle, response_cycle);
  end
  if (bus_w_beats != beats)
    $fatal(1, "%s: %0d W beats sent for %0d bursts of %0d beats", name, bus_w_beats,
           failed_bursts, beats);
  check_burst_run(name, 1, 0, failed_bursts - 1, save_a, 16 * beats);
  expect_state(name, 0, CTX_DISABLED, "after SAVE_ERROR");
  expect_count(name, ctx_reg(0, REG_CTX_OCC), "CTX_OCC of context 0", 0);
  expect_count(name, REG_CNT_RAYS_SAVED, "CNT_RAYS_SAVED", beats / RECORD_BEATS);
  reg_read(REG_CNT_RAYS_DROPPED, value);
  if (value == 0 || value > 300 - beats / RECORD_BEATS)
    $fatal(1, "%s: CNT_RAYS_DROPPED reads %0d with %0d of 300 rays written, expected 1 to %0d",
           name, value, beats / RECORD_BEATS, 300 - beats / RECORD_BEATS);
  check_area(name, save_a, expected_records, rays_a);
  if (middle && u_memory.max_write_outstanding != AXI_OUTSTANDING)
    $fatal(1, "%s: at most %0d write bursts were outstanding, expected %0d", name,
           u_memory.max_write_outstanding, AXI_OUTSTANDING);

  // The new restore and save run clean
  wait_restore_end(30_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR on the restore into context 2", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 40);
  wait_save_end(1, 30_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR on the save of context 1", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS of context 1", 80);
  check_burst_run(name, 1, failed_bursts, bus_writes.size() - 1, save_b, 80 * RECORD_BYTES);
  for (int i = failed_bursts; i < bus_responses.size(); i++)
    if (bus_responses[i] != AXI_RESP_OKAY)
      $fatal(1, "%s: response %0d on the new save is %0d", name, i, bus_responses[i]);
  check_area(name, save_b, 80, rays_b);
  command(OP_FLUSH, 0);
  drain(30_000);
  check_record_output(name, records, 2, 0, 40);
  if (irq_rises.size() != 1)
    $fatal(1, "%s: o_irq rose %0d times for SAVE_ERROR, ABORT_DONE and SAVE_DONE of context 0, expected once",
           name, irq_rises.size());
  expect_irq_clear(name, (32'(1) << IRQ_SAVE_ERROR) | (32'(1) << IRQ_ABORT_DONE_LSB) |
                   (32'(1) << IRQ_SAVE_DONE_LSB), "at the end");
  reg_write(REG_IRQ_ENABLE, 0);
endtask

// Read error on beat 1 of a record inside a burst, then a restore that resumes from it
task automatic test_restore_error_beat();
  string name;
  payload_t records[$];
  logic [31:0] area, value;
  int count, record_index, first_beat, error_beat;
  bit error;
  longint start, error_set;

  name = "restore_error_beat";
  area = 32'h0004_0000;
  count = 60;
  start_test(100_000);
  random_configuration(1);
  enable(1);
  u_scoreboard.bound_check = 0;
  reg_write(REG_IRQ_ENABLE, (32'(1) << IRQ_RESTORE_ERROR) | (32'(1) << IRQ_RESTORE_DONE));
  fill_area(area, count, records);
  memory_setup(30, 60, 60, 20);
  clear_bus_log();
  rready_low_cycles = 0;
  expect_command(name, "RESTORE into context 1", OP_RESTORE, 1, area, count, 0);

  // Beat 1 of the first record whose beat 1 lies inside the third burst
  start = cycle;
  while (bus_reads.size() < 3) begin
    @(negedge clk);
    if (cycle - start > 5_000) $fatal(1, "%s: fewer than three read bursts issued", name);
  end
  first_beat = int'(bus_reads[2].addr - area) / 16;
  record_index = -1;
  for (int beat = first_beat + 1; beat < first_beat + bus_reads[2].beats - 1; beat++)
    if (beat % RECORD_BEATS == 1 && record_index < 0) record_index = beat / RECORD_BEATS;
  if (record_index < 0)
    $fatal(1, "%s: read burst 2 at 0x%08h of %0d beats holds no beat 1 of a record away from its ends",
           name, bus_reads[2].addr, bus_reads[2].beats);
  error_beat = RECORD_BEATS * record_index + 1;
  if (bus_r_beats >= error_beat) $fatal(1, "%s: beat %0d arrived before the injection", name, error_beat);
  u_memory.inject_read_error(error_beat, AXI_RESP_SLVERR);

  wait_restore_end(20_000, error);
  if (!error) $fatal(1, "%s: RESTORE_DONE with an error on record %0d", name, record_index);
  error_set = irq_set_cycle();
  if (bus_read_error_cycle < 0) $fatal(1, "%s: the error beat never arrived", name);
  $display("%s: error on record %0d (beat %0d) at cycle %0d, RESTORE_ERROR at %0d, %0d bursts issued",
           name, record_index, error_beat, bus_read_error_cycle, error_set, bus_reads.size());
  if (irq_rises.size() != 1)
    $fatal(1, "%s: o_irq rose %0d times for RESTORE_DONE and RESTORE_ERROR, expected once", name,
           irq_rises.size());
  if (bus_r_beats != read_beats_issued() || bus_last_r_cycle > error_set)
    $fatal(1, "%s: RESTORE_ERROR at cycle %0d, %0d of %0d beats in, the last at cycle %0d", name,
           error_set, bus_r_beats, read_beats_issued(), bus_last_r_cycle);
  foreach (bus_reads[i])
    if (bus_reads[i].offer_cycle >= bus_read_error_cycle + 2)
      $fatal(1, "%s: read burst %0d offered at cycle %0d, after the error beat at cycle %0d", name,
             i, bus_reads[i].offer_cycle, bus_read_error_cycle);
  if (bus_ar_offered) $fatal(1, "%s: a read burst is offered after the error", name);
  check_burst_run(name, 0, 0, bus_reads.size() - 1, area, 16 * read_beats_issued());
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", record_index);
  expect_count(name, REG_CNT_RAYS_RESTORED, "CNT_RAYS_RESTORED", record_index);
  expect_irq_clear(name, 32'(1) << IRQ_RESTORE_DONE, "after RESTORE_ERROR");
  expect_busy(name, 9, 0, "after RESTORE_ERROR");
  expect_state(name, 1, CTX_ACTIVE, "after RESTORE_ERROR");
  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, records, 1, 0, record_index);

  // Resume from the failed record
  u_memory.clear_errors();
  u_memory.reset_counts();
  clear_bus_log();
  expect_command(name, "RESTORE from the failed record", OP_RESTORE, 1,
                 area + RECORD_BYTES * record_index, count - record_index, 0);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR on the resumed restore", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS of the resumed restore",
               count - record_index);
  check_burst_run(name, 0, 0, bus_reads.size() - 1, area + RECORD_BYTES * record_index,
                  RECORD_BYTES * (count - record_index));
  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, records, 1, 0, count);
  if (rready_low_cycles != 0)
    $fatal(1, "%s: RREADY low in %0d cycles outside reset", name, rready_low_cycles);
  reg_write(REG_IRQ_ENABLE, 0);
endtask

// ABORT of the restore target with read bursts outstanding
task automatic test_abort_restore();
  string name;
  payload_t stopped[$], fresh[$];
  logic [31:0] first_area, second_area;
  logic [31:0] taken, restored;
  bit refused, error;
  longint when, abort_set;

  name = "abort_restore";
  first_area = 32'h0005_0000;
  second_area = 32'h0006_0000;
  start_test(100_000);
  random_configuration(3);
  enable(3);
  u_scoreboard.bound_check = 0;
  reg_write(REG_IRQ_ENABLE, (32'(1) << (IRQ_ABORT_DONE_LSB + 3)) | (32'(1) << IRQ_RESTORE_DONE) |
            (32'(1) << IRQ_RESTORE_ERROR));
  fill_area(first_area, 200, stopped);
  fill_area(second_area, 40, fresh);
  memory_setup(80, 120, 50, 10);
  clear_bus_log();
  expect_command(name, "RESTORE into context 3", OP_RESTORE, 3, first_area, 200, 0);

  wait_nonzero(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 5_000);
  wait_reads_outstanding(name);
  issue_command(OP_ABORT, 3, 0, 0, refused, when);
  if (refused) $fatal(1, "%s: ABORT of the restore target refused", name);
  reg_read(REG_RESTORE_RECORDS, taken);
  if (taken == 0 || taken >= 200)
    $fatal(1, "%s: RESTORE_RECORDS %0d at the abort, the test needs a restore in progress", name,
           taken);
  expect_state(name, 3, CTX_ABORTING, "after ABORT");

  wait_irq_bit(IRQ_ABORT_DONE_LSB + 3, 20_000);
  u_scoreboard.note_abort_done(3);
  expect_busy(name, 9, 0, "after ABORT_DONE");
  abort_set = irq_set_cycle();
  $display("%s: ABORT at cycle %0d with %0d records taken, ABORT_DONE at %0d, last beat at %0d",
           name, when, taken, abort_set, bus_last_r_cycle);
  foreach (bus_reads[i])
    if (bus_reads[i].offer_cycle >= when + 3)
      $fatal(1, "%s: read burst %0d offered at cycle %0d, after the ABORT at cycle %0d", name, i,
             bus_reads[i].offer_cycle, when);
  if (bus_r_beats != read_beats_issued() || bus_last_r_cycle > abort_set)
    $fatal(1, "%s: ABORT_DONE at cycle %0d with %0d of %0d beats in, the last at cycle %0d", name,
           abort_set, bus_r_beats, read_beats_issued(), bus_last_r_cycle);
  repeat (200) @(posedge clk);
  if (irq_rises.size() != 1)
    $fatal(1, "%s: o_irq rose %0d times for ABORT_DONE, RESTORE_DONE and RESTORE_ERROR, expected once",
           name, irq_rises.size());
  expect_irq_clear(name, (32'(1) << IRQ_RESTORE_DONE) | (32'(1) << IRQ_RESTORE_ERROR),
                   "after the stopped restore");
  reg_write(REG_IRQ_STATUS, 32'(1) << (IRQ_ABORT_DONE_LSB + 3));
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS after the stopped restore", taken);
  reg_read(REG_CNT_RAYS_RESTORED, restored);
  if (restored > taken)
    $fatal(1, "%s: CNT_RAYS_RESTORED %0d above the %0d records taken", name, restored, taken);
  expect_state(name, 3, CTX_DISABLED, "after ABORT_DONE");

  // A new restore after the abort
  reg_write(REG_IRQ_ENABLE, 0);
  enable(3);
  clear_bus_log();
  expect_command(name, "RESTORE after the abort", OP_RESTORE, 3, second_area, 40, 0);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR on the restore after the abort", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 40);
  check_burst_run(name, 0, 0, bus_reads.size() - 1, second_area, 40 * RECORD_BYTES);
  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, stopped, 3, 0, 0);
  check_record_output(name, fresh, 3, 0, 40);
endtask

// SAVE and DISABLE of the restore target are refused, a save of another context runs
task automatic test_save_restore_target();
  string name;
  payload_t saved[$], records[$];
  logic [31:0] save_area, stray_area, area, previous, value;
  bit error;

  name = "save_restore_target";
  save_area = 32'h0001_0000;
  stray_area = 32'h0009_0000;
  area = 32'h0007_0000;
  start_test(100_000);
  random_configuration(0);
  random_configuration(1);
  enable(0);
  enable(1);
  u_scoreboard.bound_check = 0;
  fill_area(area, 120, records);
  send_context_rays(0, 150, saved);
  memory_setup(40, 80, 70, 20);
  clear_bus_log();
  expect_command(name, "RESTORE into context 1", OP_RESTORE, 1, area, 120, 0);
  wait_nonzero(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 5_000);
  reg_read(REG_RESTORE_RECORDS, previous);

  expect_command(name, "SAVE of the restore target", OP_SAVE, 1, stray_area, 0, 1);
  expect_state(name, 1, CTX_ACTIVE, "after the refused SAVE");
  expect_busy(name, 8, 0, "after the refused SAVE");
  expect_command(name, "DISABLE of the restore target", OP_DISABLE, 1, 0, 0, 1);
  expect_state(name, 1, CTX_ACTIVE, "after the refused DISABLE");
  reg_read(REG_RESTORE_RECORDS, value);
  if (value < previous)
    $fatal(1, "%s: RESTORE_RECORDS fell from %0d to %0d after refused commands", name, previous,
           value);
  expect_command(name, "SAVE of context 0 during the restore", OP_SAVE, 0, save_area, 0, 0);
  expect_state(name, 0, CTX_SAVING, "after its SAVE");
  expect_busy(name, 9, 1, "when the save starts");

  wait_save_end(0, 30_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR on the save of context 0", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 150);
  wait_restore_end(30_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR on the restore into context 1", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 120);
  check_burst_run(name, 1, 0, bus_writes.size() - 1, save_area, 150 * RECORD_BYTES);
  check_burst_run(name, 0, 0, bus_reads.size() - 1, area, 120 * RECORD_BYTES);
  check_area(name, save_area, 150, saved);
  command(OP_FLUSH, 0);
  drain(30_000);
  check_record_output(name, records, 1, 0, 120);
endtask

// SAVE and RESTORE while their engine runs, then again right after the end
task automatic test_engine_busy();
  string name;
  payload_t rays_a[$], rays_b[$], first_records[$], second_records[$];
  logic [31:0] save_a, save_b, first_area, second_area, value, previous;
  bit save_done, restore_done, error;
  int saves_a, reads_first;
  longint start;

  name = "engine_busy";
  save_a = 32'h0001_0000;
  save_b = 32'h0002_0000;
  first_area = 32'h0003_0000;
  second_area = 32'h0004_0000;
  start_test(150_000);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  fill_area(first_area, 150, first_records);
  fill_area(second_area, 30, second_records);
  send_context_rays(0, 200, rays_a);
  memory_setup(80, 120, 60, 20);
  clear_bus_log();
  expect_command(name, "RESTORE into context 2", OP_RESTORE, 2, first_area, 150, 0);
  expect_command(name, "SAVE of context 0", OP_SAVE, 0, save_a, 0, 0);
  send_context_rays(1, 60, rays_b);

  // RESTORE while the restore runs
  wait_nonzero(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 5_000);
  reg_read(REG_RESTORE_RECORDS, previous);
  expect_command(name, "RESTORE into context 3 while a restore runs", OP_RESTORE, 3,
                 second_area, 30, 1);
  expect_busy(name, 9, 1, "after the refused RESTORE");
  expect_state(name, 3, CTX_ACTIVE, "after the refused RESTORE");
  reg_read(REG_RESTORE_RECORDS, value);
  if (value < previous)
    $fatal(1, "%s: RESTORE_RECORDS fell from %0d to %0d at the refused RESTORE", name, previous,
           value);

  // SAVE while the save runs
  wait_nonzero(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 10_000);
  reg_read(REG_SAVE_RECORDS, previous);
  expect_command(name, "SAVE of context 1 while a save runs", OP_SAVE, 1, save_b, 0, 1);
  expect_busy(name, 8, 1, "after the refused SAVE");
  expect_state(name, 1, CTX_ACTIVE, "after the refused SAVE");
  expect_state(name, 0, CTX_SAVING, "after the refused SAVE");
  reg_read(REG_SAVE_RECORDS, value);
  if (value < previous)
    $fatal(1, "%s: SAVE_RECORDS fell from %0d to %0d at the refused SAVE", name, previous, value);

  // The same commands right after each end
  save_done = 0;
  restore_done = 0;
  start = cycle;
  while (!save_done || !restore_done) begin
    reg_read(REG_IRQ_STATUS, value);
    if (value[IRQ_SAVE_ERROR] || value[IRQ_RESTORE_ERROR])
      $fatal(1, "%s: IRQ_STATUS 0x%08h shows an error", name, value);
    if (!save_done && value[IRQ_SAVE_DONE_LSB]) begin
      reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_SAVE_DONE_LSB);
      expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS of context 0", 200);
      saves_a = bus_writes.size();
      expect_command(name, "SAVE of context 1 after SAVE_DONE", OP_SAVE, 1, save_b, 0, 0);
      save_done = 1;
    end
    if (!restore_done && value[IRQ_RESTORE_DONE]) begin
      reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RESTORE_DONE);
      expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS of the first restore", 150);
      reads_first = bus_reads.size();
      expect_command(name, "RESTORE into context 3 after RESTORE_DONE", OP_RESTORE, 3,
                     second_area, 30, 0);
      restore_done = 1;
    end
    if (cycle - start > 40_000) $fatal(1, "%s: the first save and restore did not end", name);
  end

  wait_save_end(1, 30_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR on the save of context 1", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS of context 1", 60);
  wait_restore_end(30_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR on the second restore", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS of the second restore", 30);

  // Rewritten SAVE_ADDR, RESTORE_ADDR and RESTORE_COUNT did not touch the running engines
  check_burst_run(name, 1, 0, saves_a - 1, save_a, 200 * RECORD_BYTES);
  check_burst_run(name, 1, saves_a, bus_writes.size() - 1, save_b, 60 * RECORD_BYTES);
  check_burst_run(name, 0, 0, reads_first - 1, first_area, 150 * RECORD_BYTES);
  check_burst_run(name, 0, reads_first, bus_reads.size() - 1, second_area, 30 * RECORD_BYTES);
  check_area(name, save_a, 200, rays_a);
  check_area(name, save_b, 60, rays_b);
  command(OP_FLUSH, 0);
  drain(30_000);
  check_record_output(name, first_records, 2, 0, 150);
  check_record_output(name, second_records, 3, 0, 30);
endtask

// Save areas a few records below a 4 KB boundary, and one 16 bytes below it
task automatic test_save_4k();
  string name;
  payload_t rays[$];
  logic [31:0] bases[2];
  int counts[2];
  bit error;

  name = "save_4k";
  bases[0] = 32'h0001_0000 - 3 * RECORD_BYTES;
  bases[1] = 32'h0002_0000 - 16;
  counts[0] = 200;
  counts[1] = 180;
  start_test(100_000);
  for (int c = 0; c < 2; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  memory_setup(20, 60, 60, 0);
  for (int round = 0; round < 2; round++) begin
    send_context_rays(round, counts[round], rays);
    clear_bus_log();
    expect_command(name, "SAVE", OP_SAVE, round, bases[round], 0, 0);
    wait_save_end(round, 30_000, error);
    if (error) $fatal(1, "%s: SAVE_ERROR on the save at 0x%08h", name, bases[round]);
    expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", counts[round]);
    check_burst_run(name, 1, 0, bus_writes.size() - 1, bases[round],
                    counts[round] * RECORD_BYTES);
    check_area(name, bases[round], counts[round], rays);
  end
  expect_count(name, REG_CNT_RAYS_SAVED, "CNT_RAYS_SAVED", counts[0] + counts[1]);
endtask

task automatic test_restore_4k();
  string name;
  payload_t records[$];
  logic [31:0] bases[2];
  int counts[2];
  bit error;

  name = "restore_4k";
  bases[0] = 32'h0003_0000 - 3 * RECORD_BYTES;
  bases[1] = 32'h0004_0000 - 16;
  counts[0] = 200;
  counts[1] = 180;
  start_test(100_000);
  for (int c = 2; c < 4; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  memory_setup(20, 60, 60, 30);
  for (int round = 0; round < 2; round++) begin
    fill_area(bases[round], counts[round], records);
    clear_bus_log();
    expect_command(name, "RESTORE", OP_RESTORE, 2 + round, bases[round], counts[round], 0);
    wait_restore_end(30_000, error);
    if (error) $fatal(1, "%s: RESTORE_ERROR on the restore from 0x%08h", name, bases[round]);
    expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", counts[round]);
    check_burst_run(name, 0, 0, bus_reads.size() - 1, bases[round],
                    counts[round] * RECORD_BYTES);
    command(OP_FLUSH, 0);
    drain(30_000);
    check_record_output(name, records, 2 + round, 0, counts[round]);
  end
endtask

// Reset with save or restore bursts outstanding, then a clean save and restore
task automatic test_reset_mid_engine(input bit restore);
  string name;
  payload_t rays[$], records[$], probe;
  logic [31:0] save_area, restore_area, id_value;
  int accepted_before;
  bit error;
  longint start, release_cycle;

  name = restore ? "reset_mid_restore" : "reset_mid_save";
  save_area = 32'h0001_0000;
  restore_area = 32'h0003_0000;
  start_test(100_000);
  for (int c = 0; c < 2; c++) begin
    random_configuration(c);
    enable(c);
  end
  u_scoreboard.bound_check = 0;
  if (restore) fill_area(restore_area, 200, records);
  else send_context_rays(0, 300, rays);
  memory_setup(60, 100, 80, 10);
  clear_bus_log();
  if (restore) expect_command(name, "RESTORE", OP_RESTORE, 1, restore_area, 200, 0);
  else expect_command(name, "SAVE", OP_SAVE, 0, save_area, 0, 0);
  if (restore) begin
    wait_reads_outstanding(name);
  end else begin
    start = cycle;
    while (writes_outstanding() < 2) begin
      @(posedge clk);
      if (cycle - start > 10_000) $fatal(1, "%s: never two write bursts outstanding", name);
    end
  end

  // Reset with the memory. It is raised after a falling edge because the scoreboard checks
  // the ports at every falling edge with rst_n low, and they fall only at the next rising edge.
  @(negedge clk);
  #(RESET_SKEW);
  rst_n = 1'b0;
  u_memory.expect_idle = 1;
  u_source.clear();
  repeat (5) @(posedge clk);

  // A ray and an APB read offered in the first cycle after reset
  probe = make_ray(1);
  accepted_before = u_source.accepted.size();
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
  if (u_source.accepted.size() != accepted_before + 1 || u_source.accepted[$] !== probe)
    $fatal(1, "%s: %0d rays accepted after reset, expected the probe once", name,
           u_source.accepted.size() - accepted_before);
  if (u_source.accept_cycle[$] > release_cycle + 2)
    $fatal(1, "%s: probe ray accepted at cycle %0d, reset released at cycle %0d", name,
           u_source.accept_cycle[$], release_cycle);
  if (id_value !== ID_RELEASE || u_apb.last_access_cycle > release_cycle + 3)
    $fatal(1, "%s: ID read offered in the first cycle after reset gave 0x%08h at cycle %0d, released at %0d",
           name, id_value, u_apb.last_access_cycle, release_cycle);

  // Every context disabled, record counts cleared, the master idle
  u_apb.read_check(REG_STATUS, 0, 32'h3FF);
  u_apb.read_check(REG_SAVE_RECORDS, 0);
  u_apb.read_check(REG_RESTORE_RECORDS, 0);
  u_apb.read_check(REG_FREE_COUNT, N_SLOTS, 32'hFFF);
  repeat (100) @(posedge clk);

  // The probe waited in the first cycle after reset, which the block does not count as a stall
  u_apb.read_check(REG_CNT_IN_STALL, 0);
  reg_write(REG_CTRL, 1);
  if (bus_valid_cycles != 0)
    $fatal(1, "%s: the AXI4 master offered a transfer in %0d cycles after reset", name,
           bus_valid_cycles);

  // A full save and restore
  for (int c = 2; c < 4; c++) begin
    random_configuration(c);
    enable(c);
  end
  send_context_rays(2, 90, rays);
  memory_setup(20, 40, 80, 10);
  clear_bus_log();
  expect_command(name, "SAVE after reset", OP_SAVE, 2, save_area, 0, 0);
  wait_save_end(2, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR after reset", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 90);
  check_burst_run(name, 1, 0, bus_writes.size() - 1, save_area, 90 * RECORD_BYTES);
  check_area(name, save_area, 90, rays);
  expect_command(name, "RESTORE after reset", OP_RESTORE, 3, save_area, 90, 0);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR after reset", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 90);
  check_burst_run(name, 0, 0, bus_reads.size() - 1, save_area, 90 * RECORD_BYTES);
  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, rays, 3, 0, 90);
endtask
