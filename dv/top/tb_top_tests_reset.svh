// Top-level tests of resets that are low at one rising edge only

localparam logic [31:0] KEY_WORD_RESET = 32'h30;
localparam int ONE_EDGE_ROUNDS = 6;

// TREE_LO of entry 8 + i written in this round, with the idle context as owner
bit idle_entry[8];

// Registers with a reset value, as the register tables give them. ID and CONFIG are
// constants, CTRL and CMD store nothing and 0x260 is a reserved word, so they are left out.
// A written register gets a value other than its reset value before every reset.
typedef struct {
  string name;
  logic [APB_ADDR_W-1:0] addr;
  logic [31:0] value;
  bit written;
} register_reset_t;

register_reset_t reset_values[$];

// Value of each register just before a reset, where the models or the observation points
// know it, and how many resets found each register away from its reset value
logic [31:0] value_before[int];
int resets_away[int];
int readbacks, readbacks_away;

function automatic void add_reset_value(input string name, input int addr, input logic [31:0] value,
                                        input bit written);
  register_reset_t entry;
  entry.name = name;
  entry.addr = APB_ADDR_W'(addr);
  entry.value = value;
  entry.written = written;
  reset_values.push_back(entry);
endfunction

function automatic void build_reset_values();
  string ctx_names[8] = '{"CTX_CFG", "CTX_EXP", "CTX_BASE_X", "CTX_BASE_Y", "CTX_BASE_Z",
                          "CTX_QUOTA", "CTX_OCC", "CTX_KEY"};
  logic [31:0] ctx_values[8] = '{0, 0, 0, 0, 0, 32'h0800_0000, 0, 32'h30};
  bit ctx_written[8] = '{0, 1, 1, 1, 1, 1, 0, 1};
  string counter_names[27] = '{
      "CNT_RAYS_IN", "CNT_RAYS_OUT", "CNT_PACKETS", "CNT_FULL_PACKETS", "CNT_RAYS_DROPPED",
      "CNT_NAN_RAYS", "CNT_CLOSE_FILL", "CNT_CLOSE_MARKER", "CNT_CLOSE_TIMEOUT",
      "CNT_CLOSE_PRESSURE", "CNT_CLOSE_STANDING", "CNT_IN_STALL", "CNT_OUT_STALL",
      "CNT_RAYS_SAVED", "CNT_RAYS_RESTORED", "CNT_HITS_IN", "CNT_HITS_OUT", "CNT_HIT_PACKETS",
      "CNT_HITS_DROPPED", "CNT_HIT_CLOSE_FILL", "CNT_HIT_CLOSE_FLUSH", "CNT_HIT_CLOSE_STANDING",
      "CNT_HIT_CLOSE_BINS", "CNT_HIT_CLOSE_TIMEOUT", "CNT_HIT_OUT_STALL", "CNT_RAYS_IN1",
      "CNT_IN1_STALL"};
  int counter_addr[27] = '{
      'h200, 'h204, 'h208, 'h20C, 'h210, 'h214, 'h218, 'h21C, 'h220, 'h224, 'h228, 'h22C, 'h230,
      'h234, 'h238, 'h240, 'h244, 'h248, 'h24C, 'h250, 'h254, 'h258, 'h25C, 'h264, 'h268, 'h26C,
      'h270};
  reset_values.delete();
  add_reset_value("THRESHOLD", 'h008, 1024, 1);
  add_reset_value("TIMEOUT", 'h00C, 0, 1);
  add_reset_value("WATERMARK", 'h010, 64, 1);
  add_reset_value("PREFIX", 'h014, 0, 1);
  add_reset_value("HIT_THRESHOLD", 'h018, 128, 1);
  add_reset_value("HIT_TIMEOUT", 'h01C, 0, 1);
  add_reset_value("SAVE_ADDR", 'h024, 0, 1);
  add_reset_value("RESTORE_ADDR", 'h028, 0, 1);
  add_reset_value("RESTORE_COUNT", 'h02C, 0, 1);
  add_reset_value("SAVE_RECORDS", 'h030, 0, 0);
  add_reset_value("RESTORE_RECORDS", 'h034, 0, 0);
  add_reset_value("STATUS", 'h040, 0, 0);
  add_reset_value("IRQ_STATUS", 'h044, 0, 0);
  add_reset_value("IRQ_ENABLE", 'h048, 0, 1);
  add_reset_value("FREE_COUNT", 'h04C, 2048, 0);
  add_reset_value("HIT_STATUS", 'h050, 224 << 8, 0);
  add_reset_value("HIT_HELD", 'h054, 0, 0);
  for (int c = 0; c < N_CTX; c++)
    for (int r = 0; r < 8; r++)
      add_reset_value($sformatf("%s[%0d]", ctx_names[r], c), 'h100 + 'h20 * c + 4 * r, ctx_values[r],
                      ctx_written[r]);
  foreach (counter_names[i]) add_reset_value(counter_names[i], counter_addr[i], 0, 0);
  for (int i = 0; i < N_TREELETS; i++) begin
    add_reset_value($sformatf("TREE_LO[%0d]", i), 'h300 + 8 * i, 32'h3FFF_FFFF, 1);
    add_reset_value($sformatf("TREE_HI[%0d]", i), 'h304 + 8 * i, 0, 1);
  end
endfunction

// Register values from the models, taken before the reset edge. A counter only grows until the
// reset, so its count then is a lower bound of its count at the edge. Of IRQ_STATUS the model
// knows CMD_ERROR, and of SAVE_RECORDS only the value between saves.
function automatic void models_before_reset();
  value_before.delete();
  foreach (reset_values[i]) begin
    logic [APB_ADDR_W-1:0] a;
    int c;
    a = reset_values[i].addr;
    c = (int'(a) - int'(REG_CTX_BASE)) / REG_CTX_STRIDE;
    if (u_scoreboard.ray_counter(a)) value_before[a] = 32'(u_scoreboard.counter_count(a));
    else if (a == REG_HIT_THRESHOLD) value_before[a] = 32'(u_hit_scoreboard.threshold_value);
    else if (a == REG_HIT_TIMEOUT) value_before[a] = 32'(u_hit_scoreboard.timeout_value);
    else if (a == REG_CNT_HITS_IN) value_before[a] = 32'(u_hit_scoreboard.count_in);
    else if (a == REG_CNT_HITS_OUT) value_before[a] = 32'(u_hit_scoreboard.count_out);
    else if (a == REG_CNT_HIT_PACKETS) value_before[a] = 32'(u_hit_scoreboard.count_packets);
    else if (a == REG_CNT_HITS_DROPPED) value_before[a] = 32'(u_hit_scoreboard.count_dropped);
    else if (a == REG_CNT_HIT_OUT_STALL) value_before[a] = 32'(u_hit_scoreboard.count_out_stall);
    else if (a == REG_CNT_HIT_CLOSE_FILL)
      value_before[a] = 32'(u_hit_scoreboard.count_close[HIT_CLOSE_FILL]);
    else if (a == REG_CNT_HIT_CLOSE_FLUSH)
      value_before[a] = 32'(u_hit_scoreboard.count_close[HIT_CLOSE_FLUSH]);
    else if (a == REG_CNT_HIT_CLOSE_STANDING)
      value_before[a] = 32'(u_hit_scoreboard.count_close[HIT_CLOSE_STANDING]);
    else if (a == REG_CNT_HIT_CLOSE_BINS)
      value_before[a] = 32'(u_hit_scoreboard.count_close[HIT_CLOSE_BINS]);
    else if (a == REG_CNT_HIT_CLOSE_TIMEOUT)
      value_before[a] = 32'(u_hit_scoreboard.count_close[HIT_CLOSE_TIMEOUT]);
    else if (a == REG_SAVE_RECORDS) begin
      if (u_scoreboard.save_records_known) value_before[a] = 32'(u_scoreboard.save_records_value);
    end else if (a == REG_RESTORE_RECORDS)
      value_before[a] = 32'(u_scoreboard.restore_records_known ?
                            u_scoreboard.restore_records_value : u_scoreboard.restore_taken);
    else if (a == REG_IRQ_STATUS) value_before[a] = 32'(u_scoreboard.cmd_error) << IRQ_CMD_ERROR;
    else if (a inside {REG_THRESHOLD, REG_TIMEOUT, REG_WATERMARK, REG_PREFIX, REG_SAVE_ADDR,
                       REG_RESTORE_ADDR, REG_RESTORE_COUNT, REG_IRQ_ENABLE} ||
             u_scoreboard.tree_register(a))
      value_before[a] = u_scoreboard.stored(a);
    else if (c >= 0 && c < N_CTX && a[4:0] != 5'h18 && a >= REG_CTX_BASE)
      value_before[a] = u_scoreboard.stored(a);
  end
endfunction

// Registers that follow the state of the block, from the observation points in the cycle
// after the reset edge, which the reset clears at its end
function automatic void points_before_reset();
  logic [31:0] status, held;
  status = 0;
  held = 0;
  for (int c = 0; c < N_CTX; c++) begin
    status[2*c+:2] = 2'(u_dut.ctx_state[c]);
    held[8*c+:8] = u_dut.hits_held[c];
    value_before[ctx_reg(c, REG_CTX_OCC)] = 32'(u_dut.occupancy[c]);
  end
  value_before[REG_STATUS] = status;
  value_before[REG_HIT_HELD] = held;
  value_before[REG_FREE_COUNT] = 32'(u_dut.free_count);
  value_before[REG_HIT_STATUS] = {16'd0, 8'(u_dut.hit_free_entries), 8'(u_dut.hit_open_count)};
endfunction

// Every register with a reset value, read against it. The ray and the hit of the probe add one
// drop each and set RAY_DROPPED.
task automatic reset_readback(input string name, input longint reset_edge);
  int away;
  string unchanged;
  away = 0;
  unchanged = "";
  foreach (reset_values[i]) begin
    logic [APB_ADDR_W-1:0] a;
    logic [31:0] expected, value;
    bit known;
    a = reset_values[i].addr;
    expected = reset_values[i].value;
    if (a == 'h044) expected = 32'h0000_1000;
    if (a == 'h210 || a == 'h24C) expected = 1;
    reg_read(a, value);
    known = value_before.exists(a);
    if (value !== expected)
      $fatal(1, "%s: %s (0x%03h) reads 0x%08h after the reset at edge %0d, expected its reset value 0x%08h (0x%08h before the reset)",
             name, reset_values[i].name, a, value, reset_edge, expected,
             known ? value_before[a] : 32'hx);

    // A readback can fail only where the register held another value before the reset
    if (known && value_before[a] != reset_values[i].value) begin
      away++;
      resets_away[a] = resets_away.exists(a) ? resets_away[a] + 1 : 1;
    end else if (reset_values[i].written) begin
      $fatal(1, "testbench: %s held its reset value 0x%08h before the reset at edge %0d, so its readback could not fail",
             reset_values[i].name, reset_values[i].value, reset_edge);
    end else begin
      unchanged = {unchanged, " ", reset_values[i].name};
    end
  end
  readbacks += reset_values.size();
  readbacks_away += away;
  $display("%s: %0d registers read back at their reset values after the reset at edge %0d, %0d of them held another value before it, and these held the reset value or one the models do not know:%s",
           name, reset_values.size(), reset_edge, away, unchanged);

  // IRQ_ENABLE is 0 again, so o_irq stays low with RAY_DROPPED set
  if (irq !== 1'b0)
    $fatal(1, "%s: o_irq is high after the reset at edge %0d with IRQ_ENABLE read as 0", name,
           reset_edge);
endtask

// Every register must have been found away from its reset value by at least one reset
task automatic check_readbacks_armed(input string name);
  string never;
  never = "";
  foreach (reset_values[i])
    if (!resets_away.exists(reset_values[i].addr)) never = {never, " ", reset_values[i].name};
  $display("%s: %0d readbacks after resets, %0d of a register that held another value before the reset",
           name, readbacks, readbacks_away);
  if (never != "")
    $fatal(1, "%s: no reset found these registers away from their reset values, so their readbacks checked nothing:%s",
           name, never);
endtask

function automatic int random_in(input int mask);
  int c;
  do c = $urandom % N_CTX; while (!mask[c]);
  return c;
endfunction

// Reset sampled low at the next rising edge only, so the caller is just past a falling edge.
// A ray on input 0, a hit and an APB read of probe_addr are offered in the first cycle after
// it, and then every register must read its reset value.
task automatic one_edge_reset(input string name, input logic [APB_ADDR_W-1:0] probe_addr,
                              input logic [31:0] probe_value);
  longint reset_edge;
  logic [31:0] value;
  payload_t ray;
  hit_rec_t hit;
  bit bus_held;

  #(RESET_SKEW);
  u_apb.allow_drop = 1;
  models_before_reset();
  rst_n = 1'b0;
  reset_edge = cycle + 1;
  bus_held = psel === 1'b1;
  $display("%s: i_rst_n low at edge %0d only", name, reset_edge);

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
  points_before_reset();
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

  // Stimulus, not the block: the read's access phase starts in the first cycle after the
  // reset, or in the second when an access still held the bus at the reset edge
  if (u_apb.first_access_cycle != reset_edge + (bus_held ? 2 : 1))
    $fatal(1, "testbench: the read of 0x%03h after the reset at edge %0d started its access phase in cycle %0d, expected %0d",
           probe_addr, reset_edge, u_apb.first_access_cycle, reset_edge + (bus_held ? 2 : 1));

  // Either way the block decodes it in the second cycle and sets PREADY in the third
  if (u_apb.last_access_cycle != reset_edge + 3 || value !== probe_value)
    $fatal(1, "%s: the read of 0x%03h after the reset at edge %0d, access phase from cycle %0d, had PREADY in cycle %0d and gave 0x%08h, expected cycle %0d and 0x%08h",
           name, probe_addr, reset_edge, u_apb.first_access_cycle, u_apb.last_access_cycle, value,
           reset_edge + 3, probe_value);

  reset_readback(name, reset_edge);
  reg_write(REG_IRQ_STATUS, 32'(1) << IRQ_RAY_DROPPED);
  reset_tree_mirror();
endtask

// Grid and CTX_KEY of a context that is DISABLED and empty, none of them at its reset value
task automatic one_edge_keys(input int c, input key_mode_e mode);
  int exponent, span, bits;
  logic [31:0] key_word;
  exponent = $urandom_range(1, 4);
  span = 2000 >> exponent;
  do bits = $urandom_range(DIR_BITS_MIN, DIR_BITS_MAX); while (mode == KEY_ORIGIN && bits == 3);
  reg_write(ctx_reg(c, REG_CTX_EXP), 32'(exponent));
  for (int axis = 0; axis < 3; axis++)
    reg_write(ctx_reg(c, REG_CTX_BASE_X + APB_ADDR_W'(4 * axis)),
              32'(-int'($urandom_range(1, span))) & 32'hFF_FFFF);
  key_word = (32'(bits) << 4) | 32'(mode);
  reg_write(ctx_reg(c, REG_CTX_KEY), key_word);
  u_apb.read_check(ctx_reg(c, REG_CTX_KEY), key_word);
endtask

// Starts a write and returns just past the falling edge before the edge at which a one-edge
// reset is to fall: the end of the write's decode cycle for offset 0, its PREADY edge for 1,
// and one edge later for each step above that. The write runs on, and one_edge_reset waits
// for it.
task automatic write_to_reset_edge(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                   input bit refused, input int offset, output longint decode);
  fork
    reg_write(addr, data, refused);
  join_none
  do @(negedge clk);
  while (!(psel === 1'b1 && penable === 1'b1 && pwrite === 1'b1 && paddr === addr));
  decode = cycle + 1;
  repeat (offset) @(negedge clk);
endtask

// Random key mode and grid, then PORT as in owner, then ENABLE. A treelet-mode context owns
// entries 2c and 2c + 1.
task automatic one_edge_contexts(input int mask, output key_mode_e mode[N_CTX]);
  for (int c = 0; c < N_CTX; c++) begin
    mode[c] = KEY_ORIGIN;
    if (!mask[c]) continue;
    mode[c] = key_mode_e'($urandom % 3);
    one_edge_keys(c, mode[c]);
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

// HIT_THRESHOLD from 16 to 224, other than its reset value
function automatic int random_hit_threshold();
  int value;
  do value = $urandom_range(16, 224); while (value == 128);
  return value;
endfunction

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
      if (data == KEY_WORD_RESET) data[1:0] = 2'(KEY_DIRECTION);
      if ($urandom % 5 == 0) begin
        data[1:0] = 2'd3;
        refused = 1;
      end
    end
    2, 3: begin
      addr = ctx_reg(idle, REG_CTX_CFG);
      data = 32'($urandom_range(1, 3));
    end
    4: begin
      entry = $urandom % 8;
      if (!idle_entry[entry] || $urandom % 2 == 0) begin
        addr = tree_reg(8 + entry, REG_TREE_LO);
        data = treelet_low_word(idle, $urandom % 1023, $urandom % 1024, $urandom % 1024);
        idle_entry[entry] = 1;
      end else begin
        addr = tree_reg(8 + entry, REG_TREE_HI);
        data = treelet_high_word($urandom % 2, $urandom_range(1, 1023), $urandom % 1024,
                                 $urandom % 1024);
      end
    end
    5: begin
      // A saving treelet-mode context may be disabled and empty by now, which would take its
      // grid write, so the idle context gets that one
      c = $urandom % N_CTX;
      if (c == saved && mode[c] == KEY_TREELET) c = idle;
      addr = ctx_reg(c, REG_CTX_EXP + 4 * APB_ADDR_W'($urandom % 4));
      if (addr[4:0] == 5'h04) data = 32'($urandom_range(1, 4));
      else data = 32'(-int'($urandom_range(1, 500))) & 32'hFF_FFFF;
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
  longint beats, hits, decode;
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

  // Every register that the reset must clear gets another value first. Entries 0 to 7 go to
  // their contexts and 8 to 15 to the idle context, all disabled, and the treelet-mode
  // contexts then enable their own.
  for (int i = 0; i < N_TREELETS; i++) begin
    reg_write(tree_reg(i, REG_TREE_LO),
              treelet_low_word(i < 8 ? i / 2 : idle, $urandom % 1023, $urandom % 1024,
                               $urandom % 1024));
    reg_write(tree_reg(i, REG_TREE_HI),
              treelet_high_word(0, $urandom_range(1, 1023), $urandom % 1024, $urandom % 1024));
  end
  for (int c = 0; c < N_CTX; c++)
    reg_write(ctx_reg(c, REG_CTX_QUOTA), quota($urandom_range(0, 32), $urandom_range(1024, 2047)));
  one_edge_keys(idle, key_mode_e'($urandom % 3));
  reg_write(ctx_reg(idle, REG_CTX_CFG), 32'($urandom_range(1, 3)));
  reg_write(REG_WATERMARK, $urandom_range(16, 63) + ($urandom % 2) * 64);
  reg_write(REG_IRQ_ENABLE, (32'(1) << IRQ_RAY_DROPPED) | (32'($urandom) & 32'h1_FFFF));
  one_edge_contexts(active, mode);
  foreach (idle_entry[i]) idle_entry[i] = 0;

  // Small batches and timeouts, so that packets and save bursts are under way at the reset.
  // A hit timeout far beyond the round stands for the timeout off, whose value 0 is the reset
  // value.
  reg_write(REG_THRESHOLD, $urandom_range(64, 256));
  reg_write(REG_TIMEOUT, $urandom_range(64, 400));
  reg_write(REG_PREFIX, $urandom_range(1, 6));
  hit_setup(random_hit_threshold(), $urandom % 2 ? 60_000 : $urandom_range(50, 500));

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
  expect_command(name, "SAVE of the idle context", OP_SAVE, idle, save_area, 0, 1);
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
  write_to_reset_edge(addr, data, refused, offset, decode);
  $display("%s: round %0d, %0d rays and %0d hits out, %0d write and %0d read bursts, write of 0x%08h to 0x%03h decoded at cycle %0d, reset %0d edges later",
           name, round, u_sink.beats - beats, u_hit_sink.beats - hits, u_memory.write_bursts,
           u_memory.read_bursts, data, addr, decode, offset);
  if (round % 2 == 0) one_edge_reset(name, ctx_reg(idle, REG_CTX_KEY), KEY_WORD_RESET);
  else one_edge_reset(name, ctx_reg(idle, REG_CTX_CFG), 0);
endtask

// Directed case: every register away from its reset value, contexts 0 to 2 holding rays and
// hits in their open batches, and a CTX_KEY and a PORT write to the idle context 3 just
// before the reset. The traffic before that makes every counter non-zero, because the
// rounds in traffic reach some causes only now and then.
task automatic one_edge_directed(input string name);
  payload_t ray, rays[$];
  bit error;

  // Grids, keys, quotas and treelet entries, context 1 in treelet mode on input 1
  for (int i = 0; i < N_TREELETS; i++) begin
    reg_write(tree_reg(i, REG_TREE_LO),
              treelet_low_word(i % N_CTX, $urandom % 600, $urandom % 600, $urandom % 600));
    reg_write(tree_reg(i, REG_TREE_HI),
              treelet_high_word(i % N_CTX == 1, $urandom_range(600, 1023),
                                $urandom_range(600, 1023), $urandom_range(600, 1023)));
  end
  one_edge_keys(0, KEY_DIRECTION);
  one_edge_keys(1, KEY_TREELET);
  one_edge_keys(2, KEY_ORIGIN);
  one_edge_keys(3, KEY_ORIGIN);
  for (int c = 0; c < N_CTX; c++) reg_write(ctx_reg(c, REG_CTX_QUOTA), quota(8 * (c + 1), 2000 + c));
  set_ctx_port(1, 1);
  for (int c = 0; c < 3; c++) enable(c);
  u_scoreboard.bound_check = 0;
  u_sink.set_random(70);
  u_hit_sink.set_random(60);

  // Batches closed by FILL and by TIMEOUT
  reg_write(REG_THRESHOLD, 64);
  for (int i = 0; i < 64; i++) u_source.push(make_ray(2));
  drain(20_000);
  reg_write(REG_THRESHOLD, 1024);
  reg_write(REG_TIMEOUT, 100);
  for (int i = 0; i < 4; i++) u_source.push(make_ray(2));
  drain(20_000);
  reg_write(REG_TIMEOUT, 0);

  // A full packet, closed by a flush
  for (int i = 0; i < 20; i++) begin
    ray = make_ray(2);
    for (int axis = 0; axis < 3; axis++) ray.data[32*(LANE_DIR_X+axis)+31] = 1'b0;
    u_source.push(ray);
  end
  flush_and_drain(20_000);

  // Store pressure, as every free count is at or below WATERMARK 2048
  reg_write(REG_WATERMARK, 2048);
  for (int i = 0; i < 4; i++) u_source.push(make_ray(2));
  drain(20_000);
  reg_write(REG_WATERMARK, 100);

  // Hit hand-overs by FILL, by BINS with 33 keys, by FLUSH and by TIMEOUT
  hit_setup(16);
  u_hit_source.send_random(16, 4'b0111);
  hit_drain(20_000);
  hit_setup(224);
  for (int i = 0; i < 33; i++)
    u_hit_source.push(u_hit_source.make_hit(i % 3, SHADER_W'(i)));
  hit_flush_and_drain(20_000);
  hit_setup(200, 30);
  u_hit_source.send_random(3, 4'b0111);
  hit_drain(20_000);

  // A save of context 0 with hits of it in the open batch, which go by STANDING
  hit_setup(200);
  for (int i = 0; i < 5; i++) u_hit_source.push(u_hit_source.make_hit(0, SHADER_W'(i)));
  u_hit_source.wait_idle(2_000);
  send_context_rays(0, 10, rays);
  memory_setup(20, 40, 80, 10);
  expect_command(name, "SAVE of context 0", OP_SAVE, 0, 32'h0030_0000, 0, 0);
  wait_save_end(0, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR in the directed case", name);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", 10);
  enable(0);

  // A restore into context 2
  fill_area(32'h0031_0000, 8, rays);
  expect_command(name, "RESTORE into context 2", OP_RESTORE, 2, 32'h0031_0000, 8, 0);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR in the directed case", name);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", 8);
  flush_and_drain(20_000);

  // The rest of the registers
  reg_write(REG_THRESHOLD, 1000);
  reg_write(REG_TIMEOUT, 60_000);
  reg_write(REG_PREFIX, 5);
  hit_setup(200, 60_000);
  reg_write(REG_IRQ_ENABLE, 32'h0001_FFFF);
  reg_write(REG_RESTORE_ADDR, 32'h0050_0000);
  reg_write(REG_RESTORE_COUNT, 77);
  expect_command(name, "SAVE of the disabled context 3", OP_SAVE, 3, 32'h0040_0000, 0, 1);

  // Rays and hits that stay inside, a NaN ray, and a ray and a hit of context 3 to drop
  for (int i = 0; i < 40; i++) begin
    u_source.push(make_ray(i % 2 == 0 ? 0 : 2));
    u_source1.push(make_ray1(1));
  end
  ray = make_ray(2);
  ray.data[32*LANE_TMAX+:32] = 32'h7FC0_0000;
  u_source.push(ray);
  u_source.push(make_ray(3));
  u_hit_source.send_random(40, 4'b0111);
  u_hit_source.push(u_hit_source.make_hit(3, SHADER_W'($urandom)));
  u_source.wait_idle(2_000);
  u_source1.wait_idle(2_000);
  u_hit_source.wait_idle(2_000);
  repeat (40) @(posedge clk);

  reg_write(ctx_reg(3, REG_CTX_KEY), 32'h52);
  reg_write(ctx_reg(3, REG_CTX_CFG), 32'h2);
  repeat (9) @(posedge clk);
  @(negedge clk);
  one_edge_reset(name, ctx_reg(3, REG_CTX_KEY), KEY_WORD_RESET);
endtask

// One-edge resets: the directed case, then resets in traffic, then traffic checked to its end
// with a save and a restore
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
  build_reset_values();
  one_edge_directed(name);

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
  check_readbacks_armed(name);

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

// Handshake ports high at a reset edge

localparam int PORT_RAY_TREADY = 0;
localparam int PORT_RAY1_TREADY = 1;
localparam int PORT_PKT_TVALID = 2;
localparam int PORT_PKT_TLAST = 3;
localparam int PORT_PREADY = 4;
localparam int PORT_PSLVERR = 5;
localparam int PORT_IRQ = 6;
localparam int PORT_AWVALID = 7;
localparam int PORT_WVALID = 8;
localparam int PORT_BREADY = 9;
localparam int PORT_ARVALID = 10;
localparam int PORT_RREADY = 11;
localparam int PORT_HIT_TREADY = 12;
localparam int PORT_HITPKT_TVALID = 13;
localparam int PORT_HITPKT_TLAST = 14;

// Groups that can be high together, one reset round each
localparam int GROUP_STREAMS = 0;
localparam int GROUP_APB = 1;
localparam int GROUP_SAVE = 2;
localparam int GROUP_RESTORE = 3;
localparam int N_GROUPS = 4;

localparam longint PORTS_WAIT_LIMIT = 30_000;

function automatic logic [N_HANDSHAKE-1:0] group_ports(input int group);
  logic [N_HANDSHAKE-1:0] ports;
  ports = '0;
  case (group)
    GROUP_STREAMS: begin
      ports[PORT_RAY_TREADY] = 1;
      ports[PORT_RAY1_TREADY] = 1;
      ports[PORT_PKT_TVALID] = 1;
      ports[PORT_PKT_TLAST] = 1;
      ports[PORT_IRQ] = 1;
      ports[PORT_HIT_TREADY] = 1;
      ports[PORT_HITPKT_TVALID] = 1;
      ports[PORT_HITPKT_TLAST] = 1;
    end
    GROUP_APB: begin
      ports[PORT_PREADY] = 1;
      ports[PORT_PSLVERR] = 1;
    end
    GROUP_SAVE: begin
      ports[PORT_AWVALID] = 1;
      ports[PORT_WVALID] = 1;
      ports[PORT_BREADY] = 1;
    end
    default: begin
      ports[PORT_ARVALID] = 1;
      ports[PORT_RREADY] = 1;
    end
  endcase
  return ports;
endfunction

function automatic string group_name(input int group);
  case (group)
    GROUP_STREAMS: return "streams";
    GROUP_APB: return "APB error";
    GROUP_SAVE: return "save";
    default: return "restore";
  endcase
endfunction

// Ports seen high in the cycle before a reset edge
bit port_tested[N_HANDSHAKE];

// While set, each sink stops for good at the first last beat that it holds back
bit stop_at_last = 0;

// Waits for a falling edge with every port of the group high and lowers i_rst_n just after
// it, for edges rising edges. Every port must be low after each of those edges. BREADY,
// RREADY and o_hit_tready must still be low in the second cycle after reset and high in the
// third, where both ray inputs must be ready.
task automatic ports_reset(input string name, input int round, input int group, input int edges);
  logic [N_HANDSHAKE-1:0] wanted, prior, now;
  longint start, reset_edge, release_edge;
  wanted = group_ports(group);

  start = cycle;
  do begin
    @(negedge clk);
    if (stop_at_last) begin
      if (pkt_tvalid === 1'b1 && pkt_tlast === 1'b1 && pkt_tready !== 1'b1) u_sink.set_never();
      if (hitpkt_tvalid === 1'b1 && hitpkt_tlast === 1'b1 && hitpkt_tready !== 1'b1)
        u_hit_sink.set_never();
    end
    prior = handshake_ports();
    if (cycle - start > PORTS_WAIT_LIMIT)
      $fatal(1, "testbench: %s round %0d (%s) waited %0d cycles and never had these ports high: %s",
             name, round, group_name(group), PORTS_WAIT_LIMIT, port_names(wanted & ~prior));
  end while ((prior & wanted) !== wanted);

  #(RESET_SKEW);
  rst_n = 1'b0;
  reset_edge = cycle + 1;
  release_edge = reset_edge + edges;
  stop_at_last = 0;
  u_apb.allow_drop = 1;
  for (int i = 0; i < N_HANDSHAKE; i++) if (prior[i] === 1'b1) port_tested[i] = 1;
  $display("%s: round %0d (%s), i_rst_n low at edges %0d to %0d, high before edge %0d: %s", name,
           round, group_name(group), reset_edge, release_edge - 1, reset_edge, port_names(prior));

  u_source.clear();
  u_source1.clear();
  u_hit_source.clear();
  u_sink.set_default();
  u_hit_sink.set_always();
  u_memory.expect_idle = 1;

  // In reset and in the first cycle after it
  for (longint e = reset_edge; e < release_edge; e++) begin
    @(posedge clk);
    if (e == release_edge - 1) begin
      #(RESET_SKEW);
      rst_n = 1'b1;
    end
    @(negedge clk);
    now = handshake_ports();
    if (now !== '0)
      $fatal(1, "%s: round %0d (%s), %s not low after edge %0d, with i_rst_n low at edges %0d to %0d (high before edge %0d: %s)",
             name, round, group_name(group), port_names(now), e, reset_edge, release_edge - 1,
             reset_edge, port_names(prior));
  end

  // Second and third cycles after reset
  for (int step = 2; step <= 3; step++) begin
    bit late;
    @(negedge clk);
    now = handshake_ports();
    late = step == 3;
    if (now[PORT_RAY_TREADY] !== 1'b1 || now[PORT_RAY1_TREADY] !== 1'b1 ||
        now[PORT_HIT_TREADY] !== late || now[PORT_BREADY] !== late || now[PORT_RREADY] !== late)
      $fatal(1, "%s: round %0d (%s), cycle %0d after the reset released at edge %0d has TREADY %b%b, o_hit_tready %b, BREADY %b, RREADY %b, expected 11 and %0d",
             name, round, group_name(group), step, release_edge, now[PORT_RAY1_TREADY],
             now[PORT_RAY_TREADY], now[PORT_HIT_TREADY], now[PORT_BREADY], now[PORT_RREADY],
             late);
  end
  u_apb.allow_drop = 0;
endtask

// Contexts enabled with random owners, then rays on both inputs and hits run to their end
task automatic ports_traffic(input string name);
  int first_beat, first_hit, rays, hits;
  random_owners();
  for (int c = 0; c < N_CTX; c++) begin
    random_configuration(c);
    set_ctx_port(c, owner[c]);
    enable(c);
  end
  hit_setup(random_hit_threshold());
  u_scoreboard.bound_check = 1;
  first_beat = u_sink.received.size();
  first_hit = u_hit_sink.received.size();
  rays = $urandom_range(100, 300);
  hits = $urandom_range(100, 300);
  send_both(rays);
  u_hit_source.send_random(hits);
  dual_flush_and_drain();
  hit_flush_and_drain();
  if (u_sink.received.size() - first_beat != 2 * rays)
    $fatal(1, "%s: %0d rays out after the reset, expected %0d", name,
           u_sink.received.size() - first_beat, 2 * rays);
  if (u_hit_sink.received.size() - first_hit != hits)
    $fatal(1, "%s: %0d hits out after the reset, expected %0d", name,
           u_hit_sink.received.size() - first_hit, hits);
  check_packet_dest(name, first_beat);
  check_hit_dest(name, first_hit);
  u_scoreboard.bound_check = 0;
endtask

// A save of a context of input 0 and its restore into another context, checked in memory and
// at the output
task automatic ports_save_restore(input string name, input int round);
  int saved, target, count;
  payload_t rays[$], built[$];
  logic [31:0] save_area;
  bit error;
  saved = random_owned(0);
  target = random_in(4'hF & ~(1 << saved));
  save_area = 32'h0060_0000 + 32'(round) * 32'h0001_0000;
  count = $urandom_range(20, 90);
  send_context_rays(saved, count, rays);
  memory_setup(20, 40, 80, 10);
  clear_bus_log();
  expect_command(name, "SAVE after the reset", OP_SAVE, saved, save_area, 0, 0);
  wait_save_end(saved, 20_000, error);
  if (error) $fatal(1, "%s: SAVE_ERROR after the reset of round %0d", name, round);
  expect_count(name, REG_SAVE_RECORDS, "SAVE_RECORDS", count);
  check_burst_run(name, 1, 0, bus_writes.size() - 1, save_area, count * RECORD_BYTES);
  foreach (rays[i]) built.push_back(as_built(rays[i]));
  check_area(name, save_area, count, built);
  expect_command(name, "RESTORE after the reset", OP_RESTORE, target, save_area, count, 0);
  wait_restore_end(20_000, error);
  if (error) $fatal(1, "%s: RESTORE_ERROR after the reset of round %0d", name, round);
  expect_count(name, REG_RESTORE_RECORDS, "RESTORE_RECORDS", count);
  check_burst_run(name, 0, 0, bus_reads.size() - 1, save_area, count * RECORD_BYTES);
  command(OP_FLUSH, 0);
  drain(20_000);
  check_record_output(name, rays, target, 0, count);
  u_memory.expect_idle = 1;

  // The save left its context disabled
  enable(saved);
endtask

// Streams: one context is disabled for a refused SAVE, which sets CMD_ERROR under
// IRQ_ENABLE. The others take rays on both inputs and hits, and each sink then stops at a
// last beat. The inputs must still drain into the store, so every ray goes into one batch
// that the timeout closes after the last ray, because a third batch would wait for the sort
// memory behind the stalled output. Hits use few shader IDs, so the open hit batch never
// runs out of bins while the drain is held.
task automatic ports_streams(input string name, input int round, input int edges);
  int spare, active, count;
  do spare = $urandom % N_CTX; while ($countones(owned_by(owner[spare])) < 2);
  active = 4'hF & ~(1 << spare);
  command(OP_DISABLE, spare);
  repeat (40) @(posedge clk);
  reg_write(REG_IRQ_ENABLE, 32'(1) << IRQ_CMD_ERROR);
  expect_command(name, "SAVE of the disabled context", OP_SAVE, spare, 32'h0040_0000, 0, 1);
  count = $urandom_range(30, 100);
  reg_write(REG_TIMEOUT, 4 * count + 100);
  hit_setup(16, $urandom_range(30, 100));
  u_hit_source.new_shader_ids(3);
  u_sink.set_random(50);
  u_hit_sink.set_random(50);
  for (int i = 0; i < count; i++) begin
    u_source.push(make_ray(random_in(owned_by(0) & active), 10));
    u_source1.push(make_ray1(random_in(owned_by(1) & active)));
  end
  u_hit_source.send_random($urandom_range(60, 150), active);
  stop_at_last = 1;
  ports_reset(name, round, GROUP_STREAMS, edges);
endtask

// A refused APB access in traffic, with the reset edge at its PREADY edge
task automatic ports_apb_error(input string name, input int round, input int edges);
  logic [31:0] value;
  int kind;
  u_sink.set_random(70);
  u_hit_sink.set_random(60);
  send_both(300);
  u_hit_source.send_random(200);
  repeat ($urandom_range(100, 400)) @(posedge clk);
  kind = $urandom % 4;
  fork
    begin
      case (kind)
        0: reg_write(REG_ID, 32'($urandom), 1);
        1: reg_write(REG_FREE_COUNT, 32'($urandom), 1);
        2: reg_write(REG_HIT_THRESHOLD, 15, 1);
        default: u_apb.read(REG_ID + 2, value, 1);
      endcase
    end
  join_none
  ports_reset(name, round, GROUP_APB, edges);
  wait fork;
endtask

// A save with AWREADY and WREADY low in most cycles
task automatic ports_save(input string name, input int round, input int edges);
  int saved;
  payload_t rays[$];
  saved = random_owned(0);
  send_context_rays(saved, $urandom_range(200, 300), rays);
  memory_setup(20, 60, 25, 10);
  expect_command(name, "SAVE", OP_SAVE, saved, 32'h0010_0000 + 32'(round) * 32'h0001_0000, 0, 0);
  ports_reset(name, round, GROUP_SAVE, edges);
endtask

// A restore with ARREADY low in most cycles
task automatic ports_restore(input string name, input int round, input int edges);
  int target, count;
  payload_t records[$];
  logic [31:0] area;
  target = $urandom % N_CTX;
  count = $urandom_range(200, 300);
  area = 32'h0020_0000 + 32'(round) * 32'h0001_0000;
  fill_area(area, count, records);
  memory_setup(40, 80, 25, 10);
  expect_command(name, "RESTORE", OP_RESTORE, target, area, count, 0);
  ports_reset(name, round, GROUP_RESTORE, edges);
endtask

// Every group twice in random order, first with one-edge resets and then with longer ones.
// Traffic after each reset, and a save and a restore after the engine rounds, must run as
// the scoreboards predict.
task automatic test_reset_ports_fall();
  string name;
  int order[N_GROUPS];
  int round, edges;
  name = "reset_ports_fall";
  start_test(400_000);
  next_id1 = 16'h8000;
  u_scoreboard.bound_check = 0;
  ports_traffic(name);

  round = 0;
  for (int pass = 0; pass < 2; pass++) begin
    for (int g = 0; g < N_GROUPS; g++) order[g] = g;
    for (int i = N_GROUPS - 1; i > 0; i--) begin
      int j, swap;
      j = $urandom_range(0, i);
      swap = order[i];
      order[i] = order[j];
      order[j] = swap;
    end
    foreach (order[g]) begin
      edges = pass == 0 ? 1 : $urandom_range(2, 8);
      case (order[g])
        GROUP_STREAMS: ports_streams(name, round, edges);
        GROUP_APB: ports_apb_error(name, round, edges);
        GROUP_SAVE: ports_save(name, round, edges);
        default: ports_restore(name, round, edges);
      endcase
      ports_traffic(name);
      if (order[g] inside {GROUP_SAVE, GROUP_RESTORE}) ports_save_restore(name, round);
      round++;
    end
  end

  for (int i = 0; i < N_HANDSHAKE; i++)
    if (!port_tested[i])
      $fatal(1, "%s: %s was never high in the cycle before a reset edge, so its fall was not checked",
             name, handshake_names[i]);
  $display("%s: all %0d handshake ports were high before a reset edge and low after it", name,
           N_HANDSHAKE);
endtask
