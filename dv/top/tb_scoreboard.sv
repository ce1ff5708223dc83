// Transaction-level reference model and scoreboard for the whole block
`timescale 1ps / 1ps

module tb_scoreboard
  import ath_pkg::*;
  import tb_model_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    // ray input
    input logic                  ray_tvalid,
    input logic                  ray_tready,
    input logic [   TDATA_W-1:0] ray_tdata,
    input logic [   TUSER_W-1:0] ray_tuser,
    // second ray input
    input logic                  ray1_tvalid,
    input logic                  ray1_tready,
    input logic [   TDATA_W-1:0] ray1_tdata,
    input logic [   TUSER_W-1:0] ray1_tuser,
    // packet output
    input logic                  pkt_tvalid,
    input logic                  pkt_tready,
    input logic [   TDATA_W-1:0] pkt_tdata,
    input logic [   TUSER_W-1:0] pkt_tuser,
    input logic                  pkt_tlast,
    input logic                  pkt_tdest,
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
    input sort_elem_t            sorted_data,
    input logic [           1:0] ctx_state_0,
    input logic [           1:0] ctx_state_1,
    input logic [           1:0] ctx_state_2,
    input logic [           1:0] ctx_state_3,
    input logic                  ev_ray_in,
    input logic                  ev_restored,
    input logic                  ev_drop_in,
    input logic [N_INGEST_HEADS-1:0] in_move,
    input logic                  kg_in_valid,
    input logic                  kg_in_ready,
    input kg_in_t                kg_in_data,
    input logic                  kg_out_valid,
    input logic                  kg_out_ready,
    input kg_out_t               kg_out_data,
    input logic                  byp_valid,
    input logic                  byp_ready,
    input byp_elem_t             byp_data,
    input logic                  free_valid,
    input slot_t                 free_slot,
    // AXI4 master
    input logic                  awvalid,
    input logic                  awready,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [           7:0] awlen,
    input logic                  wvalid,
    input logic                  wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic                  wlast,
    input logic                  bvalid,
    input logic                  bready,
    input logic [           1:0] bresp,
    input logic                  arvalid,
    input logic                  arready,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [           7:0] arlen,
    input logic                  rvalid,
    input logic                  rready,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [           1:0] rresp
);

  // ID of release 1.5 in both builds
  localparam logic [31:0] ID_READ = 32'h4154_0105;

  localparam int unsigned DRAIN_BOUND = 3500;
  localparam int unsigned BYPASS_SHARE_GAP = 48;
  // Cycles from acceptance within which a bypass ray may still be on its way to the FIFO
  localparam longint BYPASS_SETTLE = 64;

  typedef enum int {
    WAITING,
    ADMIT,
    DISCARD
  } admission_e;

  typedef enum int {
    FATE_OUT,
    FATE_DROP,
    FATE_SAVE,
    FATE_NONE
  } fate_e;

  typedef struct {
    payload_t payload;
    logic [TUSER_W-1:0] raw_user;
    key_t key;
    bit nan;
    bit bypass;
    bit restored;
    bit saved;
    admission_e admission;
    longint accept_cycle;
    int batch;
    bit done;
    // Restore run and record index of a restored ray, -1 for a stream ray
    int restore_run;
    int record;
    // Ray input it came from, -1 for a restored record, and TDEST at its fate decision
    int source;
    bit dest;
    // Slot, decision at the input head, hand-over to the key pipeline
    int slot;
    longint head_cycle;
    longint key_cycle;
    longint exit_cycle;
    // Move of a close marker that must follow this restored record, or -1
    longint follow_marker;
    // Cycle dispatch took it, the fate of that cycle, the cycle it freed the slot, and its save
    // run and record number
    longint arrival;
    longint take_cycle;
    longint free_cycle;
    fate_e fate;
    int save_run;
    int save_record;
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
    int seq;
  } observed_t;

  typedef struct {
    longint close_cycle;
    int cause;
    int size;
    int remaining;
    longint last_cycle;
    longint stalls_at_close;
  } batch_t;

  // One save or restore, from the accepted command to its end
  typedef struct {
    int ctx;
    longint start_cycle;
    longint end_cycle;
    bit error;
  } save_run_t;

  typedef struct {
    payload_t payload;
    bit last;
    bit dest;
    longint cycle;
  } beat_t;

  typedef struct {
    longint cycle;
    bit value;
  } port_change_t;

  // Heads in the round robin's cyclic order, after the two inputs
  localparam int HEAD_RESTORE = 2;
  localparam int HEAD_MARKER = 3;
  localparam int N_HEADS = 4;

  typedef struct {
    longint cycle;
    ctx_state_e state;
    bit reset;
  } change_t;

  typedef struct {
    longint cycle;
    logic [4:0] value;
  } prefix_change_t;

  // Configuration mirror
  logic [BATCH_LEN_W-1:0] threshold;
  logic [15:0] timeout;
  logic [COUNT_W-1:0] watermark;
  logic [4:0] prefix;
  logic [31:0] save_addr, restore_addr, restore_count;
  logic [IRQ_W-1:0] irq_enable;
  grid_t grid[N_CTX];
  treelet_table_t tree;
  bit bypass[N_CTX];
  bit port[N_CTX];
  port_change_t port_history[N_CTX][$];
  logic [COUNT_W-1:0] quota_min[N_CTX];
  logic [COUNT_W-1:0] quota_max[N_CTX];
  // A quota write decoded in cycle d governs slot grants from d + 2, which show in the
  // occupancy from d + 3, so the slot checks take the looser value until then
  logic [COUNT_W-1:0] quota_min_old[N_CTX];
  logic [COUNT_W-1:0] quota_max_old[N_CTX];
  longint quota_cycle[N_CTX];
  ctx_state_e state[N_CTX];
  change_t history[N_CTX][$];
  prefix_change_t prefix_history[$];
  int cmd_errors;

  // APB access between its decode cycle and PREADY
  bit apb_decoded;
  longint apb_decode_cycle;
  bit apb_error;
  bit apb_hit_register;
  logic [31:0] apb_data, apb_mask;

  // Ray records and queues, in the order of the block's own queues: stream rays and arrived
  // records before the input head, admitted rays before and in the key pipeline, sorted rays
  // before their batch closes, the bypass FIFO, and bypass rays taken by dispatch that the
  // output has not yet passed
  ray_t rays[$];
  int id_map[int][$];
  int waiting_input[N_RAY_INPUTS][$];
  int waiting_restore[$];
  int to_keygen[$];
  int in_keypipe[$];
  int in_sort[$];
  int in_bypass[$];
  int bypass_taken[$];
  int slot_owner[int];
  // What the key pipeline takes next, in move order: 0 for an admitted ray, 1 for a marker
  bit keygen_order[$];
  int last_winner;
  longint last_restore_move;
  // Marker moves not yet handed to the key pipeline, each with the move of the marker before
  // it, the cycle after the restore head's last move, and the rays that had not moved
  longint marker_moves[$];
  longint marker_previous[$];
  longint marker_restore_free[$];
  int marker_waiting_count[$];
  int marker_waiting[$];
  longint last_marker_move;
  // Decode cycles of the commands that send a marker, and markers moved since reset
  longint marker_decodes[$];
  int markers_moved;
  // Moves placed by in_move over the run, each checked against the round robin
  longint placed_by_move = 0;
  longint placed_markers = 0;
  // Markers that moved while a stream ray or a restored record of their rule still waited
  longint markers_past_rays = 0;
  longint markers_past_records = 0;
  longint flush_commands[$];
  longint marker_commands[N_CTX][$];
  longint marker_cycle[N_CTX];
  longint admitted_cycle[N_CTX];
  longint command_cycle[N_CTX];
  expected_t expected_sorted[$];
  observed_t observed[$];
  batch_t batches[$];
  longint close_cycles[$];
  longint close_stalls[$];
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
  bit sorted_mid_batch;
  // Bypass rays dropped or diverted while a batch streamed, and bypass packets that started
  // inside a batch with such a ray as the bypass packet before them
  bit bypass_skipped_last;
  int last_bypass_seq;
  int share_dropped = 0;
  int share_diverted = 0;
  int share_packets_after = 0;

  // Counter mirror, each event counted in its cycle of the counter table
  longint count_in, count_out, count_packets, count_full, count_dropped, count_nan;
  longint count_discarded, count_dispatch_dropped;
  longint count_in_stall, count_out_stall;
  longint count_in1, count_in1_stall, count_wrong_port;
  longint count_close[5];
  longint count_saved, count_restored;

  // Save engine
  bit save_busy;
  int save_ctx;
  logic [31:0] save_base;
  int save_aw_beats;
  int save_w_beats;
  int save_ok_beats;
  // Bursts without a response: beats, AW cycle, W beats still to send and WLAST cycle
  int save_bursts[$];
  longint save_burst_aw[$];
  int save_burst_w_left[$];
  longint save_burst_wlast[$];
  bit save_error;
  longint save_error_cycle;
  // Short bursts that do not end at 4 KB, by AWVALID cycle and the beat count at their end,
  // the cycles in which the saving context had drained, and the drained cycle that let the
  // last checked short burst go
  longint save_short_aw[$];
  int save_short_end[$];
  longint save_drained[$];
  longint save_short_drain;
  logic [AXI_DATA_W-1:0] save_beat[RECORD_BEATS];
  int save_records_value;
  bit save_records_known;
  save_run_t save_runs[$];
  int pending_save[$];
  int save_record_rays[$];

  // Restore engine
  bit restore_busy;
  int restore_ctx;
  logic [31:0] restore_base;
  int restore_total;
  payload_t restore_records[$];
  int restore_ar_beats;
  // Read bursts of the restore: AR cycle and the beat count up to the burst's end
  longint restore_burst_ar[$];
  int restore_burst_end[$];
  int restore_r_beats;
  int restore_arrived;
  bit restore_error;
  int restore_error_record;
  bit restore_stopped;
  longint restore_error_cycle;
  longint restore_stop_cycle;
  logic [AXI_DATA_W-1:0] restore_beat[RECORD_BEATS];
  int restore_records_value;
  bit restore_records_known;
  int restore_records_bound;
  int restore_run;
  int restore_taken;

  // Stray AXI4 responses: the interrupt bit is predicted from STRAY_DELAY cycles after the
  // handshake, and left unchecked after a clear that came closer to an event than that
  localparam longint STRAY_DELAY = 2;
  bit stray_set[IRQ_W];
  bit stray_open[IRQ_W];
  longint stray_cycle[IRQ_W];

  // Interrupt bits that the model has seen set and software has not cleared yet
  bit cmd_error;
  logic [IRQ_W-1:0] irq_seen;
  bit abort_from_save[N_CTX];
  longint aw_valid_since, ar_valid_since;
  bit aw_valid_prev, ar_valid_prev;

  // Measurements and switches. Under the random output backpressure of a whole run, only
  // batches that met no stall are held to the close-to-dispatch bound, since the bound is
  // stated for an output that keeps up.
  bit bound_check = 1;
  bit bound_backpressured = 1;
  bit reserve_check = 0;
  logic [COUNT_W-1:0] occupancy_prev[N_CTX];
  longint max_occupancy[N_CTX];
  int min_free_count;
  longint last_starved_cycle = -1;
  longint last_in_stall_cycle = -1;
  longint max_close_to_dispatch;
  longint max_close_to_dispatch_backpressured;
  int batches_backpressured;
  longint stall_total = 0;
  longint first_accept_cycle, last_output_cycle;
  longint cycle = 0;
  longint total_beats;
  bit was_reset = 0;

  // Sorted packet ends by the rule that ended them, and bypass packets started inside a batch
  longint packet_ends[N_PACKET_ENDS];
  longint bypass_packets_inside_batch;
  int closes_seen;
  int batches_done;

  // The model's record of a ray by its ID, or -1
  function automatic int ray_by_id(input int id);
    for (int i = rays.size() - 1; i >= 0; i--) if (int'(rays[i].payload.user.ray_id) == id) return i;
    return -1;
  endfunction

  function automatic string ray_text(input int seq);
    return $sformatf("ray #%0d (ID 0x%04h, context %0d, key 0x%09h%s)", seq,
                     rays[seq].payload.user.ray_id, rays[seq].payload.user.ctx, rays[seq].key,
                     rays[seq].bypass ? ", bypass" : "");
  endfunction

  // Model reset at edge when: everything in flight is lost, registers go to reset values
  function automatic void model_reset(input longint when);
    threshold = THRESHOLD_RESET;
    timeout = TIMEOUT_RESET;
    watermark = WATERMARK_RESET;
    prefix = PREFIX_RESET;
    prefix_history.delete();
    save_addr = 0;
    restore_addr = 0;
    restore_count = 0;
    irq_enable = 0;
    tree = treelet_table_reset();
    for (int c = 0; c < N_CTX; c++) begin
      grid[c].exponent = 0;
      grid[c].base[0] = 0;
      grid[c].base[1] = 0;
      grid[c].base[2] = 0;
      grid[c].mode = KEY_ORIGIN;
      grid[c].dir_bits = 3;
      bypass[c] = 0;
      port[c] = 0;
      marker_commands[c].delete();
      quota_min[c] = QUOTA_MIN_RESET;
      quota_max[c] = QUOTA_MAX_RESET;
      quota_min_old[c] = QUOTA_MIN_RESET;
      quota_max_old[c] = QUOTA_MAX_RESET;
      quota_cycle[c] = -10;
      state[c] = CTX_DISABLED;
    end
    reset_history(when);
    rays.delete();
    id_map.delete();
    foreach (waiting_input[i]) waiting_input[i].delete();
    keygen_order.delete();
    last_winner = HEAD_MARKER;
    last_restore_move = -10;
    marker_moves.delete();
    marker_previous.delete();
    marker_restore_free.delete();
    marker_waiting_count.delete();
    marker_waiting.delete();
    last_marker_move = -10;
    marker_decodes.delete();
    markers_moved = 0;
    flush_commands.delete();
    waiting_restore.delete();
    to_keygen.delete();
    in_keypipe.delete();
    in_sort.delete();
    in_bypass.delete();
    bypass_taken.delete();
    slot_owner.delete();
    foreach (marker_cycle[c]) marker_cycle[c] = -1;
    foreach (admitted_cycle[c]) admitted_cycle[c] = -1;
    foreach (command_cycle[c]) command_cycle[c] = -10;
    expected_sorted.delete();
    observed.delete();
    batches.delete();
    close_cycles.delete();
    close_stalls.delete();
    close_causes.delete();
    beats.delete();
    predicted_sizes.delete();
    predicted_causes.delete();
    in_packet = 0;
    packet_length = 0;
    sorted_since_bypass = BYPASS_SHARE_GAP;
    sorted_mid_batch = 0;
    bypass_skipped_last = 0;
    last_bypass_seq = -1;
    cmd_errors = 0;
    cmd_error = 0;
    apb_decoded = 0;
    foreach (stray_set[i]) begin
      stray_set[i] = 0;
      stray_open[i] = 0;
      stray_cycle[i] = -1;
    end
    irq_seen = 0;
    save_busy = 0;
    save_records_value = 0;
    save_records_known = 1;
    save_runs.delete();
    pending_save.delete();
    restore_busy = 0;
    restore_records_value = 0;
    restore_records_known = 1;
    restore_stopped = 0;
    restore_run = 0;
    restore_taken = 0;
    restore_records.delete();
    for (int c = 0; c < N_CTX; c++) abort_from_save[c] = 0;
    aw_valid_prev = 0;
    ar_valid_prev = 0;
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
    count_discarded = 0;
    count_dispatch_dropped = 0;
    count_nan = 0;
    count_in_stall = 0;
    count_out_stall = 0;
    count_in1 = 0;
    count_in1_stall = 0;
    count_wrong_port = 0;
    for (int i = 0; i < 5; i++) count_close[i] = 0;
    count_saved = 0;
    count_restored = 0;
  endfunction

  function automatic bit ray_counter(input logic [APB_ADDR_W-1:0] a);
    return (a >= REG_CNT_RAYS_IN && a <= REG_CNT_RAYS_RESTORED && a[1:0] == 0) ||
           a == REG_CNT_RAYS_IN1 || a == REG_CNT_IN1_STALL;
  endfunction

  function automatic longint counter_count(input logic [APB_ADDR_W-1:0] a);
    case (a)
      REG_CNT_RAYS_IN: return count_in;
      REG_CNT_RAYS_OUT: return count_out;
      REG_CNT_PACKETS: return count_packets;
      REG_CNT_FULL_PACKETS: return count_full;
      REG_CNT_RAYS_DROPPED: return count_dropped;
      REG_CNT_NAN_RAYS: return count_nan;
      REG_CNT_CLOSE_FILL: return count_close[CLOSE_FILL];
      REG_CNT_CLOSE_MARKER: return count_close[CLOSE_MARKER];
      REG_CNT_CLOSE_TIMEOUT: return count_close[CLOSE_TIMEOUT];
      REG_CNT_CLOSE_PRESSURE: return count_close[CLOSE_PRESSURE];
      REG_CNT_CLOSE_STANDING: return count_close[CLOSE_STANDING];
      REG_CNT_IN_STALL: return count_in_stall;
      REG_CNT_OUT_STALL: return count_out_stall;
      REG_CNT_RAYS_SAVED: return count_saved;
      REG_CNT_RAYS_IN1: return count_in1;
      REG_CNT_IN1_STALL: return count_in1_stall;
      default: return count_restored;
    endcase
  endfunction

  function automatic void clear_measurements();
    max_close_to_dispatch = 0;
    max_close_to_dispatch_backpressured = 0;
    batches_backpressured = 0;
    first_accept_cycle = -1;
    for (int c = 0; c < N_CTX; c++) max_occupancy[c] = 0;
    min_free_count = N_SLOTS;
    last_output_cycle = 0;
    total_beats = 0;
    foreach (packet_ends[i]) packet_ends[i] = 0;
    bypass_packets_inside_batch = 0;
  endfunction

  always @(posedge clk) cycle++;

  initial begin
    treelet_selftest();
    half_selftest();
    payload_fp16 = PAYLOAD_FP16;
    model_reset(0);
    clear_measurements();
    for (int c = 0; c < N_CTX; c++) occupancy_prev[c] = 0;
  end

  // Context state history

  // A change is kept with the first cycle in which STATUS shows the new state. A command
  // decoded in cycle d reaches the context unit in d + 1 and shows from d + 2.
  function automatic void set_state(input int c, input ctx_state_e next, input longint when);
    change_t change;
    change.cycle = when;
    change.state = next;
    change.reset = 0;
    history[c].push_back(change);
    state[c] = next;
  endfunction

  function automatic ctx_state_e state_at(input int c, input longint when);
    ctx_state_e result;
    result = CTX_DISABLED;
    foreach (history[c][i]) if (history[c][i].cycle <= when) result = history[c][i].state;
    return result;
  endfunction

  // Every state the context may be in from one cycle to another, one bit per state
  function automatic logic [3:0] states_between(input int c, input longint from, input longint to);
    logic [3:0] states;
    states = 0;
    states[state_at(c, from)] = 1;
    foreach (history[c][i])
      if (history[c][i].cycle > from && history[c][i].cycle <= to) states[history[c][i].state] = 1;
    return states;
  endfunction

  // The fate of a ray that dispatch takes in cycle when
  function automatic fate_e take_fate_at(input int seq, input longint when);
    case (state_at(int'(rays[seq].payload.user.ctx), when))
      CTX_ACTIVE: return FATE_OUT;
      CTX_SAVING: return FATE_SAVE;
      default: return FATE_DROP;
    endcase
  endfunction

  // PORT of a context in a cycle: a write decoded in cycle d is used from d + 1
  function automatic bit port_at(input int c, input longint when);
    bit result;
    result = 0;
    foreach (port_history[c][i]) if (port_history[c][i].cycle <= when) result = port_history[c][i].value;
    return result;
  endfunction

  // Both histories outlive a reset, because the hit scoreboard runs behind us and still looks
  // up the cycles before it. The block takes its reset one edge after the port, so a change
  // stored at the reset edge still shows in the next cycle. From the cycle after that every
  // context is DISABLED with PORT 0, and a change due then or later is never made.
  function automatic void reset_history(input longint when);
    for (int c = 0; c < N_CTX; c++) begin
      change_t kept[$];
      port_change_t ports[$];
      kept.delete();
      foreach (history[c][i]) if (history[c][i].cycle <= when + 1) kept.push_back(history[c][i]);
      history[c] = kept;
      ports.delete();
      foreach (port_history[c][i])
        if (port_history[c][i].cycle <= when + 1) ports.push_back(port_history[c][i]);
      port_history[c] = ports;

      // One entry per reset, however many edges it lasts
      if (history[c].size() != 0 && !history[c][$].reset) begin
        change_t change;
        change.cycle = when + 2;
        change.state = CTX_DISABLED;
        change.reset = 1;
        history[c].push_back(change);
      end
      if (port_at(c, when + 2)) begin
        port_change_t change;
        change.cycle = when + 2;
        change.value = 0;
        port_history[c].push_back(change);
      end
    end
  endfunction

  function automatic bit discards(input int seq, input longint when);
    ctx_state_e now;
    now = state_at(int'(rays[seq].payload.user.ctx), when);
    return now == CTX_DISABLED || now == CTX_ABORTING;
  endfunction

  // The state observation point: every change is one that a command or a save error gives
  // at its cycle, or the completion of an abort or a save
  function automatic void observe_state(input int c, input ctx_state_e seen, input longint when);
    ctx_state_e expected;
    expected = state_at(c, when);
    if (seen === expected) return;
    if (seen != CTX_DISABLED || !(expected inside {CTX_ABORTING, CTX_SAVING}) || state[c] != expected)
      $fatal(1, "scoreboard: context %0d is %s at cycle %0d, the model expects %s", c, seen.name(),
             when, expected.name());
    complete(c, expected, when);
  endfunction

  // An abort or save completed, and STATUS shows the context DISABLED from cycle when
  function automatic void complete(input int c, input ctx_state_e from, input longint when);
    // A command decided in the cycle before the change would have seen the old state in the
    // model, but the new one in the block
    if (command_cycle[c] == when - 1)
      $fatal(1, "model: a command to context %0d decoded at cycle %0d meets its completion at cycle %0d, which the model does not decide",
             c, when - 1, when);
    if (marker_cycle[c] < 0 || marker_cycle[c] >= when)
      $fatal(1, "scoreboard: context %0d completed its %s at cycle %0d before its close marker entered the key pipeline",
             c, from == CTX_SAVING ? "save" : "abort", when);
    foreach (slot_owner[slot])
      if (rays[slot_owner[slot]].payload.user.ctx == c)
        $fatal(1, "scoreboard: context %0d completed at cycle %0d while %s holds slot %0d", c, when,
               ray_text(slot_owner[slot]), slot);
    foreach (to_keygen[i])
      if (rays[to_keygen[i]].payload.user.ctx == c)
        $fatal(1, "scoreboard: context %0d completed at cycle %0d while %s waits for the key pipeline",
               c, when, ray_text(to_keygen[i]));

    // A stopped restore ends with the abort. Records it had not handed to the input were
    // discarded in the reader's buffer, which is not a drop.
    if (restore_busy && restore_stopped && restore_ctx == c) begin
      int left[$];
      restore_busy = 0;
      if (restore_r_beats != restore_ar_beats)
        $fatal(1, "scoreboard: abort of context %0d completed at cycle %0d with %0d restore beats still due",
               c, when, restore_ar_beats - restore_r_beats);
      left.delete();
      foreach (waiting_restore[i])
        if (rays[waiting_restore[i]].restore_run == restore_run) begin
          rays[waiting_restore[i]].admission = DISCARD;
          rays[waiting_restore[i]].done = 1;
          forget_id(waiting_restore[i]);
        end else left.push_back(waiting_restore[i]);
      waiting_restore = left;
      restore_records_value = restore_taken;
      restore_records_known = 1;
    end
    set_state(c, CTX_DISABLED, when);
  endfunction

  // The PORT a test has just written or seen refused
  function automatic void port_written(input int c, input bit value);
    if (port[c] != value)
      $fatal(1, "model: context %0d has PORT %0d, the test expects %0d", c, port[c], value);
  endfunction

  // Software saw ABORT_DONE for context c, which the state observation point showed first
  function automatic void note_abort_done(input int c);
    if (state[c] != CTX_DISABLED || history[c].size() < 2 || history[c][$].reset ||
        history[c][history[c].size()-2].state != CTX_ABORTING)
      $fatal(1, "model: ABORT_DONE for context %0d, whose abort has not completed", c);
  endfunction

  // Register model

  function automatic bit mapped(input logic [APB_ADDR_W-1:0] addr, output bit read_only,
                                output bit write_only);
    logic [APB_ADDR_W-1:0] a;
    a = addr;
    read_only  = 0;
    write_only = 0;
    if (a[1:0] != 0) return 0;
    case (a)
      REG_ID, REG_CONFIG, REG_SAVE_RECORDS, REG_RESTORE_RECORDS, REG_STATUS, REG_FREE_COUNT: begin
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
    if ((a >= REG_CNT_RAYS_IN && a <= REG_CNT_RAYS_RESTORED) || a == REG_CNT_RAYS_IN1 ||
        a == REG_CNT_IN1_STALL) begin
      read_only = 1;
      return 1;
    end
    if (tree_register(a)) return 1;
    if (a >= REG_CTX_BASE && a < REG_CTX_BASE + N_CTX * REG_CTX_STRIDE) begin
      case (a[4:0])
        5'h00, 5'h04, 5'h08, 5'h0C, 5'h10, 5'h14, 5'h1C: return 1;
        5'h18: begin
          read_only = 1;
          return 1;
        end
        default: return 0;
      endcase
    end
    return 0;
  endfunction

  // TREE_LO and TREE_HI of entries 0 to 15
  function automatic bit tree_register(input logic [APB_ADDR_W-1:0] a);
    return a[1:0] == 0 && a >= REG_TREE_BASE && a < REG_TREE_BASE + N_TREELETS * REG_TREE_STRIDE;
  endfunction

  function automatic int tree_entry(input logic [APB_ADDR_W-1:0] a);
    return int'(a - REG_TREE_BASE) / REG_TREE_STRIDE;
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
    if (tree_register(a))
      return a[2] ? tree.high_word[tree_entry(a)] & TREE_HI_MASK : tree.low_word[tree_entry(a)];
    c = (a - REG_CTX_BASE) / REG_CTX_STRIDE;
    case (a[4:0])
      5'h00: return {26'd0, 2'(state[c]), 2'd0, port[c], bypass[c]};
      5'h04: return 32'(unsigned'(grid[c].exponent));
      5'h08: return 32'(unsigned'(grid[c].base[0]));
      5'h0C: return 32'(unsigned'(grid[c].base[1]));
      5'h10: return 32'(unsigned'(grid[c].base[2]));
      5'h14: return {4'd0, quota_max[c], 4'd0, quota_min[c]};
      5'h1C: return {25'd0, 3'(grid[c].dir_bits), 2'd0, 2'(grid[c].mode)};
      default: return 0;
    endcase
  endfunction

  // Context DISABLED and holding no slot in the decode cycle
  function automatic bit context_idle(input int c, input longint when);
    return state_at(c, when) == CTX_DISABLED && occupancy_now[c] == 0;
  endfunction

  // A treelet-mode context that is not idle locks the entries it owns
  function automatic bit tree_locked(input int c, input longint when);
    return grid[c].mode == KEY_TREELET && !context_idle(c, when);
  endfunction

  // A TREE_LO or TREE_HI write is refused when the entry is enabled for a locked owner
  // before it or after it
  function automatic bit tree_write(input logic [APB_ADDR_W-1:0] a, input logic [31:0] value,
                                    input longint when);
    int i;
    logic [31:0] low_word, high_word;
    i = tree_entry(a);
    low_word = a[2] ? tree.low_word[i] : value;
    high_word = a[2] ? value & TREE_HI_MASK : tree.high_word[i];
    if (treelet_enabled(tree.high_word[i]) && tree_locked(treelet_owner(tree.low_word[i]), when))
      return 1;
    if (treelet_enabled(high_word) && tree_locked(treelet_owner(low_word), when)) return 1;
    tree.low_word[i] = low_word;
    tree.high_word[i] = high_word;
    return 0;
  endfunction

  // Key a ray of the given context would take in the key pipeline now
  function automatic key_t key_now(input payload_t ray);
    return key_with_table(as_built(ray), grid[int'(ray.user.ctx)], tree);
  endfunction

  // Predicted PSLVERR of a write, applied to the mirror when legal
  function automatic bit apb_write(input logic [APB_ADDR_W-1:0] addr, input logic [31:0] data,
                                   input logic [3:0] strb, input longint when);
    bit read_only, write_only;
    logic [APB_ADDR_W-1:0] a;
    logic [31:0] value;
    int c;
    a = addr;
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
      int errors_before;
      errors_before = cmd_errors;
      opcode = data[3:0];
      target = data[9:8];
      if (strb[1:0] != 2'b11)
        $fatal(1, "model: the testbench writes CMD with all strobes only");
      if (opcode < 1 || opcode > 7) return 1;
      case (opcode)
        4'd1:
        if (state[target] == CTX_DISABLED) set_state(target, CTX_ACTIVE, when + 2);
        else if (state[target] != CTX_ACTIVE) cmd_errors++;
        4'd2:
        if (state[target] == CTX_ACTIVE && !(restore_busy && restore_ctx == target)) begin
          set_state(target, CTX_DISABLED, when + 2);
        end else if (state[target] != CTX_DISABLED) cmd_errors++;
        4'd3: begin
          flush_commands.push_back(when);
          marker_decodes.push_back(when);
        end
        4'd7: ;
        4'd4:
        if (state[target] == CTX_ACTIVE) begin
          marker_commands[target].push_back(when);
          marker_decodes.push_back(when);
          set_state(target, CTX_ABORTING, when + 2);
          abort_from_save[target] = 0;
          if (restore_busy && restore_ctx == target && !restore_stopped) stop_restore(when);
        end else if (state[target] != CTX_ABORTING) cmd_errors++;
        4'd5:
        if (state[target] == CTX_ACTIVE && !save_busy && !(restore_busy && restore_ctx == target)) begin
          marker_commands[target].push_back(when);
          marker_decodes.push_back(when);
          start_save(target, when);
        end
        else cmd_errors++;
        4'd6:
        if (state[target] == CTX_ACTIVE && !restore_busy) start_restore(target, when);
        else cmd_errors++;
      endcase
      if (cmd_errors != errors_before) cmd_error = 1;
      return 0;
    end
    if (a == REG_IRQ_STATUS) begin
      logic [31:0] cleared;
      cleared = merge(0, data, strb);
      if (cleared[IRQ_CMD_ERROR]) cmd_error = 0;
      foreach (stray_set[i])
        if (cleared[i] && stray_set[i]) begin
          stray_set[i] = 0;
          stray_open[i] = stray_cycle[i] + STRAY_DELAY > when;
        end
      irq_seen &= ~cleared[IRQ_W-1:0];
      return 0;
    end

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
        prefix_change_t change;
        if (value[4:0] > 30) return 1;
        prefix = value[4:0];
        change.cycle = when;
        change.value = prefix;
        prefix_history.push_back(change);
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

    if (tree_register(a)) return tree_write(a, value, when);

    c = (a - REG_CTX_BASE) / REG_CTX_STRIDE;

    // CTX_KEY takes a legal MODE and DIR_BITS only while its context is DISABLED and holds
    // no slot
    if (a[4:0] == 5'h1C) begin
      if (value[1:0] == 2'd3 || value[6:4] < DIR_BITS_MIN || value[6:4] > DIR_BITS_MAX ||
          !context_idle(c, when))
        return 1;
      grid[c].mode = key_mode_e'(value[1:0]);
      grid[c].dir_bits = value[6:4];
    end

    // In treelet mode the grid changes only while the context is DISABLED and empty
    if (a[4:0] inside {5'h04, 5'h08, 5'h0C, 5'h10} && grid[c].mode == KEY_TREELET &&
        !context_idle(c, when))
      return 1;

    // A PORT change needs the context DISABLED with no slot and no hit in the decode cycle,
    // and a refused write keeps BYPASS too
    if (a[4:0] == 5'h00 && value[CTX_CFG_PORT_BIT] != port[c]) begin
      if (!context_idle(c, when) || tb_top.u_dut.hits_held[c] != 0) return 1;
      begin
        port_change_t change;
        change.cycle = when + 1;
        change.value = value[CTX_CFG_PORT_BIT];
        port_history[c].push_back(change);
      end
      port[c] = value[CTX_CFG_PORT_BIT];
    end

    case (a[4:0])
      5'h00: bypass[c] = value[0];
      5'h04: grid[c].exponent = value[7:0];
      5'h08: grid[c].base[0] = value[23:0];
      5'h0C: grid[c].base[1] = value[23:0];
      5'h10: grid[c].base[2] = value[23:0];
      default: ;
    endcase
    // Rays accepted in the cycle before the decode cycle or later enter the key pipeline
    // after it and take the new exponent, base and CTX_KEY
    if (a[4:0] inside {5'h04, 5'h08, 5'h0C, 5'h10, 5'h1C})
      for (int i = rays.size() - 1; i >= 0 && rays[i].accept_cycle >= when - 1; i--)
        if (!rays[i].restored && int'(rays[i].payload.user.ctx) == c)
          rays[i].key = key_with_table(rays[i].payload, grid[c], tree);
    case (a[4:0])
      5'h14: begin
        int min_sum;
        logic [11:0] new_min;
        logic [11:0] new_max;
        min_sum = 0;
        new_min = value[11:0];
        new_max = value[27:16];
        for (int d = 0; d < N_CTX; d++) min_sum += (d == c) ? new_min : quota_min[d];
        if (new_min > new_max || new_max == 0 || new_max > 2048 || min_sum > 1024) return 1;
        quota_min_old[c] = quota_min[c];
        quota_max_old[c] = quota_max[c];
        quota_cycle[c] = when;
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
    a = addr;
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
        data = ID_READ;
        mask = '1;
      end
      REG_CONFIG: begin
        data = 32'(PAYLOAD_FP16);
        mask = '1;
      end
      REG_SAVE_RECORDS: begin
        data = 32'(save_records_value);
        mask = save_records_known ? '1 : 32'hFFFF_0000;
      end
      REG_RESTORE_RECORDS: begin
        data = 32'(restore_records_value);
        mask = restore_records_known ? '1 : 32'hFFFF_0000;
      end
      REG_THRESHOLD, REG_TIMEOUT, REG_WATERMARK, REG_PREFIX, REG_SAVE_ADDR, REG_RESTORE_ADDR,
      REG_RESTORE_COUNT, REG_IRQ_ENABLE: begin
        data = stored(a);
        mask = '1;
      end
      REG_IRQ_STATUS: begin
        data = 32'(cmd_error) << IRQ_CMD_ERROR;
        mask = ~((32'd1 << IRQ_W) - 1) | (32'd1 << IRQ_CMD_ERROR);
        foreach (stray_set[i])
          if ((i == IRQ_STRAY_B || i == IRQ_STRAY_R) && !stray_open[i] &&
              (!stray_set[i] || stray_cycle[i] + STRAY_DELAY <= apb_decode_cycle)) begin
            data[i] = stray_set[i];
            mask[i] = 1;
          end
      end
      REG_FREE_COUNT: mask = ~32'hFFF;
      REG_STATUS: mask = 32'hFFFF_E000;
      default: ;
    endcase
    if (tree_register(a)) begin
      data = stored(a);
      mask = '1;
    end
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

  function automatic void ray_accepted(input payload_t payload, input int source,
                                       input longint when);
    ray_t ray;
    int c;
    c = payload.user.ctx;
    ray.payload = as_built(payload);
    ray.raw_user = payload.user;
    ray.payload.user.flags[7:4] = 0;
    ray.key = key_with_table(ray.payload, grid[c], tree);
    ray.nan = ray_has_nan(ray.payload.data);
    ray.bypass = bypass[c];
    ray.restored = 0;
    ray.saved = 0;
    ray.admission = WAITING;
    ray.accept_cycle = when;
    ray.batch = -1;
    ray.done = 0;
    ray.restore_run = -1;
    ray.record = -1;
    ray.source = source;
    ray.dest = 0;
    ray.slot = -1;
    ray.head_cycle = -1;
    ray.key_cycle = -1;
    ray.exit_cycle = -1;
    ray.follow_marker = -1;
    ray.arrival = -1;
    ray.take_cycle = -1;
    ray.free_cycle = -1;
    ray.fate = FATE_NONE;
    ray.save_run = -1;
    ray.save_record = -1;
    rays.push_back(ray);
    if (first_accept_cycle < 0) first_accept_cycle = when;
    id_map[int'(payload.user.ray_id)].push_back(rays.size() - 1);
    waiting_input[source].push_back(rays.size() - 1);
  endfunction

  // CNT_RAYS_DROPPED counts both kinds, which the model keeps apart
  function automatic void input_discard();
    count_dropped++;
    count_discarded++;
  endfunction

  function automatic void dispatch_drop();
    count_dropped++;
    count_dispatch_dropped++;
  endfunction

  // The ray waiting at a head in a cycle, or -1. A ray accepted in cycle t is at its head
  // from t + 1 on. A record whose third beat arrives in cycle a is offered from a + 1 and
  // judged from the cycle after its take, so it cannot move before a + 2.
  function automatic int head_front(input int head, input longint when);
    int seq;
    seq = -1;
    if (head < N_RAY_INPUTS) begin
      if (waiting_input[head].size() != 0) seq = waiting_input[head][0];
      if (seq >= 0 && rays[seq].accept_cycle >= when) seq = -1;
    end else if (head == HEAD_RESTORE && waiting_restore.size() != 0) begin
      seq = waiting_restore[0];
      if (rays[seq].accept_cycle + 1 >= when) seq = -1;
    end
    return seq;
  endfunction

  function automatic bit wrong_port(input int seq, input int head, input longint when);
    return head < N_RAY_INPUTS && port_at(int'(rays[seq].payload.user.ctx), when) != head;
  endfunction

  function automatic bit discarded_at(input int seq, input int head, input longint when);
    return discards(seq, when) || wrong_port(seq, head, when);
  endfunction

  function automatic bit kg_matches(input kg_in_t item, input int seq);
    return int'(item.ctx) == int'(rays[seq].payload.user.ctx) && item.nan === rays[seq].nan &&
        item.origin_x === lane(seq, LANE_ORIGIN_X) && item.origin_y === lane(seq, LANE_ORIGIN_Y) &&
        item.origin_z === lane(seq, LANE_ORIGIN_Z) && item.dir_x === lane(seq, LANE_DIR_X) &&
        item.dir_y === lane(seq, LANE_DIR_Y) && item.dir_z === lane(seq, LANE_DIR_Z);
  endfunction

  function automatic string head_name(input int head);
    case (head)
      0: return "input 0";
      1: return "input 1";
      HEAD_RESTORE: return "the restore head";
      default: return "the marker head";
    endcase
  endfunction

  // An input head holding a ray to discard in a cycle, or -1
  function automatic int discard_waiting(input int first, input int last, input longint when);
    for (int k = first; k <= last; k++) begin
      int head, front;
      head = (last_winner + k) % N_HEADS;
      if (head >= N_RAY_INPUTS) continue;
      front = head_front(head, when);
      if (front >= 0 && discarded_at(front, head, when)) return head;
    end
    return -1;
  endfunction

  // The moves of one cycle as in_move names them, checked against the pulses of the counter
  // table. Admissions and discards are counted in this cycle.
  function automatic void head_move(input logic [N_INGEST_HEADS-1:0] move, input bit admitted,
                                    input bit restored, input bit dropped, input longint when);
    int winner, ahead;
    if ($countones(move) > 1 || (move[HEAD_RESTORE:0] != 0) != (admitted || dropped) ||
        restored != (move[HEAD_RESTORE] && admitted))
      $fatal(1, "scoreboard: in_move %04b with ev_ray_in %0d, ev_restored %0d and ev_drop_in %0d at cycle %0d",
             move, admitted, restored, dropped, when);

    // A ray to discard can always move, so a cycle without a move has none at an input head
    if (move == 0) begin
      ahead = discard_waiting(1, N_HEADS, when);
      if (ahead >= 0)
        $fatal(1, "scoreboard: no head moved at cycle %0d while %s at %s waited to be discarded",
               when, ray_text(head_front(ahead, when)), head_name(ahead));
      return;
    end

    winner = 0;
    for (int head = 0; head < N_HEADS; head++) if (move[head]) winner = head;
    placed_by_move++;

    // Round robin from the head after the last one that moved
    ahead = -1;
    for (int k = 1; k <= N_HEADS; k++)
      if ((last_winner + k) % N_HEADS == winner) begin
        ahead = discard_waiting(1, k - 1, when);
        break;
      end
    if (ahead >= 0)
      $fatal(1, "scoreboard: %s moved at cycle %0d while %s at %s waited to be discarded, which comes first in the round robin",
             head_name(winner), when, ray_text(head_front(ahead, when)), head_name(ahead));

    if (winner == HEAD_MARKER) marker_moved(when);
    else begin
      int seq;
      seq = head_front(winner, when);
      if (seq < 0)
        $fatal(1, "scoreboard: %s %s a ray at cycle %0d, but the model holds none there (input 0 holds %0d rays, input 1 %0d, restore %0d)",
               head_name(winner), admitted ? "admits" : "discards", when, waiting_input[0].size(),
               waiting_input[1].size(), waiting_restore.size());
      if (winner == HEAD_RESTORE) begin
        void'(waiting_restore.pop_front());
        last_restore_move = when;
      end else void'(waiting_input[winner].pop_front());
      if (admitted) begin
        count_in++;
        if (restored) count_restored++;
      end else begin
        input_discard();
      end
      move_ray(seq, winner, admitted, when);
    end
    last_winner = winner;
  endfunction

  function automatic void move_ray(input int seq, input int head, input bit admitted,
                                   input longint when);
    ctx_state_e now;
    now = state_at(int'(rays[seq].payload.user.ctx), when);
    if (admitted != ((now == CTX_ACTIVE || now == CTX_SAVING) && !wrong_port(seq, head, when)))
      $fatal(1, "scoreboard: %s was %s at %s at cycle %0d while its context was %s with PORT %0d",
             ray_text(seq), admitted ? "admitted" : "discarded", head_name(head), when, now.name(),
             port_at(int'(rays[seq].payload.user.ctx), when));
    if (rays[seq].follow_marker >= 0)
      $fatal(1, "scoreboard: restored %s moved at cycle %0d, after the marker of its context that moved at cycle %0d and must follow it",
             ray_text(seq), when, rays[seq].follow_marker);
    rays[seq].head_cycle = when;
    if (rays[seq].restored && rays[seq].restore_run == restore_run) restore_taken++;
    if (admitted) begin
      rays[seq].admission = ADMIT;
      admitted_cycle[int'(rays[seq].payload.user.ctx)] = when;
      if (rays[seq].nan) count_nan++;
      if (head == 1) count_in1++;
      to_keygen.push_back(seq);
      keygen_order.push_back(0);
    end else begin
      if (wrong_port(seq, head, when)) count_wrong_port++;
      rays[seq].admission = DISCARD;
      rays[seq].done = 1;
      forget_id(seq);
    end
  endfunction

  // A marker leaves its head. Its command is known only when it reaches the key pipeline, so
  // the rays that had not moved yet are kept with it until then.
  function automatic void marker_moved(input longint when);
    int count;
    if (markers_moved >= marker_decodes.size() || marker_decodes[markers_moved] > when - 3)
      $fatal(1, "scoreboard: the marker head moves at cycle %0d, but no FLUSH, ABORT or SAVE decoded by cycle %0d waits for its marker (%0d markers moved, %0d commands)",
             when, when - 3, markers_moved, marker_decodes.size());
    markers_moved++;
    placed_markers++;
    marker_moves.push_back(when);
    marker_previous.push_back(last_marker_move);
    marker_restore_free.push_back(last_restore_move + 1);
    count = 0;
    for (int i = 0; i < N_RAY_INPUTS; i++)
      foreach (waiting_input[i][n]) begin
        marker_waiting.push_back(waiting_input[i][n]);
        count++;
      end
    foreach (waiting_restore[n]) begin
      marker_waiting.push_back(waiting_restore[n]);
      count++;
    end
    marker_waiting_count.push_back(count);
    keygen_order.push_back(1);
    last_marker_move = when;
  endfunction

  function automatic logic [FLOAT_W-1:0] lane(input int seq, input int index);
    return rays[seq].payload.data[FLOAT_W*index+:FLOAT_W];
  endfunction

  // Hand-over to the key pipeline, in the order of the moves at the heads
  function automatic void key_entry(input kg_in_t item, input longint when);
    if (keygen_order.size() == 0)
      $fatal(1, "scoreboard: the key pipeline takes a %s at cycle %0d, but nothing has moved at the heads",
             item.marker ? "marker" : "ray", when);
    if (keygen_order[0] != item.marker)
      $fatal(1, "scoreboard: the key pipeline takes a %s at cycle %0d, but a %s moved at the heads before it",
             item.marker ? "marker" : "ray", when, item.marker ? "ray" : "marker");
    void'(keygen_order.pop_front());
    if (item.marker) marker_entry(item, when);
    else enter_keypipe(item, when);
  endfunction

  // A marker taken into its head in cycle t must follow the rays in the input buffers and
  // the restore head in t. The model knows t only from below: the command's decode cycle plus
  // two, and the move of the marker before it.
  function automatic void marker_entry(input kg_in_t item, input longint when);
    longint decoded, moved, taken, restore_free;
    int count;
    bit first_record, passed_ray, passed_record;
    if (item.cause != MARK_FLUSH) marker_cycle[item.ctx] = when;
    if (item.cause == MARK_FLUSH) begin
      if (flush_commands.size() == 0)
        $fatal(1, "scoreboard: a flush marker enters the key pipeline at cycle %0d with no FLUSH decoded",
               when);
      decoded = flush_commands.pop_front();
    end else begin
      if (marker_commands[item.ctx].size() == 0)
        $fatal(1, "scoreboard: a %s marker of context %0d enters the key pipeline at cycle %0d with no command decoded",
               item.cause == MARK_ABORT ? "abort" : "save", item.ctx, when);
      decoded = marker_commands[item.ctx].pop_front();
    end

    moved = marker_moves.pop_front();
    taken = marker_previous.pop_front();
    if (taken < decoded + 2) taken = decoded + 2;
    restore_free = marker_restore_free.pop_front();
    count = marker_waiting_count.pop_front();
    if (when < moved + 1)
      $fatal(1, "scoreboard: the marker that moved at cycle %0d enters the key pipeline in the same cycle",
             moved);

    // Rays and records that had not moved when the marker did
    first_record = 1;
    passed_ray = 0;
    passed_record = 0;
    for (int n = 0; n < count; n++) begin
      int seq;
      bit follows;
      seq = marker_waiting.pop_front();
      follows = item.cause == MARK_FLUSH || rays[seq].payload.user.ctx == item.ctx;
      if (follows && rays[seq].restored) passed_record = 1;
      else if (follows) passed_ray = 1;
      if (!rays[seq].restored) begin
        if (follows && rays[seq].accept_cycle <= taken - 1)
          $fatal(1, "scoreboard: the marker of the command decoded at cycle %0d moved at cycle %0d ahead of %s, accepted at cycle %0d on input %0d",
                 decoded, moved, ray_text(seq), rays[seq].accept_cycle, rays[seq].source);
        continue;
      end

      // No record of the context is taken after an accepted ABORT or SAVE is decided, so
      // every one that moves later was in the restore head ahead of the marker
      if (item.cause != MARK_FLUSH && follows) begin
        if (rays[seq].head_cycle >= 0)
          $fatal(1, "scoreboard: restored %s moved at cycle %0d, after the marker of the command decoded at cycle %0d that moved at cycle %0d",
                 ray_text(seq), rays[seq].head_cycle, decoded, moved);
        rays[seq].follow_marker = moved;
      end

      // A flush follows the oldest record left if the restore head had surely taken it. A
      // whole record is offered from the cycle after its third beat, and the head takes it
      // then or in the cycle after its last move, whichever is later. A stopped restore
      // discards the records it had not handed over by the cycle after the ABORT.
      if (item.cause == MARK_FLUSH && first_record) begin
        longint loaded;
        first_record = 0;
        loaded = rays[seq].accept_cycle + 1;
        if (loaded < restore_free) loaded = restore_free;
        if (loaded <= taken - 1 &&
            !(restore_stopped && rays[seq].restore_run == restore_run && loaded > restore_stop_cycle + 1))
          $fatal(1, "scoreboard: the flush marker of the FLUSH decoded at cycle %0d moved at cycle %0d ahead of restored %s, in the restore head from cycle %0d at the latest",
                 decoded, moved, ray_text(seq), loaded + 1);
      end
    end
    if (passed_ray) markers_past_rays++;
    if (passed_record) markers_past_records++;
  endfunction

  function automatic void enter_keypipe(input kg_in_t item, input longint when);
    int seq, c;
    seq = to_keygen.pop_front();
    c = int'(rays[seq].payload.user.ctx);
    if (!kg_matches(item, seq))
      $fatal(1, "scoreboard: the key pipeline takes context %0d at cycle %0d with other floats than %s, the next admitted ray",
             item.ctx, when, ray_text(seq));
    if (slot_owner.exists(int'(item.slot)))
      $fatal(1, "scoreboard: %s gets slot %0d at cycle %0d, which %s still holds", ray_text(seq),
             item.slot, when, ray_text(slot_owner[int'(item.slot)]));
    slot_owner[int'(item.slot)] = seq;
    rays[seq].slot = int'(item.slot);
    rays[seq].key_cycle = when;
    rays[seq].key = key_with_table(rays[seq].payload, grid[c], tree);
    in_keypipe.push_back(seq);
  endfunction

  // A ray leaves the key pipeline for the batch unit and takes BYPASS of this cycle
  longint arrivals = 0;

  function automatic void key_exit(input kg_out_t item, input longint when);
    int seq, c;
    if (item.marker) return;
    if (in_keypipe.size() == 0)
      $fatal(1, "scoreboard: a ray leaves the key pipeline at cycle %0d, but none entered it", when);
    seq = in_keypipe.pop_front();
    c = int'(rays[seq].payload.user.ctx);
    if (int'(item.pair.slot) != rays[seq].slot || int'(item.ctx) != c || item.nan !== rays[seq].nan)
      $fatal(1, "scoreboard: the key pipeline gives slot %0d of context %0d at cycle %0d, expected %s in slot %0d",
             item.pair.slot, item.ctx, when, ray_text(seq), rays[seq].slot);
    if (item.pair.key !== rays[seq].key)
      $fatal(1, "scoreboard: %s leaves the key pipeline at cycle %0d with key 0x%09h (entered at cycle %0d)",
             ray_text(seq), when, item.pair.key, rays[seq].key_cycle);
    rays[seq].bypass = bypass[c];
    rays[seq].exit_cycle = when;
    rays[seq].arrival = arrivals++;
    if (rays[seq].bypass) in_bypass.push_back(seq);
    else in_sort.push_back(seq);
  endfunction

  // Dispatch takes a ray, and the state of this cycle decides its fate
  function automatic void take(input int seq, input longint when);
    rays[seq].take_cycle = when;
    rays[seq].fate = take_fate_at(seq, when);
    rays[seq].dest = port_at(int'(rays[seq].payload.user.ctx), when);
    if (rays[seq].fate == FATE_SAVE) pending_save.push_back(seq);
  endfunction

  function automatic void sorted_take(input slot_t slot, input longint when);
    if (!slot_owner.exists(int'(slot)))
      $fatal(1, "scoreboard: the sorted stream carries slot %0d at cycle %0d, which no ray holds",
             slot, when);
    take(slot_owner[int'(slot)], when);
  endfunction

  function automatic void bypass_take(input byp_elem_t item, input longint when);
    int seq;
    if (in_bypass.size() == 0)
      $fatal(1, "scoreboard: dispatch takes from the bypass FIFO at cycle %0d, which the model holds empty",
             when);
    seq = in_bypass.pop_front();
    if (int'(item.slot) != rays[seq].slot || item.ctx != rays[seq].key.ctx ||
        item.octant != rays[seq].key.octant)
      $fatal(1, "scoreboard: dispatch takes slot %0d (context %0d, octant %0d) from the bypass FIFO at cycle %0d, expected %s in slot %0d",
             item.slot, item.ctx, item.octant, when, ray_text(seq), rays[seq].slot);
    take(seq, when);
    bypass_taken.push_back(seq);
  endfunction

  // Dispatch frees a slot. A dropped ray counts in CNT_RAYS_DROPPED in this cycle.
  function automatic void slot_freed(input slot_t slot, input longint when);
    int seq;
    if (!slot_owner.exists(int'(slot)))
      $fatal(1, "scoreboard: dispatch frees slot %0d at cycle %0d, which no ray holds", slot, when);
    seq = slot_owner[int'(slot)];
    if (rays[seq].take_cycle < 0)
      $fatal(1, "scoreboard: dispatch frees slot %0d of %s at cycle %0d before taking it", slot,
             ray_text(seq), when);
    slot_owner.delete(int'(slot));
    rays[seq].free_cycle = when;
    if (rays[seq].fate == FATE_DROP) begin
      dispatch_drop();
      rays[seq].done = 1;
      forget_id(seq);
    end
  endfunction

  // Batch resolution, at the last ray of a batch on the sorted stream. The batch holds the
  // next rays that reached the batch unit, sorted by key, and equal keys keep their order.
  function automatic void resolve_batch();
    int size;
    int members[$];
    batch_t batch;

    // Locals are cleared by hand: Verilator keeps them static once the function is inlined
    members.delete();
    size = observed.size();
    if (in_sort.size() < size)
      $fatal(1, "scoreboard: batch %0d has %0d rays on the sorted stream, but only %0d admitted rays reached the batch unit",
             batches.size(), size, in_sort.size());
    for (int i = 0; i < size; i++) members.push_back(in_sort.pop_front());
    members.sort() with (longint'(rays[item].key) * 64'd67108864 + rays[item].arrival);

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
    batch.stalls_at_close = close_stalls.pop_front();
    batch.cause = close_causes.pop_front();
    batch.size = size;
    batch.remaining = size;
    batch.last_cycle = batch.close_cycle;
    if (observed[0].cycle < batch.close_cycle)
      $fatal(1, "scoreboard: batch %0d starts on the sorted stream at cycle %0d, before its close at %0d",
             batches.size(), observed[0].cycle, batch.close_cycle);

    foreach (members[i]) begin
      expected_t entry;
      if (int'(observed[i].slot) != rays[members[i]].slot || observed[i].key !== rays[members[i]].key)
        $fatal(1, "scoreboard: batch %0d position %0d of %0d has key 0x%09h in slot %0d on the sorted stream, expected %s in slot %0d",
               batches.size(), i, size, observed[i].key, observed[i].slot, ray_text(members[i]),
               rays[members[i]].slot);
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
      // Batches that met output or save-writer backpressure get their own figure
      if (stall_total != batches[b].stalls_at_close) begin
        batches_backpressured++;
        if (latency > max_close_to_dispatch_backpressured)
          max_close_to_dispatch_backpressured = latency;
      end else if (latency > max_close_to_dispatch) max_close_to_dispatch = latency;
      if (bound_check && latency > DRAIN_BOUND &&
          (bound_backpressured || stall_total == batches[b].stalls_at_close))
        $fatal(1, "scoreboard: batch %0d of %0d rays took %0d cycles from close to its last dispatch, bound %0d",
               b, batches[b].size, latency, DRAIN_BOUND);
    end
  endfunction

  function automatic bit prefix_differs(input key_t a, input key_t b, input logic [4:0] length);
    if (length == 0) return 0;
    return (a.morton >> (MORTON_W - length)) != (b.morton >> (MORTON_W - length));
  endfunction

  // Packet decision in front of ray next, taken from the sorted stream in cycle when: 0 to
  // continue, 1 to end, 2 when either is legal. PREFIX applies to rays taken after the cycle of
  // its write, and a later write may still reach the decision.
  function automatic int prefix_outcome(input int first, input int next, input longint when);
    logic [4:0] length;
    bit may_end, may_continue;
    length = PREFIX_RESET;
    foreach (prefix_history[i]) if (prefix_history[i].cycle < when) length = prefix_history[i].value;
    may_end = prefix_differs(rays[first].key, rays[next].key, length);
    may_continue = !may_end;
    foreach (prefix_history[i])
      if (prefix_history[i].cycle >= when) begin
        if (prefix_differs(rays[first].key, rays[next].key, prefix_history[i].value)) may_end = 1;
        else may_continue = 1;
      end
    return may_end && may_continue ? 2 : int'(may_end);
  endfunction

  function automatic int break_outcome(input int first, input int next, input longint when);
    if (rays[next].key.ctx != rays[first].key.ctx || rays[next].key.octant != rays[first].key.octant)
      return 1;
    return prefix_outcome(first, next, when);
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

  // A sorted ray that dispatch dropped or diverted, which the output passes
  function automatic void skip_sorted(input longint when, input int seen);
    expected_t entry;
    entry = expected_sorted.pop_front();
    if (rays[entry.seq].fate == FATE_OUT)
      $fatal(1, "scoreboard: output order wrong at cycle %0d: expected %s, seen %s", when,
             ray_text(entry.seq), ray_text(seen));
    if (in_packet && !packet_bypass)
      $fatal(1, "scoreboard: sorted packet continues over %s %s at cycle %0d",
             rays[entry.seq].fate == FATE_SAVE ? "diverted" : "dropped", ray_text(entry.seq), when);
    if (in_packet && packet_bypass)
      $fatal(1, "scoreboard: dispatch passes on %s %s inside a bypass packet (slot freed at cycle %0d)",
             rays[entry.seq].fate == FATE_SAVE ? "diverted" : "dropped", ray_text(entry.seq),
             rays[entry.seq].free_cycle);
    sorted_since_bypass++;
    sorted_mid_batch = !entry.batch_last;
    ray_finished(entry.seq, entry.take_cycle);
  endfunction

  // A batch streams from dispatch's take of its first ray until it passes on its last. With
  // the last sorted ray passed on ending a batch, a sorted ray taken before bypass ray seq
  // and passed on after it shows that the next batch already streamed when seq started.
  function automatic bit batch_streams(input int seq);
    if (sorted_mid_batch) return 1;
    if (expected_sorted.size() != 0) return expected_sorted[0].take_cycle < rays[seq].take_cycle;
    if (observed.size() != 0) return observed[0].cycle < rays[seq].take_cycle;
    return 0;
  endfunction

  // Where the batch that streams at bypass ray seq's start stands, for failure messages
  function automatic string share_text(input int seq);
    string text, fate;
    if (sorted_mid_batch) text = "the last sorted ray passed on does not end its batch";
    else if (expected_sorted.size() != 0)
      text = $sformatf("the next batch's first ray, %s, was taken at cycle %0d",
                       ray_text(expected_sorted[0].seq), expected_sorted[0].take_cycle);
    else if (observed.size() != 0)
      text = $sformatf("the next batch's first ray was taken at cycle %0d", observed[0].cycle);
    else text = "no batch streams";
    text = {text, $sformatf(", %0d sorted rays since the last bypass packet", sorted_since_bypass)};
    if (last_bypass_seq >= 0) begin
      case (rays[last_bypass_seq].fate)
        FATE_OUT: fate = "output";
        FATE_SAVE: fate = "diverted";
        default: fate = "dropped";
      endcase
      text = {text, $sformatf(", which ended with %s (%s, taken at cycle %0d, slot freed at cycle %0d)",
                              ray_text(last_bypass_seq), fate, rays[last_bypass_seq].take_cycle,
                              rays[last_bypass_seq].free_cycle)};
    end
    return text;
  endfunction

  // A dropped or diverted bypass ray is a bypass packet of its own, so it obeys the share rule
  // and restarts the count where dispatch passed it on
  function automatic void skip_bypass(input longint when);
    int seq;
    bit streams;
    string fate;
    seq = bypass_taken.pop_front();
    fate = rays[seq].fate == FATE_SAVE ? "diverted" : "dropped";
    if (in_packet)
      $fatal(1, "scoreboard: dispatch passes on %s %s inside a %s packet (slot freed at cycle %0d, seen at cycle %0d)",
             fate, ray_text(seq), packet_bypass ? "bypass" : "sorted", rays[seq].free_cycle, when);
    streams = batch_streams(seq);
    if (streams && sorted_since_bypass < BYPASS_SHARE_GAP)
      $fatal(1, "scoreboard: %s %s (taken at cycle %0d, slot freed at cycle %0d) is passed on inside a sorted batch: %s",
             fate, ray_text(seq), rays[seq].take_cycle, rays[seq].free_cycle, share_text(seq));
    if (streams) begin
      if (rays[seq].fate == FATE_SAVE) share_diverted++;
      else share_dropped++;
    end
    sorted_since_bypass = 0;
    bypass_skipped_last = streams;
    last_bypass_seq = seq;
  endfunction

  // Dropped and diverted rays of both sources that dispatch passed on before the ray whose slot
  // it freed in cycle limit, in the order of the slot frees. Returns 1 when a ray of a batch
  // not yet ended on the sorted stream comes first, so the caller waits for the batch.
  function automatic bit pass_unseen(input longint limit, input longint when, input int seen);
    forever begin
      longint sorted_free, bypass_free;
      bit unresolved;
      sorted_free = limit;
      bypass_free = limit;
      unresolved = 0;
      if (expected_sorted.size() != 0) begin
        if (rays[expected_sorted[0].seq].free_cycle >= 0)
          sorted_free = rays[expected_sorted[0].seq].free_cycle;
      end else if (observed.size() != 0 && observed[0].seq >= 0 &&
                   rays[observed[0].seq].free_cycle >= 0) begin
        sorted_free = rays[observed[0].seq].free_cycle;
        unresolved = 1;
      end
      if (bypass_taken.size() != 0 && rays[bypass_taken[0]].free_cycle >= 0)
        bypass_free = rays[bypass_taken[0]].free_cycle;
      if (sorted_free >= limit && bypass_free >= limit) return 0;
      if (sorted_free < bypass_free) begin
        if (unresolved) return 1;
        if (rays[expected_sorted[0].seq].fate == FATE_OUT) return 0;
        skip_sorted(when, seen);
      end else begin
        if (rays[bypass_taken[0]].fate == FATE_OUT) return 0;
        skip_bypass(when);
      end
    end
  endfunction

  // A ray that left, was saved or was dropped can match no later beat or record
  function automatic void forget_id(input int seq);
    int id;
    id = int'(rays[seq].payload.user.ray_id);
    foreach (id_map[id][i])
      if (id_map[id][i] == seq) begin
        id_map[id].delete(i);
        break;
      end
  endfunction

  // The bypass ray dispatch takes after the front one, or the FIFO's head, or -1
  function automatic int next_bypass();
    if (bypass_taken.size() > 1) return bypass_taken[1];
    if (in_bypass.size() != 0) return in_bypass[0];
    return -1;
  endfunction

  // Match output beats against the model, in order
  function automatic void process_beats();
    while (beats.size() != 0) begin
      beat_t beat;
      int seq;
      bit expect_last;
      int next;
      packet_end_e end_kind;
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
      if (rays[seq].take_cycle >= 0 && beat.dest !== rays[seq].dest)
        $fatal(1, "scoreboard: %s left at cycle %0d with TDEST %0d, its context had PORT %0d when dispatch took it at cycle %0d",
               ray_text(seq), beat.cycle, beat.dest, rays[seq].dest, rays[seq].take_cycle);

      if (rays[seq].bypass) begin
        if (pass_unseen(rays[seq].free_cycle, beat.cycle, seq)) break;
        while (bypass_taken.size() != 0 && bypass_taken[0] != seq &&
               rays[bypass_taken[0]].fate != FATE_OUT)
          skip_bypass(beat.cycle);
        if (bypass_taken.size() == 0 || bypass_taken[0] != seq)
          $fatal(1, "scoreboard: bypass order wrong at cycle %0d: %s left, dispatch took %s",
                 beat.cycle, ray_text(seq),
                 bypass_taken.size() != 0 ? ray_text(bypass_taken[0]) : "no ray to output");
        if (rays[seq].fate != FATE_OUT)
          $fatal(1, "scoreboard: bypass %s left on the output at cycle %0d, but its context was %s when dispatch took it at cycle %0d",
                 ray_text(seq), beat.cycle,
                 state_at(int'(rays[seq].payload.user.ctx), rays[seq].take_cycle).name(),
                 rays[seq].take_cycle);
      end else begin
        int position;
        position = -1;
        foreach (expected_sorted[i])
          if (expected_sorted[i].seq == seq) begin
            position = i;
            break;
          end
        if (position < 0) begin
          // Its batch is not resolved yet, so every resolved entry must be dropped or diverted
          foreach (expected_sorted[i])
            if (rays[expected_sorted[i].seq].fate == FATE_OUT)
              $fatal(1, "scoreboard: output order wrong at cycle %0d: expected %s, seen %s",
                     beat.cycle, ray_text(expected_sorted[i].seq), ray_text(seq));
          break;
        end
        if (rays[seq].fate != FATE_OUT)
          $fatal(1, "scoreboard: %s left on the output at cycle %0d, but its context was %s when dispatch took it at cycle %0d",
                 ray_text(seq), beat.cycle,
                 state_at(int'(rays[seq].payload.user.ctx), rays[seq].take_cycle).name(),
                 rays[seq].take_cycle);
        void'(pass_unseen(rays[seq].free_cycle, beat.cycle, seq));
        position = 0;
        while (expected_sorted[position].seq != seq) position++;
        for (int i = 0; i < position; i++) skip_sorted(beat.cycle, seq);
      end

      // Packet framing
      if (!in_packet) begin
        // Dropped and diverted rays never reach the port. pass_unseen has placed those that
        // dispatch freed before this bypass ray ahead of it, by the order of the frees, because
        // a bypass ray can wait in dispatch's input slice long after its take while sorted rays
        // pass it.
        if (rays[seq].bypass && batch_streams(seq)) begin
          if (sorted_since_bypass < BYPASS_SHARE_GAP)
            $fatal(1, "scoreboard: bypass packet starts at cycle %0d inside a sorted batch after only %0d sorted rays: %s",
                   beat.cycle, sorted_since_bypass, share_text(seq));
          if (bypass_skipped_last) share_packets_after++;
          bypass_packets_inside_batch++;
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
        if (!packet_bypass && prefix_outcome(packet_first, seq, expected_sorted[0].take_cycle) == 1)
          $fatal(1, "scoreboard: packet mixes Morton prefixes at cycle %0d", beat.cycle);
      end
      packet_length++;
      if (packet_length > PACKET_MAX)
        $fatal(1, "scoreboard: packet longer than %0d rays at cycle %0d", PACKET_MAX, beat.cycle);

      if (packet_bypass) begin
        // The next ray ends the packet if dispatch took it and does not output it, or if it
        // has another context or octant. An early end is legal whenever the FIFO ran empty.
        expect_last = packet_length == PACKET_MAX;
        next = next_bypass();
        if (next >= 0 && rays[next].take_cycle >= 0 &&
            (rays[next].fate != FATE_OUT || rays[next].key.ctx != rays[packet_first].key.ctx ||
             rays[next].key.octant != rays[packet_first].key.octant))
          expect_last = 1;
        if (expect_last && !beat.last)
          $fatal(1, "scoreboard: bypass packet did not end after %s at cycle %0d", ray_text(seq),
                 beat.cycle);

        // An early end needs an empty bypass FIFO. A ray accepted long before, with slots to
        // spare and the input flowing ever since, was already in it.
        if (beat.last && !expect_last && next >= 0 &&
            (rays[next].take_cycle >= 0 ? rays[next].fate == FATE_OUT :
             take_fate_at(next, beat.cycle) == FATE_OUT) &&
            rays[next].accept_cycle + BYPASS_SETTLE < beat.cycle &&
            last_starved_cycle < rays[next].accept_cycle &&
            last_in_stall_cycle < rays[next].accept_cycle)
          $fatal(1, "scoreboard: bypass packet ended at cycle %0d after %0d rays while %s, accepted at cycle %0d, waited",
                 beat.cycle, packet_length, ray_text(next), rays[next].accept_cycle);
        void'(bypass_taken.pop_front());
      end else begin
        expected_t entry;
        entry = expected_sorted.pop_front();
        expect_last = packet_length == PACKET_MAX || entry.batch_last;
        sorted_mid_batch = !entry.batch_last;
        sorted_since_bypass++;
        end_kind = packet_length == PACKET_MAX ? END_FULL : END_BATCH;
        if (!expect_last) begin
          next = expected_sorted[0].seq;
          if (rays[next].fate != FATE_OUT) begin
            expect_last = 1;
            end_kind = END_NOT_OUTPUT;
          end else begin
            int outcome;
            outcome = break_outcome(packet_first, next, expected_sorted[0].take_cycle);
            expect_last = outcome == 2 ? beat.last : outcome == 1;
            end_kind = outcome == 2 ? END_EITHER :
                rays[next].key.ctx != rays[packet_first].key.ctx ||
                rays[next].key.octant != rays[packet_first].key.octant ? END_CONTEXT_OCTANT :
                END_PREFIX;
          end
        end
        if (expect_last != beat.last)
          $fatal(1, "scoreboard: TLAST %0d after %s at cycle %0d, expected %0d (packet of %0d)",
                 beat.last, ray_text(seq), beat.cycle, expect_last, packet_length);
        if (beat.last) packet_ends[end_kind]++;
      end

      if (beat.last) begin
        in_packet = 0;
        if (packet_bypass) begin
          sorted_since_bypass = 0;
          bypass_skipped_last = 0;
          last_bypass_seq = seq;
        end
      end
      total_beats++;
      last_output_cycle = beat.cycle;
      forget_id(seq);
      ray_finished(seq, beat.cycle);
      void'(beats.pop_front());
    end
  endfunction

  // Sampling: values are stable at the falling edge and transfer at the next rising edge
  int occupancy_sum;
  int port_packet_length = 0;
  longint counter_read;
  int records_taken_read;
  longint event_cycle;
  logic [COUNT_W-1:0] occupancy_now[N_CTX];

  // The block registers its reset once, so its ports follow the reset seen at the last edge
  logic rst_edge = 1'b0;
  always @(posedge clk) rst_edge <= rst_n;

  initial begin
    forever begin
      @(negedge clk);
      event_cycle = cycle + 1;
      occupancy_now[0] = occupancy_0;
      occupancy_now[1] = occupancy_1;
      occupancy_now[2] = occupancy_2;
      occupancy_now[3] = occupancy_3;

      if (rst_n === 1'b0) was_reset = 1;
      if (rst_n === 1'b1 && rst_edge === 1'b1 && was_reset) begin
        // A counter read returns the events of the cycles before its decode cycle, so the
        // count is taken ahead of this cycle's events
        if (psel === 1'b1 && penable === 1'b1 && !apb_decoded && pwrite !== 1'b1) begin
          if (ray_counter(paddr)) counter_read = counter_count(paddr);
          records_taken_read = restore_taken;
        end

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
          logic [COUNT_W-1:0] maximum;
          maximum = quota_max[c];
          if (event_cycle <= quota_cycle[c] + 2 && quota_max_old[c] > maximum)
            maximum = quota_max_old[c];
          if (occupancy_now[c] > occupancy_prev[c] && occupancy_now[c] > maximum)
            $fatal(1, "scoreboard: context %0d holds %0d slots, above its maximum %0d at cycle %0d",
                   c, occupancy_now[c], maximum, event_cycle);
          if (occupancy_now[c] > max_occupancy[c]) max_occupancy[c] = occupancy_now[c];
        end
        begin
          int reserved;
          reserved = 0;
          for (int c = 0; c < N_CTX; c++) begin
            logic [COUNT_W-1:0] minimum;
            minimum = quota_min[c];
            if (event_cycle <= quota_cycle[c] + 3 && quota_min_old[c] < minimum)
              minimum = quota_min_old[c];
            if ((state[c] == CTX_ACTIVE || state[c] == CTX_SAVING) && minimum > occupancy_now[c])
              reserved += minimum - occupancy_now[c];
            if (occupancy_now[c] >= quota_max[c]) last_starved_cycle = event_cycle;
          end
          if (free_count <= reserved) last_starved_cycle = event_cycle;
          if (reserve_check && free_count < reserved)
            $fatal(1, "scoreboard: %0d free slots but %0d still reserved at cycle %0d", free_count,
                   reserved, event_cycle);
        end
        for (int c = 0; c < N_CTX; c++) occupancy_prev[c] = occupancy_now[c];
        if (free_count < min_free_count) min_free_count = free_count;

        if ($isunknown({ray_tready, ray1_tready, pkt_tvalid, sorted_valid, sorted_ready, ev_close}))
          $fatal(1, "scoreboard: X on a handshake at cycle %0d", event_cycle);

        // Context states
        if ($isunknown({ctx_state_0, ctx_state_1, ctx_state_2, ctx_state_3}))
          $fatal(1, "scoreboard: a context state is X at cycle %0d", event_cycle);
        observe_state(0, ctx_state_e'(ctx_state_0), event_cycle);
        observe_state(1, ctx_state_e'(ctx_state_1), event_cycle);
        observe_state(2, ctx_state_e'(ctx_state_2), event_cycle);
        observe_state(3, ctx_state_e'(ctx_state_3), event_cycle);

        // Input, input head and key pipeline
        if (ray_tvalid === 1'b1 && ray_tready === 1'b1) ray_accepted({ray_tuser, ray_tdata}, 0, event_cycle);
        if (ray1_tvalid === 1'b1 && ray1_tready === 1'b1)
          ray_accepted({ray1_tuser, ray1_tdata}, 1, event_cycle);
        if (ray_tvalid === 1'b1 && ray_tready !== 1'b1) begin
          count_in_stall++;
          last_in_stall_cycle = event_cycle;
        end
        if (ray1_tvalid === 1'b1 && ray1_tready !== 1'b1) begin
          count_in1_stall++;
          last_in_stall_cycle = event_cycle;
        end
        if ($isunknown({ev_ray_in, ev_restored, ev_drop_in, in_move, kg_in_valid, kg_in_ready,
                        kg_out_valid, kg_out_ready, byp_valid, byp_ready, free_valid}))
          $fatal(1, "scoreboard: X on an input or dispatch observation point at cycle %0d",
                 event_cycle);
        if (ev_ray_in + ev_drop_in > 1)
          $fatal(1, "scoreboard: input head events %b%b%b at cycle %0d", ev_ray_in, ev_restored,
                 ev_drop_in, event_cycle);
        head_move(in_move, ev_ray_in, ev_restored, ev_drop_in, event_cycle);
        if (kg_in_valid && kg_in_ready) key_entry(kg_in_data, event_cycle);
        if (kg_out_valid && kg_out_ready) key_exit(kg_out_data, event_cycle);

        // Cycles in which the saving context has drained
        if (save_busy && !save_error && marker_cycle[save_ctx] > save_runs[$].start_cycle &&
            occupancy_now[save_ctx] == 0 && admitted_cycle[save_ctx] != event_cycle)
          save_drained.push_back(event_cycle);

        // Close pulses
        if (ev_close === 1'b1) begin
          close_cycles.push_back(event_cycle);
          close_stalls.push_back(stall_total);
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
          item.seq = slot_owner.exists(int'(item.slot)) ? slot_owner[int'(item.slot)] : -1;
          if ($isunknown(sorted_data)) $fatal(1, "scoreboard: X on the sorted stream at cycle %0d", event_cycle);
          if (observed.size() != 0 && item.key < observed[$].key)
            $fatal(1, "scoreboard: sorted stream key 0x%09h follows 0x%09h in one batch at cycle %0d",
                   item.key, observed[$].key, event_cycle);
          observed.push_back(item);
          sorted_take(item.slot, event_cycle);
          if (item.batch_last) resolve_batch();
        end
        if (byp_valid && byp_ready) bypass_take(byp_data, event_cycle);
        if (free_valid) slot_freed(free_slot, event_cycle);

        // Output. The counters follow the port in the cycle of each handshake, since a beat
        // may wait in the model for the end of its batch on the sorted stream.
        if (pkt_tvalid === 1'b1 && pkt_tready === 1'b1) begin
          beat_t beat;
          beat.payload = {pkt_tuser, pkt_tdata};
          beat.last = pkt_tlast;
          beat.dest = pkt_tdest;
          beat.cycle = event_cycle;
          beats.push_back(beat);
          count_out++;
          port_packet_length++;
          if (pkt_tlast === 1'b1) begin
            count_packets++;
            if (port_packet_length == PACKET_MAX) count_full++;
            port_packet_length = 0;
          end
        end
        if (pkt_tvalid === 1'b1 && pkt_tready !== 1'b1) count_out_stall++;
        process_beats();

        // Save writer and restore reader
        if ((pkt_tvalid === 1'b1 && pkt_tready !== 1'b1) || (awvalid === 1'b1 && awready !== 1'b1) ||
            (wvalid === 1'b1 && wready !== 1'b1))
          stall_total++;
        if (awvalid === 1'b1 && !aw_valid_prev) aw_valid_since = event_cycle;
        if (arvalid === 1'b1 && !ar_valid_prev) ar_valid_since = event_cycle;
        aw_valid_prev = awvalid === 1'b1 && awready !== 1'b1;
        ar_valid_prev = arvalid === 1'b1 && arready !== 1'b1;
        if (awvalid === 1'b1 && awready === 1'b1) save_address(awaddr, awlen, event_cycle);
        if (wvalid === 1'b1 && wready === 1'b1) save_beat_seen(wdata, event_cycle);
        if (bvalid === 1'b1 && bready === 1'b1) save_response(bresp, event_cycle);
        if (arvalid === 1'b1 && arready === 1'b1) restore_address(araddr, arlen, event_cycle);
        if (rvalid === 1'b1 && rready === 1'b1) restore_beat_seen(rdata, rresp, event_cycle);

        // Register accesses take effect in their decode cycle, the first access cycle, after
        // the events of that cycle so that a counter clear loses them. The response is checked
        // with PREADY in the next cycle. The hit scoreboard checks the hit path's own registers.
        if (psel === 1'b1 && penable === 1'b1 && !apb_decoded) begin
          apb_decoded = 1;
          apb_decode_cycle = event_cycle;
          if (pwrite && paddr == REG_CMD) command_cycle[pwdata[9:8]] = event_cycle;
          apb_hit_register = tb_top.u_hit_scoreboard.hit_register(paddr);
          if (apb_hit_register) begin
            apb_error = 0;
          end else if (pwrite) begin
            apb_error = apb_write(paddr, pwdata, pstrb, event_cycle);
          end else begin
            apb_read(paddr, apb_error, apb_data, apb_mask);
          end
        end else if (psel === 1'b1 && penable === 1'b1 && pready !== 1'b1) begin
          $fatal(1, "scoreboard: no PREADY at cycle %0d for the access to 0x%03h decoded at cycle %0d",
                 event_cycle, paddr, apb_decode_cycle);
        end
        if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1) begin
          if (event_cycle != apb_decode_cycle + 1)
            $fatal(1, "scoreboard: PREADY at cycle %0d for the access to 0x%03h decoded at cycle %0d, expected one wait state",
                   event_cycle, paddr, apb_decode_cycle);
          apb_decoded = 0;
        end
        if (psel === 1'b1 && penable === 1'b1 && pready === 1'b1 && !apb_hit_register) begin
          if (pwrite) begin
            if (pslverr !== apb_error)
              $fatal(1, "scoreboard: write of 0x%08h to 0x%03h (strobes %04b) gave PSLVERR %0d, the model predicts %0d",
                     pwdata, paddr, pstrb, pslverr, apb_error);
          end else begin
            if (pslverr !== apb_error)
              $fatal(1, "scoreboard: read of 0x%03h gave PSLVERR %0d, the model predicts %0d", paddr,
                     pslverr, apb_error);
            if (!apb_error && ((prdata ^ apb_data) & apb_mask) != 0)
              $fatal(1, "scoreboard: read of 0x%03h gave 0x%08h, the model predicts 0x%08h under mask 0x%08h",
                     paddr, prdata, apb_data, apb_mask);
            if (!apb_error && ray_counter(paddr) && prdata != 32'(counter_read))
              $fatal(1, "scoreboard: counter at 0x%03h read %0d in the access decoded at cycle %0d, the model counts %0d",
                     paddr, prdata, apb_decode_cycle, counter_read);
            if (!apb_error) engine_read(paddr, prdata, event_cycle);
          end
        end
      end else if (rst_edge === 1'b0 && was_reset) begin
        if (ray_tready !== 1'b0 || pkt_tvalid !== 1'b0 || pready !== 1'b0)
          $fatal(1, "scoreboard: a port offers or accepts a transfer during reset at cycle %0d",
                 event_cycle);
      end
      @(posedge clk);
      if (rst_n !== 1'b1) begin
        model_reset(event_cycle);
        port_packet_length = 0;
      end
    end
  end

  // Save and restore engines

  // Cycles an engine may take to see an error or a stop before it stops issuing bursts
  localparam longint ENGINE_REACTION = 2;

  function automatic logic [AXI_DATA_W-1:0] memory_line(input longint unsigned addr);
    return tb_top.u_memory.read_line(addr & 64'hFFFF_FFFF);
  endfunction

  function automatic void start_save(input int c, input longint when);
    save_run_t run;
    set_state(c, CTX_SAVING, when + 2);
    save_busy = 1;
    save_ctx = c;
    save_base = save_addr;
    save_aw_beats = 0;
    save_w_beats = 0;
    save_ok_beats = 0;
    save_bursts.delete();
    save_burst_aw.delete();
    save_burst_w_left.delete();
    save_burst_wlast.delete();
    save_error = 0;
    save_short_aw.delete();
    save_short_end.delete();
    save_drained.delete();
    save_short_drain = -1;
    save_records_value = 0;
    save_records_known = 0;
    save_record_rays.delete();
    run.ctx = c;
    run.start_cycle = when;
    run.end_cycle = -1;
    run.error = 0;
    save_runs.push_back(run);
  endfunction

  // The records to restore are read from memory as the command is accepted
  function automatic void start_restore(input int c, input longint when);
    restore_run++;
    restore_busy = 1;
    restore_ctx = c;
    restore_base = restore_addr;
    restore_total = int'(restore_count[RECORD_COUNT_W-1:0]);
    restore_records.delete();
    for (int n = 0; n < restore_total; n++) begin
      payload_t record;
      longint unsigned line;
      logic [AXI_DATA_W-1:0] user_beat;
      line = longint'(restore_base) + RECORD_BYTES * n;
      user_beat = memory_line(line + 2 * AXI_BEAT_BYTES);
      record.data = {memory_line(line + AXI_BEAT_BYTES), memory_line(line)};
      record.user = tuser_t'(user_beat[TUSER_W-1:0]);
      record.user.ctx = CTX_W'(c);
      restore_records.push_back(record);
    end
    restore_ar_beats = 0;
    restore_burst_ar.delete();
    restore_burst_end.delete();
    restore_r_beats = 0;
    restore_arrived = 0;
    restore_error = 0;
    restore_error_record = -1;
    restore_stopped = 0;
    restore_taken = 0;
    restore_records_value = 0;
    restore_records_known = 0;
  endfunction

  function automatic void stop_restore(input longint when);
    restore_stopped = 1;
    restore_stop_cycle = when;
  endfunction

  // The model stops a restore at every ABORT of its target until software reads RESTORE_DONE,
  // since it does not see the input take the last record. A test that places an ABORT after
  // that take calls this once the ABORT is decoded, and the restore then ends with RESTORE_DONE.
  function automatic void restore_not_stopped(input longint abort_cycle);
    if (!restore_busy || !restore_stopped || restore_stop_cycle != abort_cycle)
      $fatal(1, "testbench: no restore stopped by an ABORT decoded at cycle %0d", abort_cycle);
    if (restore_arrived != restore_total || restore_r_beats != restore_ar_beats)
      $fatal(1, "testbench: the restore stopped at cycle %0d had %0d of %0d records in, so it had not ended",
             abort_cycle, restore_arrived, restore_total);
    restore_stopped = 0;
  endfunction

  function automatic void save_address(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len,
                                       input longint when);
    int beats;
    beats = int'(len) + 1;
    if (!save_busy) $fatal(1, "scoreboard: write burst at 0x%08h at cycle %0d with no save running", addr, when);
    if (save_error && aw_valid_since > save_error_cycle + ENGINE_REACTION)
      $fatal(1, "scoreboard: write burst at 0x%08h offered at cycle %0d, after the write error at cycle %0d",
             addr, aw_valid_since, save_error_cycle);
    if (addr !== AXI_ADDR_W'(save_base + AXI_BEAT_BYTES * save_aw_beats))
      $fatal(1, "scoreboard: write burst at 0x%08h at cycle %0d, expected 0x%08h (save area 0x%08h, beat %0d)",
             addr, when, AXI_ADDR_W'(save_base + AXI_BEAT_BYTES * save_aw_beats), save_base,
             save_aw_beats);
    if (beats < AXI_BURST_MAX && ((int'(addr[11:0]) + AXI_BEAT_BYTES * beats) % AXI_PAGE_BYTES) != 0) begin
      save_short_aw.push_back(aw_valid_since);
      save_short_end.push_back(save_aw_beats + beats);
    end
    save_aw_beats += beats;
    save_bursts.push_back(beats);
    save_burst_aw.push_back(when);
    save_burst_w_left.push_back(beats);
    save_burst_wlast.push_back(-1);
  endfunction

  // Saved ray: same TDATA and TUSER as received, an admitted ray of the saving context still
  // inside. Flags [7:4] of a restored ray are not compared, because the specification does not
  // say whether they keep the record's bits.
  function automatic int find_saved_ray(input payload_t record);
    int id;
    id = int'(record.user.ray_id);
    if (!id_map.exists(id)) return -1;
    foreach (id_map[id][i]) begin
      int seq;
      seq = id_map[id][i];
      if (rays[seq].saved || rays[seq].admission != ADMIT) continue;
      if (rays[seq].payload.data !== record.data || record.user.ctx !== CTX_W'(save_ctx)) continue;
      if (rays[seq].restored ? rays[seq].raw_user[21:0] === record.user[21:0] :
          rays[seq].raw_user === record.user)
        return seq;
    end
    return -1;
  endfunction

  function automatic void save_record_written(input int n, input longint when);
    payload_t record;
    int seq;
    record.data = {save_beat[1], save_beat[0]};
    record.user = tuser_t'(save_beat[2][TUSER_W-1:0]);
    if (save_beat[2][AXI_DATA_W-1:TUSER_W] != 0)
      $fatal(1, "scoreboard: save record %0d has bits set above TUSER in beat 2 at cycle %0d", n,
             when);
    count_saved++;
    seq = find_saved_ray(record);
    if (seq < 0)
      $fatal(1, "scoreboard: save record %0d at 0x%08h (ID 0x%04h, context %0d) at cycle %0d matches no admitted ray of context %0d still inside: wrong content, a duplicate or a ray already output",
             n, save_base + RECORD_BYTES * n, record.user.ray_id, record.user.ctx, when, save_ctx);
    rays[seq].saved = 1;
    rays[seq].save_run = save_runs.size() - 1;
    rays[seq].save_record = n;
    save_record_rays.push_back(seq);
    if (rays[seq].fate != FATE_SAVE)
      $fatal(1, "scoreboard: %s was saved, but its context was not saving when dispatch took it",
             ray_text(seq));

    // A short burst goes only once the context has drained, which can happen more than once
    // in a save while rays still arrive. So the ray that ends it must be followed by a drained
    // cycle no later than its AWVALID, and later records hold only rays admitted after that.
    if (save_short_drain >= 0 && rays[seq].head_cycle <= save_short_drain)
      $fatal(1, "scoreboard: save record %0d holds %s, admitted at cycle %0d, after a short burst that went when the context had drained at cycle %0d",
             n, ray_text(seq), rays[seq].head_cycle, save_short_drain);
    while (save_short_end.size() != 0 && RECORD_BEATS * (n + 1) >= save_short_end[0]) begin
      longint drain;
      drain = -1;
      foreach (save_drained[i])
        if (save_drained[i] > rays[seq].take_cycle) begin
          drain = save_drained[i];
          break;
        end
      if (drain < 0 || drain > save_short_aw[0])
        $fatal(1, "scoreboard: short write burst offered at cycle %0d before context %0d had drained after %s, taken at cycle %0d",
               save_short_aw[0], save_ctx, ray_text(seq), rays[seq].take_cycle);
      save_short_drain = drain;
      void'(save_short_aw.pop_front());
      void'(save_short_end.pop_front());
    end
    forget_id(seq);
  endfunction

  function automatic void save_beat_seen(input logic [AXI_DATA_W-1:0] data, input longint when);
    if (!save_busy) $fatal(1, "scoreboard: write beat at cycle %0d with no save running", when);
    if (save_w_beats >= save_aw_beats)
      $fatal(1, "scoreboard: write beat %0d at cycle %0d ahead of its burst address", save_w_beats,
             when);
    save_beat[save_w_beats%RECORD_BEATS] = data;
    save_w_beats++;
    foreach (save_burst_w_left[i])
      if (save_burst_w_left[i] != 0) begin
        save_burst_w_left[i]--;
        if (save_burst_w_left[i] == 0) save_burst_wlast[i] = when;
        break;
      end
    if (save_w_beats % RECORD_BEATS == 0) save_record_written(save_w_beats / RECORD_BEATS - 1, when);
  endfunction

  // A response that answers no burst changes nothing but its interrupt bit
  function automatic void stray_event(input int index, input longint when);
    stray_set[index] = 1;
    stray_open[index] = 0;
    stray_cycle[index] = when;
  endfunction

  // The first error response turns the context to ABORTING in the next cycle
  function automatic void save_response(input logic [1:0] resp, input longint when);
    int beats;
    // A response is due from the cycle after both the AW and the WLAST handshake of the oldest
    // burst without one
    if (!save_busy || save_bursts.size() == 0 || save_burst_aw[0] >= when ||
        save_burst_wlast[0] < 0 || save_burst_wlast[0] >= when) begin
      if (!tb_top.u_memory.b_stray_now)
        $fatal(1, "scoreboard: write response at cycle %0d with no burst outstanding", when);
      stray_event(IRQ_STRAY_B, when);
      return;
    end
    if (tb_top.u_memory.b_stray_now)
      $fatal(1, "testbench: stray write response at cycle %0d sent while a burst was due", when);
    beats = save_bursts.pop_front();
    void'(save_burst_aw.pop_front());
    void'(save_burst_w_left.pop_front());
    void'(save_burst_wlast.pop_front());
    if (resp[1]) begin
      if (!save_error) begin
        save_error = 1;
        save_error_cycle = when;
        save_runs[$].error = 1;
        abort_from_save[save_ctx] = 1;
        set_state(save_ctx, CTX_ABORTING, when + 1);
      end
    end else if (!save_error) save_ok_beats += beats;
  endfunction

  function automatic void restore_address(input logic [AXI_ADDR_W-1:0] addr, input logic [7:0] len,
                                          input longint when);
    if (!restore_busy)
      $fatal(1, "scoreboard: read burst at 0x%08h at cycle %0d with no restore running", addr, when);
    if (restore_error && ar_valid_since > restore_error_cycle + ENGINE_REACTION)
      $fatal(1, "scoreboard: read burst at 0x%08h offered at cycle %0d, after the read error at cycle %0d",
             addr, ar_valid_since, restore_error_cycle);
    if (restore_stopped && ar_valid_since > restore_stop_cycle + ENGINE_REACTION)
      $fatal(1, "scoreboard: read burst at 0x%08h offered at cycle %0d, after the restore was stopped at cycle %0d",
             addr, ar_valid_since, restore_stop_cycle);
    if (addr !== AXI_ADDR_W'(restore_base + AXI_BEAT_BYTES * restore_ar_beats))
      $fatal(1, "scoreboard: read burst at 0x%08h at cycle %0d, expected 0x%08h (restore area 0x%08h, beat %0d)",
             addr, when, AXI_ADDR_W'(restore_base + AXI_BEAT_BYTES * restore_ar_beats),
             restore_base, restore_ar_beats);
    restore_ar_beats += int'(len) + 1;
    restore_burst_ar.push_back(when);
    restore_burst_end.push_back(restore_ar_beats);
    if (restore_ar_beats > RECORD_BEATS * restore_total)
      $fatal(1, "scoreboard: read bursts reach beat %0d at cycle %0d, past the %0d records to restore",
             restore_ar_beats, when, restore_total);
  endfunction

  // Beats of the read bursts due in cycle when, each from the cycle after its AR handshake
  function automatic int restore_beats_due(input longint when);
    for (int i = restore_burst_ar.size() - 1; i >= 0; i--)
      if (restore_burst_ar[i] < when) return restore_burst_end[i];
    return 0;
  endfunction

  function automatic void restore_beat_seen(input logic [AXI_DATA_W-1:0] data, input logic [1:0] resp,
                                            input longint when);
    int index;
    if (!restore_busy || restore_r_beats >= restore_beats_due(when)) begin
      if (!tb_top.u_memory.r_stray_now)
        $fatal(1, "scoreboard: read beat at cycle %0d with no read outstanding", when);
      stray_event(IRQ_STRAY_R, when);
      return;
    end
    if (tb_top.u_memory.r_stray_now)
      $fatal(1, "testbench: stray read beat at cycle %0d sent while a read was due", when);
    index = restore_r_beats++;
    if (restore_error || restore_stopped) return;
    if (resp[1]) begin
      restore_error = 1;
      restore_error_cycle = when;
      restore_error_record = index / RECORD_BEATS;
      return;
    end
    restore_beat[index%RECORD_BEATS] = data;
    if (index % RECORD_BEATS == RECORD_BEATS - 1) record_arrived(index / RECORD_BEATS, when);
  endfunction

  // A whole record is offered to the input, and its target is active, so it will be admitted
  function automatic void record_arrived(input int n, input longint when);
    ray_t ray;
    payload_t record;
    int c;
    record = restore_records[n];
    c = restore_ctx;
    if ({restore_beat[1], restore_beat[0]} !== record.data ||
        restore_beat[2][TUSER_W-1:0] !== {record.user.flags, restore_beat[2][17:16], record.user.ray_id})
      $fatal(1, "scoreboard: restore record %0d read at cycle %0d differs from memory at the RESTORE command",
             n, when);
    restore_arrived++;
    ray.payload = as_built(record);
    ray.raw_user = record.user;
    ray.payload.user.flags[7:4] = 0;
    ray.key = key_with_table(ray.payload, grid[c], tree);
    ray.nan = ray_has_nan(ray.payload.data);
    ray.bypass = bypass[c];
    ray.restored = 1;
    ray.saved = 0;
    ray.admission = WAITING;
    ray.accept_cycle = when;
    ray.batch = -1;
    ray.done = 0;
    ray.restore_run = restore_run;
    ray.record = n;
    ray.source = -1;
    ray.dest = 0;
    ray.slot = -1;
    ray.head_cycle = -1;
    ray.key_cycle = -1;
    ray.exit_cycle = -1;
    ray.follow_marker = -1;
    ray.arrival = -1;
    ray.take_cycle = -1;
    ray.free_cycle = -1;
    ray.fate = FATE_NONE;
    ray.save_run = -1;
    ray.save_record = -1;
    rays.push_back(ray);
    id_map[int'(record.user.ray_id)].push_back(rays.size() - 1);
    waiting_restore.push_back(rays.size() - 1);
  endfunction

  // Every admitted ray of a saved context has left on the output or as a record
  function automatic void check_drained(input int c, input longint when);
    int held[$];
    held = {to_keygen, in_keypipe, in_sort, in_bypass};
    foreach (held[i])
      if (rays[held[i]].payload.user.ctx == c && rays[held[i]].take_cycle < 0)
        $fatal(1, "scoreboard: SAVE_DONE seen at cycle %0d while %s is still inside", when,
               ray_text(held[i]));
    foreach (expected_sorted[i])
      if (rays[expected_sorted[i].seq].payload.user.ctx == c && !rays[expected_sorted[i].seq].saved &&
          rays[expected_sorted[i].seq].fate != FATE_DROP)
        $fatal(1, "scoreboard: SAVE_DONE seen at cycle %0d before %s was saved or output", when,
               ray_text(expected_sorted[i].seq));
    foreach (pending_save[i])
      if (!rays[pending_save[i]].saved && rays[pending_save[i]].payload.user.ctx == c)
        $fatal(1, "scoreboard: SAVE_DONE seen at cycle %0d before diverted %s was saved", when,
               ray_text(pending_save[i]));
  endfunction

  // Every record written by the save sits in memory at SAVE_ADDR + 48 n as the model built it
  function automatic void check_saved_area(input longint when);
    foreach (save_record_rays[n]) begin
      longint unsigned line;
      payload_t ray;
      logic [AXI_DATA_W-1:0] beats[RECORD_BEATS];
      ray = rays[save_record_rays[n]].payload;
      line = longint'(save_base) + RECORD_BYTES * n;
      for (int b = 0; b < RECORD_BEATS; b++) beats[b] = memory_line(line + AXI_BEAT_BYTES * b);
      // Flags [7:4] of a restored ray are not compared, as in find_saved_ray
      if ({beats[1], beats[0]} !== ray.data || beats[2][AXI_DATA_W-1:TUSER_W] != 0 ||
          (rays[save_record_rays[n]].restored ?
           beats[2][21:0] !== rays[save_record_rays[n]].raw_user[21:0] :
           beats[2][TUSER_W-1:0] !== rays[save_record_rays[n]].raw_user))
        $fatal(1, "scoreboard: memory at 0x%08h holds another record than save record %0d, %s, at cycle %0d",
               line, n, ray_text(save_record_rays[n]), when);
    end
  endfunction

  // Records follow the context's dispatch order: sorted rays in the order dispatch took them,
  // bypass rays in the order of the bypass FIFO. Stream and restored rays with one key may
  // cross in a batch, and the two sources of the bypass FIFO may interleave.
  function automatic void check_save_order();
    int sorted[$];
    int bypassed[$];
    foreach (save_runs[run]) begin
      sorted.delete();
      bypassed.delete();
      foreach (rays[i])
        if (rays[i].save_run == run) begin
          if (rays[i].bypass) bypassed.push_back(i);
          else if (rays[i].take_cycle >= 0) sorted.push_back(i);
        end
      sorted.sort() with (rays[item].take_cycle);
      for (int i = 1; i < sorted.size(); i++) begin
        int earlier, later;
        earlier = sorted[i-1];
        later = sorted[i];
        if (rays[earlier].key == rays[later].key && rays[earlier].restored != rays[later].restored)
          continue;
        if (rays[later].save_record < rays[earlier].save_record)
          $fatal(1, "scoreboard: save run %0d wrote %s as record %0d ahead of %s as record %0d, which dispatch took first (cycles %0d, %0d)",
                 run, ray_text(later), rays[later].save_record, ray_text(earlier),
                 rays[earlier].save_record, rays[earlier].take_cycle, rays[later].take_cycle);
      end
      for (int i = 0; i < bypassed.size(); i++)
        for (int j = i + 1; j < bypassed.size(); j++)
          if (rays[bypassed[i]].restored == rays[bypassed[j]].restored &&
              rays[bypassed[j]].save_record < rays[bypassed[i]].save_record)
            $fatal(1, "scoreboard: save run %0d wrote bypass %s as record %0d ahead of %s as record %0d, which came first",
                   run, ray_text(bypassed[j]), rays[bypassed[j]].save_record,
                   ray_text(bypassed[i]), rays[bypassed[i]].save_record);
    end
  endfunction

  function automatic void finish_save(input longint when);
    if (save_bursts.size() != 0)
      $fatal(1, "scoreboard: save ended at cycle %0d with %0d write responses due", when,
             save_bursts.size());
    if (save_w_beats != save_aw_beats)
      $fatal(1, "scoreboard: save ended at cycle %0d after %0d of %0d write beats", when,
             save_w_beats, save_aw_beats);
    if (save_error) begin
      int left[$];
      save_records_value = save_ok_beats / RECORD_BEATS;
      // Diverted rays the writer never wrote were discarded there, and a later save of the
      // context must not wait for them
      foreach (pending_save[i])
        if (rays[pending_save[i]].saved || rays[pending_save[i]].payload.user.ctx != save_ctx)
          left.push_back(pending_save[i]);
        else begin
          rays[pending_save[i]].done = 1;
          forget_id(pending_save[i]);
        end
      pending_save = left;
    end else begin
      check_drained(save_ctx, when);
      if (save_w_beats % RECORD_BEATS != 0)
        $fatal(1, "scoreboard: save ended at cycle %0d with a partial record (%0d beats)", when,
               save_w_beats);
      save_records_value = save_w_beats / RECORD_BEATS;
    end
    check_saved_area(when);
    save_records_known = 1;
    save_busy = 0;
    save_runs[$].end_cycle = when;
    if (state[save_ctx] != CTX_DISABLED)
      $fatal(1, "scoreboard: save of context %0d reported its end at cycle %0d, but the context is still %s",
             save_ctx, when, state[save_ctx].name());
  endfunction

  function automatic void finish_restore(input longint when);
    if (restore_r_beats != restore_ar_beats)
      $fatal(1, "scoreboard: restore ended at cycle %0d with %0d read beats due", when,
             restore_ar_beats - restore_r_beats);
    if (restore_error) begin
      restore_records_value = restore_error_record;
    end else begin
      if (restore_arrived != restore_total)
        $fatal(1, "scoreboard: RESTORE_DONE at cycle %0d after %0d of %0d records", when,
               restore_arrived, restore_total);
      restore_records_value = restore_total;
    end
    restore_records_known = 1;
    restore_busy = 0;
  endfunction

  // One interrupt bit read by software: legal only when the model expects that event
  function automatic bit irq_legal(input int index, input bit value, input bit expected,
                                   input string name, input longint when);
    if (value && !irq_seen[index]) begin
      if (!expected)
        $fatal(1, "scoreboard: IRQ_STATUS.%s read as 1 at cycle %0d, the model expects no such end",
               name, when);
      irq_seen[index] = 1;
      return 1;
    end
    if (!value && irq_seen[index])
      $fatal(1, "scoreboard: IRQ_STATUS.%s read as 0 at cycle %0d, but it was set and not cleared",
             name, when);
    return 0;
  endfunction

  // Engine ends and record counts as software reads them
  function automatic void engine_read(input logic [APB_ADDR_W-1:0] a, input logic [31:0] value,
                                      input longint when);
    if (a == REG_IRQ_STATUS) begin
      for (int c = 0; c < N_CTX; c++) begin
        if (irq_legal(IRQ_SAVE_DONE_LSB + c, value[IRQ_SAVE_DONE_LSB+c],
                      save_busy && save_ctx == c && !save_error,
                      $sformatf("SAVE_DONE[%0d]", c), when))
          finish_save(when);
        if (value[IRQ_ABORT_DONE_LSB+c] && abort_from_save[c])
          $fatal(1, "scoreboard: ABORT_DONE[%0d] at cycle %0d after a save error of the context", c,
                 when);
      end
      if (irq_legal(IRQ_SAVE_ERROR, value[IRQ_SAVE_ERROR], save_busy && save_error, "SAVE_ERROR",
                    when))
        finish_save(when);
      if (irq_legal(IRQ_RESTORE_DONE, value[IRQ_RESTORE_DONE],
                    restore_busy && !restore_error && !restore_stopped, "RESTORE_DONE", when))
        finish_restore(when);
      if (irq_legal(IRQ_RESTORE_ERROR, value[IRQ_RESTORE_ERROR],
                    restore_busy && restore_error && !restore_stopped, "RESTORE_ERROR", when))
        finish_restore(when);
    end
    if (a == REG_SAVE_RECORDS && !save_records_known && value[15:0] > save_ok_beats / RECORD_BEATS)
      $fatal(1, "scoreboard: SAVE_RECORDS reads %0d at cycle %0d, only %0d records acknowledged",
             value[15:0], when, save_ok_beats / RECORD_BEATS);
    if (a == REG_RESTORE_RECORDS && !restore_records_known && value[15:0] > restore_arrived)
      $fatal(1, "scoreboard: RESTORE_RECORDS reads %0d at cycle %0d, only %0d records arrived",
             value[15:0], when, restore_arrived);
    if (a == REG_RESTORE_RECORDS && !restore_records_known && value[15:0] < records_taken_read)
      $fatal(1, "scoreboard: RESTORE_RECORDS reads %0d at cycle %0d, but %0d records had passed the input head",
             value[15:0], when, records_taken_read);
  endfunction

  // End of test, after the last IRQ_STATUS read: every engine run ended and every diverted
  // ray was saved, unless its save failed
  function automatic void final_engine_check();
    if (save_busy)
      $fatal(1, "scoreboard: the save of context %0d never reported SAVE_DONE or SAVE_ERROR",
             save_ctx);
    if (restore_busy && !restore_stopped)
      $fatal(1, "scoreboard: the restore into context %0d never reported RESTORE_DONE or RESTORE_ERROR",
             restore_ctx);
    if (restore_busy)
      $fatal(1, "scoreboard: the stopped restore into context %0d never ended with ABORT_DONE",
             restore_ctx);
    while (pending_save.size() != 0) begin
      int seq;
      bit failed;
      seq = pending_save.pop_front();
      if (rays[seq].saved) continue;
      failed = 0;
      foreach (save_runs[i])
        if (save_runs[i].ctx == rays[seq].payload.user.ctx && save_runs[i].error) failed = 1;
      // Diverted before the error, it was discarded by the writer, which is not a drop
      if (!failed)
        $fatal(1, "scoreboard: %s was diverted to the save writer, but no record of it was written",
               ray_text(seq));
    end
  endfunction

  // Rays the model still expects to pass the block, and beats not yet matched
  function automatic int outstanding();
    int count;
    count = waiting_input[0].size() + waiting_input[1].size() + waiting_restore.size() + to_keygen.size() +
        in_keypipe.size() + in_sort.size() + in_bypass.size();
    foreach (bypass_taken[i]) if (rays[bypass_taken[i]].fate == FATE_OUT) count++;
    foreach (expected_sorted[i]) if (rays[expected_sorted[i].seq].fate == FATE_OUT) count++;
    return count + beats.size();
  endfunction

  // End of test: nothing waits in the model and every batch has drained
  function automatic void final_check();
    if (waiting_input[0].size() != 0 || waiting_input[1].size() != 0 || waiting_restore.size() != 0)
      $fatal(1, "scoreboard: %0d rays of input 0, %0d of input 1 and %0d records never reached a decision at their heads",
             waiting_input[0].size(), waiting_input[1].size(), waiting_restore.size());
    if (marker_moves.size() != 0)
      $fatal(1, "scoreboard: %0d markers moved at the heads and never entered the key pipeline",
             marker_moves.size());
    if (to_keygen.size() != 0 || in_keypipe.size() != 0)
      $fatal(1, "scoreboard: %0d admitted rays never passed the key pipeline",
             to_keygen.size() + in_keypipe.size());
    foreach (in_sort[i])
      $fatal(1, "scoreboard: %s was admitted and never reached dispatch", ray_text(in_sort[i]));
    foreach (in_bypass[i])
      $fatal(1, "scoreboard: bypass %s never left the bypass FIFO", ray_text(in_bypass[i]));
    foreach (bypass_taken[i])
      if (rays[bypass_taken[i]].fate == FATE_OUT)
        $fatal(1, "scoreboard: bypass %s never left", ray_text(bypass_taken[i]));
    if (beats.size() != 0)
      $fatal(1, "scoreboard: %0d output beats are unmatched", beats.size());
    foreach (expected_sorted[i])
      if (rays[expected_sorted[i].seq].fate == FATE_OUT)
        $fatal(1, "scoreboard: sorted %s never left", ray_text(expected_sorted[i].seq));
    if (slot_owner.size() != 0)
      $fatal(1, "scoreboard: %0d slots were never freed", slot_owner.size());
    if (observed.size() != 0)
      $fatal(1, "scoreboard: %0d rays on the sorted stream without the end of their batch",
             observed.size());
    if (close_cycles.size() != 0)
      $fatal(1, "scoreboard: %0d closed batches never reached dispatch", close_cycles.size());
    if (in_packet) $fatal(1, "scoreboard: a packet was left open");
    check_save_order();
    $display("scoreboard: %0d moves placed by in_move and checked against the round robin, %0d of them markers, %0d markers moved past waiting rays and %0d past waiting records",
             placed_by_move, placed_markers, markers_past_rays, markers_past_records);

    // Rays dropped or diverted after the last output beat
    void'(pass_unseen(cycle + 1, cycle, -1));
    while (expected_sorted.size() != 0) begin
      expected_t entry;
      entry = expected_sorted.pop_front();
      ray_finished(entry.seq, entry.take_cycle);
    end
    bypass_taken.delete();
    if (batches_backpressured != 0) begin
      string name;
      if (!$value$plusargs("test=%s", name)) name = "test";
      $display("MEASURE %s backpressured_batches=%0d max_close_to_dispatch_backpressured=%0d", name,
               batches_backpressured, max_close_to_dispatch_backpressured);
    end
  endfunction

endmodule
