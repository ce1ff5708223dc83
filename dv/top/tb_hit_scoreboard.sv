// Reference model and scoreboard of the hit return path
`timescale 1ps / 1ps

module tb_hit_scoreboard
  import ath_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    // hit input
    input logic                   hit_tvalid,
    input logic                   hit_tready,
    input logic [ HIT_DATA_W-1:0] hit_tdata,
    input logic [ HIT_USER_W-1:0] hit_tuser,
    // hit packet output
    input logic                   hitpkt_tvalid,
    input logic                   hitpkt_tready,
    input logic [ HIT_DATA_W-1:0] hitpkt_tdata,
    input logic [ HIT_USER_W-1:0] hitpkt_tuser,
    input logic                   hitpkt_tlast,
    input logic                   hitpkt_tdest,
    // APB
    input logic                   psel,
    input logic                   penable,
    input logic                   pwrite,
    input logic [ APB_ADDR_W-1:0] paddr,
    input logic [ APB_DATA_W-1:0] pwdata,
    input logic [            3:0] pstrb,
    input logic [ APB_DATA_W-1:0] prdata,
    input logic                   pready,
    input logic                   pslverr,
    // observation points
    input logic [HIT_COUNT_W-1:0] hit_free_entries,
    input logic [HIT_COUNT_W-1:0] hit_open_count,
    input logic [HIT_COUNT_W-1:0] hit_drain_entries,
    input logic [HIT_COUNT_W-1:0] hits_held_0,
    input logic [HIT_COUNT_W-1:0] hits_held_1,
    input logic [HIT_COUNT_W-1:0] hits_held_2,
    input logic [HIT_COUNT_W-1:0] hits_held_3,
    input logic                   ev_hit_close,
    input logic [            2:0] ev_hit_close_cause,
    input logic                   hit_rd_valid,
    input hit_rec_t               hit_rd_data
);

  // A hit's admission follows the state of its handshake cycle, and its fate at the drain
  // the state of the cycle in which the drain takes it, the cycle after its store read. The
  // model runs PIPE_DELAY cycles behind the ports so that the ray scoreboard has recorded
  // every state change of a cycle before we decide on it. A hand-over cause is still judged
  // against settings and states up to STATE_WINDOW cycles away.
  localparam longint STATE_WINDOW = 4;
  localparam int PIPE_DELAY = 8;
  // Hits to output whose fate the drain has decided
  localparam int DRAIN_HOLD = 4;
  // A flush reaches the hit gather within this many cycles of its decode cycle
  localparam longint FLUSH_SKEW = 4;
  localparam int LATENCY_SLACK = 32;
  // Cause codes run to TIMEOUT (5) and code 4 is unused
  localparam int N_CAUSES = int'(HIT_CLOSE_TIMEOUT) + 1;
  // Reserved counter word between CNT_HIT_CLOSE_BINS and CNT_HIT_CLOSE_TIMEOUT
  localparam logic [APB_ADDR_W-1:0] CNT_HIT_RESERVED = 12'h260;

  typedef enum int {
    ADMIT,
    DROPPED
  } admission_e;

  typedef struct {
    hit_rec_t rec;
    int ctx;
    hit_key_t key;
    longint accept_cycle;
    admission_e admission;
    bit handed;
    bit done;
    bit left_block;
    bit drain_drop;
    longint take_cycle;
    bit dest;
  } hit_t;

  // One cycle as seen at the ports and the observation points
  typedef struct {
    longint cycle;
    bit active;
    bit reset_after;
    bit in_fire;
    hit_rec_t in_rec;
    bit out_valid;
    bit out_fire;
    hit_rec_t out_rec;
    bit out_last;
    bit out_dest;
    bit out_stall;
    bit close;
    logic [2:0] close_cause;
    bit take;
    hit_rec_t take_rec;
    logic [HIT_COUNT_W-1:0] open_count;
    logic [HIT_COUNT_W-1:0] free_entries;
    logic [HIT_COUNT_W-1:0] drain_entries;
    logic [N_CTX-1:0][HIT_COUNT_W-1:0] held;
    bit apb;
    bit apb_write;
    logic [APB_ADDR_W-1:0] apb_addr;
    logic [31:0] apb_wdata;
    logic [3:0] apb_strb;
    logic [31:0] apb_rdata;
    bit apb_error;
  } sample_t;

  typedef struct {
    longint cycle;
    int value;
  } setting_t;

  class hit_batch;
    int order[$];
    longint handover_cycle;
    int cause;
    int size;
    int cursor;
    // Beats since the last TLAST
    int packet_length;
    int output_count;
  endclass

  // Model state
  hit_t hits[$];
  int open_list[$];
  hit_batch batches[$];
  int id_map[int][$];
  setting_t thresholds[$];
  setting_t timeouts[$];
  longint flushes[$];
  sample_t pipe[$];
  sample_t previous;
  sample_t before_previous;
  logic [7:0] threshold_value;
  logic [15:0] timeout_value;
  longint last_stall_cycle;
  longint last_activity_cycle;
  longint processed_cycle;
  longint offer_cycle;
  bit seen_traffic;

  // Counter mirror
  longint count_in, count_out, count_packets, count_dropped, count_out_stall;
  longint count_close[N_CAUSES];

  // Measurements
  longint first_accept_cycle, last_output_cycle, total_out;
  longint max_latency_excess;
  int batches_done;
  int max_batch;
  longint cause_seen[N_CAUSES];
  // Hand-overs with no free entry
  longint full_handovers;
  // Beats whose TLAST hangs on the next hit of the bin: those cut by a drop at the drain,
  // and the cycles from that hit's take to the beat's handshake (7 for 7 or more)
  longint cut_packets;
  longint tlast_lag[8];
  longint completions;

  // Failures that wait for the end of the test, such as a held count that differs from the
  // model. The first is shown at once and deferred_verdict fails the test at its end, so the
  // test's other checks still run.
  longint deferred_failures = 0;
  string first_deferred_failure = "";

  longint cycle = 0;
  bit was_reset = 0;
  logic rst_edge = 1'b0;

  always @(posedge clk) cycle++;
  always @(posedge clk) rst_edge <= rst_n;

  function automatic string hit_text(input int seq);
    return $sformatf("hit #%0d (ray ID 0x%04h, context %0d, shader 0x%04h, accepted at %0d)", seq,
                     hits[seq].rec.user.ray_id, hits[seq].ctx, hits[seq].rec.user.shader,
                     hits[seq].accept_cycle);
  endfunction

  function automatic void clear_counters();
    count_in = 0;
    count_out = 0;
    count_packets = 0;
    count_dropped = 0;
    count_out_stall = 0;
    for (int i = 0; i < N_CAUSES; i++) count_close[i] = 0;
  endfunction

  function automatic void clear_measurements();
    first_accept_cycle = -1;
    last_output_cycle = 0;
    total_out = 0;
    max_latency_excess = -1_000_000;
    batches_done = 0;
    max_batch = 0;
    for (int i = 0; i < N_CAUSES; i++) cause_seen[i] = 0;
    full_handovers = 0;
    cut_packets = 0;
    foreach (tlast_lag[i]) tlast_lag[i] = 0;
    completions = 0;
  endfunction

  function automatic void model_reset(input longint when);
    setting_t setting;
    hits.delete();
    open_list.delete();
    batches.delete();
    id_map.delete();
    flushes.delete();
    threshold_value = HIT_THRESHOLD_RESET;
    timeout_value = HIT_TIMEOUT_RESET;
    thresholds.delete();
    timeouts.delete();
    setting.cycle = when;
    setting.value = int'(HIT_THRESHOLD_RESET);
    thresholds.push_back(setting);
    setting.value = int'(HIT_TIMEOUT_RESET);
    timeouts.push_back(setting);
    last_stall_cycle = when;
    clear_counters();
  endfunction

  initial begin
    previous.active = 0;
    before_previous.active = 0;
    model_reset(0);
    clear_measurements();
    seen_traffic = 0;
    last_activity_cycle = 0;
    processed_cycle = 0;
  end

  // Context states and PORT come from the ray scoreboard, whose histories keep every change
  // with its cycle across resets

  function automatic string state_name(input int c, input longint when);
    ctx_state_e state;
    state = tb_top.u_scoreboard.state_at(c, when);
    return state.name();
  endfunction

  function automatic bit admits(input logic [3:0] states);
    return states[CTX_ACTIVE] || states[CTX_SAVING];
  endfunction

  // Fate of a hit at the drain, from the state of the cycle in which the drain took it
  function automatic bit taken_for_output(input int seq);
    logic [3:0] states;
    states = 0;
    states[tb_top.u_scoreboard.state_at(hits[seq].ctx, hits[seq].take_cycle)] = 1;
    return admits(states);
  endfunction

  function automatic string cause_name(input int cause);
    case (cause)
      HIT_CLOSE_FILL: return "FILL";
      HIT_CLOSE_FLUSH: return "FLUSH";
      HIT_CLOSE_STANDING: return "STANDING";
      HIT_CLOSE_BINS: return "BINS";
      HIT_CLOSE_TIMEOUT: return "TIMEOUT";
      default: return $sformatf("cause %0d", cause);
    endcase
  endfunction


  // Settings with their history, for the hand-over checks

  function automatic int setting_min(ref setting_t list[$], input longint from, input longint to);
    int result;
    result = 1 << 30;
    foreach (list[i])
      if ((list[i].cycle <= to) && (i == list.size() - 1 || list[i+1].cycle > from))
        if (list[i].value < result) result = list[i].value;
    return result;
  endfunction

  function automatic int setting_max(ref setting_t list[$], input longint from, input longint to);
    int result;
    result = -1;
    foreach (list[i])
      if ((list[i].cycle <= to) && (i == list.size() - 1 || list[i+1].cycle > from))
        if (list[i].value > result) result = list[i].value;
    return result;
  endfunction

  // Input side

  function automatic void hit_accepted(input hit_rec_t rec, input sample_t now);
    hit_t hit;
    logic [3:0] states;
    int seq;
    hit.rec = rec;
    hit.ctx = int'(rec.user.ctx);
    hit.key.ctx = rec.user.ctx;
    hit.key.shader = rec.user.shader;
    hit.accept_cycle = now.cycle;
    hit.handed = 0;
    hit.done = 0;
    hit.left_block = 0;
    hit.drain_drop = 0;
    hit.take_cycle = -1;
    states = 0;
    states[tb_top.u_scoreboard.state_at(hit.ctx, now.cycle)] = 1;
    hit.admission = admits(states) ? ADMIT : DROPPED;

    hits.push_back(hit);
    seq = hits.size() - 1;
    seen_traffic = 1;
    last_activity_cycle = now.cycle;
    if (first_accept_cycle < 0) first_accept_cycle = now.cycle;
    case (hit.admission)
      DROPPED: begin
        hits[seq].done = 1;
        count_dropped++;
      end
      default: begin
        count_in++;
        open_list.push_back(seq);
        id_map[int'(rec.user.ray_id)].push_back(seq);
      end
    endcase
  endfunction

  // Held count: admitted hits of the context not yet handed over, and handed-over hits that
  // have neither left nor been dropped by the drain
  function automatic int held_count(input int c);
    int count;
    count = 0;
    foreach (open_list[i]) if (hits[open_list[i]].ctx == c) count++;
    foreach (batches[b])
      for (int i = batches[b].cursor; i < batches[b].order.size(); i++)
        if (hits[batches[b].order[i]].ctx == c && !hits[batches[b].order[i]].done) count++;
    return count;
  endfunction

  // Hand-over

  function automatic void check_cause(input hit_batch batch, input sample_t now);
    bit possible[N_CAUSES];
    bit sure[N_CAUSES];
    longint t;
    int distinct;
    hit_close_e cause_code;
    bit waiting;
    bit waiting_new_key;
    bit waiting_early;
    hit_key_t keys[$];
    t = now.cycle;
    for (int i = 0; i < N_CAUSES; i++) begin
      possible[i] = 0;
      sure[i] = 0;
    end

    // Fill
    possible[HIT_CLOSE_FILL] = batch.size >= setting_min(thresholds, t - STATE_WINDOW, t);
    sure[HIT_CLOSE_FILL] = batch.size >= setting_max(thresholds, t - STATE_WINDOW, t);

    // Flush: pending from its arrival until every hit admitted before it has been handed over
    foreach (flushes[f]) begin
      bit older_left;
      bit surely_older_left;
      older_left = 0;
      surely_older_left = 0;
      foreach (batch.order[i]) begin
        if (hits[batch.order[i]].accept_cycle < flushes[f] + FLUSH_SKEW) older_left = 1;
        if (hits[batch.order[i]].accept_cycle < flushes[f] &&
            hits[batch.order[i]].admission == ADMIT)
          surely_older_left = 1;
      end
      if (flushes[f] <= t && (older_left || t <= flushes[f] + FLUSH_SKEW))
        possible[HIT_CLOSE_FLUSH] = 1;
      if (flushes[f] + FLUSH_SKEW <= t && surely_older_left) sure[HIT_CLOSE_FLUSH] = 1;
    end

    // Standing: a hit of an aborting or saving context in the batch
    foreach (batch.order[i]) begin
      logic [3:0] states;
      states = tb_top.u_scoreboard.states_between(hits[batch.order[i]].ctx, t - STATE_WINDOW,
                                                  t + STATE_WINDOW);
      if (states[CTX_ABORTING] || states[CTX_SAVING]) begin
        possible[HIT_CLOSE_STANDING] = 1;
        if (!states[CTX_ACTIVE] && !states[CTX_DISABLED] &&
            hits[batch.order[i]].accept_cycle <= t - FLUSH_SKEW)
          sure[HIT_CLOSE_STANDING] = 1;
      end
    end

    // Bins: an admitted hit with a new key waits behind a full table
    keys.delete();
    foreach (batch.order[i]) begin
      bit known;
      known = 0;
      foreach (keys[k]) if (keys[k] == hits[batch.order[i]].key) known = 1;
      if (!known) keys.push_back(hits[batch.order[i]].key);
    end
    distinct = keys.size();
    if (distinct > HIT_BINS)
      $fatal(1, "hit scoreboard: hand-over at cycle %0d holds %0d hit keys, more than %0d bins",
             t, distinct, HIT_BINS);
    waiting = open_list.size() != 0 && hits[open_list[0]].accept_cycle <= t;
    waiting_new_key = 0;
    waiting_early = 0;
    if (waiting) begin
      waiting_new_key = 1;
      foreach (keys[k]) if (keys[k] == hits[open_list[0]].key) waiting_new_key = 0;
      waiting_early = hits[open_list[0]].accept_cycle <= t - FLUSH_SKEW &&
          hits[open_list[0]].admission == ADMIT;
    end
    possible[HIT_CLOSE_BINS] = waiting && waiting_new_key && distinct == HIT_BINS;
    sure[HIT_CLOSE_BINS] = possible[HIT_CLOSE_BINS] && waiting_early;

    // Timeout, counted from the handshake of the batch's first hit
    begin
      longint first;
      int shortest;
      first = hits[batch.order[0]].accept_cycle;
      foreach (batch.order[i])
        if (hits[batch.order[i]].accept_cycle < first) first = hits[batch.order[i]].accept_cycle;
      shortest = 1 << 30;
      foreach (timeouts[i])
        if ((timeouts[i].cycle <= t) && (i == timeouts.size() - 1 || timeouts[i+1].cycle > first))
          if (timeouts[i].value != 0 && timeouts[i].value < shortest) shortest = timeouts[i].value;
      possible[HIT_CLOSE_TIMEOUT] = shortest != (1 << 30) && t - first >= shortest - FLUSH_SKEW;
    end

    cause_code = hit_close_e'(batch.cause);
    if (batch.cause >= N_CAUSES || cause_code.name() == "")
      $fatal(1, "hit scoreboard: hand-over cause %0d is not defined at cycle %0d", batch.cause, t);

    // The drain is idle only once it has freed every entry, so a hand-over with no free entry
    // takes all 224 hits, and FILL holds for every legal threshold
    if (now.free_entries == 0) begin
      full_handovers++;
      if (batch.size != HIT_HELD_MAX || batch.cause != HIT_CLOSE_FILL)
        $fatal(1, "hit scoreboard: hand-over of %0d hits at cycle %0d by %s with no free entry, expected %0d by FILL",
               batch.size, t, cause_name(batch.cause), HIT_HELD_MAX);
    end
    if (!possible[batch.cause])
      $fatal(1, "hit scoreboard: hand-over of %0d hits at cycle %0d by %s, but that cause does not hold (%0d keys, threshold %0d, %0d flushes known)",
             batch.size, t, cause_name(batch.cause), distinct, threshold_value,
             flushes.size());
    for (int i = 0; i < batch.cause; i++)
      if (sure[i])
        $fatal(1, "hit scoreboard: hand-over of %0d hits at cycle %0d counted by %s, but %s holds and comes first",
               batch.size, t, cause_name(batch.cause), cause_name(i));
  endfunction

  function automatic void hand_over(input sample_t now);
    hit_batch batch;
    longint sort_values[$];
    int n;
    int remaining[$];
    int taken;
    n = int'(now.open_count);
    if (n == 0) $fatal(1, "hit scoreboard: hand-over of an empty batch at cycle %0d", now.cycle);

    // The oldest admitted hits not yet handed over
    taken = 0;
    batch = new;
    batch.handover_cycle = now.cycle;
    batch.cause = int'(now.close_cause);
    batch.cursor = 0;
    batch.packet_length = 0;
    batch.output_count = 0;
    sort_values.delete();
    remaining.delete();
    foreach (open_list[i]) begin
      int seq;
      seq = open_list[i];
      if (taken < n) begin
        hits[seq].handed = 1;
        sort_values.push_back((longint'(hits[seq].key) << 32) | longint'(taken));
        batch.order.push_back(seq);
        taken++;
      end else begin
        remaining.push_back(seq);
      end
    end
    if (taken < n)
      $fatal(1, "hit scoreboard: hand-over of %0d hits at cycle %0d, the model holds only %0d",
             n, now.cycle, taken);
    open_list = remaining;
    batch.size = n;
    check_cause(batch, now);

    // Output order: hit key, then arrival
    sort_values.sort();
    begin
      int arrival[$];
      arrival = batch.order;
      batch.order.delete();
      foreach (sort_values[i]) begin
        int index;
        index = int'(sort_values[i] & 32'hFFFF_FFFF);
        batch.order.push_back(arrival[index]);
      end
    end
    batches.push_back(batch);
    count_close[batch.cause]++;
    cause_seen[batch.cause]++;
    if (n > max_batch) max_batch = n;

  endfunction

  // A flush is forgotten once no hit it may cover is left in the open batch
  function automatic void prune_flushes(input longint when);
    longint kept[$];
    kept.delete();
    foreach (flushes[f]) begin
      bit left;
      left = when <= flushes[f] + FLUSH_SKEW;
      foreach (open_list[i]) if (hits[open_list[i]].accept_cycle < flushes[f] + FLUSH_SKEW) left = 1;
      if (left) kept.push_back(flushes[f]);
    end
    flushes = kept;
  endfunction

  // Output side

  function automatic bit same_bin(input int a, input int b);
    return hits[a].key == hits[b].key;
  endfunction

  // The drain takes the hits of the handed-over batches in output order, and drops a hit of a
  // disabled or aborting context in that cycle
  function automatic void drain_take(input sample_t now);
    int decided;
    decided = 0;
    foreach (batches[b])
      for (int i = batches[b].cursor; i < batches[b].order.size(); i++)
        if (hits[batches[b].order[i]].take_cycle >= 0 && !hits[batches[b].order[i]].done)
          decided++;
    foreach (batches[b])
      for (int i = batches[b].cursor; i < batches[b].order.size(); i++) begin
        int seq;
        seq = batches[b].order[i];
        if (hits[seq].take_cycle >= 0) continue;
        if (hits[seq].rec !== now.take_rec)
          $fatal(1, "hit scoreboard: the drain takes ray ID 0x%04h of context %0d at cycle %0d, expected %s",
                 now.take_rec.user.ray_id, now.take_rec.user.ctx, now.cycle, hit_text(seq));
        hits[seq].take_cycle = now.cycle;
        hits[seq].dest = tb_top.u_scoreboard.port_at(hits[seq].ctx, now.cycle);
        if (taken_for_output(seq)) begin
          decided++;
          if (decided > DRAIN_HOLD)
            $fatal(1, "hit scoreboard: the drain holds %0d hits to output at cycle %0d, at most %0d",
                   decided, now.cycle, DRAIN_HOLD);
        end else begin
          hits[seq].done = 1;
          hits[seq].drain_drop = 1;
          count_dropped++;
        end
        return;
      end
    $fatal(1, "hit scoreboard: the drain takes ray ID 0x%04h of context %0d at cycle %0d, but no handed-over hit waits",
           now.take_rec.user.ray_id, now.take_rec.user.ctx, now.cycle);
  endfunction

  // A hit skipped by the output must have been dropped when the drain took it
  function automatic void skip(input hit_batch batch, input longint when);
    int seq;
    seq = batch.order[batch.cursor];
    if (hits[seq].take_cycle < 0)
      $fatal(1, "hit scoreboard: %s was never taken from the store (cycle %0d)", hit_text(seq),
             when);
    if (!hits[seq].drain_drop)
      $fatal(1, "hit scoreboard: %s, taken at cycle %0d with its context %s, never left (cycle %0d)",
             hit_text(seq), hits[seq].take_cycle,
             state_name(hits[seq].ctx, hits[seq].take_cycle), when);
    batch.cursor++;
  endfunction

  function automatic void retire_batch(input hit_batch batch, input longint when);
    while (batch.cursor < batch.order.size()) skip(batch, when);
    batches_done++;
    void'(batches.pop_front());
  endfunction

  function automatic void hit_output(input sample_t now);
    hit_batch batch;
    int seq;
    int dropped_seq;
    int position;
    bit expect_last;
    seq = -1;
    dropped_seq = -1;
    if (id_map.exists(int'(now.out_rec.user.ray_id)))
      foreach (id_map[int'(now.out_rec.user.ray_id)][i]) begin
        int candidate;
        candidate = id_map[int'(now.out_rec.user.ray_id)][i];
        if (hits[candidate].rec == now.out_rec && !hits[candidate].done) seq = candidate;
        if (hits[candidate].rec == now.out_rec && hits[candidate].drain_drop) dropped_seq = candidate;
      end
    if (seq < 0 && dropped_seq >= 0)
      $fatal(1, "hit scoreboard: %s left at cycle %0d, but the drain took it at cycle %0d with its context %s",
             hit_text(dropped_seq), now.cycle, hits[dropped_seq].take_cycle,
             state_name(hits[dropped_seq].ctx, hits[dropped_seq].take_cycle));
    if (seq < 0)
      $fatal(1, "hit scoreboard: hit packet beat at cycle %0d (ray ID 0x%04h, context %0d, shader 0x%04h) matches no admitted hit inside",
             now.cycle, now.out_rec.user.ray_id, now.out_rec.user.ctx, now.out_rec.user.shader);
    if (!hits[seq].handed)
      $fatal(1, "hit scoreboard: %s left at cycle %0d before its batch was handed over",
             hit_text(seq), now.cycle);
    if (hits[seq].take_cycle < 0)
      $fatal(1, "hit scoreboard: %s left at cycle %0d before the drain took it from the store",
             hit_text(seq), now.cycle);

    // Skip dropped hits up to this one, across batch ends
    forever begin
      if (batches.size() == 0)
        $fatal(1, "hit scoreboard: %s left at cycle %0d out of order", hit_text(seq), now.cycle);
      batch = batches[0];
      position = -1;
      for (int i = batch.cursor; i < batch.order.size(); i++) if (batch.order[i] == seq) position = i;
      if (position >= 0) break;
      retire_batch(batch, now.cycle);
    end
    while (batch.cursor < position) skip(batch, now.cycle);

    // Packet end: 16 hits, end of bin, or before a hit of the bin that the drain dropped. The
    // drain offers a beat only once it has taken the next hit of the bin, so that hit's fate
    // is known here.
    batch.packet_length++;
    expect_last = 0;
    if (batch.packet_length == HIT_PACKET_MAX) expect_last = 1;
    else if (position + 1 >= batch.order.size() || !same_bin(seq, batch.order[position+1]))
      expect_last = 1;
    else begin
      int next;
      longint lag;
      next = batch.order[position+1];
      if (hits[next].take_cycle < 0 || hits[next].take_cycle > offer_cycle)
        $fatal(1, "hit scoreboard: %s offered at cycle %0d and left at cycle %0d before the drain took the next hit of its bin, %s",
               hit_text(seq), offer_cycle, now.cycle, hit_text(next));
      expect_last = hits[next].drain_drop;
      if (expect_last) cut_packets++;
      lag = now.cycle - hits[next].take_cycle;
      tlast_lag[lag > 7 ? 7 : lag]++;
    end
    if (now.out_dest !== hits[seq].dest)
      $fatal(1, "hit scoreboard: %s left at cycle %0d with TDEST %0d, its context had PORT %0d when the drain took it at cycle %0d",
             hit_text(seq), now.cycle, now.out_dest, hits[seq].dest, hits[seq].take_cycle);
    if (now.out_last !== expect_last)
      $fatal(1, "hit scoreboard: %s left at cycle %0d with TLAST %0d, expected %0d (packet length %0d)",
             hit_text(seq), now.cycle, now.out_last, expect_last, batch.packet_length);
    if (now.out_last) batch.packet_length = 0;

    // Latency bound while the output never stalled since the hand-over
    if (last_stall_cycle < batch.handover_cycle) begin
      longint excess;
      excess = (now.cycle - batch.handover_cycle) - longint'(batch.size + LATENCY_SLACK);
      if (excess > max_latency_excess) max_latency_excess = excess;
      if (excess > 0)
        $fatal(1, "hit scoreboard: %s left %0d cycles after the hand-over of its batch of %0d at cycle %0d, bound %0d",
               hit_text(seq), now.cycle - batch.handover_cycle, batch.size, batch.handover_cycle,
               batch.size + LATENCY_SLACK);
    end

    hits[seq].done = 1;
    hits[seq].left_block = 1;
    batch.cursor++;
    batch.output_count++;
    count_out++;
    total_out++;
    if (now.out_last) count_packets++;
    last_output_cycle = now.cycle;
    last_activity_cycle = now.cycle;
    if (batch.cursor == batch.order.size()) begin
      batches_done++;
      void'(batches.pop_front());
    end
  endfunction

  // Registers

  function automatic bit hit_register(input logic [APB_ADDR_W-1:0] addr);
    if (addr[1:0] != 0) return 0;
    return addr == REG_HIT_THRESHOLD || addr == REG_HIT_TIMEOUT || addr == REG_HIT_STATUS ||
        addr == REG_HIT_HELD || (addr >= REG_CNT_HITS_IN && addr <= REG_CNT_HIT_OUT_STALL);
  endfunction

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    result = old;
    for (int b = 0; b < 4; b++) if (strb[b]) result[8*b+:8] = data[8*b+:8];
    return result;
  endfunction

  function automatic bit resident();
    if (open_list.size() != 0) return 1;
    foreach (batches[b])
      for (int i = batches[b].cursor; i < batches[b].order.size(); i++)
        if (!hits[batches[b].order[i]].done) return 1;
    return 0;
  endfunction

  // Writes that a hand-over of the same cycle may already see, applied from their decode cycle
  function automatic void apb_settings(input sample_t now);
    logic [APB_ADDR_W-1:0] a;
    logic [31:0] value;
    bit expect_error;
    setting_t setting;
    a = now.apb_addr;
    setting.cycle = now.cycle - 1;
    if (!now.apb_write) return;

    // A counter clear loses the events of its decode cycle and keeps those of the next
    if (a == REG_CTRL && !now.apb_error && now.apb_strb[0] && now.apb_wdata[0]) clear_counters();

    // HIT_FLUSH goes to CMD, which the ray scoreboard checks
    if (a == REG_CMD && !now.apb_error && now.apb_wdata[3:0] == 4'd7 && now.apb_strb[0]) begin
      flushes.push_back(now.cycle - 1);
      seen_traffic = 1;
    end
    if (!hit_register(a)) return;
    seen_traffic = 1;

    expect_error = 1;
    if (a == REG_HIT_THRESHOLD) begin
      value = merge(32'(threshold_value), now.apb_wdata, now.apb_strb);
      expect_error = value[7:0] < HIT_THRESHOLD_MIN || value[7:0] > HIT_THRESHOLD_MAX;
      if (!expect_error) begin
        threshold_value = value[7:0];
        setting.value = int'(value[7:0]);
        thresholds.push_back(setting);
      end
    end else if (a == REG_HIT_TIMEOUT) begin
      value = merge(32'(timeout_value), now.apb_wdata, now.apb_strb);
      expect_error = 0;
      timeout_value = value[15:0];
      setting.value = int'(value[15:0]);
      timeouts.push_back(setting);
    end
    if (now.apb_error !== expect_error)
      $fatal(1, "hit scoreboard: write of 0x%08h to 0x%03h (strobes %04b) gave PSLVERR %0d, the model predicts %0d",
             now.apb_wdata, a, now.apb_strb, now.apb_error, expect_error);
  endfunction

  // Reads, after the events of the cycle
  function automatic void apb_access(input sample_t now);
    logic [APB_ADDR_W-1:0] a;
    a = now.apb_addr;
    if (now.apb_write || !hit_register(a)) return;

    if (now.apb_error)
      $fatal(1, "hit scoreboard: read of 0x%03h gave PSLVERR at cycle %0d", a, now.cycle);
    case (a)
      REG_HIT_THRESHOLD:
      if (now.apb_rdata !== 32'(threshold_value))
        $fatal(1, "hit scoreboard: HIT_THRESHOLD reads 0x%08h, the model holds %0d", now.apb_rdata,
               threshold_value);
      REG_HIT_TIMEOUT:
      if (now.apb_rdata !== 32'(timeout_value))
        $fatal(1, "hit scoreboard: HIT_TIMEOUT reads 0x%08h, the model holds %0d", now.apb_rdata,
               timeout_value);
      REG_HIT_STATUS: begin
        // The read samples the observation points in its decode cycle, or the cycle before
        // when the register file registers them
        logic [31:0] value;
        bit quiet;
        value = now.apb_rdata;
        if (value[31:18] != 0)
          $fatal(1, "hit scoreboard: HIT_STATUS reads 0x%08h, bits above 17 set", value);
        if (value[7:0] !== previous.open_count && value[7:0] !== before_previous.open_count)
          $fatal(1, "hit scoreboard: HIT_STATUS open count %0d at cycle %0d, the observation point shows %0d",
                 value[7:0], now.cycle, previous.open_count);
        if (value[15:8] !== previous.free_entries && value[15:8] !== before_previous.free_entries)
          $fatal(1, "hit scoreboard: HIT_STATUS free entries %0d at cycle %0d, the observation point shows %0d",
                 value[15:8], now.cycle, previous.free_entries);
        quiet = !resident() && flushes.size() == 0 && now.cycle > last_activity_cycle + 64;
        if (quiet && value !== {16'd0, 8'(HIT_HELD_MAX), 8'd0})
          $fatal(1, "hit scoreboard: HIT_STATUS reads 0x%08h with no hit inside, expected 0x%08h",
                 value, {16'd0, 8'(HIT_HELD_MAX), 8'd0});
      end
      REG_HIT_HELD:
      for (int c = 0; c < N_CTX; c++) begin
        logic [7:0] field;
        field = now.apb_rdata[8*c+:8];
        if (field !== previous.held[c])
          $fatal(1, "hit scoreboard: HIT_HELD of context %0d reads %0d in the access decoded at cycle %0d, the observation point shows %0d",
                 c, field, previous.cycle, previous.held[c]);
        if (!resident() && now.cycle > last_activity_cycle + 64 && field != 0)
          $fatal(1, "hit scoreboard: HIT_HELD of context %0d reads %0d with no hit inside", c, field);
      end
      CNT_HIT_RESERVED:
      if (now.apb_rdata !== '0)
        $fatal(1, "hit scoreboard: reserved counter word 0x%03h reads 0x%08h, expected 0", a,
               now.apb_rdata);
      default: ;
    endcase
  endfunction

  function automatic void defer_failure(input string text);
    if (deferred_failures == 0) begin
      first_deferred_failure = text;
      $display("hit scoreboard: %s (the test fails at its end)", text);
    end
    deferred_failures++;
  endfunction

  // An abort or save decided to complete in this cycle, so STATUS shows DISABLED from the
  // next: the context holds no hit and admits none in this cycle
  function automatic void completion_check(input sample_t now);
    for (int c = 0; c < N_CTX; c++) begin
      ctx_state_e state;
      state = tb_top.u_scoreboard.state_at(c, now.cycle);
      if (!(state inside {CTX_ABORTING, CTX_SAVING}) ||
          tb_top.u_scoreboard.state_at(c, now.cycle + 1) != CTX_DISABLED)
        continue;
      completions++;
      if (held_count(c) != 0)
        $fatal(1, "hit scoreboard: context %0d completes its %s at cycle %0d holding %0d hits",
               c, state == CTX_SAVING ? "save" : "abort", now.cycle, held_count(c));
      if (now.in_fire && int'(now.in_rec.user.ctx) == c && state == CTX_SAVING)
        $fatal(1, "hit scoreboard: context %0d completes its save at cycle %0d, in which it admits a hit",
               c, now.cycle);
    end
  endfunction

  // One cycle of the model, PIPE_DELAY cycles behind the ports

  function automatic void process(input sample_t now);
    processed_cycle = now.cycle;
    if (now.active) begin
      // Observation points against the model
      if (int'(now.free_entries) + int'(now.open_count) + int'(now.drain_entries) + HIT_BINS !=
          HIT_ENTRIES)
        $fatal(1, "hit scoreboard: %0d free, %0d open and %0d draining entries plus %0d reserved are not %0d at cycle %0d",
               now.free_entries, now.open_count, now.drain_entries, HIT_BINS, HIT_ENTRIES, now.cycle);
      for (int c = 0; c < N_CTX; c++)
        if (int'(now.held[c]) != held_count(c))
          defer_failure($sformatf("context %0d holds %0d hits at cycle %0d, the model counts %0d",
                                  c, now.held[c], now.cycle, held_count(c)));
      if (int'(now.open_count) > open_list.size())
        $fatal(1, "hit scoreboard: %0d hits in the open batch at cycle %0d, only %0d admitted and not handed over",
               now.open_count, now.cycle, open_list.size());

      // Events of the cycle: input, hand-over, output, registers
      if (now.apb) apb_settings(now);
      completion_check(now);
      if (now.in_fire) hit_accepted(now.in_rec, now);
      if (now.close) hand_over(now);
      if (now.take) drain_take(now);
      if (now.out_stall) begin
        count_out_stall++;
        last_stall_cycle = now.cycle;
      end
      if (now.out_valid && (!previous.out_valid || previous.out_fire)) offer_cycle = now.cycle;
      if (now.out_fire) hit_output(now);
      if (now.apb) apb_access(now);
      if (flushes.size() != 0) prune_flushes(now.cycle);
    end
    before_previous = previous;
    previous = now;
    if (now.reset_after) model_reset(now.cycle);
  endfunction

  // Sampling at the falling edge, as the ray scoreboard does
  sample_t sample;
  bit read_before = 0;
  initial begin
    forever begin
      @(negedge clk);
      sample.cycle = cycle + 1;
      if (rst_n === 1'b0) was_reset = 1;
      sample.active = rst_n === 1'b1 && rst_edge === 1'b1 && was_reset;
      sample.in_fire = 0;
      sample.out_valid = 0;
      sample.out_fire = 0;
      sample.out_stall = 0;
      sample.close = 0;
      sample.take = 0;
      sample.apb = 0;
      sample.free_entries = hit_free_entries;
      sample.open_count = hit_open_count;
      sample.drain_entries = hit_drain_entries;
      sample.held[0] = hits_held_0;
      sample.held[1] = hits_held_1;
      sample.held[2] = hits_held_2;
      sample.held[3] = hits_held_3;
      if (sample.active) begin
        if ($isunknown({hit_tready, hitpkt_tvalid, ev_hit_close}))
          $fatal(1, "hit scoreboard: X on a hit handshake at cycle %0d", sample.cycle);
        if ($isunknown({hit_free_entries, hit_open_count, hit_drain_entries, hits_held_0,
                        hits_held_1, hits_held_2, hits_held_3}))
          $fatal(1, "hit scoreboard: X on a hit observation point at cycle %0d", sample.cycle);
        sample.in_fire = hit_tvalid === 1'b1 && hit_tready === 1'b1;
        sample.in_rec = {hit_tuser, hit_tdata};
        sample.out_valid = hitpkt_tvalid === 1'b1;
        sample.out_fire = hitpkt_tvalid === 1'b1 && hitpkt_tready === 1'b1;
        sample.out_rec = {hitpkt_tuser, hitpkt_tdata};
        sample.out_last = hitpkt_tlast;
        sample.out_dest = hitpkt_tdest;
        sample.out_stall = hitpkt_tvalid === 1'b1 && hitpkt_tready !== 1'b1;
        sample.close = ev_hit_close === 1'b1;
        // A store read returns in the next cycle, in which the drain takes the hit
        sample.take = read_before;
        sample.take_rec = hit_rd_data;
        if (sample.take && $isunknown(hit_rd_data))
          $fatal(1, "hit scoreboard: the store read returns X at cycle %0d", sample.cycle);
        sample.close_cause = ev_hit_close_cause;
        if (sample.close && $isunknown(ev_hit_close_cause))
          $fatal(1, "hit scoreboard: hand-over cause is X at cycle %0d", sample.cycle);
        sample.apb = psel === 1'b1 && penable === 1'b1 && pready === 1'b1;
        sample.apb_write = pwrite;
        sample.apb_addr = paddr;
        sample.apb_wdata = pwdata;
        sample.apb_strb = pstrb;
        sample.apb_rdata = prdata;
        sample.apb_error = pslverr;
      end else if (rst_edge === 1'b0 && was_reset) begin
        if (hit_tready !== 1'b0 || hitpkt_tvalid !== 1'b0 || hitpkt_tlast !== 1'b0)
          $fatal(1, "hit scoreboard: a hit port is not low after an edge in reset at cycle %0d",
                 sample.cycle);
      end
      read_before = sample.active && hit_rd_valid === 1'b1;
      if (sample.active && $isunknown(hit_rd_valid))
        $fatal(1, "hit scoreboard: X on the store read at cycle %0d", sample.cycle);
      @(posedge clk);
      sample.reset_after = rst_n !== 1'b1;
      pipe.push_back(sample);
      if (pipe.size() > PIPE_DELAY) process(pipe.pop_front());
    end
  end

  // Test interface

  // Runs the model up to the ports, at the end of a test with the ports quiet
  function automatic void catch_up();
    while (pipe.size() != 0) process(pipe.pop_front());
  endfunction

  // Admitted hits that have neither left nor been dropped by the drain
  function automatic int outstanding();
    int count;
    count = 0;
    foreach (open_list[i]) if (hits[open_list[i]].admission == ADMIT) count++;
    foreach (batches[b])
      for (int i = batches[b].cursor; i < batches[b].order.size(); i++)
        if (!hits[batches[b].order[i]].done) count++;
    // Hits still in the model's delay count until it has seen them
    foreach (pipe[i]) if (pipe[i].in_fire) count++;
    return count;
  endfunction

  // The hit the drain took in cycle when, or -1
  function automatic int taken_in(input longint when);
    for (int i = hits.size() - 1; i >= 0; i--) if (hits[i].take_cycle == when) return i;
    return -1;
  endfunction

  function automatic int open_hits();
    return open_list.size();
  endfunction

  // End of test: every admitted hit has left or was dropped, and nothing is held
  function automatic void final_check();
    catch_up();
    foreach (open_list[i])
      $fatal(1, "hit scoreboard: %s was admitted and never handed over", hit_text(open_list[i]));
    while (batches.size() != 0) retire_batch(batches[0], processed_cycle);
    if (previous.active) begin
      for (int c = 0; c < N_CTX; c++)
        if (previous.held[c] != 0)
          $fatal(1, "hit scoreboard: context %0d still holds %0d hits at the end", c,
                 previous.held[c]);
      if (previous.open_count != 0 || previous.drain_entries != 0 ||
          previous.free_entries != 8'(HIT_HELD_MAX))
        $fatal(1, "hit scoreboard: at the end %0d hits are open, %0d draining and %0d entries free",
               previous.open_count, previous.drain_entries, previous.free_entries);
    end
  endfunction

  function automatic void deferred_verdict();
    catch_up();
    if (deferred_failures != 0)
      $fatal(1, "hit scoreboard: %0d failures during the test, first: %s", deferred_failures,
             first_deferred_failure);
  endfunction

endmodule
