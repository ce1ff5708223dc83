// Top-level tests of specification rules that meet across units

// Context states and close markers as the observation points show them, by cycle name
typedef struct {
  longint cycle;
  int ctx;
  ctx_state_e state;
} spec_state_t;

typedef struct {
  longint cycle;
  int cause;
  int ctx;
} spec_marker_t;

spec_state_t spec_states[$];
spec_marker_t spec_markers[$];
ctx_state_e spec_last_state[N_CTX];

initial begin
  for (int c = 0; c < N_CTX; c++) spec_last_state[c] = CTX_DISABLED;
  forever begin
    @(negedge clk);
    if (rst_n !== 1'b1) begin
      for (int c = 0; c < N_CTX; c++) spec_last_state[c] = CTX_DISABLED;
      continue;
    end
    for (int c = 0; c < N_CTX; c++)
      if (ctx_state_e'(u_dut.ctx_state[c]) != spec_last_state[c]) begin
        spec_last_state[c] = ctx_state_e'(u_dut.ctx_state[c]);
        spec_states.push_back('{cycle + 1, c, spec_last_state[c]});
      end
    if (u_dut.kg_in_valid === 1'b1 && u_dut.kg_in_ready === 1'b1 && u_dut.kg_in_data.marker)
      spec_markers.push_back('{cycle + 1, int'(u_dut.kg_in_data.cause),
                               int'(u_dut.kg_in_data.ctx)});
  end
end

// Bypass packets: NaN rays and the 16-ray rule

// Packet ends that the bypass rules give for rays that all wait in the bypass FIFO
function automatic void bypass_ends(input payload_t rays[$], output bit ends[$]);
  int first, length;
  ends.delete();
  first = 0;
  length = 0;
  foreach (rays[i]) begin
    bit last;
    length++;
    last = i == rays.size() - 1 || length == PACKET_MAX ||
        rays[i+1].user.ctx != rays[first].user.ctx || octant_of(rays[i+1]) != octant_of(rays[first]);
    ends.push_back(last);
    if (last) begin
      first = i + 1;
      length = 0;
    end
  end
endfunction

// Filler rays of bypass context 2 fill dispatch behind the stalled output, so that every
// test ray sits in the bypass FIFO before the output moves. Dispatch holds at most ten rays,
// so eleven fillers keep it from taking a test ray early.
localparam int BYPASS_FILLERS = 11;

task automatic bypass_round(input string name, input int round, input payload_t rays[$]);
  payload_t fillers[$];
  bit ends[$];
  int first_beat;
  longint start;
  if (rays.size() > 22) $fatal(1, "testbench: round %0d has %0d rays, at most 22 fit", round, rays.size());
  first_beat = u_sink.received.size();
  u_sink.set_never();
  for (int i = 0; i < BYPASS_FILLERS; i++) begin
    fillers.push_back(octant_ray(2, 3'($urandom)));
    u_source.push(fillers[$]);
  end
  foreach (rays[i]) u_source.push(rays[i]);

  start = cycle;
  while (u_source.backlog() != 0 || u_scoreboard.waiting_input[0].size() != 0 ||
         u_scoreboard.to_keygen.size() != 0 || u_scoreboard.in_keypipe.size() != 0) begin
    @(posedge clk);
    if (cycle - start > 2_000)
      $fatal(1, "%s: round %0d, the rays did not all reach the bypass FIFO behind the stalled output",
             name, round);
  end
  repeat (20) @(posedge clk);
  if (u_sink.received.size() != first_beat)
    $fatal(1, "%s: round %0d, a ray left while the output was stalled", name, round);

  u_sink.set_always();
  start = cycle;
  while (u_sink.received.size() < first_beat + BYPASS_FILLERS + rays.size()) begin
    @(posedge clk);
    if (cycle - start > 2_000)
      $fatal(1, "%s: round %0d, %0d of %0d rays left", name, round,
             u_sink.received.size() - first_beat, BYPASS_FILLERS + rays.size());
  end

  // Fillers first, the last of them ends its packet because the context changes
  for (int i = 0; i < BYPASS_FILLERS; i++)
    if (u_sink.received[first_beat+i].user.ray_id !== fillers[i].user.ray_id)
      $fatal(1, "%s: round %0d, beat %0d has ID 0x%04h, filler ID 0x%04h expected", name, round,
             i, u_sink.received[first_beat+i].user.ray_id, fillers[i].user.ray_id);
  if (!u_sink.received_last[first_beat+BYPASS_FILLERS-1])
    $fatal(1, "%s: round %0d, the last filler ray has no TLAST", name, round);

  bypass_ends(rays, ends);
  foreach (rays[i]) begin
    payload_t beat;
    bit last;
    beat = u_sink.received[first_beat+BYPASS_FILLERS+i];
    last = u_sink.received_last[first_beat+BYPASS_FILLERS+i];
    if (beat.user.ray_id !== rays[i].user.ray_id)
      $fatal(1, "%s: round %0d, ray %0d left as ID 0x%04h, FIFO order gives ID 0x%04h", name,
             round, i, beat.user.ray_id, rays[i].user.ray_id);
    if (beat.user.flags[7:5] !== octant_of(rays[i]) ||
        beat.user.flags[FLAG_NAN] !== ray_has_nan(rays[i].data))
      $fatal(1, "%s: round %0d, ray %0d left with flags %08b, expected octant %03b and NaN flag %0d",
             name, round, i, beat.user.flags, octant_of(rays[i]), ray_has_nan(rays[i].data));
    if (last !== ends[i])
      $fatal(1, "%s: round %0d, ray %0d (context %0d, octant %03b%s) has TLAST %0d, expected %0d",
             name, round, i, rays[i].user.ctx, octant_of(rays[i]),
             ray_has_nan(rays[i].data) ? ", NaN" : "", last, ends[i]);
  end
  repeat (20) @(posedge clk);
endtask

// A NaN ray has the octant 3'b111 of its key whatever its sign bits, so in a bypass stream it
// starts a packet of its own, or joins rays of octant 7. Every round checks TLAST exactly.
task automatic test_bypass_nan_packets();
  string name;
  payload_t rays[$];
  name = "bypass_nan_packets";
  start_test(100_000);
  configure_context(0, 1, -300, -300, -300, 1);
  configure_keys(1, KEY_DIRECTION, 3, 0, -100, -100, -100);
  reg_write(ctx_reg(1, REG_CTX_CFG), 1);
  configure_context(2, 0, 0, 0, 0, 1);
  for (int c = 0; c < 3; c++) enable(c);

  // NaN inside a run of octant 0, one ray short of a full packet
  rays.delete();
  repeat (15) rays.push_back(octant_ray(0, 3'b000));
  rays.push_back(nan_ray(0, 3'b000, LANE_ORIGIN_Y));
  repeat (6) rays.push_back(octant_ray(0, 3'b000));
  bypass_round(name, 0, rays);

  // NaN behind a full packet of octant 7 joins the next one, -0.0 directions included
  rays.delete();
  repeat (16) rays.push_back(octant_ray(0, 3'b111));
  rays[3].data[32*LANE_DIR_X+:96] = {3{32'h8000_0000}};
  rays.push_back(nan_ray(0, 3'b111, LANE_TMAX));
  repeat (5) rays.push_back(octant_ray(0, 3'b111));
  bypass_round(name, 1, rays);

  // Seventeen NaN rays with random signs and lanes, then octant 7
  rays.delete();
  repeat (17) rays.push_back(nan_ray(0, 3'($urandom), $urandom % N_LANES));
  repeat (3) rays.push_back(octant_ray(0, 3'b111));
  bypass_round(name, 2, rays);

  // Direction mode, NaN in a direction lane with sign bits of another octant
  rays.delete();
  repeat (8) rays.push_back(octant_ray(1, 3'b101));
  rays.push_back(nan_ray(1, 3'b101, LANE_DIR_Y));
  repeat (7) rays.push_back(octant_ray(1, 3'b101));
  rays.push_back(nan_ray(1, 3'b111, LANE_DIR_Z));
  repeat (3) rays.push_back(octant_ray(1, 3'b111));
  bypass_round(name, 3, rays);

  // A NaN ray of another context between two runs of one context
  rays.delete();
  repeat (10) rays.push_back(octant_ray(0, 3'b111));
  rays.push_back(nan_ray(1, 3'b111, LANE_ORIGIN_X));
  rays.push_back(nan_ray(0, 3'b010, LANE_TMIN));
  repeat (9) rays.push_back(octant_ray(0, 3'b111));
  bypass_round(name, 4, rays);

  // Random runs of both contexts, a third of them NaN
  for (int round = 5; round < 15; round++) begin
    rays.delete();
    for (int i = 0; i < 22; i++) begin
      int c;
      logic [2:0] octant;
      c = ($urandom % 4 == 0) ? 1 : 0;
      octant = ($urandom % 2) ? 3'b111 : 3'($urandom);
      if ($urandom % 3 == 0) rays.push_back(nan_ray(c, octant, $urandom % N_LANES));
      else rays.push_back(octant_ray(c, octant));
    end
    bypass_round(name, round, rays);
  end
endtask

// A failed save waits for held hits

// A save ended by a write error completes with SAVE_ERROR only once the context holds no hit.
// Hits of the context sit in the drain in front of a stalled hit output and in the open batch
// when the error arrives.
task automatic test_save_error_held_hits();
  string name;
  payload_t sent[$];
  int held[N_CTX];
  ctx_state_e state;
  int held_count;
  int first_out;
  int first_new_id;
  longint start;
  bit error;
  name = "save_error_held_hits";
  start_test(150_000);
  memory_setup(10, 30, 100, 0);
  configure_context(1, 1, -300, -300, -300);
  enable(0);
  enable(1);
  hit_setup(224);
  u_hit_source.new_shader_ids(4);

  // Rays of context 1 in the open batch, its hits in the drain and in the open hit batch
  send_context_rays(1, 60, sent);
  u_hit_sink.set_never();
  u_hit_source.send_random(20, 4'b0010);
  hit_flush_wait();
  u_hit_source.send_random(20, 4'b0011);
  u_hit_source.wait_idle();
  repeat (60) @(posedge clk);
  read_held(held);
  if (held[1] == 0) $fatal(1, "%s: no hit of context 1 is held before the save", name);

  // SLVERR on the first burst turns the save into an abort
  u_memory.inject_write_error(0, AXI_RESP_SLVERR);
  start_save(1, 32'h0006_0000);
  start = cycle;
  while (bus_write_error_cycle < 0 || u_dut.occupancy[1] != 0 || writes_outstanding() != 0 ||
         u_memory.w_queue.size() != 0 || u_memory.b_queue.size() != 0) begin
    @(posedge clk);
    if (cycle - start > 20_000)
      $fatal(1, "%s: the failed save did not drain its rays and bursts within 20000 cycles", name);
  end
  repeat (100) @(posedge clk);

  // Rays drained and every response in, but hits are still held
  for (int poll = 0; poll < 15; poll++) begin
    expect_state(name, 1, CTX_ABORTING, "with its hits held after the write error");
    read_held(held);
    if (held[1] == 0)
      $fatal(1, "%s: context 1 holds no hit with the hit output stalled, poll %0d", name, poll);
    expect_irq_clear(name, (32'd1 << IRQ_SAVE_ERROR) | (32'd1 << (IRQ_SAVE_DONE_LSB + 1)) |
                     (32'd1 << (IRQ_ABORT_DONE_LSB + 1)), "while hits of context 1 are held");
    repeat (30) @(posedge clk);
  end

  // The held hits leave or are dropped, then the save ends with SAVE_ERROR alone
  u_hit_sink.set_random(50);
  start = cycle;
  do begin
    read_state(1, state, held_count);
    if (cycle - start > 5_000)
      $fatal(1, "%s: context 1 still in state %0d with %0d hits held", name, state, held_count);
  end while (state != CTX_DISABLED);
  if (held_count != 0)
    $fatal(1, "%s: context 1 is DISABLED with %0d hits held", name, held_count);
  wait_save_end(1, 1_000, error);
  if (!error) $fatal(1, "%s: the save ended with SAVE_DONE after a write error", name);
  expect_irq_clear(name, 32'd1 << (IRQ_ABORT_DONE_LSB + 1), "after the failed save");
  u_apb.read_check(REG_SAVE_RECORDS, 0);
  hit_flush_and_drain(10_000);

  // The context works again, and no hit from before the failed save leaves
  first_out = u_hit_sink.received.size();
  enable(1);
  first_new_id = u_hit_source.next_id;
  u_hit_source.send_random(40, 4'b0010);
  hit_flush_and_drain(10_000);
  for (int i = first_out; i < u_hit_sink.received.size(); i++)
    if (u_hit_sink.received[i].user.ctx == 1 &&
        int'(u_hit_sink.received[i].user.ray_id) < (first_new_id & 16'hFFFF))
      $fatal(1, "%s: stale hit 0x%04h of context 1 left after the failed save", name,
             u_hit_sink.received[i].user.ray_id);
  if (hits_out_of(1, first_out) != 40)
    $fatal(1, "%s: %0d of 40 new hits of context 1 left", name, hits_out_of(1, first_out));
  send_random(100, 4'b0011);
  flush_and_drain(20_000);
  u_hit_sink.set_always();
endtask

// Commands that meet the end of an abort or a save

localparam int END_ABORT = 0;
localparam int END_SAVE = 1;
localparam int END_CONTEXT = 2;

// An abort or a save of the empty context 2 is decoded in cycle decode. A second command of
// opcode (none when negative) is decoded gap cycles later. Returns the first cycle in which
// STATUS shows the context DISABLED again.
task automatic end_round(input string name, input int kind, input int opcode, input int gap,
                         output longint decode, output longint end_cycle);
  longint second;
  @(posedge clk);
  #(SKEW / 2);
  decode = cycle + 2;
  second = -1;
  fork
    begin
      command(kind == END_ABORT ? OP_ABORT : OP_SAVE, END_CONTEXT, 1);
      if (u_apb.first_access_cycle != decode)
        $fatal(1, "testbench: the first command decoded at cycle %0d, expected %0d",
               u_apb.first_access_cycle, decode);
    end
    if (opcode >= 0) begin
      repeat (gap) @(posedge clk);
      #(SKEW / 2);
      command(opcode, END_CONTEXT, 1);
      second = u_apb.first_access_cycle;
    end
  join
  if (opcode >= 0 && second != decode + gap)
    $fatal(1, "testbench: the second command decoded at cycle %0d, expected %0d", second,
           decode + gap);
  repeat (20) @(posedge clk);
  end_cycle = state_seen_from(END_CONTEXT, CTX_DISABLED, decode);
  if (end_cycle < 0)
    $fatal(1, "%s: the %s of context %0d decoded at cycle %0d did not end", name,
           kind == END_ABORT ? "abort" : "save", END_CONTEXT, decode);
endtask

// Interrupt bits of the round: the end bit must be set and CMD_ERROR as given, then both clear
task automatic end_round_bits(input string name, input string what, input int kind,
                              input bit command_error);
  logic [31:0] value, end_bit;
  end_bit = 32'd1 << (kind == END_ABORT ? IRQ_ABORT_DONE_LSB + END_CONTEXT :
                                           IRQ_SAVE_DONE_LSB + END_CONTEXT);
  reg_read(REG_IRQ_STATUS, value);
  if ((value & end_bit) == 0)
    $fatal(1, "%s: %s, IRQ_STATUS 0x%08h lacks the end bit 0x%08h", name, what, value, end_bit);
  if (value[IRQ_CMD_ERROR] !== command_error)
    $fatal(1, "%s: %s, CMD_ERROR reads %0d, expected %0d", name, what, value[IRQ_CMD_ERROR],
           command_error);
  reg_write(REG_IRQ_STATUS, end_bit | (32'd1 << IRQ_CMD_ERROR));
endtask

// The context unit decides a command decoded in cycle d in cycle d + 1, from the state before
// that cycle's update. A completion whose new state shows from cycle e is that update in
// cycle e - 1, so a command decoded in e - 2 meets it and sees the old state, and one
// decoded in e sees DISABLED. The scoreboard cannot decide a command decoded in e - 1, so
// that offset is left out.
task automatic test_command_meets_end();
  string name;
  longint decode, end_cycle, span[2];
  int opcodes[3] = '{OP_ENABLE, OP_DISABLE, OP_ABORT};
  int offsets[3] = '{-3, -2, 0};
  name = "command_meets_end";
  start_test(100_000);
  reg_write(REG_SAVE_ADDR, 32'h0007_0000);
  enable(END_CONTEXT);

  // The same abort and save alone give the cycle of their end
  for (int kind = 0; kind < 2; kind++) begin
    end_round(name, kind, -1, 0, decode, end_cycle);
    span[kind] = end_cycle - decode;
    $display("%s: %s decoded at cycle %0d shows DISABLED from cycle %0d", name,
             kind == END_ABORT ? "ABORT" : "SAVE", decode, end_cycle);
    if (kind == END_ABORT) u_scoreboard.note_abort_done(END_CONTEXT);
    end_round_bits(name, "alone", kind, 0);
    enable(END_CONTEXT);
  end

  for (int kind = 0; kind < 2; kind++)
    foreach (opcodes[o])
      foreach (offsets[k]) begin
        string what;
        int gap;
        bit refused, active_after;
        ctx_state_e old_state;
        // A second SAVE is refused by the busy engine, so only ENABLE and DISABLE meet a save.
        // The scoreboard ends a save when software reads SAVE_DONE while the context is still
        // DISABLED, so an ENABLE right at the end is left to the abort rounds.
        if (kind == END_SAVE && opcodes[o] == OP_ABORT) continue;
        if (kind == END_SAVE && opcodes[o] == OP_ENABLE && offsets[k] == 0) continue;
        gap = int'(span[kind]) + offsets[k];
        what = $sformatf("opcode %0d decoded %0d cycles from the %s end", opcodes[o], offsets[k],
                         kind == END_ABORT ? "abort" : "save");
        if (gap < 3) begin
          if (offsets[k] == -2)
            $fatal(1, "%s: %s would need a gap of %0d cycles after the first command, which APB cannot give",
                   name, what, gap);
          $display("%s: %s skipped, the gap of %0d cycles is below one APB access", name, what,
                   gap);
          continue;
        end
        end_round(name, kind, opcodes[o], gap, decode, end_cycle);
        if (end_cycle - decode != span[kind])
          $fatal(1, "%s: %s, the end showed %0d cycles after the first command, %0d when alone",
                 name, what, end_cycle - decode, span[kind]);

        // Outcome by the command table, from the state the command sees
        old_state = offsets[k] < 0 ? (kind == END_ABORT ? CTX_ABORTING : CTX_SAVING) :
            CTX_DISABLED;
        case (opcodes[o])
          OP_ENABLE: refused = old_state != CTX_DISABLED;
          OP_DISABLE: refused = old_state != CTX_DISABLED;
          default: refused = old_state == CTX_DISABLED;
        endcase
        active_after = opcodes[o] == OP_ENABLE && old_state == CTX_DISABLED;
        if (active_after) begin
          if (state_seen_from(END_CONTEXT, CTX_ACTIVE, end_cycle) != decode + gap + 2)
            $fatal(1, "%s: %s, the ENABLE did not show ACTIVE from cycle %0d", name, what,
                   decode + gap + 2);
        end else begin
          if (state_seen_from(END_CONTEXT, CTX_ACTIVE, end_cycle) >= 0)
            $fatal(1, "%s: %s, the context turned ACTIVE", name, what);
          if (kind == END_ABORT) u_scoreboard.note_abort_done(END_CONTEXT);
        end
        check_state(END_CONTEXT, active_after ? CTX_ACTIVE : CTX_DISABLED);
        end_round_bits(name, what, kind, refused);
        if (!active_after) enable(END_CONTEXT);
        else repeat (40) @(posedge clk);
      end
endtask

// Markers held off at the input

task automatic wait_input_stalled(input string name, input int cycles, input longint limit);
  longint start;
  int stalled;
  start = cycle;
  stalled = 0;
  while (stalled < cycles) begin
    @(negedge clk);
    if (ray_tvalid === 1'b1 && ray_tready === 1'b0) stalled++;
    else stalled = 0;
    if (cycle - start > limit) $fatal(1, "%s: the input never stalled for %0d cycles", name, cycles);
  end
endtask

// Context 0 leads every batch with the lowest keys, so with the output stalled dispatch
// stops on its rays and the input stalls with rays of context 0 in its buffer, which then
// takes no marker. An ABORT, a SAVE and a second ABORT wait with FLUSHes between them, which
// merge with the first. Once the output moves, the markers must reach the key pipeline in
// command order and every command must complete.
task automatic test_markers_held();
  string name;
  int accepted_before;
  int markers_before;
  logic [31:0] status;
  bit error;
  spec_marker_t expected[$];
  name = "markers_held";
  start_test(200_000);
  memory_setup(5, 20, 100, 0);
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    enable(c);
  end

  // The sort memory backs up behind the stalled pass 2 and stalls the input, with only
  // rays of context 0 left in the input buffer
  u_sink.set_never();
  send_random(40, 4'b0001);
  send_random(600, 4'b1110);
  send_random(3000, 4'b0001);
  wait_input_stalled(name, 200, 20_000);
  for (int i = 1; i <= 4; i++)
    if (u_source.accepted[u_source.accepted.size()-i].user.ctx != 0)
      $fatal(1, "%s: a ray of context %0d is among the last four accepted", name,
             u_source.accepted[u_source.accepted.size()-i].user.ctx);

  markers_before = spec_markers.size();
  accepted_before = u_source.accepted.size();
  command(OP_ABORT, 1);
  command(OP_FLUSH, 0);
  start_save(2, 32'h0008_0000);
  command(OP_FLUSH, 3);
  command(OP_ABORT, 3);
  command(OP_FLUSH, 1);
  expected.push_back('{0, int'(MARK_ABORT), 1});
  expected.push_back('{0, int'(MARK_FLUSH), 0});
  expected.push_back('{0, int'(MARK_SAVE), 2});
  expected.push_back('{0, int'(MARK_ABORT), 3});

  // Held: no marker passes, the input takes nothing and nothing completes
  repeat (300) @(posedge clk);
  reg_read(REG_STATUS, status);
  if (status[7:0] !== {2'(CTX_ABORTING), 2'(CTX_SAVING), 2'(CTX_ABORTING), 2'(CTX_ACTIVE)})
    $fatal(1, "%s: STATUS 0x%08h with the markers held, expected contexts 1 and 3 ABORTING and 2 SAVING",
           name, status);
  expect_irq_clear(name, 32'hFF, "with the markers held");
  if (spec_markers.size() != markers_before || u_source.accepted.size() != accepted_before)
    $fatal(1, "%s: the input took %0d markers and %0d rays while it was to be full", name,
           spec_markers.size() - markers_before, u_source.accepted.size() - accepted_before);

  // Released: the markers pass in command order, the FLUSHes merged into one
  u_sink.set_always();
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 1, 40_000);
  u_scoreboard.note_abort_done(1);
  wait_irq_bit(IRQ_ABORT_DONE_LSB + 3, 40_000);
  u_scoreboard.note_abort_done(3);
  wait_save_end(2, 40_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR with a memory that answers OKAY", name);
  u_source.wait_idle(40_000);
  repeat (200) @(posedge clk);
  if (spec_markers.size() - markers_before != expected.size())
    $fatal(1, "%s: %0d markers passed the input, expected %0d", name,
           spec_markers.size() - markers_before, expected.size());
  foreach (expected[i]) begin
    spec_marker_t seen;
    seen = spec_markers[markers_before+i];
    if (seen.cause != expected[i].cause ||
        (expected[i].cause != int'(MARK_FLUSH) && seen.ctx != expected[i].ctx))
      $fatal(1, "%s: marker %0d has cause %0d of context %0d, expected cause %0d of context %0d",
             name, i, seen.cause, seen.ctx, expected[i].cause, expected[i].ctx);
  end
  reg_write(REG_IRQ_STATUS, 32'hFF);
  flush_and_drain(60_000);
endtask

// Key mode changed between a save and a restore of the same context

// Context 1 is saved with bypass rays in the FIFO and sorted rays in the open batch, its
// CTX_KEY, grid and BYPASS are rewritten, and the records are restored into context 1 under
// stream traffic of the same context. The scoreboard keys every restored ray with the new
// configuration. A second restore of the same records goes through the bypass FIFO.
task automatic test_save_restore_rekey();
  string name;
  payload_t records[$];
  logic [31:0] area;
  int first, output_first, outputs, count, bypass_saved;
  bit error;
  name = "save_restore_rekey";
  area = 32'h0009_0F40;
  start_test(200_000);
  memory_setup(5, 20, 90, 0);
  configure_keys(0, KEY_DIRECTION, 2, 0, -200, -200, -200);
  configure_keys(1, KEY_ORIGIN, 3, 1, -300, -300, -300);
  reg_write(ctx_reg(1, REG_CTX_CFG), 1);
  enable(0);
  enable(1);

  // Bypass rays held by the stalled output, then sorted rays of the same context
  u_sink.set_never();
  first = u_source.accepted.size();
  output_first = u_sink.received.size();
  for (int i = 0; i < 24; i++)
    u_source.push(i % 6 == 5 ? nan_ray(1, 3'($urandom), $urandom % N_LANES) : make_ray(1, 20));
  u_source.wait_idle(2_000);
  repeat (40) @(posedge clk);
  reg_write(ctx_reg(1, REG_CTX_CFG), 0);
  for (int i = 0; i < 50; i++)
    u_source.push(i % 7 == 6 ? nan_ray(1, 3'($urandom), $urandom % N_LANES) : make_ray(1, 20));
  send_random(30, 4'b0001);
  u_source.wait_idle(2_000);
  repeat (40) @(posedge clk);
  start_save(1, area);
  u_sink.set_always();
  wait_save_end(1, 30_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR with a memory that answers OKAY", name);
  read_field(REG_SAVE_RECORDS, count);
  check_save_split(name, 1, first, area, count, output_first, records, outputs);
  bypass_saved = 0;
  foreach (records[n])
    for (int i = first; i < first + 24; i++)
      if (records[n].user.ray_id == u_source.accepted[i].user.ray_id) bypass_saved++;
  if (bypass_saved < 24 - 10 || count - bypass_saved != 50)
    $fatal(1, "%s: %0d bypass and %0d sorted rays saved, expected at least 14 and 50", name,
           bypass_saved, count - bypass_saved);
  flush_and_drain(20_000);

  // New key mode and grid for the same context number, accepted while it is empty
  configure_keys(1, KEY_DIRECTION, 4, 2, -50, -60, -70);
  enable(1);
  output_first = u_sink.received.size();
  start_restore(1, area, count);
  send_random(150, 4'b0011, 20);
  wait_restore_end(30_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR with a memory that answers OKAY", name);
  u_apb.read_check(REG_RESTORE_RECORDS, count);
  flush_and_drain(30_000);
  check_restored_output(name, records, 1, output_first);

  // The same records once more, now through the bypass FIFO
  reg_write(ctx_reg(1, REG_CTX_CFG), 1);
  output_first = u_sink.received.size();
  start_restore(1, area, count);
  send_random(60, 4'b0001, 20);
  wait_restore_end(30_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR on the second restore", name);
  flush_and_drain(30_000);
  check_restored_output(name, records, 1, output_first);
  reg_write(ctx_reg(1, REG_CTX_CFG), 0);
endtask

// An interrupt cause that arrives as software clears it

longint spec_drops[$];
initial begin
  forever begin
    @(negedge clk);
    if (rst_n === 1'b1 && u_dut.ev_drop_in === 1'b1) spec_drops.push_back(cycle + 1);
  end
end

// A ray of the disabled context 3 pushed ray_delay cycles and a clear of RAY_DROPPED issued
// write_delay cycles after the same rising edge, named base. Returns the clear's decode cycle
// and the cycle of the discard at the input head.
task automatic clear_around_drop(input int write_delay, input int ray_delay, output longint base,
                                 output longint decode, output longint drop);
  int drops_before;
  drops_before = spec_drops.size();
  @(posedge clk);
  #(SKEW / 2);
  base = cycle;
  decode = -1;
  fork
    if (write_delay >= 0) begin
      repeat (write_delay) @(posedge clk);
      if (write_delay != 0) #(SKEW / 2);
      u_apb.write(REG_IRQ_STATUS, 32'd1 << IRQ_RAY_DROPPED, 0, 4'hF, 1);
      decode = u_apb.first_access_cycle;
    end
    begin
      repeat (ray_delay) @(posedge clk);
      if (ray_delay != 0) #(SKEW / 2);
      u_source.push(make_ray(3));
    end
  join
  u_source.wait_idle(100);
  repeat (20) @(posedge clk);
  if (spec_drops.size() != drops_before + 1)
    $fatal(1, "testbench: %0d discards at the input head for one ray of a disabled context",
           spec_drops.size() - drops_before);
  drop = spec_drops[$];
  if (write_delay >= 0 && decode != base + write_delay + 2)
    $fatal(1, "testbench: the clear decoded at cycle %0d, expected %0d", decode,
           base + write_delay + 2);
endtask

// RAY_DROPPED is set by a discard at the input head and cleared by a write decoded some cycles
// before or after it. The specification keeps a bit set when its event meets the clear, but
// does not give the cycles from the discard to the bit. So the offsets whose read finds the
// bit set must be every offset from some lowest one up, 0 included, and at that lowest
// offset the event met the clear: the bit never read 0, so o_irq stayed high.
task automatic test_irq_set_meets_clear();
  string name;
  longint base, decode, drop, lag;
  int lowest_set;
  bit set_after[int];
  bit irq_gap[int];
  logic [31:0] value;
  name = "irq_set_meets_clear";
  start_test(60_000);
  port_log_on = 1;
  reg_write(REG_IRQ_ENABLE, 32'd1 << IRQ_RAY_DROPPED);

  // Cycles from the push to the discard with the input idle
  clear_around_drop(-1, 0, base, decode, drop);
  lag = drop - base;
  $display("%s: a ray pushed after edge %0d is discarded in cycle %0d", name, base, drop);

  for (int offset = -8; offset <= 2; offset++) begin
    int write_delay, ray_delay;
    // Set and enabled before the clear
    u_source.push(make_ray(3));
    u_source.wait_idle(100);
    repeat (30) @(posedge clk);
    if (irq !== 1'b1) $fatal(1, "%s: o_irq low with RAY_DROPPED set and enabled", name);

    write_delay = 16;
    ray_delay = write_delay + 2 + offset - int'(lag);
    if (ray_delay < 0) $fatal(1, "testbench: offset %0d needs the ray before the first edge", offset);
    clear_around_drop(write_delay, ray_delay, base, decode, drop);
    if (drop - decode != offset)
      $fatal(1, "%s: the discard came %0d cycles after the clear's decode cycle, %0d intended",
             name, drop - decode, offset);
    reg_read(REG_IRQ_STATUS, value);
    set_after[offset] = value[IRQ_RAY_DROPPED];
    irq_gap[offset] = 0;
    for (longint c = decode; c <= decode + 12; c++) if (!irq_in_cycle(c)) irq_gap[offset] = 1;
    $display("%s: discard %0d cycles from the clear: RAY_DROPPED %0d after it, o_irq low %0d",
             name, offset, set_after[offset], irq_gap[offset]);
    reg_write(REG_IRQ_STATUS, 32'd1 << IRQ_RAY_DROPPED);
  end

  lowest_set = 3;
  for (int offset = 2; offset >= -8 && set_after[offset]; offset--) lowest_set = offset;
  for (int offset = -8; offset < lowest_set; offset++)
    if (set_after[offset])
      $fatal(1, "%s: RAY_DROPPED read 1 after a discard %0d cycles from the clear, 0 after one %0d cycles from it",
             name, offset, lowest_set - 1);
  if (lowest_set > 0)
    $fatal(1, "%s: a discard %0d cycles after the clear's decode cycle was lost", name,
           lowest_set - 1);
  if (lowest_set == -8)
    $fatal(1, "%s: every offset from -8 kept the bit, so the sweep never found the clear winning and cannot place the meet",
           name);
  if (irq_gap[lowest_set])
    $fatal(1, "%s: the discard %0d cycles from the clear, the first one kept, still let the bit read 0 (o_irq fell)",
           name, lowest_set);
  reg_write(REG_IRQ_ENABLE, 0);
  port_log_on = 0;
endtask

// Restored records still at the input after RESTORE_DONE

// Ten records are restored into a context whose quota allows nine slots, behind rays of
// context 0 that hold the stalled output. Nine are admitted and the tenth waits in the restore
// head, so the restore head has taken every record and RESTORE_DONE is set with one record
// still waiting. With disable_target set the target is then disabled, which discards it, and
// otherwise it is saved, which saves all ten.
task automatic restore_with_waiting(input string name, input int target, input bit disable_target,
                                    input logic [31:0] area, input logic [31:0] save_area);
  payload_t records[$];
  payload_t sent[$];
  logic [31:0] value;
  int count;
  bit error;
  longint start;
  reg_write(ctx_reg(target, REG_CTX_QUOTA), quota(0, 9));
  reg_read(REG_CNT_RAYS_RESTORED, value);
  u_sink.set_never();
  send_context_rays(0, 20, sent);
  fill_area(area, 10, records);
  start_restore(target, area, 10);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR with a memory that answers OKAY", name);

  // Done with records still at the input, and the engine free
  repeat (20) @(posedge clk);
  if (u_scoreboard.waiting_restore.size() != 1)
    $fatal(1, "%s: %0d records wait at the input after RESTORE_DONE, the setup needs 1", name,
           u_scoreboard.waiting_restore.size());
  expect_count(name, REG_CNT_RAYS_RESTORED, "CNT_RAYS_RESTORED", longint'(value) + 9);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 10);
  expect_busy(name, 9, 0, "after RESTORE_DONE");

  if (disable_target) begin
    expect_command(name, "DISABLE after RESTORE_DONE", OP_DISABLE, target, 0, 0, 0);
    repeat (20) @(posedge clk);
    if (u_scoreboard.waiting_restore.size() != 0)
      $fatal(1, "%s: records still wait at the input of the disabled context", name);
    u_sink.set_always();
    flush_and_drain(20_000);
    check_record_output(name, records, target, 0, 0);
  end else begin
    expect_command(name, "SAVE after RESTORE_DONE", OP_SAVE, target, save_area, 0, 0);
    u_sink.set_always();
    wait_save_end(target, 20_000, error);
    if (error) $fatal(1, "%s: SAVE_ERROR with a memory that answers OKAY", name);
    read_field(REG_SAVE_RECORDS, count);
    if (count != 10) $fatal(1, "%s: the save wrote %0d records, expected all 10 restored", name, count);
    for (int n = 0; n < 10; n++) begin
      payload_t record;
      bit found;
      record = read_record(save_area, n);
      found = 0;
      foreach (records[i])
        if (records[i].user.ray_id == record.user.ray_id &&
            as_built(records[i]).data == record.data &&
            record.user.ctx == CTX_W'(target))
          found = 1;
      if (!found)
        $fatal(1, "%s: save record %0d (ID 0x%04h, context %0d) is not one of the restored records",
               name, n, record.user.ray_id, record.user.ctx);
    end
    flush_and_drain(20_000);
    check_record_output(name, records, target, 0, 0);
  end
  reg_write(ctx_reg(target, REG_CTX_QUOTA), quota(0, N_SLOTS));
endtask

task automatic test_restore_done_waiting();
  string name;
  name = "restore_done_waiting";
  start_test(100_000);
  memory_setup(5, 20, 100, 0);
  for (int c = 0; c < 3; c++) begin
    random_configuration(c);
    enable(c);
  end
  restore_with_waiting(name, 1, 1, 32'h000A_0000, 0);
  restore_with_waiting(name, 2, 0, 32'h000A_1000, 32'h000B_0000);
endtask

// Functions called from many places, compiled once
class spec_functions;
  // First cycle at or after from in which context c shows state, or -1
  static function longint state_seen_from(input int c, input ctx_state_e state,
                                          input longint from);
    foreach (spec_states[i])
      if (spec_states[i].ctx == c && spec_states[i].state == state && spec_states[i].cycle >= from)
        return spec_states[i].cycle;
    return -1;
  endfunction

  // Octant that flags [7:5] must carry: the sign bits, or 3'b111 for a NaN ray
  static function logic [2:0] octant_of(input payload_t ray);
    if (ray_has_nan(ray.data)) return 3'b111;
    return {ray.data[32*LANE_DIR_X+31], ray.data[32*LANE_DIR_Y+31], ray.data[32*LANE_DIR_Z+31]};
  endfunction

  static function payload_t octant_ray(input int c, input logic [2:0] octant);
    payload_t ray;
    ray = make_ray(c);
    ray.data[32*LANE_DIR_X+31] = octant[2];
    ray.data[32*LANE_DIR_Y+31] = octant[1];
    ray.data[32*LANE_DIR_Z+31] = octant[0];
    return ray;
  endfunction

  // A quiet NaN or a signalling one in one lane, with either sign
  static function payload_t nan_ray(input int c, input logic [2:0] signs, input int lane_index);
    payload_t ray;
    logic [22:0] mantissa;
    ray = octant_ray(c, signs);
    do mantissa = 23'($urandom); while (mantissa == 0);
    ray.data[32*lane_index+:31] = {8'hFF, mantissa};
    return ray;
  endfunction
endclass

function automatic longint state_seen_from(input int c, input ctx_state_e state,
                                           input longint from);
  return spec_functions::state_seen_from(c, state, from);
endfunction

function automatic logic [2:0] octant_of(input payload_t ray);
  return spec_functions::octant_of(ray);
endfunction

function automatic payload_t octant_ray(input int c, input logic [2:0] octant);
  return spec_functions::octant_ray(c, octant);
endfunction

function automatic payload_t nan_ray(input int c, input logic [2:0] signs, input int lane_index);
  return spec_functions::nan_ray(c, signs, lane_index);
endfunction
