// Top-level tests of resets that are low at one rising edge only

localparam logic [31:0] KEY_WORD_RESET = 32'h30;
localparam int ONE_EDGE_ROUNDS = 6;

// TREE_LO of entry 8 + i written in this round, with the idle context as owner
bit idle_entry[8];

function automatic int random_in(input int mask);
  int c;
  do c = $urandom % N_CTX; while (!mask[c]);
  return c;
endfunction

// Reset sampled low at the next rising edge only, so the caller is just past a falling edge.
// A ray on input 0, a hit and an APB read of probe_addr are offered in the first cycle after
// it, and the context registers, STATUS, the counts and the counters must be back at their
// reset values.
task automatic one_edge_reset(input string name, input logic [APB_ADDR_W-1:0] probe_addr,
                              input logic [31:0] probe_value);
  longint reset_edge, first_access;
  logic [31:0] value;
  payload_t ray;
  hit_rec_t hit;

  #(RESET_SKEW);
  u_apb.allow_drop = 1;
  rst_n = 1'b0;
  reset_edge = cycle + 1;
  $display("%s: i_rst_n low at edge %0d only", name, reset_edge);

  // An access that holds the bus in this cycle delays the probe read by one cycle
  first_access = reset_edge + (psel === 1'b1 ? 2 : 1);

  u_source.clear();
  u_source1.clear();
  u_hit_source.clear();
  u_sink.set_default();
  u_hit_sink.set_always();
  u_memory.expect_idle = 1;
  ray = make_ray($urandom % N_CTX);
  hit = u_hit_source.make_hit($urandom % N_CTX, SHADER_W'($urandom));
  u_source.push(ray);
  u_hit_source.push(hit);
  fork
    u_apb.read(probe_addr, value, 0, 1);
  join_none
  @(posedge clk);
  #(RESET_SKEW);
  rst_n = 1'b1;
  u_source.wait_idle(10);
  u_hit_source.wait_idle(10);
  wait fork;
  u_apb.allow_drop = 0;

  // Probes in the first cycle after reset
  if (u_source.accepted[$] !== ray || u_source.accept_cycle[$] != reset_edge + 2 ||
      (u_source.accept_cycle.size() > 1 &&
       u_source.accept_cycle[u_source.accept_cycle.size()-2] > reset_edge))
    $fatal(1, "%s: the ray offered after the reset at edge %0d was accepted at edge %0d, expected %0d",
           name, reset_edge, u_source.accept_cycle[$], reset_edge + 2);
  if (u_hit_source.accepted[$] !== hit || u_hit_source.accept_cycle[$] != reset_edge + 3)
    $fatal(1, "%s: the hit offered after the reset at edge %0d was accepted at edge %0d, expected %0d",
           name, reset_edge, u_hit_source.accept_cycle[$], reset_edge + 3);
  if (u_apb.first_access_cycle != first_access || u_apb.last_access_cycle != reset_edge + 3 ||
      value !== probe_value)
    $fatal(1, "%s: the read of 0x%03h after the reset at edge %0d ran from cycle %0d to %0d and gave 0x%08h, expected %0d to %0d and 0x%08h",
           name, probe_addr, reset_edge, u_apb.first_access_cycle, u_apb.last_access_cycle, value,
           first_access, reset_edge + 3, probe_value);

  // Reset values, with only the two probes counted
  u_apb.read_check(REG_STATUS, 0, 32'h3FF);
  u_apb.read_check(REG_FREE_COUNT, N_SLOTS, 32'hFFF);
  u_apb.read_check(REG_HIT_HELD, 0);
  for (int c = 0; c < N_CTX; c++) begin
    u_apb.read_check(ctx_reg(c, REG_CTX_CFG), 0);
    u_apb.read_check(ctx_reg(c, REG_CTX_KEY), KEY_WORD_RESET);
    u_apb.read_check(ctx_reg(c, REG_CTX_OCC), 0);
  end
  u_apb.read_check(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 0);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 0);
  expect_count(name, REG_CNT_RAYS_IN, "CNT_RAYS_IN", 0);
  expect_count(name, REG_CNT_RAYS_DROPPED, "CNT_RAYS_DROPPED", 1);
  expect_count(name, REG_CNT_IN_STALL, "CNT_IN_STALL", 0);
  expect_count(name, REG_CNT_IN1_STALL, "CNT_IN1_STALL", 0);
  expect_count(name, REG_CNT_HITS_DROPPED, "CNT_HITS_DROPPED", 1);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);
  reset_tree_mirror();
endtask

// Random key mode and grid, then PORT as in owner, then ENABLE. A treelet-mode context owns
// entries 2c and 2c + 1.
task automatic one_edge_contexts(input int mask, output key_mode_e mode[N_CTX]);
  for (int c = 0; c < N_CTX; c++) begin
    mode[c] = KEY_ORIGIN;
    if (!mask[c]) continue;
    mode[c] = key_mode_e'($urandom % 3);
    random_keys(c, mode[c]);
    if (mode[c] == KEY_TREELET)
      for (int i = 2 * c; i < 2 * c + 2; i++) begin
        int low[3];
        for (int axis = 0; axis < 3; axis++) low[axis] = $urandom_range(0, 900);
        write_treelet_entry(i, c, low[0], low[1], low[2], low[0] + $urandom_range(0, 123),
                            low[1] + $urandom_range(0, 123), low[2] + $urandom_range(0, 123));
      end
    set_ctx_port(c, owner[c]);
    enable(c);
  end
endtask

// One register write of the kinds below, legal or refused as the rules for its target give.
// Context idle stays DISABLED and empty, saved may have finished its save, and every other
// context stays ACTIVE. Entries 8 to 15 are written only with idle as their owner.
task automatic one_edge_write(input int idle, input int saved, input key_mode_e mode[N_CTX],
                              output logic [APB_ADDR_W-1:0] addr, output logic [31:0] data,
                              output bit refused);
  int c, entry, kind;
  int others;
  others = 4'hF & ~(1 << idle) & ~(1 << saved);
  refused = 0;

  // Drawn first, because a case on $urandom may draw once per item
  kind = $urandom % 8;
  case (kind)
    0, 1: begin
      addr = ctx_reg(idle, REG_CTX_KEY);
      data = (32'($urandom_range(DIR_BITS_MIN, DIR_BITS_MAX)) << 4) | 32'($urandom % 3);
      if ($urandom % 5 == 0) begin
        data[1:0] = 2'd3;
        refused = 1;
      end
    end
    2, 3: begin
      addr = ctx_reg(idle, REG_CTX_CFG);
      data = 32'($urandom % 4);
    end
    4: begin
      entry = $urandom % 8;
      if (!idle_entry[entry] || $urandom % 2 == 0) begin
        addr = tree_reg(8 + entry, REG_TREE_LO);
        data = treelet_low_word(idle, $urandom % 1024, $urandom % 1024, $urandom % 1024);
        idle_entry[entry] = 1;
      end else begin
        addr = tree_reg(8 + entry, REG_TREE_HI);
        data = treelet_high_word($urandom % 2, $urandom % 1024, $urandom % 1024, $urandom % 1024);
      end
    end
    5: begin
      // A saving treelet-mode context may be disabled and empty by now, which would take its
      // grid write, so the idle context gets that one
      c = $urandom % N_CTX;
      if (c == saved && mode[c] == KEY_TREELET) c = idle;
      addr = ctx_reg(c, REG_CTX_EXP + 4 * APB_ADDR_W'($urandom % 4));
      if (addr[4:0] == 5'h04) data = 32'($urandom_range(0, 4));
      else data = 32'(-int'($urandom_range(0, 500))) & 32'hFF_FFFF;
      refused = others[c] && mode[c] == KEY_TREELET;
    end
    6: begin
      c = random_in(others | (1 << saved));
      addr = ctx_reg(c, REG_CTX_CFG);
      data = (32'(owner[c]) << CTX_CFG_PORT_BIT) | 32'($urandom % 2);
      if (c != saved && $urandom % 4 == 0) begin
        data ^= 32'(1) << CTX_CFG_PORT_BIT;
        refused = 1;
      end
    end
    default: begin
      addr = ctx_reg(random_in(others), REG_CTX_KEY);
      data = KEY_WORD_RESET;
      refused = 1;
    end
  endcase
endtask

// Traffic on both ray inputs and the hit input with a save and a restore running, then a
// reset at one edge placed against an APB write. Offset 0 puts the edge at the end of the
// write's decode cycle, 1 at its PREADY edge, and 2 and 3 one and two edges after that.
task automatic one_edge_round(input string name, input int round, input int offset);
  int order[N_CTX];
  int idle, saved, target, active, count;
  longint beats, hits;
  key_mode_e mode[N_CTX];
  payload_t records[$];
  logic [31:0] save_area, restore_area, data;
  logic [APB_ADDR_W-1:0] addr;
  bit refused;

  // Roles and owners, with both inputs owning an active context
  for (int c = 0; c < N_CTX; c++) order[c] = c;
  for (int i = N_CTX - 1; i > 0; i--) begin
    int j, swap;
    j = $urandom_range(0, i);
    swap = order[i];
    order[i] = order[j];
    order[j] = swap;
  end
  idle = order[0];
  saved = order[1];
  target = order[2];
  active = 4'hF & ~(1 << idle);
  do begin
    for (int c = 0; c < N_CTX; c++) owner[c] = $urandom % 2;
  end while ((owned_by(0) & active) == 0 || (owned_by(1) & active) == 0);
  one_edge_contexts(active, mode);
  foreach (idle_entry[i]) idle_entry[i] = 0;

  // Small batches and timeouts, so that packets and save bursts are under way at the reset
  reg_write(REG_THRESHOLD, $urandom_range(64, 256));
  reg_write(REG_TIMEOUT, $urandom_range(64, 400));
  reg_write(REG_PREFIX, $urandom_range(0, 6));
  hit_setup($urandom_range(16, 224), $urandom % 2 ? 0 : $urandom_range(50, 500));

  // Rays, hits and both engines
  beats = u_sink.beats;
  hits = u_hit_sink.beats;
  u_sink.set_random(70);
  u_hit_sink.set_random(60);
  u_scoreboard.bound_check = 0;
  count = $urandom_range(800, 1200);
  for (int i = 0; i < count; i++) begin
    u_source.push(make_ray(random_in(owned_by(0) & active), 10));
    u_source1.push(make_ray1(random_in(owned_by(1) & active)));
  end
  u_hit_source.send_random(1500, active);
  repeat ($urandom_range(400, 1000)) @(posedge clk);
  save_area = 32'h0010_0000 + 32'(round) * 32'h0002_0000;
  restore_area = save_area + 32'h0001_0000;
  fill_area(restore_area, 400, records);
  memory_setup(20, 60, 80, 10);
  expect_command(name, "SAVE", OP_SAVE, saved, save_area, 0, 0);
  expect_command(name, "RESTORE", OP_RESTORE, target, restore_area, 400, 0);
  repeat ($urandom_range(200, 700)) @(posedge clk);

  // Register writes in traffic
  repeat ($urandom_range(4, 10)) begin
    one_edge_write(idle, saved, mode, addr, data, refused);
    reg_write(addr, data, refused);
    repeat ($urandom_range(0, 30)) @(posedge clk);
  end

  // The write that the reset edge is placed against, with the restore still running
  expect_busy(name, 9, 1, "before the reset");
  one_edge_write(idle, saved, mode, addr, data, refused);
  if (u_source.backlog() == 0 || u_source1.backlog() == 0 || u_hit_source.backlog() == 0)
    $fatal(1, "%s: round %0d ran out of rays or hits before its reset", name, round);
  fork
    reg_write(addr, data, refused);
  join_none
  do @(negedge clk);
  while (!(psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && paddr === addr));
  repeat (offset) @(negedge clk);
  $display("%s: round %0d, %0d rays and %0d hits out, %0d write and %0d read bursts, write of 0x%08h to 0x%03h decoded at cycle %0d, reset %0d edges later",
           name, round, u_sink.beats - beats, u_hit_sink.beats - hits, u_memory.write_bursts,
           u_memory.read_bursts, data, addr, cycle + 1 - offset, offset);
  if (round % 2 == 0) one_edge_reset(name, ctx_reg(idle, REG_CTX_KEY), KEY_WORD_RESET);
  else one_edge_reset(name, ctx_reg(idle, REG_CTX_CFG), 0);
endtask

// One-edge resets: the directed case of a CTX_KEY and a PORT write on an idle block, then
// resets in traffic, then traffic checked to its end with a save and a restore
task automatic test_reset_one_edge();
  string name;
  int offsets[$];
  int saved, target, first_beat, first_hit;
  key_mode_e mode[N_CTX];
  payload_t rays[$], built[$];
  logic [31:0] save_area;
  bit error;
  name = "reset_one_edge";
  start_test(300_000);
  next_id1 = 16'h8000;

  // Directed case
  reg_write(ctx_reg(3, REG_CTX_KEY), 32'h52);
  reg_write(ctx_reg(3, REG_CTX_CFG), 32'h2);
  repeat (9) @(posedge clk);
  @(negedge clk);
  one_edge_reset(name, ctx_reg(3, REG_CTX_KEY), KEY_WORD_RESET);
  u_apb.read_check(ctx_reg(3, REG_CTX_KEY), KEY_WORD_RESET);
  u_apb.read_check(ctx_reg(3, REG_CTX_CFG), 0);
  u_apb.read_check(ctx_reg(3, REG_CTX_QUOTA), 32'h0800_0000);
  u_apb.read_check(REG_ID, ID_RELEASE);
  u_apb.read_check(REG_THRESHOLD, 1024);
  u_apb.read_check(REG_WATERMARK, 64);
  u_apb.read_check(REG_HIT_THRESHOLD, HIT_THRESHOLD_RESET);
  u_apb.read_check(REG_HIT_STATUS, 32'(HIT_HELD_MAX) << 8);
  u_apb.read_check(tree_reg(0, REG_TREE_LO), TREE_LO_RESET);

  // Every offset once, the rest drawn
  for (int i = 0; i < ONE_EDGE_ROUNDS; i++) offsets.push_back(i < 4 ? i : $urandom % 4);
  for (int i = ONE_EDGE_ROUNDS - 1; i > 0; i--) begin
    int j, swap;
    j = $urandom_range(0, i);
    swap = offsets[i];
    offsets[i] = offsets[j];
    offsets[j] = swap;
  end
  foreach (offsets[round]) one_edge_round(name, round, offsets[round]);

  // Traffic after the last reset, checked to its end
  random_owners();
  one_edge_contexts(4'hF, mode);
  hit_setup(96);
  u_scoreboard.bound_check = 1;
  first_beat = u_sink.received.size();
  first_hit = u_hit_sink.received.size();
  send_both(600);
  u_hit_source.send_random(500);
  dual_flush_and_drain();
  hit_flush_and_drain();
  if (u_sink.received.size() - first_beat != 1200)
    $fatal(1, "%s: %0d rays out after the last reset, expected 1200", name,
           u_sink.received.size() - first_beat);
  if (u_hit_sink.received.size() - first_hit != 500)
    $fatal(1, "%s: %0d hits out after the last reset, expected 500", name,
           u_hit_sink.received.size() - first_hit);
  check_packet_dest(name, first_beat);
  check_hit_dest(name, first_hit);

  // A save and a restore through memory
  u_scoreboard.bound_check = 0;
  saved = random_owned(0);
  target = random_in(4'hF & ~(1 << saved));
  save_area = 32'h0030_0000;
  send_context_rays(saved, 90, rays);
  memory_setup(20, 40, 80, 10);
  clear_bus_log();
  expect_command(name, "SAVE", OP_SAVE, saved, save_area, 0, 0);
  wait_save_end(saved, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR after the last reset", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 90);
  check_burst_run(name, 1, 0, bus_writes.size() - 1, save_area, 90 * RECORD_BYTES);
  foreach (rays[i]) built.push_back(as_built(rays[i]));
  check_area(name, save_area, 90, built);
  expect_command(name, "RESTORE", OP_RESTORE, target, save_area, 90, 0);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR after the last reset", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 90);
  check_burst_run(name, 0, 0, bus_reads.size() - 1, save_area, 90 * RECORD_BYTES);
  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, rays, target, 0, 90);
endtask
