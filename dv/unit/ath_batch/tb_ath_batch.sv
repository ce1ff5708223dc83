// Unit testbench of the batch unit
module tb_ath_batch;
  import ath_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 3_000_000;
  localparam int unsigned RUNGEN_CAP = 40;
  localparam int unsigned WAIT_IDLE = 16;

  typedef enum int {
    BANK_FILL,
    BANK_FULL,
    BANK_READ
  } bank_e;

  logic clk;
  logic rst_n;

  // DUT ports
  logic kg_valid;
  logic kg_ready;
  kg_out_t kg_data;
  ctx_state_e ctx_state[N_CTX];
  logic [N_CTX-1:0] bypass;
  logic [BATCH_LEN_W-1:0] threshold;
  logic [15:0] timeout;
  logic [COUNT_W-1:0] watermark;
  logic [COUNT_W-1:0] free_count;
  logic [N_CTX-1:0] ctx_wait;
  logic sort_valid;
  logic sort_ready;
  sort_elem_t sort_data;
  logic byp_valid;
  logic byp_ready;
  byp_elem_t byp_data;
  logic bank0_open;
  logic pass1_start;
  logic pass2_start;
  logic bank0_written;
  logic pass1_read_done;
  logic pass1_write_done;
  logic pass2_read_done;
  logic batch_busy;
  logic pass1_busy;
  logic pass2_busy;
  logic ev_close;
  close_cause_e ev_close_cause;

  ath_batch u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_kg_valid        (kg_valid),
      .o_kg_ready        (kg_ready),
      .i_kg_data         (kg_data),
      .i_ctx_state       (ctx_state),
      .i_bypass          (bypass),
      .i_threshold       (threshold),
      .i_timeout         (timeout),
      .i_watermark       (watermark),
      .i_free_count      (free_count),
      .i_ctx_wait        (ctx_wait),
      .o_sort_valid      (sort_valid),
      .i_sort_ready      (sort_ready),
      .o_sort_data       (sort_data),
      .o_byp_valid       (byp_valid),
      .i_byp_ready       (byp_ready),
      .o_byp_data        (byp_data),
      .o_bank0_open      (bank0_open),
      .o_pass1_start     (pass1_start),
      .o_pass2_start     (pass2_start),
      .i_bank0_written   (bank0_written),
      .i_pass1_read_done (pass1_read_done),
      .i_pass1_write_done(pass1_write_done),
      .i_pass2_read_done (pass2_read_done),
      .o_batch_busy      (batch_busy),
      .o_pass1_busy      (pass1_busy),
      .o_pass2_busy      (pass2_busy),
      .o_ev_close        (ev_close),
      .o_ev_close_cause  (ev_close_cause)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Test controls
  int unsigned cycle;
  int unsigned errors;
  int unsigned passed;
  int unsigned gap_percent;
  int unsigned sort_stall_percent;
  int unsigned byp_stall_percent;
  int unsigned write_stall_percent;
  int unsigned rungen_cap;
  int unsigned pass_delay_min;
  int unsigned pass_delay_max;
  bit random_conditions;
  int unsigned collide_percent;
  logic [15:0] base_timeout;
  int unsigned spacing;
  bit driving;

  // Stimulus
  kg_out_t stim_q[$];
  int unsigned drive_index;
  int unsigned sequence_number;
  int unsigned kg_stall_cycles;

  // Expected streams
  pair_t expect_pair_q[$];
  int unsigned expect_len_q[$];
  byp_elem_t expect_byp_q[$];
  int unsigned sink_len;

  // Model state
  int unsigned m_count;
  bit [N_CTX-1:0] m_present;
  int unsigned m_timer;
  int unsigned m_age;
  int unsigned m_pending;
  bank_e m_bank;
  bit m_pass1_busy;
  bit m_pass2_busy;
  bit m_pass1_start;
  bit m_pass2_start;
  bit m_ev_close;
  close_cause_e m_ev_cause;
  int unsigned m_byp_count;
  int unsigned close_by_cause[5];
  int unsigned multi_cause_closes;
  int unsigned cause_pairs[5][5];
  int unsigned empty_markers;
  int unsigned timeout_blocked_cycles;
  int unsigned m_last_join;
  int unsigned wait_closes;
  bit m_filling_prev;
  logic [N_CTX-1:0] m_wait_prev;

  // Observations for the directed pressure cases
  int unsigned closes_seen;
  int unsigned close_seen_cycle;
  int unsigned close_seen_join;
  close_cause_e close_seen_cause;
  int unsigned wait_change_cycle;
  int unsigned fill_start_cycle;
  int unsigned join_gap_min;
  int unsigned join_gap_max;
  bit check_wait_timing;

  // Runmem model
  sort_elem_t rungen_q[$];
  int unsigned pass1_read_timer;
  int unsigned pass1_write_timer;
  int unsigned pass2_read_timer;

  function automatic void fail(string message);
    errors++;
    $display("error at cycle %0d: %s", cycle, message);
    if (errors > 20) begin
      $display("ath_batch: %0d passed, %0d failed", passed, errors);
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic bit cause_held(int cause, bit fill, bit marker, bit timeout_close,
                                    bit pressure, bit standing);
    case (close_cause_e'(cause))
      CLOSE_FILL: return fill;
      CLOSE_MARKER: return marker;
      CLOSE_TIMEOUT: return timeout_close;
      CLOSE_PRESSURE: return pressure;
      default: return standing;
    endcase
  endfunction

  // Stimulus builders
  function automatic kg_out_t make_ray(int unsigned ctx);
    kg_out_t element;
    element = kg_out_t'({$urandom(), $urandom()});
    element.marker = 1'b0;
    element.ctx = CTX_W'(ctx);
    element.pair.key.ctx = CTX_W'(ctx);
    element.pair.slot = slot_t'(sequence_number);
    sequence_number++;
    return element;
  endfunction

  function automatic kg_out_t make_marker();
    kg_out_t element;
    element = kg_out_t'({$urandom(), $urandom()});
    element.marker = 1'b1;
    element.cause = mark_cause_e'($urandom_range(2));
    return element;
  endfunction

  task automatic add_rays(int unsigned count, int unsigned ctx_mask);
    int unsigned ctx;
    for (int unsigned i = 0; i < count; i++) begin
      do begin
        ctx = $urandom_range(N_CTX - 1);
      end while (((ctx_mask >> ctx) & 1) == 0);
      stim_q.push_back(make_ray(ctx));
    end
  endtask

  task automatic add_marker();
    stim_q.push_back(make_marker());
  endtask

  // Random store pressure, allocation waits and context states
  always @(posedge clk) begin
    if (rst_n && random_conditions) begin
      if ($urandom_range(99) < 3) begin
        free_count <= ($urandom_range(1) != 0) ? watermark - COUNT_W'($urandom_range(2)) :
            watermark + COUNT_W'($urandom_range(200, 1));
      end
      if ($urandom_range(99) < 4) begin
        int unsigned ctx = $urandom_range(N_CTX - 1);
        ctx_wait[ctx] <= !ctx_wait[ctx];
      end
      if ($urandom_range(999) < 5) begin
        ctx_state[$urandom_range(N_CTX-1)] <= ctx_state_e'($urandom_range(3));
      end
    end
  end

  // Rungen and runmem model: a bounded queue drained into bank 0 while it is open
  always @(posedge clk) begin
    if (!rst_n) begin
      sort_ready <= 1'b0;
      byp_ready <= 1'b0;
      bank0_written <= 1'b0;
      pass1_read_done <= 1'b0;
      pass1_write_done <= 1'b0;
      pass2_read_done <= 1'b0;
      rungen_q.delete();
      pass1_read_timer = 0;
      pass1_write_timer = 0;
      pass2_read_timer = 0;
      sink_len = 0;
    end else begin
      bank0_written <= 1'b0;
      pass1_read_done <= 1'b0;
      pass1_write_done <= 1'b0;
      pass2_read_done <= 1'b0;

      // sorted path sink
      if (sort_valid && sort_ready) begin
        rungen_q.push_back(sort_data);
        if (expect_pair_q.size() == 0) begin
          fail($sformatf("unexpected pair %h", sort_data.pair));
        end else begin
          if (sort_data.pair !== expect_pair_q[0]) begin
            fail($sformatf("pair %h, expected %h", sort_data.pair, expect_pair_q[0]));
          end
          void'(expect_pair_q.pop_front());
        end
        sink_len++;
        if (sort_data.batch_last) begin
          if (expect_len_q.size() == 0) begin
            fail($sformatf("batch of %0d pairs with no close", sink_len));
          end else begin
            if (sink_len != expect_len_q[0]) begin
              fail($sformatf("batch of %0d pairs, expected %0d", sink_len, expect_len_q[0]));
            end else begin
              passed++;
            end
            void'(expect_len_q.pop_front());
          end
          sink_len = 0;
        end
      end
      sort_ready <= (rungen_q.size() < rungen_cap) && ($urandom_range(99) >= sort_stall_percent);

      // bank 0 writer
      if (bank0_open && !bank0_written && rungen_q.size() != 0 && $urandom_range(
              99
          ) >= write_stall_percent) begin
        if (rungen_q.pop_front().batch_last) begin
          bank0_written <= 1'b1;
        end
      end

      // passes
      if (pass1_start) begin
        pass1_read_timer  = $urandom_range(pass_delay_max, pass_delay_min);
        pass1_write_timer = pass1_read_timer + $urandom_range(pass_delay_max / 4 + 1, 1);
      end
      if (pass2_start) begin
        pass2_read_timer = $urandom_range(pass_delay_max, pass_delay_min);
      end
      if (pass1_read_timer != 0) begin
        pass1_read_timer--;
        pass1_read_done <= (pass1_read_timer == 0);
      end
      if (pass1_write_timer != 0) begin
        pass1_write_timer--;
        pass1_write_done <= (pass1_write_timer == 0);
      end
      if (pass2_read_timer != 0) begin
        pass2_read_timer--;
        pass2_read_done <= (pass2_read_timer == 0);
      end

      // bypass sink
      if (byp_valid && byp_ready) begin
        if (expect_byp_q.size() == 0) begin
          fail($sformatf("unexpected bypass entry %h", byp_data));
        end else begin
          if (byp_data !== expect_byp_q[0]) begin
            fail($sformatf("bypass entry %h, expected %h", byp_data, expect_byp_q[0]));
          end
          void'(expect_byp_q.pop_front());
        end
      end
      byp_ready <= ($urandom_range(99) >= byp_stall_percent);
    end
  end

  // Reference model of routing, close rules and pass sequencing, one step per cycle. The
  // keygen source runs in the same process so that collisions can be aimed at model state.
  always @(posedge clk) begin
    bit next_valid;
    kg_out_t next;
    bit accept;
    bit is_marker;
    bit is_bypass;
    bit is_sorted;
    bit filling;
    bit pressure;
    bit joined;
    bit wait_term;
    bit standing;
    bit fill;
    bit marker_close;
    bit timeout_close;
    bit close;
    bit pass1_go;
    int unsigned count_after;
    int unsigned causes;
    bit [N_CTX-1:0] present_after;
    bit [N_CTX-1:0] stopping;
    byp_elem_t byp_entry;

    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("ath_batch: %0d passed, %0d failed", passed, errors + 1);
      $fatal(1, "watchdog expired");
    end

    if (!rst_n) begin
      if (kg_ready || sort_valid || byp_valid) begin
        fail("ready or valid high in reset");
      end
      m_count = 0;
      m_present = '0;
      m_timer = 0;
      m_age = 0;
      m_pending = 0;
      m_bank = BANK_FILL;
      m_pass1_busy = 0;
      m_pass2_busy = 0;
      m_pass1_start = 0;
      m_pass2_start = 0;
      m_ev_close = 0;
      m_byp_count = 0;
      m_last_join = cycle;
      m_filling_prev = 0;
      kg_valid <= 1'b0;
    end else begin
      // registered outputs against the model
      if (ev_close !== m_ev_close) begin
        fail($sformatf("close event %b, expected %b", ev_close, m_ev_close));
      end else if (m_ev_close && ev_close_cause !== m_ev_cause) begin
        fail($sformatf("close cause %s, expected %s", ev_close_cause.name(), m_ev_cause.name()));
      end
      if (ev_close === 1'b1) begin
        closes_seen++;
        close_seen_cycle = cycle;
        close_seen_join = m_last_join;
        close_seen_cause = ev_close_cause;
        // or later, when bank 0 was busy at the end of the 16 cycles
        if (check_wait_timing && cycle != m_last_join + WAIT_IDLE + 1 &&
            cycle != fill_start_cycle + 1) begin
          fail($sformatf("close event %0d cycles after the last join", cycle - m_last_join));
        end
      end
      if (ctx_wait !== m_wait_prev) wait_change_cycle = cycle;
      m_wait_prev = ctx_wait;
      if (bank0_open !== (m_bank == BANK_FILL)) fail("bank0_open");
      if (pass1_start !== m_pass1_start) fail("pass1_start");
      if (pass2_start !== m_pass2_start) fail("pass2_start");
      if (pass1_busy !== m_pass1_busy) fail("pass1_busy");
      if (pass2_busy !== m_pass2_busy) fail("pass2_busy");
      if (batch_busy !== (m_count != 0)) fail("batch_busy");

      // input routing
      is_marker = kg_data.marker;
      is_bypass = !is_marker && bypass[kg_data.ctx];
      is_sorted = !is_marker && !bypass[kg_data.ctx];
      accept = kg_valid && kg_ready;
      if (kg_valid && is_bypass && (kg_ready !== (m_byp_count < BYPASS_DEPTH))) begin
        fail($sformatf("bypass ready %b with %0d entries", kg_ready, m_byp_count));
      end
      if (kg_valid && is_marker && !kg_ready) fail("marker not taken");
      if (kg_valid && !kg_ready) kg_stall_cycles++;
      if (byp_valid && byp_ready) m_byp_count--;
      if (accept && is_bypass) begin
        byp_entry.ctx = kg_data.ctx;
        byp_entry.octant = kg_data.pair.key.octant;
        byp_entry.slot = kg_data.pair.slot;
        expect_byp_q.push_back(byp_entry);
        m_byp_count++;
      end
      if (accept && is_sorted) begin
        expect_pair_q.push_back(kg_data.pair);
      end

      // close rules on the batch including this cycle's arrival
      count_after   = m_count + ((accept && is_sorted) ? 1 : 0);
      present_after = m_present;
      if (accept && is_sorted) present_after[kg_data.ctx] = 1'b1;
      for (int ctx = 0; ctx < N_CTX; ctx++) begin
        stopping[ctx] = (ctx_state[ctx] == CTX_ABORTING) || (ctx_state[ctx] == CTX_SAVING);
      end
      filling = (m_bank == BANK_FILL) && (m_pending == 0);
      fill = accept && is_sorted && (count_after >= threshold);
      marker_close = accept && is_marker && (m_count != 0);
      standing = filling && (count_after != 0) && ((present_after & stopping) != 0);
      joined = accept && is_sorted;
      wait_term = !joined && (cycle - m_last_join >= WAIT_IDLE) && ((ctx_wait & m_present) != 0);
      pressure = filling && (count_after != 0) && ((free_count <= watermark) || wait_term);
      if (filling && !m_filling_prev) fill_start_cycle = cycle;
      m_filling_prev = filling;
      timeout_close = filling && (m_count != 0) && (timeout != 0) && (m_timer + 1 >= timeout);
      if (accept && is_marker && m_count == 0) empty_markers++;
      // batches older than the timeout that must stay open because bank 0 is busy
      if (!filling && m_count != 0 && timeout != 0 && m_age >= timeout) begin
        timeout_blocked_cycles++;
      end
      close = fill || marker_close || standing || pressure || timeout_close;
      causes = fill + marker_close + standing + pressure + timeout_close;

      m_ev_close = close;
      if (close) begin
        m_ev_cause = fill ? CLOSE_FILL : marker_close ? CLOSE_MARKER :
            standing ? CLOSE_STANDING : pressure ? CLOSE_PRESSURE : CLOSE_TIMEOUT;
        close_by_cause[m_ev_cause]++;
        if (m_ev_cause == CLOSE_PRESSURE && free_count > watermark) wait_closes++;
        if (causes > 1) multi_cause_closes++;
        for (int first = 0; first < 5; first++) begin
          for (int second = first + 1; second < 5; second++) begin
            if (cause_held(
                    first, fill, marker_close, timeout_close, pressure, standing
                ) && cause_held(
                    second, fill, marker_close, timeout_close, pressure, standing
                )) begin
              cause_pairs[first][second]++;
            end
          end
        end
        expect_len_q.push_back(count_after);
      end

      // timer counts cycles that begin with a non-empty batch filling bank 0
      if (close) begin
        m_timer = 0;
      end else if (filling && m_count != 0 && m_timer < 65535) begin
        m_timer++;
      end
      m_age = (close || count_after == 0) ? 0 : m_age + 1;
      if (joined) begin
        if (m_count != 0) begin
          if (cycle - m_last_join < join_gap_min) join_gap_min = cycle - m_last_join;
          if (cycle - m_last_join > join_gap_max) join_gap_max = cycle - m_last_join;
        end
        m_last_join = cycle;
      end
      m_count = close ? 0 : count_after;
      m_present = close ? '0 : present_after;
      m_pending = m_pending + close - bank0_written;

      // bank 0 and passes
      pass1_go = (m_bank == BANK_FULL) && !m_pass1_busy && !m_pass2_busy;
      m_pass1_start = pass1_go;
      m_pass2_start = pass1_write_done;
      case (m_bank)
        BANK_FILL: if (bank0_written) m_bank = BANK_FULL;
        BANK_FULL: if (pass1_go) m_bank = BANK_READ;
        default:   if (pass1_read_done) m_bank = BANK_FILL;
      endcase
      if (pass1_go) m_pass1_busy = 1;
      else if (pass1_write_done) m_pass1_busy = 0;
      if (pass1_write_done) m_pass2_busy = 1;
      else if (pass2_read_done) m_pass2_busy = 0;

      // keygen source
      next_valid = 1'b0;
      next = kg_out_t'({$urandom(), $urandom()});
      if (accept) begin
        drive_index++;
      end
      if (kg_valid && !kg_ready) begin
        next_valid = 1'b1;
        next = kg_data;
      end else if (driving && drive_index < stim_q.size() &&
                   (spacing == 0 || cycle + 1 >= m_last_join + spacing) && $urandom_range(
              99
          ) >= gap_percent) begin
        next_valid = 1'b1;
        next = stim_q[drive_index];
      end
      kg_valid <= next_valid;
      kg_data  <= next;
      if (collide_percent != 0) begin
        aim_collision(next_valid, next);
      end
    end
  end

  // Make a second cause hold in the cycle where a fill, a marker or a timeout closes
  task automatic aim_collision(bit next_valid, kg_out_t next);
    bit primary;
    bit next_sorted;
    int unsigned ctx;
    next_sorted = next_valid && !next.marker && !bypass[next.ctx];
    primary = (next_valid && next.marker && m_count != 0) ||
        (next_sorted && m_count + 1 >= threshold) ||
        (base_timeout != 0 && m_count != 0 && m_timer + 1 >= base_timeout);
    free_count <= 12'd1000;
    ctx_wait <= '0;
    timeout <= base_timeout;
    for (int c = 0; c < N_CTX; c++) ctx_state[c] <= CTX_ACTIVE;
    if (primary && $urandom_range(99) < collide_percent) begin
      if ($urandom_range(1) != 0) begin
        free_count <= watermark;
      end
      // a slot wait only counts once the batch has been idle long enough
      if ($urandom_range(1) != 0 && !next_sorted && cycle + 1 - m_last_join >= WAIT_IDLE) begin
        ctx_wait <= m_present;
      end
      if ($urandom_range(1) != 0 && m_count != 0) begin
        timeout <= 16'(m_timer + 1);
      end
      if ($urandom_range(1) != 0) begin
        ctx = next_sorted ? next.ctx : $urandom_range(N_CTX - 1);
        if (next_sorted || m_present[ctx]) ctx_state[ctx] <= CTX_SAVING;
      end
    end
  endtask

  // Case control
  task automatic set_defaults();
    gap_percent = 0;
    sort_stall_percent = 0;
    byp_stall_percent = 0;
    write_stall_percent = 0;
    rungen_cap = RUNGEN_CAP;
    pass_delay_min = 1;
    pass_delay_max = 20;
    random_conditions = 0;
    collide_percent = 0;
    base_timeout = '0;
    threshold <= 11'd64;
    timeout <= '0;
    watermark <= 12'd64;
    free_count <= 12'd1000;
    ctx_wait <= '0;
    spacing = 0;
    check_wait_timing = 0;
    bypass <= '0;
    for (int ctx = 0; ctx < N_CTX; ctx++) ctx_state[ctx] <= CTX_ACTIVE;
  endtask

  task automatic wait_drained();
    // pairs of the open batch may stay inside
    while (drive_index < stim_q.size() || expect_pair_q.size() > m_count ||
           expect_byp_q.size() != 0 || rungen_q.size() != 0 || m_pending != 0 ||
           m_pass1_busy || m_pass2_busy || m_bank != BANK_FILL) begin
      @(posedge clk);
    end
    repeat (5) @(posedge clk);
  endtask

  task automatic wait_driven();
    while (drive_index < stim_q.size()) @(posedge clk);
  endtask

  task automatic flush_open();
    add_marker();
    wait_drained();
  endtask

  // Exactly one close since the mark, by PRESSURE, with its event in the given cycle
  task automatic expect_wait_close(int unsigned closes_before, int unsigned event_cycle,
                                   string what);
    if (closes_seen != closes_before + 1 || close_seen_cause != CLOSE_PRESSURE ||
        close_seen_cycle != event_cycle) begin
      fail($sformatf("%s: %0d closes, last by %s in cycle %0d, expected one by PRESSURE in %0d",
                     what, closes_seen - closes_before, close_seen_cause.name(), close_seen_cycle,
                     event_cycle));
    end
  endtask

  task automatic end_case(string name);
    // a final flush closes whatever is left open
    stim_q.push_back(make_marker());
    wait_drained();
    if (m_count != 0 || expect_len_q.size() != 0 || sink_len != 0) begin
      fail($sformatf("%0d rays left open, %0d closes not seen", m_count, expect_len_q.size()));
    end
    if (errors != 0) begin
      $display("ath_batch: %0d passed, %0d failed", passed, errors);
      $fatal(1, "case %s failed", name);
    end
    $display("case %s: done at cycle %0d", name, cycle);
  endtask

  task automatic start_driving();
    driving = 1'b1;
  endtask

  initial begin
    int unsigned seed;
    int unsigned closes_before;
    int unsigned start_index;
    int unsigned join_mark;
    // fixed seed unless +seed=N asks for another
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    cycle = 0;
    errors = 0;
    passed = 0;
    sequence_number = 0;
    drive_index = 0;
    driving = 1'b0;
    kg_valid = 1'b0;
    kg_data = '0;
    rst_n = 1'b0;
    set_defaults();
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // Fill alone at full rate, no backpressure
    threshold <= 11'd64;
    rungen_cap = 4096;
    add_rays(64 * 20, 4'b1111);
    kg_stall_cycles = 0;
    start_driving();
    wait_drained();
    if (kg_stall_cycles != 0) fail($sformatf("%0d input stalls at full rate", kg_stall_cycles));
    if (close_by_cause[CLOSE_FILL] != 20) fail("fill closes");
    end_case("fill_full_rate");

    // Fill at every threshold edge with backpressure
    rungen_cap = RUNGEN_CAP;
    sort_stall_percent = 30;
    gap_percent = 20;
    write_stall_percent = 20;
    for (int i = 0; i < 6; i++) begin
      threshold <= (i == 0) ? 11'd1024 : (i == 1) ? 11'd64 : 11'($urandom_range(1024, 64));
      add_rays($urandom_range(2100, 100), 4'b1111);
      wait_drained();
    end
    end_case("fill_thresholds");

    // Markers, several on an empty batch
    threshold <= 11'd1024;
    add_marker();
    add_marker();
    for (int i = 0; i < 40; i++) begin
      add_rays($urandom_range(30), 4'b1111);
      repeat ($urandom_range(3)) add_marker();
    end
    wait_drained();
    if (empty_markers < 10) fail("too few markers on empty batches");
    end_case("markers");

    // Timeout of one closes a batch of one ray
    set_defaults();
    threshold <= 11'd1024;
    timeout   <= 16'd1;
    closes_before = close_by_cause[CLOSE_TIMEOUT];
    add_rays(1, 4'b0001);
    wait_drained();
    repeat (20) @(posedge clk);
    add_rays(1, 4'b0010);
    wait_drained();
    if (close_by_cause[CLOSE_TIMEOUT] != closes_before + 2) fail("timeout of one");
    end_case("timeout_one_ray");

    // Timeout only counts while the batch fills bank 0
    threshold <= 11'd1024;
    timeout   <= 16'd30;
    gap_percent = 90;
    pass_delay_min = 300;
    pass_delay_max = 600;
    timeout_blocked_cycles = 0;
    add_rays(400, 4'b1111);
    wait_drained();
    $display("timeout held off for %0d cycles", timeout_blocked_cycles);
    if (timeout_blocked_cycles < 1000) fail("timeout never held off by a busy bank 0");
    end_case("timeout_bank_busy");

    // One pressure episode closes one batch while bank 0 stays busy
    set_defaults();
    threshold <= 11'd1024;
    pass_delay_min = 1500;
    pass_delay_max = 1500;
    add_rays(30, 4'b1111);
    repeat (40) @(posedge clk);
    closes_before = close_by_cause[CLOSE_PRESSURE];
    free_count <= 12'd10;
    add_rays(300, 4'b1111);
    repeat (400) @(posedge clk);
    if (close_by_cause[CLOSE_PRESSURE] != closes_before + 1) begin
      fail($sformatf(
           "%0d pressure closes in one episode", close_by_cause[CLOSE_PRESSURE] - closes_before));
    end
    ctx_wait <= '1;
    free_count <= 12'd1000;
    repeat (400) @(posedge clk);
    if (close_by_cause[CLOSE_PRESSURE] != closes_before + 1) fail("slot wait episode");
    ctx_wait <= '0;
    wait_drained();
    end_case("pressure_episode");

    // Slot waits: a batch that keeps growing stays open
    set_defaults();
    threshold <= 11'd1024;
    ctx_wait <= 4'b0001;
    spacing = WAIT_IDLE;
    join_gap_min = '1;
    join_gap_max = 0;
    closes_before = closes_seen;
    add_rays(60, 4'b0001);
    wait_driven();
    join_mark = m_last_join;
    if (join_gap_min != WAIT_IDLE || join_gap_max != WAIT_IDLE) begin
      fail($sformatf("joins %0d to %0d cycles apart", join_gap_min, join_gap_max));
    end
    if (closes_seen != closes_before) fail("close of a growing batch");

    // and closes 16 cycles after its last join
    repeat (WAIT_IDLE + 8) @(posedge clk);
    expect_wait_close(closes_before, join_mark + WAIT_IDLE + 1, "stopped batch");
    flush_open();

    // One cycle more between joins closes every batch that bank 0 can take
    spacing = WAIT_IDLE + 1;
    check_wait_timing = 1;
    closes_before = closes_seen;
    add_rays(40, 4'b0001);
    wait_driven();
    repeat (WAIT_IDLE + 8) @(posedge clk);
    check_wait_timing = 0;
    if (closes_seen - closes_before < 10) begin
      fail($sformatf("%0d closes with joins 17 cycles apart", closes_seen - closes_before));
    end
    spacing = 0;
    flush_open();

    // A wait of a context without a ray in the batch closes nothing
    closes_before = closes_seen;
    add_rays(1, 4'b0010);
    add_rays(19, 4'b1100);
    wait_driven();
    repeat (100) @(posedge clk);
    if (closes_seen != closes_before) fail("close on the wait of an absent context");

    // until one of its rays joins
    add_rays(1, 4'b0001);
    wait_driven();
    join_mark = m_last_join;
    repeat (WAIT_IDLE + 8) @(posedge clk);
    expect_wait_close(closes_before, join_mark + WAIT_IDLE + 1, "late ray of the waiter");
    flush_open();

    // A wait that starts on an idle batch closes it at once
    ctx_wait <= '0;
    closes_before = closes_seen;
    add_rays(5, 4'b0010);
    wait_driven();
    repeat (100) @(posedge clk);
    if (closes_seen != closes_before) fail("close with no wait");
    ctx_wait <= 4'b0010;
    repeat (4) @(posedge clk);
    expect_wait_close(closes_before, wait_change_cycle + 1, "wait on an idle batch");
    flush_open();

    // A wait withdrawn before 16 idle cycles closes nothing
    ctx_wait <= 4'b0100;
    closes_before = closes_seen;
    add_rays(5, 4'b0100);
    wait_driven();
    repeat (8) @(posedge clk);
    ctx_wait <= '0;
    repeat (100) @(posedge clk);
    if (closes_seen != closes_before) fail("close on a withdrawn wait");
    ctx_wait <= 4'b1100;
    repeat (4) @(posedge clk);
    expect_wait_close(closes_before, wait_change_cycle + 1, "wait raised again");
    flush_open();

    // Bypass rays do not join the batch
    bypass <= 4'b1000;
    ctx_wait <= 4'b0001;
    repeat (2) @(posedge clk);
    closes_before = closes_seen;
    add_rays(1, 4'b0001);
    wait_driven();
    join_mark = m_last_join;
    for (int i = 0; i < 10; i++) begin
      add_rays(1, 4'b1000);
      repeat (3) @(posedge clk);
    end
    repeat (WAIT_IDLE) @(posedge clk);
    expect_wait_close(closes_before, join_mark + WAIT_IDLE + 1, "bypass rays meanwhile");
    flush_open();
    bypass <= '0;

    // The gate holds the close until bank 0 fills again
    ctx_wait <= '0;
    pass_delay_min = 1500;
    pass_delay_max = 1500;
    add_rays(10, 4'b0001);
    add_marker();
    wait_driven();
    repeat (2) @(posedge clk);
    ctx_wait <= 4'b0001;
    closes_before = closes_seen;
    add_rays(5, 4'b0001);
    wait_driven();
    repeat (300) @(posedge clk);
    if (m_bank == BANK_FILL && m_pending == 0) fail("bank 0 not busy");
    if (closes_seen != closes_before) fail("close while bank 0 is busy");
    while (m_bank != BANK_FILL || m_pending != 0) @(posedge clk);
    repeat (4) @(posedge clk);
    expect_wait_close(closes_before, fill_start_cycle + 1, "bank 0 filling again");
    flush_open();

    // The watermark term closes at once, as before
    set_defaults();
    threshold <= 11'd1024;
    free_count <= 12'd64;
    repeat (2) @(posedge clk);
    closes_before = closes_seen;
    add_rays(1, 4'b0100);
    wait_driven();
    join_mark = m_last_join;
    repeat (4) @(posedge clk);
    expect_wait_close(closes_before, join_mark + 1, "FREE_COUNT at WATERMARK");
    flush_open();
    free_count <= 12'd65;
    closes_before = closes_seen;
    add_rays(3, 4'b0100);
    wait_driven();
    repeat (100) @(posedge clk);
    if (closes_seen != closes_before) fail("close with FREE_COUNT above WATERMARK");
    end_case("slot_wait");

    // Standing cause: a stopping context closes only a batch that holds its rays
    set_defaults();
    threshold <= 11'd1024;
    closes_before = close_by_cause[CLOSE_STANDING];
    add_rays(20, 4'b0011);
    repeat (40) @(posedge clk);
    ctx_state[2] <= CTX_ABORTING;
    repeat (20) @(posedge clk);
    if (close_by_cause[CLOSE_STANDING] != closes_before) fail("standing without rays");
    add_rays(1, 4'b0100);
    repeat (20) @(posedge clk);
    if (close_by_cause[CLOSE_STANDING] != closes_before + 1) fail("standing on abort");
    ctx_state[2] <= CTX_ACTIVE;
    ctx_state[1] <= CTX_SAVING;
    add_rays(20, 4'b0001);
    repeat (40) @(posedge clk);
    add_rays(1, 4'b0010);
    repeat (20) @(posedge clk);
    if (close_by_cause[CLOSE_STANDING] != closes_before + 2) fail("standing on save");
    end_case("standing");

    // Bypass routing and order, full bypass FIFO holds the stream
    set_defaults();
    threshold <= 11'd1024;
    bypass <= 4'b0100;
    byp_stall_percent = 100;
    start_index = drive_index;
    add_rays(BYPASS_DEPTH, 4'b0100);
    add_rays(10, 4'b0011);
    add_rays(1, 4'b0100);
    add_rays(10, 4'b0011);
    repeat (80) @(posedge clk);
    if (m_byp_count != BYPASS_DEPTH || drive_index - start_index != BYPASS_DEPTH + 10) begin
      fail($sformatf("bypass stall: %0d entries, %0d taken", m_byp_count, drive_index - start_index
           ));
    end
    byp_stall_percent = 30;
    sort_stall_percent = 30;
    gap_percent = 10;
    bypass <= 4'b0101;
    add_rays(600, 4'b1111);
    end_case("bypass");

    // Everything at once
    set_defaults();
    random_conditions = 1;
    gap_percent = 25;
    sort_stall_percent = 25;
    byp_stall_percent = 40;
    write_stall_percent = 15;
    for (int i = 0; i < 12; i++) begin
      threshold <= 11'($urandom_range(256, 64));
      timeout <= 16'($urandom_range(3) == 0 ? 0 : $urandom_range(200, 1));
      bypass <= N_CTX'($urandom_range(3) == 0 ? $urandom_range(15) : 0);
      pass_delay_min = $urandom_range(50, 1);
      pass_delay_max = pass_delay_min + $urandom_range(400);
      for (int j = 0; j < 20; j++) begin
        add_rays($urandom_range(60), 4'b1111);
        if ($urandom_range(3) == 0) add_marker();
      end
      wait_drained();
    end
    random_conditions = 0;
    end_case("combined");

    // Causes aimed at the cycle of a fill, a marker or a timeout
    set_defaults();
    collide_percent = 70;
    gap_percent = 20;
    sort_stall_percent = 10;
    for (int i = 0; i < 20; i++) begin
      threshold <= 11'($urandom_range(100, 64));
      base_timeout = 16'($urandom_range(1) != 0 ? 0 : $urandom_range(60, 2));
      for (int j = 0; j < 20; j++) begin
        add_rays($urandom_range(70), 4'b1111);
        if ($urandom_range(1) == 0) add_marker();
      end
      wait_drained();
    end
    collide_percent = 0;
    end_case("collisions");

    // Reset in mid-traffic, then a clean case
    set_defaults();
    gap_percent = 10;
    sort_stall_percent = 20;
    bypass <= 4'b0010;
    add_rays(500, 4'b1111);
    repeat (200) @(posedge clk);
    rst_n <= 1'b0;
    driving = 1'b0;
    repeat (3) @(posedge clk);
    stim_q.delete();
    drive_index = 0;
    expect_pair_q.delete();
    expect_len_q.delete();
    expect_byp_q.delete();
    rst_n <= 1'b1;
    @(posedge clk);
    driving = 1'b1;
    add_rays(300, 4'b1111);
    end_case("after_reset");

    // Every cause seen, alone and together
    for (int cause = 0; cause < 5; cause++) begin
      $display("closes by %s: %0d", close_cause_e'(cause), close_by_cause[cause]);
      if (close_by_cause[cause] == 0) fail("a close cause never seen");
    end
    $display("pressure closes by a slot wait alone: %0d", wait_closes);
    if (wait_closes == 0) fail("no pressure close by a slot wait");
    $display("closes with several causes: %0d", multi_cause_closes);
    for (int first = 0; first < 5; first++) begin
      for (int second = first + 1; second < 5; second++) begin
        $display("  %s with %s: %0d", close_cause_e'(first), close_cause_e'(second),
                 cause_pairs[first][second]);
        // a fill and a marker never arrive in one cycle
        if (cause_pairs[first][second] == 0 &&
            !(first == CLOSE_FILL && second == CLOSE_MARKER)) begin
          fail("a pair of causes never met");
        end
      end
    end
    if (multi_cause_closes == 0) fail("no close with several causes");
    if (errors != 0) begin
      $display("ath_batch: %0d passed, %0d failed", passed, errors);
      $fatal(1, "failed");
    end
    $display("ath_batch: %0d passed, %0d failed", passed, errors);
    $finish;
  end

endmodule
