// Unit testbench of the dispatch packetizer
module tb_ath_dispatch
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
);

  localparam int unsigned STORE_W = store_width(PAYLOAD_FP16);

  localparam int unsigned SEED = 1;
  localparam int BYPASS_SHARE = 48;
  localparam int FATE_OUT = 0;
  localparam int FATE_SAVE = 1;
  localparam int FATE_DROP = 2;
  localparam int MAX_ERRORS = 20;
  localparam int PHASE_CYCLE_LIMIT = 300000;
  localparam int IDLE_LIMIT = 5000;
  localparam int RD_RING = 8;
  localparam int TPUT_SLACK = 2;

  typedef struct {
    bit bypass;
    int index;
    logic [CTX_W-1:0] ctx;
    logic [OCTANT_W-1:0] octant;
    logic [MORTON_W-1:0] morton;
    slot_t slot;
    bit batch_last;
    bit taken;
    int fate;
    bit dest;
    bit last_known;
    bit exp_last;
    bit gap_before;
    int reads;
    bit freed;
    longint freed_at;
    logic [STORE_W-1:0] image;
    payload_t payload;
  } ray_t;

  // Clock, reset and DUT ports
  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  logic sort_valid;
  logic sort_ready;
  sort_elem_t sort_data;
  logic byp_valid;
  logic byp_ready;
  byp_elem_t byp_data;
  ctx_state_e ctx_state[N_CTX];
  logic [N_CTX-1:0] ctx_port;
  logic [4:0] prefix_len;
  logic store_rd_valid;
  slot_t store_rd_slot;
  logic store_data_valid;
  logic [STORE_W-1:0] store_data;
  logic free_valid;
  slot_t free_slot;
  logic [CTX_W-1:0] free_ctx;
  logic pkt_valid;
  logic pkt_ready;
  payload_t pkt_data;
  logic pkt_last;
  logic pkt_dest;
  logic save_valid;
  logic save_ready;
  payload_t save_data;
  logic [N_CTX-1:0] ctx_busy;
  logic ev_ray_out;
  logic ev_packet;
  logic ev_full_packet;
  logic ev_drop;
  logic ev_out_stall;

  ath_dispatch #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) dut (
      .i_clk           (clk),
      .i_rst_n         (rst_n),
      .i_sort_valid    (sort_valid),
      .o_sort_ready    (sort_ready),
      .i_sort_data     (sort_data),
      .i_byp_valid     (byp_valid),
      .o_byp_ready     (byp_ready),
      .i_byp_data      (byp_data),
      .i_ctx_state     (ctx_state),
      .i_ctx_port      (ctx_port),
      .i_prefix_len    (prefix_len),
      .o_store_rd_valid(store_rd_valid),
      .o_store_rd_slot (store_rd_slot),
      .i_store_rd_valid(store_data_valid),
      .i_store_rd_data (store_data),
      .o_free_valid    (free_valid),
      .o_free_slot     (free_slot),
      .o_free_ctx      (free_ctx),
      .o_pkt_valid     (pkt_valid),
      .i_pkt_ready     (pkt_ready),
      .o_pkt_data      (pkt_data),
      .o_pkt_last      (pkt_last),
      .o_pkt_dest      (pkt_dest),
      .o_save_valid    (save_valid),
      .i_save_ready    (save_ready),
      .o_save_data     (save_data),
      .o_ctx_busy      (ctx_busy),
      .o_ev_ray_out    (ev_ray_out),
      .o_ev_packet     (ev_packet),
      .o_ev_full_packet(ev_full_packet),
      .o_ev_drop       (ev_drop),
      .o_ev_out_stall  (ev_out_stall)
  );

  // Scoreboard state
  ray_t rays[$];
  int slot_owner[N_SLOTS];
  slot_t slot_pool[$];
  int sort_order[$];
  int byp_order[$];
  int exp_out[$];
  int exp_save[$];
  int ctx_unread[N_CTX];

  int errors = 0;
  int passed = 0;
  int failed = 0;
  string phase_name = "reset";
  longint cycle = 0;

  // Totals since reset
  int taken_total = 0;
  int freed_total = 0;
  int beats_total = 0;
  int saves_total = 0;
  int drops_total = 0;
  int packets_total = 0;
  int full_packets_total = 0;
  int stall_total = 0;
  int ev_ray_out_total = 0;
  int ev_packet_total = 0;
  int ev_full_total = 0;
  int ev_drop_total = 0;
  int ev_stall_total = 0;
  int busy_count[N_CTX];

  // Coverage of the interesting cases
  int cov_nan_beats = 0;
  int cov_prefix_breaks = 0;
  int cov_fate_breaks = 0;
  int cov_byp_empty_ends = 0;
  int cov_mid_batch_bypass = 0;
  int cov_busy_high = 0;
  int cov_subnormal_lanes = 0;
  int cov_held_widened = 0;
  int cov_latency_checked = 0;
  int cov_dest_beats[2] = '{0, 0};
  int cov_dest_moved = 0;
  int cov_dest_moved_held = 0;
  bit latency_check = 0;

  // Sorted reference packetizer
  int ref_prev = -1;
  int ref_count = 0;
  logic [MORTON_W-1:0] ref_first = '0;

  // Bypass gap tracking
  longint byp_low_cycle = 0;
  longint byp_prev_take = 0;

  // Bypass share in free order
  int share_count = 0;
  bit in_group = 0;
  bit group_mid = 0;
  int group_out = 0;
  int group_size = 0;
  bit group_skip = 0;
  int cov_mid_batch_skip = 0;
  logic [CTX_W-1:0] group_ctx;
  logic [OCTANT_W-1:0] group_octant;
  int last_sorted_id = -1;
  int sort_freed = 0;
  int byp_freed = 0;

  // Output packet tracking
  int out_beats = 0;
  bit out_bypass = 0;
  logic [CTX_W-1:0] out_ctx;
  logic [OCTANT_W-1:0] out_octant;

  // Throughput windows
  longint first_move = -1;
  longint last_move = -1;
  longint first_free = -1;
  longint last_free = -1;
  longint last_progress = 0;
  int max_held = 0;

  // Store model ring
  bit rd_due_valid[RD_RING];
  logic [STORE_W-1:0] rd_due_data[RD_RING];

  // Phase configuration
  int cfg_sort_batches = 0;
  int cfg_batch_min = 1;
  int cfg_batch_max = 1;
  int cfg_byp_rays = 0;
  int cfg_byp_run_max = 16;
  int cfg_sort_gap_pct = 0;
  int cfg_byp_gap_pct = 0;
  int cfg_gap_max = 4;
  int cfg_byp_delay_max = 0;
  int cfg_pkt_ready_pct = 100;
  int cfg_save_ready_pct = 100;
  int cfg_long_stall_permille = 0;
  int cfg_state_change_permille = 0;
  int cfg_port_change_permille = 0;
  int cfg_key_spread = 2;
  bit drivers_done = 0;
  int pkt_stall_left = 0;
  int save_stall_left = 0;

  // Checks and reporting
  task automatic fail(string msg);
    errors++;
    $display("ERROR [%s] cycle %0d: %s", phase_name, cycle, msg);
    if (errors >= MAX_ERRORS) begin
      failed++;
      $display("ath_dispatch: %0d passed, %0d failed", passed, failed);
      $fatal(1);
    end
  endtask

  function automatic int fate_of(ctx_state_e state);
    if (state == CTX_ACTIVE) return FATE_OUT;
    if (state == CTX_SAVING) return FATE_SAVE;
    return FATE_DROP;
  endfunction

  function automatic bit float_nan(logic [FLOAT_W-1:0] value);
    return (value[30:23] == 8'hFF) && (value[22:0] != 23'd0);
  endfunction

  function automatic bit payload_nan(logic [TDATA_W-1:0] data);
    bit nan = 0;
    for (int lane = 0; lane < N_LANES; lane++) begin
      nan |= float_nan(data[lane*FLOAT_W+:FLOAT_W]);
    end
    return nan;
  endfunction

  function automatic bit prefix_differs(logic [MORTON_W-1:0] a, logic [MORTON_W-1:0] b, int len);
    for (
        int bit_index = MORTON_W - 1; bit_index >= MORTON_W - len && bit_index >= 0; bit_index--
    ) begin
      if (a[bit_index] != b[bit_index]) return 1;
    end
    return 0;
  endfunction

  // Random payload with NaNs, infinities and signed zeros in some lanes
  function automatic payload_t make_payload(logic [CTX_W-1:0] ctx);
    payload_t payload;
    for (int lane = 0; lane < N_LANES; lane++) begin
      logic [FLOAT_W-1:0] value;
      int kind;
      value = $urandom;
      kind  = $urandom_range(99);
      if (kind < 3) begin
        value[30:23] = 8'hFF;
        if (value[22:0] == 0) value[0] = 1'b1;
      end else if (kind < 5) begin
        value[30:0] = {8'hFF, 23'd0};
      end else if (kind < 7) begin
        value[30:0] = '0;
      end else if (value[30:23] == 8'hFF) begin
        value[30] = 1'b0;
      end
      payload.data[lane*FLOAT_W+:FLOAT_W] = value;
    end
    payload.user.ray_id = RAY_ID_W'($urandom);
    payload.user.ctx = ctx;
    payload.user.flags = FLAGS_W'($urandom);
    return payload;
  endfunction

  `include "fp16_reference.svh"

  // Random binary16 payload as the FP16 build stores it, with NaNs of both kinds, infinities,
  // signed zeros and subnormals in some lanes
  function automatic half_payload_t make_half_payload(logic [CTX_W-1:0] ctx);
    half_payload_t half;
    for (int lane = 0; lane < N_LANES; lane++) begin
      logic [HALF_W-1:0] value;
      int kind;
      value = HALF_W'($urandom);
      kind  = $urandom_range(99);
      if (kind < 3) begin
        value[14:10] = 5'h1F;
        if (value[9:0] == 0) value[0] = 1'b1;
      end else if (kind < 5) begin
        value[14:0] = 15'h7C00;
      end else if (kind < 7) begin
        value[14:0] = '0;
      end else if (kind < 17) begin
        value[14:10] = '0;
        if (value[9:0] == 0) value[9] = 1'b1;
      end else if (value[14:10] == 5'h1F) begin
        value[14] = 1'b0;
      end
      half.data[lane*HALF_W+:HALF_W] = value;
    end
    half.user.ray_id = RAY_ID_W'($urandom);
    half.user.ctx = ctx;
    half.user.flags = FLAGS_W'($urandom);
    return half;
  endfunction

  function automatic payload_t widen_payload(half_payload_t half);
    payload_t payload;
    payload.user = half.user;
    for (int lane = 0; lane < N_LANES; lane++) begin
      payload.data[lane*FLOAT_W+:FLOAT_W] = single_of(half.data[lane*HALF_W+:HALF_W]);
    end
    return payload;
  endfunction

  function automatic bit has_subnormal_lane(logic [STORE_W-1:0] image);
    if (!PAYLOAD_FP16) return 0;
    for (int lane = 0; lane < N_LANES; lane++) begin
      if (image[lane*HALF_W+10+:5] == '0 && image[lane*HALF_W+:10] != '0) return 1;
    end
    return 0;
  endfunction

  // Slot allocation
  task automatic alloc_slot(output slot_t slot);
    int pick;
    while (slot_pool.size() == 0) @(negedge clk);
    pick = $urandom_range(slot_pool.size() - 1);
    slot = slot_pool[pick];
    slot_pool.delete(pick);
  endtask

  function automatic int new_ray(bit bypass, logic [CTX_W-1:0] ctx, logic [OCTANT_W-1:0] octant,
                                 logic [MORTON_W-1:0] morton, slot_t slot, bit batch_last);
    ray_t ray;
    ray.bypass = bypass;
    ray.index = -1;
    ray.ctx = ctx;
    ray.octant = octant;
    ray.morton = morton;
    ray.slot = slot;
    ray.batch_last = batch_last;
    ray.taken = 0;
    ray.fate = -1;
    ray.dest = 0;
    ray.last_known = 0;
    ray.exp_last = 0;
    ray.gap_before = 0;
    ray.reads = 0;
    ray.freed = 0;
    ray.freed_at = -1;
    if (PAYLOAD_FP16) begin
      half_payload_t half;
      half = make_half_payload(ctx);
      ray.image = STORE_W'(half);
      ray.payload = widen_payload(half);
    end else begin
      ray.payload = make_payload(ctx);
      ray.image = STORE_W'(ray.payload);
    end
    rays.push_back(ray);
    slot_owner[slot] = rays.size() - 1;
    ctx_unread[ctx]++;
    return rays.size() - 1;
  endfunction

  // Monitor events, all sampled at the rising edge
  task automatic on_read(slot_t slot);
    int id = slot_owner[slot];
    int due = int'((cycle + STORE_RD_LAT) % RD_RING);
    rd_due_valid[due] = 1;
    rd_due_data[due]  = 'x;
    if (id < 0) begin
      fail($sformatf("read of slot %0d which holds no ray", slot));
      return;
    end
    if (!rays[id].taken) fail($sformatf("read of slot %0d before its ray was taken", slot));
    if (rays[id].fate == FATE_DROP) fail($sformatf("read of dropped ray in slot %0d", slot));
    if (rays[id].reads != 0) fail($sformatf("second read of slot %0d", slot));
    if (rays[id].reads == 0) ctx_unread[rays[id].ctx]--;
    rays[id].reads++;
    rd_due_data[due] = rays[id].image;
  endtask

  task automatic on_sort_take(sort_elem_t elem);
    int id = slot_owner[elem.pair.slot];
    int fate;
    bit brk;
    if (id < 0 || rays[id].bypass || rays[id].taken) begin
      fail($sformatf("sorted take of unexpected slot %0d", elem.pair.slot));
      return;
    end
    fate = fate_of(ctx_state[elem.pair.key.ctx]);
    rays[id].taken = 1;
    rays[id].fate = fate;
    rays[id].dest = ctx_port[elem.pair.key.ctx];
    rays[id].index = sort_order.size();
    sort_order.push_back(id);
    taken_total++;

    // Close the previous sorted ray's packet decision
    if (ref_prev >= 0 && rays[ref_prev].fate == FATE_OUT && !rays[ref_prev].batch_last) begin
      brk = (rays[ref_prev].ctx != rays[id].ctx) || (rays[ref_prev].octant != rays[id].octant)
          || (ref_count == PACKET_MAX) || prefix_differs(rays[id].morton, ref_first,
                                                         int'(prefix_len));
      if (!brk && fate != FATE_OUT) cov_fate_breaks++;
      if ((rays[ref_prev].ctx == rays[id].ctx) && (rays[ref_prev].octant == rays[id].octant)
          && (ref_count != PACKET_MAX) && prefix_differs(
              rays[id].morton, ref_first, int'(prefix_len)
          ))
        cov_prefix_breaks++;
      rays[ref_prev].exp_last   = brk || (fate != FATE_OUT);
      rays[ref_prev].last_known = 1;
    end
    if (fate == FATE_OUT) begin
      if (ref_prev >= 0 && rays[ref_prev].fate == FATE_OUT && !rays[ref_prev].batch_last
          && !rays[ref_prev].exp_last) begin
        ref_count++;
      end else begin
        ref_count = 1;
        ref_first = rays[id].morton;
      end
    end
    if (rays[id].batch_last) begin
      rays[id].exp_last   = 1;
      rays[id].last_known = 1;
    end
    ref_prev = id;
  endtask

  task automatic on_byp_take(byp_elem_t elem);
    int id = slot_owner[elem.slot];
    if (id < 0 || !rays[id].bypass || rays[id].taken) begin
      fail($sformatf("bypass take of unexpected slot %0d", elem.slot));
      return;
    end
    rays[id].taken = 1;
    rays[id].fate = fate_of(ctx_state[elem.ctx]);
    rays[id].dest = ctx_port[elem.ctx];
    rays[id].index = byp_order.size();
    rays[id].gap_before = (byp_order.size() == 0) || (byp_low_cycle > byp_prev_take);
    byp_order.push_back(id);
    byp_prev_take = cycle;
    taken_total++;
  endtask

  task automatic on_free(slot_t slot, logic [CTX_W-1:0] ctx);
    int id = slot_owner[slot];
    if (id < 0) begin
      fail($sformatf("free of slot %0d which holds no ray", slot));
      return;
    end
    if (!rays[id].taken) fail($sformatf("free of slot %0d before its ray was taken", slot));
    if (rays[id].ctx != ctx)
      fail($sformatf("free of slot %0d with context %0d, ray has %0d", slot, ctx, rays[id].ctx));
    if (rays[id].fate != FATE_DROP && rays[id].reads != 1)
      fail($sformatf("free of slot %0d without its payload read", slot));

    // Each source leaves in its own order
    if (rays[id].bypass) begin
      if (rays[id].index != byp_freed)
        fail($sformatf("bypass ray %0d left as number %0d", rays[id].index, byp_freed));
      byp_freed++;
    end else begin
      if (rays[id].index != sort_freed)
        fail($sformatf("sorted ray %0d left as number %0d", rays[id].index, sort_freed));
      sort_freed++;
    end

    // Bypass share while a batch streams
    if (!rays[id].bypass) begin
      if (in_group) begin
        in_group = 0;
        share_count = 0;
      end
      share_count++;
      last_sorted_id = id;
    end else begin
      if (!in_group) begin
        in_group  = 1;
        group_out = 0;
        group_size = 0;
        group_skip = 0;
        group_mid = (last_sorted_id >= 0) && !rays[last_sorted_id].batch_last;
        if (group_mid) begin
          cov_mid_batch_bypass++;
          if (share_count < BYPASS_SHARE)
            fail($sformatf("bypass started after only %0d sorted rays", share_count));
          if (rays[last_sorted_id].fate == FATE_OUT
              && !(rays[last_sorted_id].last_known && rays[last_sorted_id].exp_last))
            fail("bypass started inside a sorted packet");
        end
      end
      // A dropped or diverted bypass ray is a turn of its own
      group_size++;
      if (rays[id].fate != FATE_OUT) group_skip = 1;
      if (group_mid && rays[id].fate != FATE_OUT) cov_mid_batch_skip++;
      if (group_mid && group_skip && group_size > 1)
        fail("a dropped or diverted bypass ray shared its turn with another bypass ray");
      if (group_mid && rays[id].fate == FATE_OUT) begin
        group_out++;
        if (group_out == 1) begin
          group_ctx = rays[id].ctx;
          group_octant = rays[id].octant;
        end else if (group_out > PACKET_MAX || rays[id].ctx != group_ctx
                     || rays[id].octant != group_octant) begin
          fail("more than one bypass packet between two sorted packets");
        end
      end
    end

    unique case (rays[id].fate)
      FATE_OUT:  exp_out.push_back(id);
      FATE_SAVE: exp_save.push_back(id);
      default:   drops_total++;
    endcase
    if (rays[id].fate != FATE_DROP) busy_count[ctx]++;
    rays[id].freed   = 1;
    rays[id].freed_at = cycle;
    if (rays[id].fate == FATE_DROP) ctx_unread[rays[id].ctx]--;
    slot_owner[slot] = -1;
    slot_pool.push_back(slot);
    freed_total++;
    if (first_free < 0) first_free = cycle;
    last_free = cycle;
  endtask

  // With both outputs always ready, a payload leaves in the cycle after its read data and free
  task automatic check_latency(int id);
    if (!latency_check) return;
    cov_latency_checked++;
    if (cycle - rays[id].freed_at != 1)
      fail($sformatf("slot %0d freed in cycle %0d left in %0d", rays[id].slot, rays[id].freed_at,
                     cycle));
  endtask

  task automatic on_beat();
    int id;
    bit must_end;
    bit may_end;
    logic [FLAGS_W-1:0] flags;
    if (exp_out.size() == 0) begin
      fail("packet beat with no ray due");
      return;
    end
    id = exp_out.pop_front();
    check_latency(id);
    if (has_subnormal_lane(rays[id].image)) cov_subnormal_lanes++;
    flags = rays[id].payload.user.flags;
    flags[FLAG_NAN] = payload_nan(rays[id].payload.data);
    flags[FLAG_OCTANT_LSB+:OCTANT_W] = rays[id].octant;
    if (flags[FLAG_NAN]) cov_nan_beats++;
    if (pkt_data.data != rays[id].payload.data)
      fail($sformatf("TDATA of slot %0d differs", rays[id].slot));
    if (pkt_data.user.ray_id != rays[id].payload.user.ray_id || pkt_data.user.ctx != rays[id].payload.user.ctx)
      fail($sformatf("ray ID or context of slot %0d differs", rays[id].slot));
    if (pkt_data.user.flags != flags)
      fail($sformatf(
           "flags of slot %0d are %02h, expected %02h", rays[id].slot, pkt_data.user.flags, flags));

    // TDEST as decided at the take
    if (pkt_dest !== rays[id].dest)
      fail($sformatf("TDEST of slot %0d is %0b, PORT was %0b when it was taken", rays[id].slot,
                     pkt_dest, rays[id].dest));
    cov_dest_beats[rays[id].dest]++;
    if (ctx_port[rays[id].ctx] != rays[id].dest) cov_dest_moved++;

    // Packet shape
    if (out_beats == 0) begin
      out_bypass = rays[id].bypass;
      out_ctx = rays[id].ctx;
      out_octant = rays[id].octant;
    end else if (out_bypass != rays[id].bypass || out_ctx != rays[id].ctx
                 || out_octant != rays[id].octant) begin
      fail("packet mixes sources, contexts or octants");
    end
    out_beats++;
    if (out_beats > PACKET_MAX) fail("packet longer than 16 beats");

    // TLAST
    if (!rays[id].bypass) begin
      if (!rays[id].last_known) fail("sorted beat left before the next sorted ray was taken");
      else if (pkt_last != rays[id].exp_last)
        fail($sformatf(
             "sorted ray %0d TLAST %0d, expected %0d", rays[id].index, pkt_last, rays[id].exp_last
             ));
    end else begin
      int next = rays[id].index + 1;
      if (next >= byp_order.size()) begin
        must_end = 1;
        may_end  = 1;
      end else begin
        int next_id = byp_order[next];
        must_end = (rays[next_id].ctx != rays[id].ctx) || (rays[next_id].octant != rays[id].octant)
            || (rays[next_id].fate != FATE_OUT) || (out_beats == PACKET_MAX);
        may_end = must_end || rays[next_id].gap_before;
      end
      if (must_end && !pkt_last)
        fail($sformatf("bypass ray %0d should end its packet", rays[id].index));
      if (pkt_last && !may_end)
        fail($sformatf("bypass ray %0d ended its packet with no cause", rays[id].index));
      if (pkt_last && !must_end) cov_byp_empty_ends++;
    end
    if (pkt_last) begin
      packets_total++;
      if (out_beats == PACKET_MAX) full_packets_total++;
      out_beats = 0;
    end
    busy_count[rays[id].ctx]--;
    beats_total++;
    if (first_move < 0) first_move = cycle;
    last_move = cycle;
  endtask

  task automatic on_save();
    int id;
    if (exp_save.size() == 0) begin
      fail("save transfer with no ray due");
      return;
    end
    id = exp_save.pop_front();
    check_latency(id);
    if (save_data != rays[id].payload)
      fail($sformatf("save payload of slot %0d differs", rays[id].slot));
    busy_count[rays[id].ctx]--;
    saves_total++;
    if (first_move < 0) first_move = cycle;
    last_move = cycle;
  endtask

  int reset_cycles = 0;
  int unsigned seed;
  bit pkt_held = 0;
  bit save_held = 0;
  payload_t pkt_data_held;
  payload_t save_data_held;
  logic pkt_last_held;
  logic pkt_dest_held;
  int held;
  int errors_before_coverage = 0;

  always @(posedge clk) begin
    cycle++;
    if (!rst_n) begin
      reset_cycles++;
      if (reset_cycles > 1 && (sort_ready || byp_ready || store_rd_valid || free_valid || pkt_valid
                               || save_valid))
        fail("ready or valid high during reset");
      for (int i = 0; i < RD_RING; i++) rd_due_valid[i] = 0;
    end else begin
      // Busy before this edge's updates
      held = 0;
      for (int ctx = 0; ctx < N_CTX; ctx++) held += busy_count[ctx];
      if (held > max_held) max_held = held;
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        if (ctx_busy[ctx] != (busy_count[ctx] != 0))
          fail($sformatf(
               "busy of context %0d is %0d with %0d freed rays held",
               ctx,
               ctx_busy[ctx],
               busy_count[ctx]
               ));
        if (ctx_busy[ctx]) cov_busy_high++;
      end

      // Store model
      if (store_data_valid != rd_due_valid[int'(cycle%RD_RING)])
        fail("store data valid does not follow the model");
      rd_due_valid[int'(cycle%RD_RING)] = 0;
      if (store_rd_valid) on_read(store_rd_slot);

      // Output handshakes hold
      if (pkt_held && !(pkt_valid && pkt_data == pkt_data_held && pkt_last == pkt_last_held
                        && pkt_dest === pkt_dest_held))
        fail("packet beat changed while stalled");
      if (save_held && !(save_valid && save_data == save_data_held))
        fail("save data changed while stalled");
      pkt_held = pkt_valid && !pkt_ready;
      if (pkt_held && exp_out.size() != 0 && has_subnormal_lane(rays[exp_out[0]].image))
        cov_held_widened++;
      pkt_data_held = pkt_data;
      pkt_last_held = pkt_last;
      pkt_dest_held = pkt_dest;
      if (pkt_held && exp_out.size() != 0
          && ctx_port[rays[exp_out[0]].ctx] != rays[exp_out[0]].dest)
        cov_dest_moved_held++;
      save_held = save_valid && !save_ready;
      save_data_held = save_data;

      if (!byp_valid) byp_low_cycle = cycle;
      if (sort_valid && sort_ready) on_sort_take(sort_data);
      if (byp_valid && byp_ready) on_byp_take(byp_data);
      if (free_valid) on_free(free_slot, free_ctx);
      if (pkt_valid && pkt_ready) on_beat();
      if (save_valid && save_ready) on_save();
      if (pkt_valid && !pkt_ready) stall_total++;
      if (free_valid || (pkt_valid && pkt_ready) || (save_valid && save_ready))
        last_progress = cycle;

      ev_ray_out_total += int'(ev_ray_out);
      ev_packet_total += int'(ev_packet);
      ev_full_total += int'(ev_full_packet);
      ev_drop_total += int'(ev_drop);
      ev_stall_total += int'(ev_out_stall);
    end
  end

  // Store read data and output readies change on the falling edge
  always @(negedge clk) begin
    automatic int due = int'((cycle + 1) % RD_RING);
    store_data_valid <= rd_due_valid[due];
    if (rd_due_valid[due]) begin
      store_data <= rd_due_data[due];
    end else begin
      logic [9*32-1:0] junk;
      for (int word = 0; word < 9; word++) junk[word*32+:32] = $urandom;
      store_data <= junk[STORE_W-1:0];
    end
    if (pkt_stall_left > 0) begin
      pkt_stall_left--;
      pkt_ready <= 1'b0;
    end else begin
      pkt_ready <= ($urandom_range(99) < cfg_pkt_ready_pct);
      if ($urandom_range(999) < cfg_long_stall_permille) pkt_stall_left = $urandom_range(20, 300);
    end
    if (save_stall_left > 0) begin
      save_stall_left--;
      save_ready <= 1'b0;
    end else begin
      save_ready <= ($urandom_range(99) < cfg_save_ready_pct);
      if ($urandom_range(999) < cfg_long_stall_permille) save_stall_left = $urandom_range(20, 200);
    end
  end

  // Drivers, acting on the falling edge. Ready comes from registers only, so the value seen here is
  // the one the rising edge samples.
  task automatic send_sort(sort_elem_t elem);
    sort_valid = 1'b1;
    sort_data  = elem;
    while (!sort_ready) @(negedge clk);
    @(negedge clk);
    sort_valid = 1'b0;
    sort_data  = 'x;
  endtask

  task automatic send_byp(byp_elem_t elem);
    byp_valid = 1'b1;
    byp_data  = elem;
    while (!byp_ready) @(negedge clk);
    @(negedge clk);
    byp_valid = 1'b0;
    byp_data  = 'x;
  endtask

  task automatic gap(int pct);
    if ($urandom_range(99) < pct) repeat ($urandom_range(1, cfg_gap_max)) @(negedge clk);
  endtask

  task automatic sort_driver();
    for (int batch = 0; batch < cfg_sort_batches; batch++) begin
      logic [KEY_W-1:0] keys[$];
      logic [CTX_W-1:0] ctx_pick[4];
      logic [OCTANT_W-1:0] octant_pick[4];
      logic [7:0] top_pick[3];
      logic [3:0] mid_pick[2];
      int len = $urandom_range(cfg_batch_min, cfg_batch_max);
      for (int i = 0; i < 4; i++) begin
        ctx_pick[i] = CTX_W'($urandom);
        octant_pick[i] = OCTANT_W'($urandom);
      end
      for (int i = 0; i < 3; i++) top_pick[i] = 8'($urandom);
      for (int i = 0; i < 2; i++) mid_pick[i] = 4'($urandom);
      for (int i = 0; i < len; i++) begin
        key_t key;
        key.ctx = ctx_pick[$urandom_range(cfg_key_spread-1)];
        key.octant = octant_pick[$urandom_range(cfg_key_spread-1)];
        key.morton = {top_pick[$urandom_range(2)], mid_pick[$urandom_range(1)], 18'($urandom)};
        keys.push_back(key);
      end
      keys.sort();
      for (int i = 0; i < len; i++) begin
        sort_elem_t elem;
        slot_t slot;
        key_t key = keys[i];
        alloc_slot(slot);
        void'(new_ray(0, key.ctx, key.octant, key.morton, slot, i == len - 1));
        elem.batch_last = (i == len - 1);
        elem.pair.key   = key;
        elem.pair.slot  = slot;
        gap(cfg_sort_gap_pct);
        send_sort(elem);
      end
    end
  endtask

  task automatic byp_driver();
    int sent = 0;
    if (cfg_byp_delay_max > 0) repeat ($urandom_range(cfg_byp_delay_max)) @(negedge clk);
    while (sent < cfg_byp_rays) begin
      int run = $urandom_range(1, cfg_byp_run_max);
      logic [CTX_W-1:0] ctx = CTX_W'($urandom);
      logic [OCTANT_W-1:0] octant = OCTANT_W'($urandom);
      for (int i = 0; i < run && sent < cfg_byp_rays; i++) begin
        byp_elem_t elem;
        slot_t slot;
        alloc_slot(slot);
        void'(new_ray(1, ctx, octant, '0, slot, 0));
        elem.ctx = ctx;
        elem.octant = octant;
        elem.slot = slot;
        gap(cfg_byp_gap_pct);
        send_byp(elem);
        sent++;
      end
    end
  endtask

  // Context states move as the context unit moves them
  task automatic state_changer();
    while (!drivers_done) begin
      @(negedge clk);
      if ($urandom_range(999) < cfg_state_change_permille) begin
        int ctx = $urandom_range(N_CTX - 1);
        unique case (ctx_state[ctx])
          CTX_ACTIVE: ctx_state[ctx] = $urandom_range(1) ? CTX_ABORTING : CTX_SAVING;
          CTX_DISABLED: ctx_state[ctx] = CTX_ACTIVE;
          default: ctx_state[ctx] = CTX_DISABLED;
        endcase
      end
    end
  endtask

  // A context's PORT changes only while none of its rays is still ahead of its payload read, so
  // no packet spans a change. This is looser than the register rule, which waits for the slots
  // to be freed, so rays in the read pipe and the beat buffer also see PORT change under them.
  always @(negedge clk) begin
    if (rst_n && cfg_port_change_permille > 0 && $urandom_range(999) < cfg_port_change_permille)
    begin
      automatic int ctx = $urandom_range(N_CTX - 1);
      if (ctx_unread[ctx] == 0) ctx_port[ctx] = !ctx_port[ctx];
    end
  end

  // Phase driver
  task automatic set_states(ctx_state_e s0, ctx_state_e s1, ctx_state_e s2, ctx_state_e s3);
    ctx_state[0] = s0;
    ctx_state[1] = s1;
    ctx_state[2] = s2;
    ctx_state[3] = s3;
  endtask

  task automatic defaults();
    cfg_sort_batches = 0;
    cfg_batch_min = 1;
    cfg_batch_max = 64;
    cfg_byp_rays = 0;
    cfg_byp_run_max = 20;
    cfg_sort_gap_pct = 0;
    cfg_byp_gap_pct = 0;
    cfg_gap_max = 4;
    cfg_byp_delay_max = 0;
    cfg_pkt_ready_pct = 100;
    cfg_save_ready_pct = 100;
    cfg_long_stall_permille = 0;
    cfg_state_change_permille = 0;
    cfg_port_change_permille = 0;
    cfg_key_spread = 2;
    prefix_len = 5'd0;
    ctx_port = N_CTX'($urandom);
    set_states(CTX_ACTIVE, CTX_ACTIVE, CTX_ACTIVE, CTX_ACTIVE);
  endtask

  task automatic run_phase(string name, bit check_throughput);
    int errors_before = errors;
    int taken_before = taken_total;
    int moves_before = beats_total + saves_total;
    int freed_before = freed_total;
    longint start = cycle;
    phase_name = name;
    first_move = -1;
    last_move = -1;
    first_free = -1;
    last_free = -1;
    drivers_done = 0;
    latency_check = check_throughput;
    fork
      begin
        fork
          sort_driver();
          byp_driver();
        join
        drivers_done = 1;
      end
      state_changer();
    join

    // Drain with the configured backpressure still running
    last_progress = cycle;
    while (!(freed_total == taken_total && exp_out.size() == 0 && exp_save.size() == 0)) begin
      @(negedge clk);
      if (cycle - last_progress > IDLE_LIMIT || cycle - start > PHASE_CYCLE_LIMIT) begin
        fail($sformatf(
             "watchdog: %0d taken, %0d freed, %0d beats and %0d saves due",
             taken_total,
             freed_total,
             exp_out.size(),
             exp_save.size()
             ));
        failed++;
        $display("ath_dispatch: %0d passed, %0d failed", passed, failed);
        $fatal(1);
      end
    end
    repeat (4) @(negedge clk);
    latency_check = 0;

    // Conservation and counters
    if (pkt_valid || save_valid) fail("output still valid after drain");
    if (beats_total + saves_total + drops_total != taken_total)
      fail($sformatf(
           "%0d out + %0d saved + %0d dropped != %0d taken",
           beats_total,
           saves_total,
           drops_total,
           taken_total
           ));
    if (slot_pool.size() != N_SLOTS)
      fail($sformatf("%0d slots never freed", N_SLOTS - slot_pool.size()));
    for (int ctx = 0; ctx < N_CTX; ctx++) if (busy_count[ctx] != 0) fail("busy count left over");
    if (out_beats != 0) fail("packet left open after drain");
    if (ev_ray_out_total != beats_total)
      fail($sformatf("ray-out events %0d, beats %0d", ev_ray_out_total, beats_total));
    if (ev_packet_total != packets_total)
      fail($sformatf("packet events %0d, packets %0d", ev_packet_total, packets_total));
    if (ev_full_total != full_packets_total)
      fail($sformatf("full-packet events %0d, full packets %0d", ev_full_total, full_packets_total
           ));
    if (ev_drop_total != drops_total)
      fail($sformatf("drop events %0d, drops %0d", ev_drop_total, drops_total));
    if (ev_stall_total != stall_total)
      fail($sformatf("stall events %0d, stall cycles %0d", ev_stall_total, stall_total));

    // One ray per cycle with no backpressure
    if (check_throughput) begin
      int rays_in = taken_total - taken_before;
      int moves = beats_total + saves_total - moves_before;
      int frees = freed_total - freed_before;
      if (frees != rays_in || (last_free - first_free + 1) > frees + TPUT_SLACK)
        fail($sformatf("%0d frees over %0d cycles", frees, last_free - first_free + 1));
      if (max_held > 1) fail($sformatf("up to %0d freed rays waited for the outputs", max_held));
      if (moves == frees && (last_move - first_move + 1) > moves + TPUT_SLACK)
        fail($sformatf(
             "%0d output and save transfers over %0d cycles", moves, last_move - first_move + 1));
      $display(
          "  %s: %0d rays, %0d frees over %0d cycles, %0d transfers over %0d cycles, at most %0d held",
          name, rays_in, frees, last_free - first_free + 1, moves,
          moves > 0 ? last_move - first_move + 1 : 0, max_held);
    end

    if (errors == errors_before) begin
      passed++;
      $display("PASS %s (%0d rays, %0d cycles)", name, taken_total - taken_before, cycle - start);
    end else begin
      failed++;
      $display("FAIL %s", name);
    end
  endtask

  initial begin
    seed = SEED;
    void'($value$plusargs("seed=%d", seed));
    void'($urandom(seed));
    for (int slot = 0; slot < N_SLOTS; slot++) begin
      slot_owner[slot] = -1;
      slot_pool.push_back(slot_t'(slot));
    end
    for (int ctx = 0; ctx < N_CTX; ctx++) begin
      busy_count[ctx] = 0;
      ctx_unread[ctx] = 0;
    end
    for (int i = 0; i < RD_RING; i++) rd_due_valid[i] = 0;
    defaults();

    // Reset with both inputs offering junk
    rst_n = 1'b0;
    sort_valid = 1'b1;
    sort_data = sort_elem_t'({$urandom, $urandom});
    byp_valid = 1'b1;
    byp_data = byp_elem_t'($urandom);
    repeat (6) @(negedge clk);
    sort_valid = 1'b0;
    byp_valid = 1'b0;
    rst_n = 1'b1;
    if (errors == 0) passed++;
    else failed++;
    $display("%s reset_outputs_low", errors == 0 ? "PASS" : "FAIL");
    repeat (2) @(negedge clk);

    defaults();
    cfg_sort_batches = 20;
    cfg_batch_min = 16;
    cfg_batch_max = 200;
    run_phase("sorted_full_rate", 1);

    defaults();
    cfg_byp_rays = 2000;
    run_phase("bypass_full_rate", 1);

    defaults();
    cfg_sort_batches = 8;
    cfg_batch_min = 200;
    cfg_batch_max = 1024;
    cfg_byp_rays = 1500;
    cfg_key_spread = 1;
    prefix_len = 5'd4;
    run_phase("mixed_full_rate", 1);

    defaults();
    set_states(CTX_ACTIVE, CTX_SAVING, CTX_ABORTING, CTX_DISABLED);
    cfg_sort_batches = 10;
    cfg_batch_min = 50;
    cfg_batch_max = 300;
    cfg_byp_rays = 800;
    cfg_key_spread = 4;
    run_phase("fates_full_rate", 1);

    for (int step = 0; step < 5; step++) begin
      int lens[5] = '{1, 6, 9, 14, 30};
      defaults();
      prefix_len = 5'(lens[step]);
      cfg_sort_batches = 12;
      cfg_batch_min = 1;
      cfg_batch_max = 150;
      cfg_byp_rays = 300;
      cfg_key_spread = 1 + step % 2;
      cfg_sort_gap_pct = 10;
      cfg_byp_gap_pct = 30;
      cfg_pkt_ready_pct = 70;
      run_phase($sformatf("prefix_%0d", lens[step]), 0);
    end

    defaults();
    cfg_sort_batches = 30;
    cfg_batch_min = 1;
    cfg_batch_max = 200;
    cfg_byp_rays = 1500;
    cfg_key_spread = 3;
    cfg_sort_gap_pct = 15;
    cfg_byp_gap_pct = 25;
    cfg_pkt_ready_pct = 75;
    cfg_save_ready_pct = 60;
    cfg_state_change_permille = 20;
    cfg_port_change_permille = 20;
    prefix_len = 5'd7;
    run_phase("states_changing", 0);

    defaults();
    set_states(CTX_ACTIVE, CTX_SAVING, CTX_ACTIVE, CTX_ABORTING);
    cfg_sort_batches = 15;
    cfg_batch_min = 20;
    cfg_batch_max = 400;
    cfg_byp_rays = 1000;
    cfg_key_spread = 2;
    cfg_sort_gap_pct = 5;
    cfg_byp_gap_pct = 5;
    cfg_pkt_ready_pct = 20;
    cfg_save_ready_pct = 30;
    cfg_long_stall_permille = 5;
    cfg_state_change_permille = 5;
    cfg_port_change_permille = 50;
    prefix_len = 5'd3;
    run_phase("heavy_backpressure", 0);

    defaults();
    cfg_sort_batches = 300;
    cfg_batch_min = 1;
    cfg_batch_max = 4;
    cfg_byp_rays = 400;
    cfg_byp_run_max = 3;
    cfg_sort_gap_pct = 30;
    cfg_byp_gap_pct = 50;
    cfg_gap_max = 8;
    cfg_pkt_ready_pct = 85;
    cfg_state_change_permille = 10;
    cfg_port_change_permille = 50;
    run_phase("short_batches", 0);

    // Short single-context batches and bypass runs against long output stalls, so a context's
    // last rays often wait in the beat buffer after its PORT has changed
    defaults();
    cfg_sort_batches = 200;
    cfg_batch_min = 1;
    cfg_batch_max = 24;
    cfg_byp_rays = 600;
    cfg_byp_run_max = 6;
    cfg_key_spread = 1;
    cfg_sort_gap_pct = 20;
    cfg_byp_gap_pct = 20;
    cfg_gap_max = 12;
    cfg_pkt_ready_pct = 40;
    cfg_long_stall_permille = 20;
    cfg_port_change_permille = 300;
    run_phase("port_change_backpressure", 0);

    defaults();
    cfg_sort_batches = 6;
    cfg_batch_min = 1024;
    cfg_batch_max = 1024;
    cfg_byp_rays = 1200;
    cfg_byp_run_max = 40;
    cfg_key_spread = 1;
    cfg_sort_gap_pct = 2;
    cfg_gap_max = 6;
    cfg_byp_delay_max = 300;
    cfg_pkt_ready_pct = 95;
    prefix_len = 5'd12;
    run_phase("bypass_share_full_batches", 0);

    // Every case the checks look for must have occurred
    phase_name = "coverage";
    errors_before_coverage = errors;
    if (cov_nan_beats == 0) fail("no NaN beat seen");
    if (cov_prefix_breaks == 0) fail("no prefix break seen");
    if (cov_fate_breaks == 0) fail("no packet closed by the next ray's fate");
    if (cov_byp_empty_ends == 0) fail("no bypass packet closed by an empty FIFO");
    if (cov_mid_batch_bypass == 0) fail("no bypass packet inside a batch");
    if (cov_mid_batch_skip == 0) fail("no dropped or diverted bypass ray inside a batch");
    if (cov_busy_high == 0) fail("busy never seen high");
    if (full_packets_total == 0 || saves_total == 0 || drops_total == 0)
      fail("no full packet, save or drop seen");
    if (cov_latency_checked == 0) fail("no output latency checked");
    if (cov_dest_beats[0] == 0 || cov_dest_beats[1] == 0 || cov_dest_moved == 0
        || cov_dest_moved_held == 0)
      fail($sformatf("TDEST 0 on %0d beats, 1 on %0d, %0d after a PORT change (%0d stalled)",
                     cov_dest_beats[0], cov_dest_beats[1], cov_dest_moved, cov_dest_moved_held));
    if (PAYLOAD_FP16 && (cov_subnormal_lanes == 0 || cov_held_widened == 0))
      fail($sformatf("%0d beats with subnormal lanes, %0d stalled cycles on one",
                     cov_subnormal_lanes, cov_held_widened));
    $display(
        "  coverage: %0d NaN beats, %0d prefix breaks, %0d fate breaks, %0d empty-FIFO ends, %0d bypass turns and %0d dropped or diverted bypass rays inside batches",
        cov_nan_beats, cov_prefix_breaks, cov_fate_breaks, cov_byp_empty_ends,
        cov_mid_batch_bypass, cov_mid_batch_skip);
    $display("  %0d transfers timed", cov_latency_checked);
    $display("  TDEST 0 on %0d beats, 1 on %0d, %0d after a PORT change (%0d stalled cycles)",
             cov_dest_beats[0], cov_dest_beats[1], cov_dest_moved, cov_dest_moved_held);
    if (PAYLOAD_FP16)
      $display("  %0d beats with subnormal lanes, %0d stalled cycles on one", cov_subnormal_lanes,
               cov_held_widened);
    $display("  totals: %0d rays, %0d beats, %0d packets (%0d full), %0d saved, %0d dropped",
             taken_total, beats_total, packets_total, full_packets_total, saves_total, drops_total);
    if (errors == errors_before_coverage) passed++;
    else failed++;

    $display("ath_dispatch: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Whole-run watchdog
  initial begin
    #(64'd40_000_000);
    fail("run exceeded its cycle budget");
    failed++;
    $display("ath_dispatch: %0d passed, %0d failed", passed, failed);
    $fatal(1);
  end

endmodule
