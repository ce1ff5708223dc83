// Transaction-level reference model and scoreboard for the whole block
`timescale 1ps / 1ps

module tb_scoreboard
  import ath_pkg::*;
  import tb_model_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    // ray input
    input logic                  ray_tvalid,
    input logic                  ray_tready,
    input logic [   TDATA_W-1:0] ray_tdata,
    input logic [   TUSER_W-1:0] ray_tuser,
    // packet output
    input logic                  pkt_tvalid,
    input logic                  pkt_tready,
    input logic [   TDATA_W-1:0] pkt_tdata,
    input logic [   TUSER_W-1:0] pkt_tuser,
    input logic                  pkt_tlast,
    // APB
    input logic                  psel,
    input logic                  penable,
    input logic                  pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [           3:0] pstrb,
    input logic [APB_DATA_W-1:0] prdata,
    input logic                  pready,
    input logic                  pslverr,
    // observation points
    input logic [   COUNT_W-1:0] free_count,
    input logic [   COUNT_W-1:0] occupancy_0,
    input logic [   COUNT_W-1:0] occupancy_1,
    input logic [   COUNT_W-1:0] occupancy_2,
    input logic [   COUNT_W-1:0] occupancy_3,
    input logic                  ev_close,
    input logic [           2:0] ev_close_cause,
    input logic                  sorted_valid,
    input logic                  sorted_ready,
    input sort_elem_t            sorted_data
);

  localparam int unsigned DRAIN_BOUND = 3500;
  localparam int unsigned BYPASS_SHARE_GAP = 48;
  // Cycles from acceptance within which a bypass ray may still be on its way to the FIFO
  localparam longint BYPASS_SETTLE = 64;
  // A state change this close to an event leaves the ray's fate open
  localparam longint STATE_WINDOW = 32;

  typedef enum int {
    ADMIT,
    DISCARD,
    MAYBE
  } admission_e;

  typedef enum int {
    FATE_OUT,
    FATE_DROP,
    FATE_OPEN
  } fate_e;

  typedef struct {
    payload_t payload;
    key_t key;
    bit nan;
    bit bypass;
    admission_e admission;
    longint accept_cycle;
    int batch;
    bit done;
  } ray_t;

  typedef struct {
    int seq;
    bit batch_last;
    longint take_cycle;
  } expected_t;

  typedef struct {
    key_t key;
    slot_t  slot;
    bit batch_last;
    longint cycle;
  } observed_t;

  typedef struct {
    longint close_cycle;
    int cause;
    int size;
    int remaining;
    longint last_cycle;
  } batch_t;

  typedef struct {
    payload_t payload;
    bit last;
    longint cycle;
  } beat_t;

  typedef struct {
    longint cycle;
    ctx_state_e state;
  } change_t;

  // Configuration mirror
  logic [BATCH_LEN_W-1:0] threshold;
  logic [15:0] timeout;
  logic [COUNT_W-1:0] watermark;
  logic [4:0] prefix;
  logic [31:0] save_addr, restore_addr, restore_count;
  logic [IRQ_W-1:0] irq_enable;
  grid_t grid[N_CTX];
  bit bypass[N_CTX];
  logic [COUNT_W-1:0] quota_min[N_CTX];
  logic [COUNT_W-1:0] quota_max[N_CTX];
  ctx_state_e state[N_CTX];
  change_t history[N_CTX][$];
  int cmd_errors;

  // Ray records and queues
  ray_t rays[$];
  int id_map[int][$];
  int in_sort[$];
  int in_bypass[$];
  expected_t expected_sorted[$];
  observed_t observed[$];
  batch_t batches[$];
  longint close_cycles[$];
  int close_causes[$];
  beat_t beats[$];
  int predicted_sizes[$];
  int predicted_causes[$];

  // Packet state
  bit in_packet;
  bit packet_bypass;
  int packet_length;
  int packet_first;
  int sorted_since_bypass;
  int open_tlast_seq;
  int open_tlast_first;
  int open_tlast_length;
  bit sorted_mid_batch;

  // Counter mirror
  longint count_in, count_out, count_packets, count_full, count_dropped, count_nan;
  longint count_in_stall, count_out_stall;
  longint count_close[5];

  // Measurements and switches
  bit bound_check = 1;
  bit reserve_check = 0;
  logic [COUNT_W-1:0] occupancy_prev[N_CTX];
  longint max_occupancy[N_CTX];
  int min_free_count;
  longint last_starved_cycle = -1;
  longint last_in_stall_cycle = -1;
  longint max_close_to_dispatch;
  longint first_accept_cycle, last_output_cycle;
  longint cycle = 0;
  longint total_beats;
  bit was_reset = 0;
  int closes_seen;
  int batches_done;

  function automatic string ray_text(input int seq);
    return $sformatf("ray #%0d (ID 0x%04h, context %0d, key 0x%09h%s)", seq,
                     rays[seq].payload.user.ray_id, rays[seq].payload.user.ctx, rays[seq].key,
                     rays[seq].bypass ? ", bypass" : "");
  endfunction

  // Model reset: everything in flight is lost, registers go to reset values
  function automatic void model_reset();
    threshold = THRESHOLD_RESET;
    timeout = TIMEOUT_RESET;
    watermark = WATERMARK_RESET;
    prefix = PREFIX_RESET;
    save_addr = 0;
    restore_addr = 0;
    restore_count = 0;
    irq_enable = 0;
    for (int c = 0; c < N_CTX; c++) begin
      grid[c].exponent = 0;
      grid[c].base[0] = 0;
      grid[c].base[1] = 0;
      grid[c].base[2] = 0;
      bypass[c] = 0;
      quota_min[c] = QUOTA_MIN_RESET;
      quota_max[c] = QUOTA_MAX_RESET;
      state[c] = CTX_DISABLED;
      history[c].delete();
    end
    rays.delete();
    id_map.delete();
    in_sort.delete();
    in_bypass.delete();
    expected_sorted.delete();
    observed.delete();
    batches.delete();
    close_cycles.delete();
    close_causes.delete();
    beats.delete();
    predicted_sizes.delete();
    predicted_causes.delete();
    in_packet = 0;
    packet_length = 0;
    sorted_since_bypass = BYPASS_SHARE_GAP;
    open_tlast_seq = -1;
    sorted_mid_batch = 0;
    cmd_errors = 0;
    clear_counters();
    closes_seen = 0;
    batches_done = 0;
  endfunction

  function automatic void clear_counters();
    count_in = 0;
    count_out = 0;
    count_packets = 0;
    count_full = 0;
    count_dropped = 0;
    count_nan = 0;
    count_in_stall = 0;
    count_out_stall = 0;
    for (int i = 0; i < 5; i++) count_close[i] = 0;
  endfunction

  function automatic void clear_measurements();
    max_close_to_dispatch = 0;
    first_accept_cycle = -1;
    for (int c = 0; c < N_CTX; c++) max_occupancy[c] = 0;
    min_free_count = N_SLOTS;
    last_output_cycle = 0;
    total_beats = 0;
  endfunction

  always @(posedge clk) cycle++;

  initial begin
    model_reset();
    clear_measurements();
    for (int c = 0; c < N_CTX; c++) occupancy_prev[c] = 0;
  end

  // Context state history

  function automatic void set_state(input int c, input ctx_state_e next, input longint when);
    change_t change;
    change.cycle = when;
    change.state = next;
    history[c].push_back(change);
    state[c] = next;
  endfunction

  function automatic ctx_state_e state_at(input int c, input longint when, output bit open);
    ctx_state_e result;
    result = CTX_DISABLED;
    open = 0;
    foreach (history[c][i]) begin
      if (history[c][i].cycle <= when) result = history[c][i].state;
      if (history[c][i].cycle > when - STATE_WINDOW && history[c][i].cycle < when + STATE_WINDOW)
        open = 1;
    end
    return result;
  endfunction

  function automatic fate_e fate_at(input int seq, input longint when);
    bit open;
    ctx_state_e s;
    s = state_at(int'(rays[seq].payload.user.ctx), when, open);
    if (open) return FATE_OPEN;
    return (s == CTX_ACTIVE) ? FATE_OUT : FATE_DROP;
  endfunction

  // Abort and disable: rays of the context still waiting for a slot may be discarded
  function automatic void unsettle(input int seq);
    if (rays[seq].admission != ADMIT) return;
    rays[seq].admission = MAYBE;
    count_in--;
    if (rays[seq].nan) count_nan--;
  endfunction

  function automatic void mark_unsettled(input int c);
    foreach (in_sort[i]) if (rays[in_sort[i]].payload.user.ctx == c) unsettle(in_sort[i]);
    foreach (in_bypass[i]) if (rays[in_bypass[i]].payload.user.ctx == c) unsettle(in_bypass[i]);
  endfunction

  // Software saw ABORT_DONE for context c
  function automatic void note_abort_done(input int c);
    if (state[c] != CTX_ABORTING)
      $fatal(1, "model: ABORT_DONE for context %0d, which is not aborting", c);
    set_state(c, CTX_DISABLED, cycle);
  endfunction

  // Register model

  function automatic bit mapped(input logic [APB_ADDR_W-1:0] addr, output bit read_only,
                                output bit write_only);
    logic [APB_ADDR_W-1:0] a;
    a = {addr[APB_ADDR_W-1:2], 2'b00};
    read_only  = 0;
    write_only = 0;
    case (a)
      REG_ID, REG_SAVE_RECORDS, REG_RESTORE_RECORDS, REG_STATUS, REG_FREE_COUNT: begin
        read_only = 1;
        return 1;
      end
      REG_CTRL, REG_CMD: begin
        write_only = 1;
        return 1;
      end
      REG_THRESHOLD, REG_TIMEOUT, REG_WATERMARK, REG_PREFIX, REG_SAVE_ADDR, REG_RESTORE_ADDR,
      REG_RESTORE_COUNT, REG_IRQ_STATUS, REG_IRQ_ENABLE:
      return 1;
      default: ;
    endcase
    if (a >= REG_CNT_RAYS_IN && a <= REG_CNT_RAYS_RESTORED) begin
      read_only = 1;
      return 1;
    end
    if (a >= REG_CTX_BASE && a < REG_CTX_BASE + N_CTX * REG_CTX_STRIDE) begin
      case (a[4:0])
        5'h00, 5'h04, 5'h08, 5'h0C, 5'h10, 5'h14: return 1;
        5'h18: begin
          read_only = 1;
          return 1;
        end
        default: return 0;
      endcase
    end
    return 0;
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  // Stored value of a RW register as software reads it
  function automatic logic [31:0] stored(input logic [APB_ADDR_W-1:0] a);
    int c;
    case (a)
      REG_THRESHOLD: return 32'(threshold);
      REG_TIMEOUT: return 32'(timeout);
      REG_WATERMARK: return 32'(watermark);
      REG_PREFIX: return 32'(prefix);
      REG_SAVE_ADDR: return save_addr;
      REG_RESTORE_ADDR: return restore_addr;
      REG_RESTORE_COUNT: return restore_count;
      REG_IRQ_ENABLE: return 32'(irq_enable);
      default: ;
    endcase
    c = (a - REG_CTX_BASE) / REG_CTX_STRIDE;
    case (a[4:0])
      5'h00: return {26'd0, 2'(state[c]), 3'd0, bypass[c]};
      5'h04: return 32'(unsigned'(grid[c].exponent));
      5'h08: return 32'(unsigned'(grid[c].base[0]));
      5'h0C: return 32'(unsigned'(grid[c].base[1]));
      5'h10: return 32'(unsigned'(grid[c].base[2]));
      5'h14: return {4'd0, quota_max[c], 4'd0, quota_min[c]};
      default: return 0;
    endcase
  endfunction

  // Predicted PSLVERR of a write, applied to the mirror when legal
  function automatic bit apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb, input longint when);
    bit read_only, write_only;
    logic [APB_ADDR_W-1:0] a;
    logic [31:0] value;
    int c;
    a = {addr[APB_ADDR_W-1:2], 2'b00};
    if (!mapped(a, read_only, write_only) || read_only) begin
      return 1;
    end

    if (a == REG_CTRL) begin
      if (strb[0] && data[0]) clear_counters();
      return 0;
    end
    if (a == REG_CMD) begin
      logic [3:0] opcode;
      int target;
      opcode = data[3:0];
      target = data[9:8];
      if (strb[1:0] != 2'b11)
        $fatal(1, "model: the testbench writes CMD with all strobes only");
      if (opcode < 1 || opcode > 6) return 1;
      case (opcode)
        4'd1:
        if (state[target] == CTX_DISABLED) set_state(target, CTX_ACTIVE, when);
        else if (state[target] != CTX_ACTIVE) cmd_errors++;
        4'd2:
        if (state[target] == CTX_ACTIVE) begin
          set_state(target, CTX_DISABLED, when);
          mark_unsettled(target);
        end else if (state[target] != CTX_DISABLED) cmd_errors++;
        4'd3: ;  // FLUSH changes no state
        4'd4:
        if (state[target] == CTX_ACTIVE) begin
          set_state(target, CTX_ABORTING, when);
          mark_unsettled(target);
        end else if (state[target] != CTX_ABORTING) cmd_errors++;
        default: cmd_errors++;
      endcase
      return 0;
    end
    if (a == REG_IRQ_STATUS) return 0;

    value = merge(stored(a), data, strb);
    case (a)
      REG_THRESHOLD: begin
        if (value[10:0] < 64 || value[10:0] > 1024) return 1;
        threshold = value[10:0];
        return 0;
      end
      REG_TIMEOUT: begin
        timeout = value[15:0];
        return 0;
      end
      REG_WATERMARK: begin
        if (value[11:0] > 2048) return 1;
        watermark = value[11:0];
        return 0;
      end
      REG_PREFIX: begin
        if (value[4:0] > 30) return 1;
        prefix = value[4:0];
        return 0;
      end
      REG_SAVE_ADDR: begin
        save_addr = {value[31:4], 4'd0};
        return 0;
      end
      REG_RESTORE_ADDR: begin
        restore_addr = {value[31:4], 4'd0};
        return 0;
      end
      REG_RESTORE_COUNT: begin
        restore_count = {16'd0, value[15:0]};
        return 0;
      end
      REG_IRQ_ENABLE: begin
        irq_enable = value[IRQ_W-1:0];
        return 0;
      end
      default: ;
    endcase

    c = (a - REG_CTX_BASE) / REG_CTX_STRIDE;
    case (a[4:0])
      5'h00: bypass[c] = value[0];
      5'h04: grid[c].exponent = value[7:0];
      5'h08: grid[c].base[0] = value[23:0];
      5'h0C: grid[c].base[1] = value[23:0];
      5'h10: grid[c].base[2] = value[23:0];
      5'h14: begin
        int min_sum;
        logic [11:0] new_min;
        logic [11:0] new_max;
        min_sum = 0;
        new_min = value[11:0];
        new_max = value[27:16];
        for (int d = 0; d < N_CTX; d++) min_sum += (d == c) ? new_min : quota_min[d];
        if (new_min > new_max || new_max == 0 || new_max > 2048 || min_sum > 1024) return 1;
        quota_min[c] = new_min;
        quota_max[c] = new_max;
      end
      default: ;
    endcase
    return 0;
  endfunction

  // Predicted read: error, data and the bits that are checked
  function automatic void apb_read(input logic [APB_ADDR_W-1:0] addr, output bit error,
                                   output logic [31:0] data, output logic [31:0] mask);
    bit read_only, write_only;
    logic [APB_ADDR_W-1:0] a;
    a = {addr[APB_ADDR_W-1:2], 2'b00};
    error = !mapped(a, read_only, write_only);
    data = 0;
    mask = 0;
    if (error) return;
    if (write_only) begin
      mask = '1;
      return;
    end
    case (a)
      REG_ID: begin
        data = ID_VALUE;
        mask = '1;
      end
      REG_SAVE_RECORDS, REG_RESTORE_RECORDS: mask = '1;
      REG_THRESHOLD, REG_TIMEOUT, REG_WATERMARK, REG_PREFIX, REG_SAVE_ADDR, REG_RESTORE_ADDR,
      REG_RESTORE_COUNT, REG_IRQ_ENABLE: begin
        data = stored(a);
        mask = '1;
      end
      REG_IRQ_STATUS: mask = ~((32'd1 << IRQ_W) - 1);
      REG_FREE_COUNT: mask = ~32'hFFF;
      REG_STATUS: mask = 32'hFFFF_E000;
      default: ;
    endcase
    if (a >= REG_CTX_BASE && a < REG_CTX_BASE + N_CTX * REG_CTX_STRIDE) begin
      int c;
      c = (a - REG_CTX_BASE) / REG_CTX_STRIDE;
      data = stored(a);
      mask = '1;
      if (a[4:0] == 5'h18) mask = ~32'hFFF;
      // An aborting context leaves on its own, so its state bits are not predicted
      if (a[4:0] == 5'h00 && state[c] == CTX_ABORTING) mask = ~32'h30;
    end
  endfunction

  // Input side

  function automatic void ray_accepted(input payload_t payload, input longint when);
    ray_t ray;
    int c;
    bit open;
    ctx_state_e s;
    c = payload.user.ctx;
    s = state_at(c, when, open);
    ray.payload = payload;
    ray.payload.user.flags[7:4] = 0;
    ray.key = key_of(payload, grid[c]);
    ray.nan = ray_has_nan(payload.data);
    ray.bypass = bypass[c];
    ray.accept_cycle = when;
    ray.batch = -1;
    ray.done = 0;
    if (open) ray.admission = MAYBE;
    else ray.admission = (s == CTX_ACTIVE) ? ADMIT : DISCARD;
    rays.push_back(ray);
    if (first_accept_cycle < 0) first_accept_cycle = when;
    if (ray.admission == DISCARD) begin
      count_dropped++;
      rays[$].done = 1;
      return;
    end
    id_map[int'(payload.user.ray_id)].push_back(rays.size() - 1);
    if (ray.bypass) in_bypass.push_back(rays.size() - 1);
    else in_sort.push_back(rays.size() - 1);
    if (ray.admission == ADMIT) begin
      count_in++;
      if (ray.nan) count_nan++;
    end
  endfunction

  // A MAYBE ray turned out to be admitted or discarded
  function automatic void settle(input int seq, input bit admitted);
    if (rays[seq].admission != MAYBE) return;
    rays[seq].admission = admitted ? ADMIT : DISCARD;
    if (admitted) begin
      count_in++;
      if (rays[seq].nan) count_nan++;
    end else begin
      count_dropped++;
      rays[seq].done = 1;
    end
  endfunction

  // Batch resolution, at the last ray of a batch on the sorted stream
  function automatic void resolve_batch();
    int size;
    int members[$];
    int remaining[$];
    int key_count[key_t];
    bit member[int];
    int last_included;
    batch_t batch;
    bit slot_used[N_SLOTS];

    // Locals are cleared by hand: Verilator keeps them static once the function is inlined
    members.delete();
    remaining.delete();
    key_count.delete();
    member.delete();
    foreach (slot_used[i]) slot_used[i] = 0;
    size = observed.size();
    last_included = -1;

    foreach (observed[i]) begin
      if (!key_count.exists(observed[i].key)) key_count[observed[i].key] = 0;
      key_count[observed[i].key]++;
    end

    for (int i = 0; i < in_sort.size() && members.size() < size; i++) begin
      int seq;
      bit take;
      seq = in_sort[i];
      take = 1;
      if (rays[seq].admission == MAYBE)
        take = key_count.exists(rays[seq].key) && key_count[rays[seq].key] > 0;
      if (take) begin
        members.push_back(seq);
        member[seq] = 1;
        last_included = i;
        if (key_count.exists(rays[seq].key)) key_count[rays[seq].key]--;
      end
    end
    if (members.size() != size)
      $fatal(1, "scoreboard: batch %0d has %0d rays on the sorted stream, but only %0d admitted rays wait",
             batches.size(), size, members.size());

    // Rays up to the last member are settled, the rest stay for later batches
    for (int i = 0; i < in_sort.size(); i++) begin
      int seq;
      seq = in_sort[i];
      if (i > last_included) remaining.push_back(seq);
      else if (rays[seq].admission == MAYBE && !member.exists(seq)) settle(seq, 0);
    end
    in_sort = remaining;
    foreach (members[i]) settle(members[i], 1);

    // Stable sort by model key
    members.sort() with (longint'(rays[item].key) * 64'd16777216 + longint'(item));

    if (predicted_sizes.size() != 0) begin
      int predicted;
      predicted = predicted_sizes.pop_front();
      if (predicted != size)
        $fatal(1, "scoreboard: batch %0d holds %0d rays, the model predicts %0d", batches.size(),
               size, predicted);
    end
    if (predicted_causes.size() != 0) begin
      int predicted;
      predicted = predicted_causes.pop_front();
      if (close_causes.size() != 0 && close_causes[0] != predicted)
        $fatal(1, "scoreboard: batch %0d closed by cause %0d, the model predicts %0d",
               batches.size(), close_causes[0], predicted);
    end
    if (close_cycles.size() == 0)
      $fatal(1, "scoreboard: batch %0d reached dispatch without a close pulse", batches.size());
    batch.close_cycle = close_cycles.pop_front();
    batch.cause = close_causes.pop_front();
    batch.size = size;
    batch.remaining = size;
    batch.last_cycle = batch.close_cycle;
    if (observed[0].cycle < batch.close_cycle)
      $fatal(1, "scoreboard: batch %0d starts on the sorted stream at cycle %0d, before its close at %0d",
             batches.size(), observed[0].cycle, batch.close_cycle);

    foreach (members[i]) begin
      expected_t entry;
      if (observed[i].key !== rays[members[i]].key)
        $fatal(1, "scoreboard: batch %0d position %0d of %0d has key 0x%09h on the sorted stream, expected %s",
               batches.size(), i, size, observed[i].key, ray_text(members[i]));
      if (slot_used[observed[i].slot])
        $fatal(1, "scoreboard: batch %0d uses slot %0d twice", batches.size(), observed[i].slot);
      slot_used[observed[i].slot] = 1;
      rays[members[i]].batch = batches.size();
      entry.seq = members[i];
      entry.batch_last = (i == size - 1);
      entry.take_cycle = observed[i].cycle;
      expected_sorted.push_back(entry);
    end
    batches.push_back(batch);
    observed.delete();
  endfunction

  function automatic void ray_finished(input int seq, input longint when);
    int b;
    b = rays[seq].batch;
    rays[seq].done = 1;
    if (b < 0) return;
    batches[b].remaining--;
    if (when > batches[b].last_cycle) batches[b].last_cycle = when;
    if (batches[b].remaining == 0) begin
      longint latency;
      latency = batches[b].last_cycle - batches[b].close_cycle;
      batches_done++;
      if (latency > max_close_to_dispatch) max_close_to_dispatch = latency;
      if (bound_check && latency > DRAIN_BOUND)
        $fatal(1, "scoreboard: batch %0d of %0d rays took %0d cycles from close to its last dispatch, bound %0d",
               b, batches[b].size, latency, DRAIN_BOUND);
    end
  endfunction

  function automatic bit prefix_differs(input key_t a, input key_t b);
    if (prefix == 0) return 0;
    return (a.morton >> (MORTON_W - prefix)) != (b.morton >> (MORTON_W - prefix));
  endfunction

  function automatic bit packet_breaks(input int first, input int next);
    return rays[next].key.ctx != rays[first].key.ctx ||
        rays[next].key.octant != rays[first].key.octant || prefix_differs(rays[first].key,
                                                                          rays[next].key);
  endfunction

  // Find the admitted ray an output beat carries
  function automatic int find_ray(input payload_t payload);
    int id;
    id = int'(payload.user.ray_id);
    if (!id_map.exists(id)) return -1;
    foreach (id_map[id][i]) begin
      int seq;
      seq = id_map[id][i];
      if (rays[seq].payload.data === payload.data &&
          rays[seq].payload.user.ctx === payload.user.ctx &&
          rays[seq].payload.user.flags[3:0] === payload.user.flags[3:0])
        return seq;
    end
    return -1;
  endfunction

  // Drop a skipped sorted entry; only a ray that may be dropped can be skipped
  function automatic void skip_sorted(input longint when, input int seen);
    expected_t entry;
    entry = expected_sorted.pop_front();
    if (fate_at(entry.seq, entry.take_cycle) == FATE_OUT)
      $fatal(1, "scoreboard: output order wrong at cycle %0d: expected %s, seen %s", when,
             ray_text(entry.seq), ray_text(seen));
    if (in_packet && !packet_bypass)
      $fatal(1, "scoreboard: sorted packet continues over dropped %s at cycle %0d",
             ray_text(entry.seq), when);
    if (open_tlast_seq == entry.seq) open_tlast_seq = -1;
    count_dropped++;
    sorted_since_bypass++;
    sorted_mid_batch = !entry.batch_last;
    ray_finished(entry.seq, entry.take_cycle);
  endfunction

  function automatic void skip_bypass(input longint when, input int seen);
    int seq;
    seq = in_bypass.pop_front();
    if (rays[seq].admission == ADMIT && fate_at(seq, when) == FATE_OUT)
      $fatal(1, "scoreboard: bypass order wrong at cycle %0d: expected %s, seen %s", when,
             ray_text(seq), ray_text(seen));
    if (rays[seq].admission == MAYBE) settle(seq, 0);
    else count_dropped++;
    rays[seq].done = 1;
  endfunction

  // Match output beats against the model, in order
  function automatic void process_beats();
    while (beats.size() != 0) begin
      beat_t beat;
      int seq;
      bit expect_last;
      int next;
      beat = beats[0];
      seq = find_ray(beat.payload);

      if (seq < 0)
        $fatal(1, "scoreboard: output beat at cycle %0d (ID 0x%04h, context %0d) matches no admitted ray: lost payload bits, a duplicate or a discarded ray",
               beat.cycle, beat.payload.user.ray_id, beat.payload.user.ctx);
      if (beat.payload.user.flags[FLAG_NAN] !== rays[seq].nan)
        $fatal(1, "scoreboard: %s left with NaN flag %0d", ray_text(seq),
               beat.payload.user.flags[FLAG_NAN]);
      if (beat.payload.user.flags[7:5] !== rays[seq].key.octant)
        $fatal(1, "scoreboard: %s left with octant %03b in TUSER", ray_text(seq),
               beat.payload.user.flags[7:5]);

      if (rays[seq].bypass) begin
        int position;
        position = -1;
        foreach (in_bypass[i])
          if (in_bypass[i] == seq) begin
            position = i;
            break;
          end
        if (position < 0) $fatal(1, "scoreboard: %s is not waiting in the bypass model", ray_text(seq));
        while (in_bypass[0] != seq) skip_bypass(beat.cycle, seq);
        void'(in_bypass.pop_front());
        settle(seq, 1);
      end else begin
        int position;
        position = -1;
        foreach (expected_sorted[i])
          if (expected_sorted[i].seq == seq) begin
            position = i;
            break;
          end
        if (position < 0) begin
          // Its batch is not resolved yet, so every resolved entry must be droppable
          foreach (expected_sorted[i])
            if (fate_at(expected_sorted[i].seq, expected_sorted[i].take_cycle) == FATE_OUT)
              $fatal(1, "scoreboard: output order wrong at cycle %0d: expected %s, seen %s",
                     beat.cycle, ray_text(expected_sorted[i].seq), ray_text(seq));
          break;
        end
        for (int i = 0; i < position; i++) skip_sorted(beat.cycle, seq);
      end

      // Packet framing
      if (!in_packet) begin
        if (rays[seq].bypass && sorted_mid_batch && sorted_since_bypass < BYPASS_SHARE_GAP)
          $fatal(1, "scoreboard: bypass packet starts at cycle %0d inside a sorted batch after only %0d sorted rays",
                 beat.cycle, sorted_since_bypass);
        if (!rays[seq].bypass && open_tlast_seq >= 0) begin
          if (open_tlast_seq == seq && !packet_breaks(open_tlast_first, seq) &&
              open_tlast_length < PACKET_MAX)
            $fatal(1, "scoreboard: sorted packet ended early before %s at cycle %0d",
                   ray_text(seq), beat.cycle);
          open_tlast_seq = -1;
        end
        in_packet = 1;
        packet_bypass = rays[seq].bypass;
        packet_length = 0;
        packet_first = seq;
      end else begin
        if (packet_bypass != rays[seq].bypass)
          $fatal(1, "scoreboard: packet mixes sorted and bypass rays at cycle %0d, %s", beat.cycle,
                 ray_text(seq));
        if (rays[seq].key.ctx != rays[packet_first].key.ctx ||
            rays[seq].key.octant != rays[packet_first].key.octant)
          $fatal(1, "scoreboard: packet mixes contexts or octants at cycle %0d: first %s, now %s",
                 beat.cycle, ray_text(packet_first), ray_text(seq));
        if (!packet_bypass && prefix_differs(rays[packet_first].key, rays[seq].key))
          $fatal(1, "scoreboard: packet mixes Morton prefixes at cycle %0d", beat.cycle);
      end
      packet_length++;
      if (packet_length > PACKET_MAX)
        $fatal(1, "scoreboard: packet longer than %0d rays at cycle %0d", PACKET_MAX, beat.cycle);

      if (packet_bypass) begin
        // An early end is legal whenever the bypass FIFO ran empty, so only the must-end rules are checked
        expect_last = packet_length == PACKET_MAX;
        if (in_bypass.size() != 0 && rays[in_bypass[0]].admission == ADMIT &&
            fate_at(in_bypass[0], beat.cycle) == FATE_OUT &&
            (rays[in_bypass[0]].key.ctx != rays[packet_first].key.ctx ||
             rays[in_bypass[0]].key.octant != rays[packet_first].key.octant))
          expect_last = 1;
        if (expect_last && !beat.last)
          $fatal(1, "scoreboard: bypass packet did not end after %s at cycle %0d", ray_text(seq),
                 beat.cycle);

        // An early end needs an empty bypass FIFO. A ray accepted long before, with slots to
        // spare and the input flowing ever since, was already in it.
        if (beat.last && !expect_last && in_bypass.size() != 0 &&
            rays[in_bypass[0]].admission == ADMIT &&
            fate_at(in_bypass[0], beat.cycle) == FATE_OUT &&
            rays[in_bypass[0]].accept_cycle + BYPASS_SETTLE < beat.cycle &&
            last_starved_cycle < rays[in_bypass[0]].accept_cycle &&
            last_in_stall_cycle < rays[in_bypass[0]].accept_cycle)
          $fatal(1, "scoreboard: bypass packet ended at cycle %0d after %0d rays while %s, accepted at cycle %0d, waited",
                 beat.cycle, packet_length, ray_text(in_bypass[0]),
                 rays[in_bypass[0]].accept_cycle);
      end else begin
        expected_t entry;
        entry = expected_sorted.pop_front();
        expect_last = packet_length == PACKET_MAX || entry.batch_last;
        sorted_mid_batch = !entry.batch_last;
        sorted_since_bypass++;
        if (!expect_last) begin
          next = expected_sorted[0].seq;
          case (fate_at(next, expected_sorted[0].take_cycle))
            FATE_DROP: expect_last = 1;
            FATE_OUT: expect_last = packet_breaks(packet_first, next);
            default: begin
              // Either outcome is legal here; an early end is checked if the ray does appear
              expect_last = beat.last;
              if (beat.last && !packet_breaks(packet_first, next)) begin
                open_tlast_seq = next;
                open_tlast_first = packet_first;
                open_tlast_length = packet_length;
              end
            end
          endcase
        end
        if (expect_last != beat.last)
          $fatal(1, "scoreboard: TLAST %0d after %s at cycle %0d, expected %0d (packet of %0d)",
                 beat.last, ray_text(seq), beat.cycle, expect_last, packet_length);
      end

      if (beat.last) begin
        in_packet = 0;
        count_packets++;
        if (packet_length == PACKET_MAX) count_full++;
        if (packet_bypass) sorted_since_bypass = 0;
      end
      count_out++;
      total_beats++;
      last_output_cycle = beat.cycle;
      begin
        int id;
        id = int'(beat.payload.user.ray_id);
        foreach (id_map[id][i])
          if (id_map[id][i] == seq) begin
            id_map[id].delete(i);
            break;
          end
      end
      ray_finished(seq, beat.cycle);
      void'(beats.pop_front());
    end
  endfunction

  // Sampling: values are stable at the falling edge and transfer at the next rising edge
  int occupancy_sum;
  longint event_cycle;
  logic [COUNT_W-1:0] occupancy_now[N_CTX];

  initial begin
    forever begin
      @(negedge clk);
      event_cycle = cycle + 1;
      occupancy_now[0] = occupancy_0;
      occupancy_now[1] = occupancy_1;
      occupancy_now[2] = occupancy_2;
      occupancy_now[3] = occupancy_3;

      if (rst_n === 1'b1 && was_reset) begin
        // Slot conservation
        occupancy_sum = 0;
        for (int c = 0; c < N_CTX; c++) occupancy_sum += occupancy_now[c];
        if ($isunknown({free_count, occupancy_0, occupancy_1, occupancy_2, occupancy_3}))
          $fatal(1, "scoreboard: free count or occupancy is X at cycle %0d", event_cycle);
        if (int'(free_count) + occupancy_sum != N_SLOTS)
          $fatal(1, "scoreboard: free %0d plus occupied %0d slots is not %0d at cycle %0d",
                 free_count, occupancy_sum, N_SLOTS, event_cycle);
        // Quotas: no growth past the maximum, and reserved slots stay free
        for (int c = 0; c < N_CTX; c++) begin
          if (occupancy_now[c] > occupancy_prev[c] && occupancy_now[c] > quota_max[c])
            $fatal(1, "scoreboard: context %0d holds %0d slots, above its maximum %0d at cycle %0d",
                   c, occupancy_now[c], quota_max[c], event_cycle);
          if (occupancy_now[c] > max_occupancy[c]) max_occupancy[c] = occupancy_now[c];
        end
        begin
          int reserved;
          reserved = 0;
          for (int c = 0; c < N_CTX; c++) begin
            if ((state[c] == CTX_ACTIVE || state[c] == CTX_SAVING) && quota_min[c] > occupancy_now[c])
              reserved += quota_min[c] - occupancy_now[c];
            if (occupancy_now[c] >= quota_max[c]) last_starved_cycle = event_cycle;
          end
          if (free_count <= reserved) last_starved_cycle = event_cycle;
          if (reserve_check && free_count < reserved)
            $fatal(1, "scoreboard: %0d free slots but %0d still reserved at cycle %0d", free_count,
                   reserved, event_cycle);
        end
        for (int c = 0; c < N_CTX; c++) occupancy_prev[c] = occupancy_now[c];
        if (free_count < min_free_count) min_free_count = free_count;

        if ($isunknown({ray_tready, pkt_tvalid, sorted_valid, sorted_ready, ev_close}))
          $fatal(1, "scoreboard: X on a handshake at cycle %0d", event_cycle);

        // Input
        if (ray_tvalid === 1'b1 && ray_tready === 1'b1) ray_accepted({ray_tuser, ray_tdata}, event_cycle);
        if (ray_tvalid === 1'b1 && ray_tready !== 1'b1) begin
          count_in_stall++;
          last_in_stall_cycle = event_cycle;
        end

        // Close pulses
        if (ev_close === 1'b1) begin
          close_cycles.push_back(event_cycle);
          close_causes.push_back(int'(ev_close_cause));
          if (ev_close_cause > CLOSE_STANDING)
            $fatal(1, "scoreboard: close cause %0d is not defined", ev_close_cause);
          count_close[ev_close_cause]++;
          closes_seen++;
        end

        // Sorted stream into dispatch
        if (sorted_valid === 1'b1 && sorted_ready === 1'b1) begin
          observed_t item;
          item.key = sorted_data.pair.key;
          item.slot = sorted_data.pair.slot;
          item.batch_last = sorted_data.batch_last;
          item.cycle = event_cycle;
          if ($isunknown(sorted_data)) $fatal(1, "scoreboard: X on the sorted stream at cycle %0d", event_cycle);
          if (observed.size() != 0 && item.key < observed[$].key)
            $fatal(1, "scoreboard: sorted stream key 0x%09h follows 0x%09h in one batch at cycle %0d",
                   item.key, observed[$].key, event_cycle);
          observed.push_back(item);
          if (item.batch_last) resolve_batch();
        end

        // Output
        if (pkt_tvalid === 1'b1 && pkt_tready === 1'b1) begin
          beat_t beat;
          beat.payload = {pkt_tuser, pkt_tdata};
          beat.last = pkt_tlast;
          beat.cycle = event_cycle;
          beats.push_back(beat);
        end
        if (pkt_tvalid === 1'b1 && pkt_tready !== 1'b1) count_out_stall++;
        process_beats();

        // Register accesses, after the events of the cycle so a counter clear loses them
        if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
          if (pwrite) begin
            bit error;
            error = apb_write(paddr, pwdata, pstrb, event_cycle);
            if (pslverr !== error)
              $fatal(1, "scoreboard: write of 0x%08h to 0x%03h (strobes %04b) gave PSLVERR %0d, the model predicts %0d",
                     pwdata, paddr, pstrb, pslverr, error);
          end else begin
            bit error;
            logic [31:0] data, mask;
            apb_read(paddr, error, data, mask);
            if (pslverr !== error)
              $fatal(1, "scoreboard: read of 0x%03h gave PSLVERR %0d, the model predicts %0d", paddr,
                     pslverr, error);
            if (!error && ((prdata ^ data) & mask) != 0)
              $fatal(1, "scoreboard: read of 0x%03h gave 0x%08h, the model predicts 0x%08h under mask 0x%08h",
                     paddr, prdata, data, mask);
          end
        end
      end else if (rst_n === 1'b0) begin
        was_reset = 1;
        if (ray_tready !== 1'b0 || pkt_tvalid !== 1'b0 || pready !== 1'b0)
          $fatal(1, "scoreboard: a port offers or accepts a transfer during reset at cycle %0d",
                 event_cycle);
      end
      @(posedge clk);
      if (rst_n !== 1'b1) model_reset();
    end
  end

  // Rays the model still expects on the output
  function automatic int outstanding();
    int count;
    count = 0;
    foreach (in_sort[i]) if (rays[in_sort[i]].admission == ADMIT) count++;
    foreach (in_bypass[i]) if (rays[in_bypass[i]].admission == ADMIT) count++;
    foreach (expected_sorted[i])
      if (fate_at(expected_sorted[i].seq, expected_sorted[i].take_cycle) == FATE_OUT) count++;
    return count + beats.size();
  endfunction

  // End of test: nothing waits in the model and every batch has drained
  function automatic void final_check();
    foreach (in_sort[i])
      if (rays[in_sort[i]].admission == ADMIT)
        $fatal(1, "scoreboard: %s was admitted and never reached a batch", ray_text(in_sort[i]));
    foreach (in_bypass[i])
      if (rays[in_bypass[i]].admission == ADMIT &&
          fate_at(in_bypass[i], cycle) == FATE_OUT)
        $fatal(1, "scoreboard: bypass %s never left", ray_text(in_bypass[i]));
    if (beats.size() != 0)
      $fatal(1, "scoreboard: %0d output beats are unmatched", beats.size());
    foreach (expected_sorted[i])
      if (fate_at(expected_sorted[i].seq, expected_sorted[i].take_cycle) == FATE_OUT)
        $fatal(1, "scoreboard: sorted %s never left", ray_text(expected_sorted[i].seq));
    if (observed.size() != 0)
      $fatal(1, "scoreboard: %0d rays on the sorted stream without the end of their batch",
             observed.size());
    if (close_cycles.size() != 0)
      $fatal(1, "scoreboard: %0d closed batches never reached dispatch", close_cycles.size());
    if (in_packet) $fatal(1, "scoreboard: a packet was left open");

    // Leftover open rays were discarded
    while (expected_sorted.size() != 0) begin
      expected_t entry;
      entry = expected_sorted.pop_front();
      count_dropped++;
      ray_finished(entry.seq, entry.take_cycle);
    end
    while (in_sort.size() != 0) settle(in_sort.pop_front(), 0);
    while (in_bypass.size() != 0) begin
      int seq;
      seq = in_bypass.pop_front();
      if (rays[seq].admission == MAYBE) settle(seq, 0);
      else count_dropped++;
    end
  endfunction

endmodule
