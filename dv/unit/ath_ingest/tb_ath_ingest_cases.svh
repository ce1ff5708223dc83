// Cases of the ingest unit testbench

task automatic case_first_cycle();
  int errors_start = errors;
  start_case();
  // A ray waits on each input through reset and must go in the first cycle after it
  rst_n = 1'b0;
  ctx_port = 4'b0010;
  ray_valid = '1;
  ray_data[0] = make_ray(2'd0);
  ray_data[1] = make_ray(2'd1);
  first_access_check = 1'b1;
  run(4);
  rst_n = 1'b1;
  run(2);
  first_access_check = 1'b0;
  drain();
  if (cnt_kg_source[0] != 1 || cnt_kg_source[1] != 1) begin
    fail($sformatf("%0d and %0d rays after the first-cycle access", cnt_kg_source[0],
                   cnt_kg_source[1]));
  end

  // Wrong-input rays on both inputs, which can always move: after reset input 0 goes first,
  // and the readies show which buffer moved
  @(negedge clk);
  rst_n = 1'b0;
  ctx_port = 4'b0001;
  ray_valid = '1;
  ray_data[0] = make_ray(2'd0);
  ray_data[1] = make_ray(2'd1);
  first_access_check = 1'b1;
  run(3);
  rst_n = 1'b1;
  ray_pct = '{100, 100};
  wrong_pct = 100;
  run(2);
  first_access_check = 1'b0;
  run(8);
  drain();
  if (cnt_wrong_port[0] < 4 || cnt_wrong_port[1] < 4) begin
    fail($sformatf("%0d and %0d wrong-input discards after reset", cnt_wrong_port[0],
                   cnt_wrong_port[1]));
  end
  end_case("first_cycle_after_reset", errors_start);
endtask

task automatic case_random_traffic();
  int errors_start = errors;
  start_case();
  quota_min = '{60, 200, 0, 120};
  quota_max = '{1500, 2048, 700, 900};
  ctx_port = 4'b1010;
  quota_check = 1'b1;
  ray_pct = '{90, 70};
  wrong_pct = 3;
  restore_pct = 25;
  mark_pct = 3;
  store_pct = 70;
  kg_pct = 70;
  free_delay_max = 400;
  run(25000);
  drain();
  for (int slot = 0; slot < N_SLOTS; slot++) begin
    if (use_count[slot] == 0) begin
      fail($sformatf("slot %0d never handed out", slot));
      break;
    end
  end
  for (int ctx = 0; ctx < N_CTX; ctx++) begin
    if (cnt_admit[ctx] == 0) begin
      fail($sformatf("no admission of context %0d checked", ctx));
    end
  end
  if (cnt_wrong_port[0] == 0 || cnt_wrong_port[1] == 0 || cnt_kg_source[RESTORE] == 0) begin
    fail($sformatf("wrong-input discards %0d and %0d, %0d restored rays", cnt_wrong_port[0],
                   cnt_wrong_port[1], cnt_kg_source[RESTORE]));
  end
  end_case("random_traffic", errors_start);
endtask

task automatic case_full_rate();
  int errors_start = errors;
  start_case();
  ray_pct[0] = 100;
  free_delay_min = 40;
  free_delay_max = 40;
  run(3000);
  cnt_stall[0] = 0;
  run(7000);
  if (cnt_stall[0] != 0) begin
    fail($sformatf("%0d stall cycles at full rate", cnt_stall[0]));
  end
  drain();
  for (int slot = 0; slot < N_SLOTS; slot++) begin
    if (use_count[slot] < 2) begin
      fail($sformatf("slot %0d handed out %0d times", slot, use_count[slot]));
      break;
    end
  end
  end_case("full_rate_alloc_free", errors_start);
endtask

task automatic case_fields();
  int errors_start = errors;
  start_case();
  ctx_port = 4'b1100;
  store_pct = 60;
  kg_pct = 60;
  // NaN in each float alone, infinity in each float alone, on both inputs
  for (int index = 0; index < N_LANES; index++) begin
    payload_t payload;
    int port = index % INPUTS;
    special_pct = 0;
    payload = make_ray(CTX_W'(2 * port + index / 4));
    payload.data[index*FLOAT_W+:FLOAT_W] = {1'($urandom), 8'hFF, 23'($urandom_range(1, 100))};
    ray_script[port].push_back(payload);
    payload = make_ray(CTX_W'(2 * port));
    payload.data[index*FLOAT_W+:FLOAT_W] = {1'($urandom), 8'hFF, 23'd0};
    ray_script[port].push_back(payload);
  end
  // Signed zeros in every octant
  for (int octant = 0; octant < 8; octant++) begin
    payload_t payload;
    int port = octant % INPUTS;
    payload = make_ray(CTX_W'(2 * port));
    payload.data[LANE_DIR_X*FLOAT_W+:FLOAT_W] = {octant[2], 31'd0};
    payload.data[LANE_DIR_Y*FLOAT_W+:FLOAT_W] = {octant[1], 31'd0};
    payload.data[LANE_DIR_Z*FLOAT_W+:FLOAT_W] = {octant[0], 8'hFF, 23'd0};
    ray_script[port].push_back(payload);
  end
  run(200);
  special_pct = 30;
  ray_pct = '{80, 80};
  restore_pct = 20;
  run(3000);
  drain();
  for (int index = 0; index < N_LANES; index++) begin
    if (nan_lane_seen[index] == 0) begin
      fail($sformatf("no ray with a NaN in float %0d alone", index));
    end
  end
  if (octant_seen != 8'hFF) begin
    fail($sformatf("octants seen %b", octant_seen));
  end
  end_case("keygen_fields", errors_start);
endtask

task automatic case_drops();
  int errors_start = errors;
  start_case();
  ctx_state = '{CTX_ACTIVE, CTX_SAVING, CTX_DISABLED, CTX_ABORTING};
  ctx_port = 4'b0110;
  ray_pct = '{85, 85};
  wrong_pct = 10;
  restore_pct = 30;
  mark_pct = 2;
  store_pct = 60;
  kg_pct = 60;
  run(3000);
  if (cnt_dropped.sum() == 0) begin
    fail("no ray discarded");
  end
  state_churn = 1'b1;
  run(8000);
  drain();
  end_case("discard_disabled_aborting", errors_start);
endtask

task automatic case_quota_max();
  int errors_start = errors;
  start_case();
  quota_max[0] = 12'd37;
  quota_check = 1'b1;
  free_hold = 1'b1;
  for (int i = 0; i < 60; i++) begin
    ray_script[0].push_back(make_ray(2'd0));
  end
  settle();
  expect_occupancy(0, 37, "maximum reached");
  expect_waiting(0, "maximum reached");
  quota_max[0] = 12'd45;
  settle();
  expect_occupancy(0, 45, "maximum raised");
  expect_waiting(0, "maximum raised");
  release_script();
  drain();
  if (cnt_kg_rays != 60) begin
    fail($sformatf("%0d of 60 rays went through", cnt_kg_rays));
  end
  end_case("quota_maximum", errors_start);
endtask

// A maximum lowered below the occupancy takes no slot away. The waiting rays of context 0
// get a slot only once single frees bring it strictly below the new maximum.
task automatic case_quota_lowered();
  int errors_start = errors;
  int through;
  start_case();
  quota_max[0] = 12'd20;
  free_hold = 1'b1;
  free_delay_max = 0;
  for (int i = 0; i < 30; i++) begin
    ray_script[0].push_back(make_ray(2'd0));
  end
  settle();
  expect_occupancy(0, 20, "maximum reached");
  quota_max[0] = 12'd16;
  settle();
  expect_occupancy(0, 20, "maximum lowered to 16");
  expect_waiting(0, "maximum lowered to 16");

  // Down to the new maximum, no grant
  for (int occ = 19; occ >= 16; occ--) begin
    free_budget = 1;
    run(60);
    expect_occupancy(0, occ, "single free above the maximum");
    expect_waiting(0, $sformatf("context 0 at %0d of 16", occ));
    if (cnt_kg_rays != 20) begin
      fail($sformatf("%0d rays through at occupancy %0d, maximum 16", cnt_kg_rays, occ));
    end
  end

  // Below it, one ray for each slot freed
  through = 20;
  for (int frees = 1; frees <= 3; frees++) begin
    free_budget = frees;
    run(60);
    through += frees;
    expect_occupancy(0, 16, $sformatf("after %0d frees below the maximum", frees));
    expect_waiting(0, $sformatf("after %0d frees below the maximum", frees));
    if (cnt_kg_rays != through) begin
      fail($sformatf("%0d rays through after %0d frees, expected %0d", cnt_kg_rays, frees,
                     through));
    end
  end
  release_script();
  drain();
  if (cnt_kg_rays != 30) begin
    fail($sformatf("%0d of 30 rays went through", cnt_kg_rays));
  end
  end_case("quota_lowered_below_occupancy", errors_start);
endtask

// Minimums {0, 340, 340, 344}, one busy context, the others active and idle, then disabled
task automatic case_reservations();
  int errors_start = errors;
  start_case();
  quota_min   = '{0, 340, 340, 344};
  quota_check = 1'b1;
  free_hold   = 1'b1;
  for (int i = 0; i < 2100; i++) begin
    ray_script[0].push_back(make_ray(2'd0));
  end
  settle();
  expect_occupancy(0, 1024, "busy context 0, others reserving");
  expect_waiting(0, "busy context 0, others reserving");
  quota_check  = 1'b0;
  ctx_state[1] = CTX_DISABLED;
  ctx_state[2] = CTX_DISABLED;
  ctx_state[3] = CTX_DISABLED;
  settle();
  expect_occupancy(0, 2048, "busy context 0, others disabled");
  release_script();
  drain();
  if (cnt_kg_rays != 2100) begin
    fail($sformatf("%0d of 2100 rays went through", cnt_kg_rays));
  end

  start_case();
  quota_min = '{0, 340, 340, 344};
  quota_max[3] = 12'd1300;
  ctx_port = 4'b1000;
  quota_check = 1'b1;
  free_hold = 1'b1;
  for (int i = 0; i < 2100; i++) begin
    ray_script[1].push_back(make_ray(2'd3));
  end
  settle();
  expect_occupancy(3, 1300, "busy context 3 at its maximum");
  quota_max[3] = 12'd2048;
  settle();
  expect_occupancy(3, 1368, "busy context 3, others reserving");
  expect_waiting(3, "busy context 3, others reserving");
  quota_check  = 1'b0;
  ctx_state[1] = CTX_DISABLED;
  settle();
  expect_occupancy(3, 1708, "busy context 3, context 1 disabled");
  drain();
  end_case("maximal_reservations", errors_start);
endtask

// Below-minimum grants against a full headroom, then headroom released by a disable
task automatic case_headroom();
  int errors_start = errors;
  start_case();
  quota_min   = '{0, 340, 340, 344};
  quota_check = 1'b1;
  free_hold   = 1'b1;
  for (int i = 0; i < 1024; i++) begin
    ray_script[0].push_back(make_ray(2'd0));
  end
  for (int i = 0; i < 800; i++) begin
    ray_script[0].push_back(make_ray(2'd1));
  end
  settle();
  expect_occupancy(0, 1024, "context 0 up to the headroom");
  expect_occupancy(1, 340, "context 1 up to its minimum");
  if (int'(free_count) != 684) begin
    fail($sformatf("free count %0d, expected 684", free_count));
  end
  expect_waiting(1, "context 1 at its minimum");
  quota_check  = 1'b0;
  ctx_state[2] = CTX_DISABLED;
  settle();
  expect_occupancy(1, 680, "context 1 with context 2 disabled");
  if (int'(free_count) != 344) begin
    fail($sformatf("free count %0d, expected 344", free_count));
  end
  drain();
  end_case("headroom", errors_start);
endtask

// A reservation that appears while context 0 is already past it must stop context 0. A new
// state counts in its own cycle. A new minimum counts from the cycle after it shows, so one
// grant is allowed in the cycle of the write and none after.
task automatic settle_after(bit by_state);
  int waited = 0;
  int occ_before;
  int occ_first;
  start_case();
  free_hold = 1'b1;
  ray_ctx_mask[0] = 4'b0001;
  ray_pct[0] = 100;
  if (by_state) begin
    ctx_state[1] = CTX_DISABLED;
    quota_min[1] = 12'd1024;
  end
  while (occupancy[0] < 1100 && waited < SETTLE_LIMIT) begin
    @(negedge clk);
    waited++;
  end
  occ_before = int'(occupancy[0]);
  if (int'(free_count) > 1024) begin
    fail($sformatf("testbench: %0d free slots before the reservation", free_count));
  end
  if (by_state) begin
    ctx_state[1] = CTX_ACTIVE;
  end else begin
    quota_min[1] = 12'd1024;
  end

  @(negedge clk);
  occ_first = int'(occupancy[0]);
  if (occ_first > occ_before + (by_state ? 0 : 1)) begin
    fail($sformatf(
         "context 0 grew from %0d to %0d in the cycle context 1 reserved 1024 slots by %s",
         occ_before,
         occ_first,
         by_state ? "state" : "quota"
         ));
  end

  settle();
  if (int'(occupancy[0]) != occ_first) begin
    fail($sformatf(
         "context 0 grew from %0d to %0d after context 1 reserved 1024 slots by %s",
         occ_first,
         occupancy[0],
         by_state ? "state" : "quota"
         ));
  end
  expect_waiting(0, "reservation raised");
  drain();
endtask

task automatic case_settling();
  int errors_start = errors;
  settle_after(1'b0);
  end_case("reservation_change_settling", errors_start);
endtask

// A context that turns ACTIVE reserves its minimum from the first cycle it shows ACTIVE, so
// the busy context, already past the free slots left above that reservation, must not take
// a slot in that cycle either
task automatic case_reservation_by_state();
  int errors_start = errors;
  settle_after(1'b1);
  end_case("reservation_by_state", errors_start);
endtask

// A ray that waits for a slot stays through SAVE and is discarded by an abort
task automatic case_waiting_ray();
  int errors_start = errors;
  start_case();
  free_hold = 1'b1;
  for (int i = 0; i < N_SLOTS; i++) begin
    ray_script[0].push_back(make_ray(2'd0));
  end
  settle();
  expect_occupancy(0, N_SLOTS, "context 0 holds every slot");
  ray_script[0].push_back(make_ray(2'd1));
  run(20);
  expect_wait_bits(4'b0010, "context 1 ray with no free slot");
  ctx_state[1] = CTX_SAVING;
  run(20);
  expect_wait_bits(4'b0010, "context 1 saving");
  ctx_state[1] = CTX_ABORTING;
  run(5);
  if (ctx_wait != '0 || cnt_dropped[0] != 1) begin
    fail($sformatf("waiting ray not discarded on abort, %0d discarded", cnt_dropped[0]));
  end
  ctx_state[1] = CTX_ACTIVE;
  ray_script[0].push_back(make_ray(2'd1));
  run(20);
  expect_wait_bits(4'b0010, "context 1 active again");
  release_script();
  drain();
  if (cnt_kg_rays != N_SLOTS + 1 || cnt_dropped[0] != 1) begin
    fail($sformatf(
         "%0d rays through and %0d discarded, expected %0d and 1",
         cnt_kg_rays,
         cnt_dropped[0],
         N_SLOTS + 1
         ));
  end
  end_case("waiting_ray_save_and_abort", errors_start);
endtask

// The restore head takes a record only when empty, so a record offered in every cycle goes
// in every second cycle. With input 0 at full rate too the two share the moves evenly.
task automatic case_arbitration();
  int errors_start = errors;
  int start_count[HEADS];
  int taken;
  int moved_ray;
  int moved_restore;
  start_case();
  restore_pct = 100;
  free_delay_min = 40;
  free_delay_max = 40;
  run(1000);
  grant_known = 1'b1;
  start_count = cnt_accepted;
  run(2000);
  taken = cnt_accepted[RESTORE] - start_count[RESTORE];
  if (taken < 999 || taken > 1001) begin
    fail($sformatf("restore head took %0d records in 2000 cycles, expected 1000", taken));
  end
  ray_pct[0] = 100;
  run(100);
  start_count = cnt_moved;
  run(2000);
  moved_ray = cnt_moved[0] - start_count[0];
  moved_restore = cnt_moved[RESTORE] - start_count[RESTORE];
  if (moved_ray + moved_restore < 1998 || moved_ray - moved_restore > 2
      || moved_restore - moved_ray > 2) begin
    fail($sformatf("input 0 moved %0d and restore %0d rays in 2000 cycles", moved_ray,
                   moved_restore));
  end
  grant_known = 1'b0;
  ray_pct[0] = 0;
  mark_pct = 30;
  store_pct = 70;
  kg_pct = 70;
  run(3000);
  drain();
  end_case("round_robin_arbitration", errors_start);
endtask

// Every head busy: each one that can move in every cycle moves within four cycles
task automatic case_four_heads();
  int errors_start = errors;
  int start_count[HEADS];
  int moved[HEADS];
  start_case();
  ctx_port = 4'b1100;
  ray_pct = '{100, 100};
  wrong_pct = 20;
  restore_pct = 100;
  mark_pct = 100;
  free_delay_min = 40;
  free_delay_max = 40;
  run(200);
  grant_known = 1'b1;
  start_count = cnt_moved;
  max_streak = '{0, 0, 0, 0};
  run(4000);
  grant_known = 1'b0;
  for (int head = 0; head < HEADS; head++) begin
    moved[head] = cnt_moved[head] - start_count[head];
    if (moved[head] < 200) begin
      fail($sformatf("%s moved %0d times in 4000 cycles", head_name(head), moved[head]));
    end
  end
  $display("  moves in 4000 cycles: %0d, %0d, %0d, %0d; longest waits %0d, %0d, %0d, %0d",
           moved[0], moved[1], moved[RESTORE], moved[MARK], max_streak[0], max_streak[1],
           max_streak[RESTORE], max_streak[MARK]);
  drain();
  end_case("round_robin_four_heads", errors_start);
endtask

// Both inputs at full rate with random contexts of their own: one admission per cycle, each
// input's rays in order, and each input at least 45% of the admissions
task automatic case_two_inputs();
  int errors_start = errors;
  int total;
  int start_count[RAY_HEADS];
  int admitted[INPUTS];
  start_case();
  ctx_port = 4'b1010;
  ray_pct = '{100, 100};
  free_delay_min = 40;
  free_delay_max = 40;
  run(500);
  grant_known = 1'b1;
  start_count = cnt_admitted;
  run(8000);
  grant_known = 1'b0;
  for (int port = 0; port < INPUTS; port++) begin
    admitted[port] = cnt_admitted[port] - start_count[port];
  end
  total = admitted[0] + admitted[1];
  if (total < 7990) begin
    fail($sformatf("%0d admissions in 8000 cycles", total));
  end
  for (int port = 0; port < INPUTS; port++) begin
    if (admitted[port] * 100 < total * 45) begin
      fail($sformatf("input %0d had %0d of %0d admissions", port, admitted[port], total));
    end
  end
  $display("  admissions in 8000 cycles: input 0 %0d, input 1 %0d", admitted[0], admitted[1]);
  drain();
  end_case("two_inputs_full_rate", errors_start);
endtask

// Rays of the other input's contexts are discarded at the head whatever the state, never wait
// and count as wrong-input discards, with owners changing under traffic
task automatic case_wrong_input();
  int errors_start = errors;
  start_case();
  ctx_port = 4'b0101;
  ctx_state = '{CTX_ACTIVE, CTX_ACTIVE, CTX_DISABLED, CTX_ACTIVE};
  quota_max = '{2048, 24, 2048, 2048};
  ray_pct = '{90, 90};
  wrong_pct = 40;
  restore_pct = 20;
  mark_pct = 3;
  store_pct = 80;
  kg_pct = 80;
  free_delay_max = 300;
  run(6000);
  port_churn = 1'b1;
  run(6000);
  drain();
  if (cnt_wrong_port[0] < 100 || cnt_wrong_port[1] < 100) begin
    fail($sformatf("wrong-input discards %0d on input 0 and %0d on input 1", cnt_wrong_port[0],
                   cnt_wrong_port[1]));
  end
  end_case("wrong_input_discards", errors_start);
endtask

// Context 0 on input 0 held at its maximum while input 1 runs at full rate. Input 1 never
// waits, an ABORT and a SAVE of input 1's contexts go at once, a FLUSH waits for the held
// rays, and rays taken after the FLUSH pass it.
task automatic case_marker_follow();
  int errors_start = errors;
  int marks_before;
  int passed_before;
  start_case();
  ctx_port = 4'b1100;
  quota_max[0] = 12'd8;
  free_keep = 4'b0001;
  ray_ctx_mask = '{4'b0001, 4'b0100};
  ray_pct = '{100, 100};
  run(300);
  expect_wait_bits(4'b0001, "context 0 held");
  expect_occupancy(0, 8, "context 0 held");
  cnt_stall[1] = 0;
  mark_latency_q.delete();
  mark_script.push_back('{cause: MARK_SAVE, ctx: 2'd2});
  mark_script.push_back('{cause: MARK_ABORT, ctx: 2'd3});
  run(40);
  if (mark_latency_q.size() != 2 || mark_latency_q[0] > 8 || mark_latency_q[1] > 8) begin
    fail($sformatf("SAVE and ABORT markers of input 1's contexts: %0d out, latencies %p",
                   mark_latency_q.size(), mark_latency_q));
  end
  marks_before = cnt_kg_marks;
  passed_before = cnt_passed_marker;
  mark_script.push_back('{cause: MARK_FLUSH, ctx: 2'd1});
  run(500);
  if (cnt_kg_marks != marks_before) begin
    fail("FLUSH marker went ahead of the held rays of input 0");
  end
  if (cnt_passed_marker - passed_before < 400) begin
    fail($sformatf("%0d later rays passed the waiting FLUSH", cnt_passed_marker - passed_before));
  end
  expect_wait_bits(4'b0001, "FLUSH waiting for context 0");
  if (cnt_stall[1] > 2) begin
    fail($sformatf("input 1 stalled %0d cycles while input 0 waited", cnt_stall[1]));
  end
  quota_max[0] = 12'd2048;
  free_keep = '0;
  run(20);
  if (cnt_kg_marks != marks_before + 1) begin
    fail("FLUSH marker still waiting after the held rays moved");
  end
  drain();
  end_case("marker_follow", errors_start);
endtask

task automatic case_markers();
  int errors_start = errors;
  start_case();
  ctx_port = 4'b0110;
  quota_max = '{64, 2048, 40, 2048};
  ray_pct = '{70, 70};
  wrong_pct = 5;
  restore_pct = 30;
  mark_pct = 40;
  store_pct = 50;
  kg_pct = 50;
  free_delay_max = 200;
  run(10000);
  if (cnt_kg_marks < 100 || cnt_followed == 0 || cnt_passed_marker == 0) begin
    fail($sformatf("%0d markers went through, %0d rays followed, %0d passed", cnt_kg_marks,
                   cnt_followed, cnt_passed_marker));
  end
  drain();
  end_case("marker_ordering", errors_start);
endtask

// A record taken in the cycle an abort of its context is decided is discarded at the restore
// head, and one taken before it is admitted
task automatic case_restore_abort();
  int errors_start = errors;
  start_case();
  ctx_port = 4'b0000;
  restore_ctx_mask = 4'b0100;
  ray_pct = '{60, 0};
  ray_ctx_mask[0] = 4'b0011;
  restore_pct = 100;
  run(300);
  abort_on_restore_take = 1'b1;
  run(10);
  mark_script.push_back('{cause: MARK_ABORT, ctx: 2'd2});
  run(40);
  if (abort_on_restore_take || cnt_aborted_record != 1 || cnt_dropped[RESTORE] != 1
      || cnt_kg_source[RESTORE] < 100) begin
    fail($sformatf("%0d records admitted, %0d discarded, the abort's record discarded %0d times",
                   cnt_kg_source[RESTORE], cnt_dropped[RESTORE], cnt_aborted_record));
  end
  drain();
  end_case("restore_abort_in_take_cycle", errors_start);
endtask

// Per-context wait bits: quota waits on both inputs and the restore head, a free-list wait of
// every context, none for a context with slots to take
task automatic case_wait_bits();
  int errors_start = errors;
  start_case();
  ctx_port = 4'b0100;
  // No wait for output room alone
  ray_ctx_mask = '{4'b1011, 4'b0100};
  ray_pct = '{100, 100};
  restore_pct = 50;
  kg_pct = 20;
  run(100);
  grant_known = 1'b1;
  run(400);
  grant_known = 1'b0;
  if (cnt_wait_cycles.sum() != 0) begin
    fail($sformatf("%0d wait cycles with slots to spare", cnt_wait_cycles.sum()));
  end
  drain();

  start_case();
  ctx_port = 4'b0100;
  quota_max = '{12'd10, 12'd2048, 12'd6, 12'd2048};
  free_hold = 1'b1;
  ray_ctx_mask = '{4'b0001, 4'b0100};
  ray_pct = '{100, 100};
  run(200);
  expect_wait_bits(4'b0101, "contexts 0 and 2 at their maximums");
  restore_ctx_mask = 4'b0010;
  restore_pct = 100;
  run(100);
  expect_wait_bits(4'b0101, "restored rays of context 1 with slots to take");
  if (cnt_kg_source[RESTORE] < 40) begin
    fail($sformatf("%0d restored rays went past the waiting heads", cnt_kg_source[RESTORE]));
  end
  restore_pct = 0;
  quota_max = '{12'd2048, 12'd2048, 12'd2048, 12'd2048};
  settle();
  expect_wait_bits(4'b0101, "free list empty");
  restore_ctx_mask = 4'b0010;
  restore_pct = 100;
  run(20);
  expect_wait_bits(4'b0111, "free list empty, restored ray of context 1");
  if (cnt_wait_cycles[3] != 0) begin
    fail("wait of context 3, which sent nothing");
  end
  drain();
  end_case("context_wait_bits", errors_start);
endtask

// A head held by its quota holds only its own input
task automatic case_quota_held_other_input();
  int errors_start = errors;
  int stalls;
  int admitted;
  int waits[N_CTX];
  start_case();
  ctx_port = 4'b1100;
  quota_max[1] = 12'd16;
  free_keep = 4'b0010;
  ray_ctx_mask = '{4'b0010, 4'b1100};
  ray_pct = '{100, 100};
  free_delay_min = 40;
  free_delay_max = 40;
  run(300);
  stalls = cnt_stall[1];
  admitted = cnt_admitted[1];
  waits = cnt_wait_cycles;
  run(3000);
  stalls = cnt_stall[1] - stalls;
  admitted = cnt_admitted[1] - admitted;
  for (int ctx = 0; ctx < N_CTX; ctx++) begin
    waits[ctx] = cnt_wait_cycles[ctx] - waits[ctx];
  end
  if (stalls != 0 || admitted < 2995) begin
    fail($sformatf("input 1 stalled %0d cycles and had %0d admissions in 3000 beside a held input 0",
                   stalls, admitted));
  end
  if (waits[1] != 3000 || waits[0] != 0 || waits[2] != 0 || waits[3] != 0) begin
    fail($sformatf("wait cycles %0d, %0d, %0d, %0d", waits[0], waits[1], waits[2], waits[3]));
  end
  drain();
  end_case("quota_held_other_input", errors_start);
endtask

task automatic case_config_churn();
  int errors_start = errors;
  start_case();
  ctx_port = 4'b0011;
  ray_pct = '{90, 60};
  wrong_pct = 5;
  restore_pct = 20;
  mark_pct = 2;
  store_pct = 80;
  kg_pct = 80;
  free_delay_max = 600;
  state_churn = 1'b1;
  quota_churn = 1'b1;
  port_churn = 1'b1;
  run(20000);
  drain();
  end_case("quota_and_state_changes", errors_start);
endtask

task automatic case_reset_in_traffic();
  int errors_start = errors;
  start_case();
  quota_min = '{100, 0, 50, 0};
  quota_max = '{800, 2048, 2048, 300};
  ctx_port = 4'b1010;
  for (int round = 0; round < 8; round++) begin
    ray_pct = '{90, 90};
    wrong_pct = 2;
    restore_pct = 20;
    mark_pct = 3;
    store_pct = 70;
    kg_pct = 70;
    free_delay_max = 300;
    run($urandom_range(300, 3000));
    @(negedge clk);
    rst_n = 1'b0;
    ray_valid = '1;
    ray_data[0] = make_ray(2'd0);
    ray_data[1] = make_ray(2'd1);
    first_access_check = 1'b1;
    run($urandom_range(1, 3));
    rst_n = 1'b1;
    run(2);
    first_access_check = 1'b0;
  end
  run(2000);
  drain();
  end_case("reset_in_traffic", errors_start);
endtask

// Each source alone, with both outputs ready: an item accepted in cycle t reaches the store
// and keygen in t+2. With several sources, every item reaches keygen the cycle after it moves.
task automatic case_no_added_cycle();
  int errors_start = errors;
  int checked_before = cnt_latency_checked;
  start_case();
  ctx_port = 4'b0010;
  special_pct = 20;
  free_delay_min = 40;
  free_delay_max = 40;
  ray_ctx_mask = '{4'b1101, 4'b0010};
  ray_pct[0] = 100;
  run(100);
  latency_strict = 1'b1;
  run(1400);
  ray_pct[0] = 0;
  run(10);
  ray_pct[1] = 100;
  run(1500);
  ray_pct[1] = 0;
  run(10);
  restore_pct = 100;
  run(1500);
  restore_pct = 0;
  run(10);
  mark_pct = 100;
  run(500);
  mark_pct = 0;
  run(10);
  latency_strict = 1'b0;
  latency_check = 1'b1;
  ray_pct = '{100, 100};
  restore_pct = 60;
  mark_pct = 5;
  run(3000);
  latency_check = 1'b0;
  drain();
  if (cnt_latency_checked - checked_before < 6000) begin
    fail($sformatf("latency checked on %0d items", cnt_latency_checked - checked_before));
  end
  end_case("no_added_cycle", errors_start);
endtask

// The testbench's own rounding against values the specification gives
task automatic case_reference_rounding();
  int errors_start = errors;
  logic [FLOAT_W-1:0] single_in[12] = '{
      32'h7F800001, 32'hFFC00000, 32'h477FF000, 32'hC77FEF00, 32'h33000000, 32'hB3000001,
      32'h80000001, 32'h80000000, 32'hFF800000, 32'h42C80FDF, 32'h3F800000, 32'h387FE000};
  logic [HALF_W-1:0] half_out[12] = '{
      16'h7E00, 16'hFE00, 16'h7C00, 16'hFBFF, 16'h0000, 16'h8001,
      16'h8000, 16'h8000, 16'hFC00, 16'h5640, 16'h3C00, 16'h0400};
  logic [HALF_W-1:0] half_in[5] = '{16'h0001, 16'h83FF, 16'h7E00, 16'hFD55, 16'h7BFF};
  logic [FLOAT_W-1:0] single_out[5] = '{
      32'h33800000, 32'hB87FC000, 32'h7FC00000, 32'hFFAAA000, 32'h477FE000};
  for (int index = 0; index < 12; index++) begin
    if (half_of(single_in[index]) != half_out[index]) begin
      fail($sformatf("reference rounds %08h to %04h, expected %04h", single_in[index],
                     half_of(single_in[index]), half_out[index]));
    end
  end
  for (int index = 0; index < 5; index++) begin
    if (single_of(half_in[index]) != single_out[index]) begin
      fail($sformatf("reference widens %04h to %08h, expected %08h", half_in[index],
                     single_of(half_in[index]), single_out[index]));
    end
  end
  end_case("reference_rounding", errors_start);
endtask

// Rounding corners on both inputs and the restore head, with held store writes and keygen items
task automatic case_rounding_at_ports();
  int errors_start = errors;
  start_case();
  ctx_port = 4'b1010;
  corner_pct = 60;
  special_pct = 20;
  ray_pct = '{80, 80};
  restore_pct = 50;
  mark_pct = 3;
  store_pct = 50;
  kg_pct = 60;
  free_delay_max = 200;
  // Signs that rounding must keep: tiny and zero directions in every octant
  for (int octant = 0; octant < 8; octant++) begin
    payload_t payload;
    payload = make_ray(2'd1);
    payload.data[LANE_DIR_X*FLOAT_W+:FLOAT_W] = {octant[2], 31'h33000000};
    payload.data[LANE_DIR_Y*FLOAT_W+:FLOAT_W] = {octant[1], 8'h00, 23'd5};
    payload.data[LANE_DIR_Z*FLOAT_W+:FLOAT_W] = {octant[0], 31'h477FF000};
    ray_script[1].push_back(payload);
  end
  run(12000);
  drain();
  if (cnt_rounded[0] == 0 || cnt_rounded[1] == 0 || cnt_rounded[RESTORE] == 0
      || cnt_lane_to_infinity == 0 || cnt_lane_to_zero == 0 || cnt_lane_subnormal == 0
      || cnt_lane_tie == 0 || cnt_lane_quieted == 0 || cnt_store_held == 0 || cnt_kg_held == 0) begin
    fail($sformatf(
         "rounded rays %0d input 0, %0d input 1, %0d restored; lanes %0d to infinity, %0d to zero, %0d subnormal, %0d ties, %0d quieted; %0d held writes, %0d held items",
         cnt_rounded[0], cnt_rounded[1], cnt_rounded[RESTORE], cnt_lane_to_infinity,
         cnt_lane_to_zero, cnt_lane_subnormal, cnt_lane_tie, cnt_lane_quieted, cnt_store_held,
         cnt_kg_held));
  end
  if (octant_seen != 8'hFF) begin
    fail($sformatf("octants seen %b", octant_seen));
  end
  $display("  rounded rays: %0d input 0, %0d input 1, %0d restored", cnt_rounded[0],
           cnt_rounded[1], cnt_rounded[RESTORE]);
  end_case("rounding_at_ports", errors_start);
endtask

// All cases, or the one named by +case=
task automatic run_cases(string only);
  if (only == "" || only == "first_cycle_after_reset") case_first_cycle();
  if (only == "" || only == "random_traffic") case_random_traffic();
  if (only == "" || only == "full_rate_alloc_free") case_full_rate();
  if (only == "" || only == "keygen_fields") case_fields();
  if (only == "" || only == "discard_disabled_aborting") case_drops();
  if (only == "" || only == "quota_maximum") case_quota_max();
  if (only == "" || only == "quota_lowered_below_occupancy") case_quota_lowered();
  if (only == "" || only == "maximal_reservations") case_reservations();
  if (only == "" || only == "headroom") case_headroom();
  if (only == "" || only == "reservation_change_settling") case_settling();
  if (only == "" || only == "reservation_by_state") case_reservation_by_state();
  if (only == "" || only == "waiting_ray_save_and_abort") case_waiting_ray();
  if (only == "" || only == "round_robin_arbitration") case_arbitration();
  if (only == "" || only == "round_robin_four_heads") case_four_heads();
  if (only == "" || only == "two_inputs_full_rate") case_two_inputs();
  if (only == "" || only == "wrong_input_discards") case_wrong_input();
  if (only == "" || only == "marker_follow") case_marker_follow();
  if (only == "" || only == "marker_ordering") case_markers();
  if (only == "" || only == "restore_abort_in_take_cycle") case_restore_abort();
  if (only == "" || only == "context_wait_bits") case_wait_bits();
  if (only == "" || only == "quota_held_other_input") case_quota_held_other_input();
  if (only == "" || only == "quota_and_state_changes") case_config_churn();
  if (only == "" || only == "reset_in_traffic") case_reset_in_traffic();
  if (only == "" || only == "no_added_cycle") case_no_added_cycle();
  if (PAYLOAD_FP16 && (only == "" || only == "reference_rounding")) case_reference_rounding();
  if (PAYLOAD_FP16 && (only == "" || only == "rounding_at_ports")) case_rounding_at_ports();
  if (cases_passed + cases_failed == 0) begin
    fail($sformatf("no case named %s", only));
    cases_failed++;
  end
endtask
