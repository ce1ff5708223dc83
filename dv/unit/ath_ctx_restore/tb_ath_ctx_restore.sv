// Unit testbench of the restore reader with its own AXI4 read slave and ray sink
`timescale 1ns / 1ps

module tb_ath_ctx_restore;
  import ath_pkg::*;

  localparam int WATCHDOG_CYCLES = 3_000_000;
  localparam int RUN_TIMEOUT = 200_000;
  localparam int MAX_REPORTS = 30;
  localparam int BUFFER_BEATS = 24;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int PAGE_BEATS = AXI_PAGE_BYTES / BEAT_BYTES;

  // Latency up to which one record every three cycles must hold at full rate
  localparam int FULL_RATE_LATENCY = 12;
  localparam int SWEEP_LATENCY = 16;
  localparam int STARTUP_CYCLES = 8;

  typedef enum {
    END_DONE,
    END_ERROR,
    END_STOP
  } end_e;

  typedef struct {
    int unsigned beat_addr;
    int beats;
    int ready_cycle;
  } burst_t;

  logic clk;
  logic rst_n;
  logic start;
  logic [AXI_ADDR_W-1:0] start_addr;
  logic [RECORD_COUNT_W-1:0] start_count;
  logic [CTX_W-1:0] start_ctx;
  logic stop;
  logic busy;
  logic ev_done;
  logic ev_error;
  logic ev_stray;
  logic [RECORD_COUNT_W-1:0] records;
  logic ray_valid;
  logic ray_ready;
  payload_t ray_data;
  logic axi_arvalid;
  logic axi_arready;
  logic [AXI_ID_W-1:0] axi_arid;
  logic [AXI_ADDR_W-1:0] axi_araddr;
  logic [7:0] axi_arlen;
  logic [2:0] axi_arsize;
  logic [1:0] axi_arburst;
  logic [3:0] axi_arcache;
  logic [2:0] axi_arprot;
  logic axi_rvalid;
  logic axi_rready;
  logic [AXI_ID_W-1:0] axi_rid;
  logic [AXI_DATA_W-1:0] axi_rdata;
  logic [1:0] axi_rresp;
  logic axi_rlast;

  ath_ctx_restore u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_addr       (start_addr),
      .i_count      (start_count),
      .i_ctx        (start_ctx),
      .i_stop       (stop),
      .o_busy       (busy),
      .o_ev_done    (ev_done),
      .o_ev_error   (ev_error),
      .o_records    (records),
      .o_ray_valid  (ray_valid),
      .i_ray_ready  (ray_ready),
      .o_ray_data   (ray_data),
      .o_axi_arvalid(axi_arvalid),
      .i_axi_arready(axi_arready),
      .o_axi_arid   (axi_arid),
      .o_axi_araddr (axi_araddr),
      .o_axi_arlen  (axi_arlen),
      .o_axi_arsize (axi_arsize),
      .o_axi_arburst(axi_arburst),
      .o_axi_arcache(axi_arcache),
      .o_axi_arprot (axi_arprot),
      .i_axi_rvalid (axi_rvalid),
      .o_axi_rready (axi_rready),
      .i_axi_rid    (axi_rid),
      .i_axi_rdata  (axi_rdata),
      .i_axi_rresp  (axi_rresp),
      .i_axi_rlast  (axi_rlast),
      .o_ev_stray   (ev_stray)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Memory and slave settings
  logic [AXI_DATA_W-1:0] memory[int unsigned];
  bit full_rate;
  int fixed_latency;
  int arready_percent;
  int latency_min;
  int latency_max;
  int gap_percent;
  int sink_percent;
  bit sink_alternate;

  // Restore under test, set before the start pulse
  int unsigned cfg_base;
  int cfg_count;
  int cfg_error_beat;
  logic [1:0] cfg_error_resp;
  bit cfg_more_errors;
  payload_t expected[$];

  // Stop request, fired by the monitor once the conditions hold
  bit stop_armed;
  int stop_after_taken;
  bit stop_needs_offer;
  bit stop_needs_error;
  bit stop_quiet_armed;
  bit stop_quiet_take;

  // Run state
  int cycle;
  int reset_cycles;
  int release_cycle;
  bit running;
  int start_cycle;
  bit end_known;
  int end_cycle;
  end_e end_kind;
  end_e last_end;
  int taken;
  int counted;
  int requested_beats;
  int received_beats;
  int deliverable;
  bit error_seen;
  bit stopped;
  int stop_cycle;
  bit offer_at_stop;
  int due_at_stop;
  int first_take_cycle;
  int last_take_cycle;
  int widest_take_gap;
  int done_pulses;
  int error_pulses;
  int most_outstanding;
  int page_cut_bursts;
  int short_bursts;

  // Stray R beats, sent only while no burst is past its AR handshake
  int stray_r_percent;
  bit stray_r_now;
  bit stray_r_expect;
  int strays_sent;
  int stray_events;
  int cov_stray_idle;
  int cov_stray_with_ar;

  // Slave and sink state
  burst_t bursts[$];
  bit ar_waiting;
  logic [AXI_ADDR_W-1:0] ar_waiting_addr;
  logic [7:0] ar_waiting_len;
  bit offer_waiting;
  payload_t offer_waiting_data;

  // Results
  int checks;
  int failed;

  function automatic void check(bit ok, string message);
    checks++;
    if (!ok) begin
      failed++;
      if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic logic [AXI_DATA_W-1:0] random_beat();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  // Writes count records at base and builds the rays the input should see
  function automatic void fill_memory(int unsigned base, int count, int ctx);
    int unsigned beat_addr;
    logic [AXI_DATA_W-1:0] low;
    logic [AXI_DATA_W-1:0] high;
    logic [AXI_DATA_W-1:0] user_beat;
    payload_t ray;
    memory.delete();
    expected.delete();
    beat_addr = base / BEAT_BYTES;
    for (int record = 0; record < count; record++) begin
      low = random_beat();
      high = random_beat();
      user_beat = random_beat();
      memory[beat_addr] = low;
      memory[beat_addr+1] = high;
      memory[beat_addr+2] = user_beat;
      beat_addr += RECORD_BEATS;
      ray.data = {high, low};
      ray.user = tuser_t'(user_beat[TUSER_W-1:0]);
      ray.user.ctx = CTX_W'(ctx);
      expected.push_back(ray);
    end
  endfunction

  function automatic logic [1:0] response_for(int offset);
    if (offset == cfg_error_beat) return cfg_error_resp;
    if (cfg_more_errors && cfg_error_beat >= 0 && offset > cfg_error_beat && $urandom_range(
            99
        ) < 30)
      return ($urandom_range(1) == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
    return ($urandom_range(9) == 0) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
  endfunction

  function automatic int beats_due();
    int due;
    due = 0;
    foreach (bursts[index]) due += bursts[index].beats;
    if (ar_waiting) due += int'(ar_waiting_len) + 1;
    return due;
  endfunction

  function automatic void clear_run();
    running = 1'b0;
    end_known = 1'b0;
    stopped = 1'b0;
    offer_at_stop = 1'b0;
    error_seen = 1'b0;
    stop_armed = 1'b0;
    stop_needs_error = 1'b0;
    stop_quiet_armed = 1'b0;
    bursts.delete();
    ar_waiting = 1'b0;
    offer_waiting = 1'b0;
  endfunction

  // Output checks against the expected timeline, before this cycle's events
  function automatic void check_timeline();
    if (running && cycle > start_cycle) begin
      check(busy === 1'b1, "o_busy low during a restore");
      check(int'(records) == counted, $sformatf("o_records %0d, expected %0d", records, counted));
      if (end_known && cycle == end_cycle) begin
        check(ev_done === (end_kind == END_DONE), $sformatf("o_ev_done %b at the end", ev_done));
        check(ev_error === (end_kind == END_ERROR), $sformatf("o_ev_error %b at the end", ev_error
              ));
      end else begin
        check(ev_done === 1'b0 && ev_error === 1'b0, "end pulse before the restore could end");
      end
    end else if (!running) begin
      check(busy === 1'b0, "o_busy high while idle");
      check(ev_done === 1'b0 && ev_error === 1'b0, "end pulse while idle");
      check(ray_valid === 1'b0, "ray offered while idle");
      check(axi_arvalid === 1'b0, "ARVALID while idle");
      check(int'(records) == counted, $sformatf(
            "o_records %0d while idle, expected %0d", records, counted));
    end
    if (cycle > release_cycle) check(axi_rready === 1'b1, "RREADY low outside reset");
    // A stop withdraws the ray on offer from the next cycle
    if (stopped && cycle > stop_cycle) begin
      check(ray_valid === 1'b0, "ray offered after the stop");
    end else if (offer_waiting) begin
      check(ray_valid === 1'b1 && ray_data === offer_waiting_data,
            "offered ray dropped or changed");
    end
    if (ar_waiting) begin
      check(axi_arvalid === 1'b1 && axi_araddr === ar_waiting_addr && axi_arlen === ar_waiting_len,
            "AR dropped or changed before ARREADY");
    end
  endfunction

  function automatic void take_ar();
    int unsigned beat_addr;
    int beats;
    int latency;
    beat_addr = axi_araddr / BEAT_BYTES;
    beats = int'(axi_arlen) + 1;
    check(
        axi_arid === '0 && axi_arsize === 3'd4 && axi_arburst === 2'b01 &&
          axi_arcache === 4'b0011 && axi_arprot === 3'b000,
        "AR attributes");
    check(axi_araddr[3:0] === 4'h0, "AR address not beat aligned");
    check(beats <= 16, $sformatf("burst of %0d beats", beats));
    check((beat_addr % PAGE_BEATS) + beats <= PAGE_BEATS, $sformatf(
          "burst at 0x%08x of %0d beats crosses 4 KB", axi_araddr, beats));
    check(beat_addr == cfg_base / BEAT_BYTES + requested_beats, $sformatf(
          "AR at 0x%08x, expected 0x%08x", axi_araddr, cfg_base + BEAT_BYTES * requested_beats));
    check(bursts.size() < AXI_OUTSTANDING, "more than four bursts outstanding");
    check(running, "AR handshake while idle");
    requested_beats += beats;
    check(requested_beats <= RECORD_BEATS * cfg_count, "reads beyond the restore area");
    if (!error_seen && !stopped) begin
      check(requested_beats - RECORD_BEATS * taken <= BUFFER_BEATS,
            "beats requested beyond the buffer room");
    end
    if ((beat_addr + beats) % PAGE_BEATS == 0 && beats < 16) page_cut_bursts++;
    if (beats < 8) short_bursts++;
    latency = full_rate ? fixed_latency : $urandom_range(latency_max, latency_min);
    bursts.push_back('{beat_addr: beat_addr, beats: beats, ready_cycle: cycle + latency});
    if (bursts.size() > most_outstanding) most_outstanding = bursts.size();
  endfunction

  function automatic void take_beat();
    int offset;
    check(bursts.size() != 0, "R beat with no burst outstanding");
    if (bursts.size() == 0) return;
    offset = int'(bursts[0].beat_addr - cfg_base / BEAT_BYTES);
    if (axi_rresp[1]) begin
      if (!error_seen && !stopped) begin
        error_seen  = 1'b1;
        deliverable = offset / RECORD_BEATS;
      end
    end else if (!error_seen && offset == received_beats) begin
      received_beats++;
    end
    bursts[0].beat_addr++;
    bursts[0].beats--;
    if (bursts[0].beats == 0) void'(bursts.pop_front());
  endfunction

  function automatic void take_ray();
    check(running, "ray taken while idle");
    if (last_take_cycle >= 0 && cycle - last_take_cycle > widest_take_gap)
      widest_take_gap = cycle - last_take_cycle;
    if (first_take_cycle < 0) first_take_cycle = cycle;
    last_take_cycle = cycle;
    if (stopped && cycle > stop_cycle) begin
      check(0, "ray taken after the stop");
    end else begin
      check(taken < deliverable, $sformatf("ray %0d taken, only %0d deliverable", taken, deliverable
            ));
      counted++;
    end
    check(RECORD_BEATS * (taken + 1) <= received_beats, $sformatf(
          "ray %0d offered before its beats arrived", taken));
    if (taken < expected.size()) begin
      check(ray_data === expected[taken], $sformatf(
            "ray %0d: got user %h data %h, expected user %h data %h",
            taken,
            ray_data.user,
            ray_data.data,
            expected[taken].user,
            expected[taken].data
            ));
    end
    taken++;
  endfunction

  // The restore ends in the cycle after the last of: the last take, the last due beat, the error
  // beat or the stop
  function automatic void find_end();
    bit nothing_due;
    if (!running || end_known) return;
    nothing_due = (bursts.size() == 0) && !(axi_arvalid && !axi_arready);
    if (stopped) begin
      if (nothing_due) begin
        end_known = 1'b1;
        end_kind  = END_STOP;
      end
    end else if (error_seen) begin
      if (nothing_due && taken == deliverable) begin
        end_known = 1'b1;
        end_kind  = END_ERROR;
      end
    end else if (taken == cfg_count) begin
      end_known = 1'b1;
      end_kind  = END_DONE;
    end
    if (end_known) end_cycle = cycle + 1;
  endfunction

  function automatic void start_run();
    running = 1'b1;
    start_cycle = cycle;
    end_known = 1'b0;
    taken = 0;
    counted = 0;
    requested_beats = 0;
    received_beats = 0;
    deliverable = cfg_count;
    error_seen = 1'b0;
    stopped = 1'b0;
    offer_at_stop = 1'b0;
    due_at_stop = 0;
    first_take_cycle = -1;
    last_take_cycle = -1;
    widest_take_gap = 0;
  endfunction

  // Slave, sink and monitor
  always @(posedge clk) begin
    if (!rst_n) begin
      if (reset_cycles > 0) begin
        check(axi_arvalid === 1'b0 && axi_rready === 1'b0, "AXI valid or ready high in reset");
        check(busy === 1'b0 && ray_valid === 1'b0, "busy or ray valid in reset");
      end
      reset_cycles++;
      clear_run();
      counted = 0;
      release_cycle = cycle + 1;
      axi_rvalid <= 1'b0;
      axi_arready <= 1'b0;
      ray_ready <= 1'b0;
      stop <= 1'b0;
      stray_r_now = 1'b0;
      stray_r_expect = 1'b0;
    end else begin
      bit offered;
      bit stray_next;
      bit arready_next;
      reset_cycles = 0;
      check_timeline();
      check(ev_stray === stray_r_expect, $sformatf("o_ev_stray %b, expected %b", ev_stray,
                                                    stray_r_expect));
      if (ev_stray === 1'b1) stray_events++;
      stray_r_expect = 1'b0;

      // End of the restore
      if (running && end_known && cycle == end_cycle) begin
        running  = 1'b0;
        last_end = end_kind;
        if (ev_done) done_pulses++;
        if (ev_error) error_pulses++;
      end

      // New AR only while the restore still reads
      if (axi_arvalid && !ar_waiting && (stopped || error_seen)) begin
        check(0, "new AR after a stop or an error");
      end

      // Events of this cycle
      if (start) begin
        check(!running, "start while a restore runs");
        start_run();
      end
      if (stop && running) begin
        stopped = 1'b1;
        stop_cycle = cycle;
        offer_at_stop = ray_valid && !ray_ready;
        due_at_stop = beats_due();
      end
      if (axi_arvalid && axi_arready) take_ar();
      if (axi_rvalid && stray_r_now) begin
        check(axi_rready === 1'b1, "stray R beat offered with RREADY low");
        stray_r_expect = 1'b1;
      end else if (axi_rvalid) begin
        check(axi_rready === 1'b1, "R beat offered with RREADY low");
        if (axi_rready) take_beat();
      end
      if (ray_valid && ray_ready) take_ray();
      find_end();

      // AR and ray holding state for the stability checks
      ar_waiting = axi_arvalid && !axi_arready;
      ar_waiting_addr = axi_araddr;
      ar_waiting_len = axi_arlen;
      offer_waiting = ray_valid && !ray_ready;
      offer_waiting_data = ray_data;

      // Read data for the next cycle
      offered = 1'b0;
      if (axi_rvalid && !axi_rready) begin
        offered = 1'b1;
      end else if (bursts.size() != 0 && bursts[0].ready_cycle <= cycle + 1 &&
                   (full_rate || $urandom_range(
              99
          ) >= gap_percent)) begin
        int offset;
        offset = int'(bursts[0].beat_addr - cfg_base / BEAT_BYTES);
        check(memory.exists(bursts[0].beat_addr), $sformatf(
              "read of beat 0x%08x outside the records", bursts[0].beat_addr * BEAT_BYTES));
        axi_rdata <= memory.exists(
            bursts[0].beat_addr
        ) ? memory[bursts[0].beat_addr] : random_beat();
        axi_rresp <= response_for(offset);
        axi_rlast <= (bursts[0].beats == 1);
        axi_rid <= '0;
        offered = 1'b1;
      end
      // A stray beat in the next cycle, possibly the cycle of the first AR handshake
      arready_next = full_rate || ($urandom_range(99) < arready_percent);
      stray_next = 1'b0;
      if (!offered && bursts.size() == 0 && $urandom_range(99) < stray_r_percent) begin
        axi_rdata <= random_beat();
        axi_rresp <= 2'($urandom);
        axi_rlast <= 1'($urandom);
        axi_rid <= 4'($urandom);
        offered = 1'b1;
        stray_next = 1'b1;
        strays_sent++;
        if (!running) cov_stray_idle++;
        if (axi_arvalid && !axi_arready && arready_next) cov_stray_with_ar++;
      end
      stray_r_now = stray_next;
      axi_rvalid  <= offered;
      axi_arready <= arready_next;

      if (sink_alternate) ray_ready <= !ray_ready;
      else ray_ready <= full_rate || ($urandom_range(99) < sink_percent);

      // A ray left waiting now is still on offer in the stop cycle, where the sink holds off
      stop <= 1'b0;
      if (stop_armed && running && !stopped && taken >= stop_after_taken && bursts.size() != 0 &&
          bursts[0].beats > 1 && (!stop_needs_offer || (ray_valid && !ray_ready)) &&
          (!stop_needs_error || error_seen)) begin
        stop <= 1'b1;
        stop_armed = 1'b0;
        if (stop_needs_offer) ray_ready <= 1'b0;
      end
      // Stop with nothing due on the bus and records waiting in the buffer
      if (stop_quiet_armed && running && !stopped && bursts.size() == 0 && !axi_arvalid &&
          ray_valid && cycle > start_cycle + 40) begin
        stop <= 1'b1;
        stop_quiet_armed = 1'b0;
        ray_ready <= stop_quiet_take;
      end
    end
    cycle++;
    if (cycle > WATCHDOG_CYCLES) $fatal(1, "watchdog expired");
  end

  // Settings
  task automatic set_random(int arready, int latency_low, int latency_high, int gaps, int sink);
    full_rate = 1'b0;
    sink_alternate = 1'b0;
    arready_percent = arready;
    latency_min = latency_low;
    latency_max = latency_high;
    gap_percent = gaps;
    sink_percent = sink;
  endtask

  task automatic set_full_rate(int latency);
    full_rate = 1'b1;
    sink_alternate = 1'b0;
    fixed_latency = latency;
  endtask

  task automatic do_reset(int length);
    @(negedge clk);
    rst_n = 1'b0;
    start = 1'b0;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic begin_restore(int unsigned base, int count, int ctx, int error_beat = -1,
                               logic [1:0] error_resp = AXI_RESP_SLVERR, bit more_errors = 0);
    fill_memory(base, count, ctx);
    @(negedge clk);
    cfg_base = base;
    cfg_count = count;
    cfg_error_beat = error_beat;
    cfg_error_resp = error_resp;
    cfg_more_errors = more_errors;
    start = 1'b1;
    start_addr = base;
    start_count = RECORD_COUNT_W'(count);
    start_ctx = CTX_W'(ctx);
    @(negedge clk);
    start = 1'b0;
    start_addr = $urandom;
    start_count = RECORD_COUNT_W'($urandom);
    start_ctx = CTX_W'($urandom);
  endtask

  task automatic wait_end(string name);
    int waited;
    waited = 0;
    while ((running || start) && waited < RUN_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    check(!running, $sformatf("%s: restore did not end within %0d cycles", name, RUN_TIMEOUT));
    @(negedge clk);
  endtask

  // One restore that should complete
  task automatic run_clean(string name, int unsigned base, int count, int ctx);
    int done_before;
    done_before = done_pulses;
    begin_restore(base, count, ctx);
    wait_end(name);
    check(last_end == END_DONE && done_pulses == done_before + 1, $sformatf(
          "%s: no RESTORE_DONE", name));
    check(taken == count && counted == count && int'(records) == count, $sformatf(
          "%s: %0d rays taken, o_records %0d, expected %0d", name, taken, records, count));
    $display("%s: %0d records at 0x%08x, context %0d, ended in %0d cycles", name, count, base, ctx,
             end_cycle - start_cycle);
  endtask

  // One restore with an error response on the given beat
  task automatic run_error(string name, int unsigned base, int count, int error_beat,
                           logic [1:0] resp, bit more_errors, bit verbose = 1);
    int error_before;
    int done_before;
    error_before = error_pulses;
    done_before  = done_pulses;
    begin_restore(base, count, $urandom_range(N_CTX - 1), error_beat, resp, more_errors);
    wait_end(name);
    check(last_end == END_ERROR && error_pulses == error_before + 1 && done_pulses == done_before,
          $sformatf("%s: expected one RESTORE_ERROR and no RESTORE_DONE", name));
    check(taken == error_beat / RECORD_BEATS && int'(records) == error_beat / RECORD_BEATS,
          $sformatf(
          "%s: %0d rays taken, o_records %0d, expected %0d",
          name,
          taken,
          records,
          error_beat / RECORD_BEATS
          ));
    check(bursts.size() == 0, $sformatf("%s: beats still due at the end", name));
    if (verbose) begin
      $display("%s: error on beat %0d of %0d, %0d records delivered", name, error_beat,
               RECORD_BEATS * count, taken);
    end
  endtask

  // One restore stopped with bursts outstanding
  task automatic run_stop(string name, int unsigned base, int count, int after, bit with_offer,
                          int error_beat = -1);
    int error_before;
    int done_before;
    int taken_at_stop;
    error_before = error_pulses;
    done_before = done_pulses;
    stop_after_taken = after;
    stop_needs_offer = with_offer;
    stop_needs_error = (error_beat >= 0);
    stop_armed = 1'b1;
    begin_restore(base, count, $urandom_range(N_CTX - 1), error_beat);
    wait_end(name);
    taken_at_stop = counted;
    check(last_end == END_STOP && error_pulses == error_before && done_pulses == done_before,
          $sformatf("%s: a stopped restore pulsed done or error", name));
    check(due_at_stop > 0, $sformatf("%s: no beat was due at the stop", name));
    check(!with_offer || offer_at_stop, $sformatf("%s: no ray on offer at the stop", name));
    check(taken == counted, $sformatf("%s: %0d rays taken, %0d counted", name, taken, counted));
    check(int'(records) == taken_at_stop, $sformatf(
          "%s: o_records %0d, expected %0d", name, records, taken_at_stop));
    check(bursts.size() == 0 && !axi_arvalid, $sformatf("%s: beats still due at the end", name));
    $display("%s: stopped after %0d records with %0d beats due, %0d cycles to idle", name,
             taken_at_stop, due_at_stop, end_cycle - stop_cycle);
  endtask

  // Stop once every requested beat has arrived, with the input holding the records off or taking
  // one in the stop cycle. Either way the restore ends stopped in the cycle after the stop.
  task automatic run_stop_quiet(string name, int unsigned base, bit take_in_stop);
    int error_before;
    int done_before;
    error_before = error_pulses;
    done_before = done_pulses;
    set_random(100, 1, 3, 0, 0);
    stop_quiet_take = take_in_stop;
    begin_restore(base, 40, $urandom_range(N_CTX - 1));
    stop_quiet_armed = 1'b1;
    while (!stopped && running) @(negedge clk);
    check(stopped && due_at_stop == 0, $sformatf("%s: stopped with %0d beats due", name,
                                                 due_at_stop));
    check(take_in_stop || offer_at_stop, $sformatf("%s: no ray on offer at the stop", name));
    sink_percent = 100;
    wait_end(name);
    check(last_end == END_STOP && error_pulses == error_before && done_pulses == done_before,
          $sformatf("%s: a stopped restore pulsed done or error", name));
    check(int'(records) == counted && counted == int'(take_in_stop), $sformatf(
          "%s: o_records %0d, %0d counted, expected %0d", name, records, counted, int'(take_in_stop)
          ));
    check(end_cycle == stop_cycle + 1, $sformatf(
          "%s: ended in cycle %0d, stop in %0d, last take in %0d", name, end_cycle, stop_cycle,
          last_take_cycle));
    check(bursts.size() == 0 && !axi_arvalid, $sformatf("%s: nothing due at the end", name));
    $display("%s: %0d records taken, ended %0d cycles after the stop", name, taken,
             end_cycle - stop_cycle);
  endtask

  // Full-rate read with the input taking every ray at once
  task automatic run_throughput(int latency, int count, bit must_hold, bit alternate, bit report);
    int cycles;
    string mode;
    set_full_rate(latency);
    sink_alternate = alternate;
    run_clean($sformatf("full rate, latency %0d", latency), 32'h0010_0000 + 32'($urandom_range(255
              )) * 16, count, 1);
    cycles = last_take_cycle - first_take_cycle;
    mode   = alternate ? "input ready every other cycle" : "input always ready";
    if (must_hold) begin
      // An input that is ready every other cycle takes records two and four cycles apart
      check(widest_take_gap <= RECORD_BEATS + int'(alternate), $sformatf(
            "latency %0d: %0d cycles between two records", latency, widest_take_gap));
      check(end_cycle - start_cycle <= RECORD_BEATS * count + latency + STARTUP_CYCLES, $sformatf(
            "latency %0d: %0d records took %0d cycles", latency, count, end_cycle - start_cycle));
    end
    $display(
        "%srestore full rate, latency %0d, %s: %0d records in %0d cycles, %.3f cycles per record",
        report ? "MEASURE " : "", latency, mode, count, end_cycle - start_cycle,
        real'(cycles) / real'(count - 1));
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    start = 1'b0;
    start_addr = '0;
    start_count = '0;
    start_ctx = '0;
    stop = 1'b0;
    ray_ready = 1'b0;
    axi_arready = 1'b0;
    axi_rvalid = 1'b0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 1'b0;
    axi_rid = '0;
    cycle = 0;
    reset_cycles = 0;
    release_cycle = 0;
    counted = 0;
    checks = 0;
    failed = 0;
    done_pulses = 0;
    error_pulses = 0;
    stray_r_percent = 0;
    stray_r_now = 1'b0;
    stray_r_expect = 1'b0;
    strays_sent = 0;
    stray_events = 0;
    cov_stray_idle = 0;
    cov_stray_with_ar = 0;
    most_outstanding = 0;
    page_cut_bursts = 0;
    short_bursts = 0;
    clear_run();
    set_random(70, 1, 12, 20, 70);
    do_reset(4);

    // Empty and single-record restores
    run_clean("count 0", 32'h0000_1000, 0, 2);
    check(end_cycle == start_cycle + 1, "count 0 must end in the cycle after the start");
    run_clean("count 1", 32'h0000_2000, 1, 3);
    run_clean("count 2", 32'h0000_3010, 2, 0);

    // Random readiness
    set_random(60, 1, 20, 25, 60);
    run_clean("random", 32'h0004_0000, 300, 1);
    set_random(30, 1, 30, 50, 95);
    run_clean("slow memory", 32'h0005_0100, 200, 2);
    set_random(90, 1, 6, 5, 10);
    run_clean("slow input", 32'h0006_0200, 200, 3);

    // Records and bursts meeting 4 KB boundaries
    set_random(80, 1, 8, 10, 80);
    run_clean("4 KB boundary", 32'h0000_0FE0, 250, 2);
    run_clean("4 KB boundary, high address", 32'hFFF0_1FD0, 180, 1);
    check(page_cut_bursts > 0, "no burst was cut at a 4 KB boundary");

    // Full rate
    for (int latency = 1; latency <= SWEEP_LATENCY; latency++) begin
      run_throughput(latency, 300, latency <= FULL_RATE_LATENCY, 0,
                     latency == 4 || latency == FULL_RATE_LATENCY);
    end
    run_throughput(4, 300, 1, 1, 1);

    // Error responses
    set_random(70, 1, 12, 20, 70);
    run_error("error on a middle beat", 32'h0007_0000, 100, 3 * 40 + 1, AXI_RESP_SLVERR, 0);
    run_clean("restore after an error", 32'h0007_4000, 60, 2);
    run_error("error on the first beat", 32'h0008_0000, 50, 0, AXI_RESP_DECERR, 0);
    run_error("error on a last beat, more errors after", 32'h0008_8000, 90, 3 * 70 + 2,
              AXI_RESP_SLVERR, 1);
    run_error("error on the last beat of the restore", 32'h0008_c000, 20, 3 * 20 - 1,
              AXI_RESP_DECERR, 0);
    set_random(90, 1, 4, 0, 3);
    run_error("error with records waiting", 32'h0008_e000, 40, 3 * 14 + 1, AXI_RESP_SLVERR, 0);

    // Every error beat position against the burst requests at full rate
    set_full_rate(3);
    for (int beat = 24; beat < 72; beat++) begin
      run_error($sformatf("error on beat %0d at full rate", beat), 32'h0009_0000, 30, beat,
                AXI_RESP_SLVERR, 0, 0);
    end
    run_error("error at full rate", 32'h0009_0000, 120, 3 * 77, AXI_RESP_SLVERR, 1);
    set_random(70, 1, 12, 20, 70);
    run_clean("restore after errors", 32'h0009_4000, 80, 0);

    // Stops
    set_random(70, 10, 30, 10, 30);
    run_stop("stop with a ray on offer", 32'h000a_0000, 200, 20, 1);
    run_clean("restore after a stop", 32'h000a_8000, 70, 3);
    set_random(90, 20, 40, 0, 90);
    run_stop("stop with bursts outstanding", 32'h000b_0000, 200, 0, 0);
    set_random(70, 1, 12, 20, 70);
    run_clean("restore after a second stop", 32'h000b_8000, 70, 1);
    // The input holds the first record off, and the error on the first beat of the second burst
    // leaves seven beats due behind it, so the stop always finds an error drain to interrupt
    set_random(100, 20, 30, 0, 0);
    run_stop("stop while an error drains", 32'h000b_c000, 100, 0, 1, 3 * 5 + 1);
    set_random(70, 1, 12, 20, 70);
    run_clean("restore after a stop on an error", 32'h000b_e000, 40, 2);

    run_stop_quiet("stop with nothing due, ray withdrawn", 32'h000b_f000, 1'b0);
    run_stop_quiet("stop with nothing due, ray taken in the stop cycle", 32'h000b_f800, 1'b1);
    set_random(70, 1, 12, 20, 70);
    run_clean("restore after a stop with nothing due", 32'h000b_fc00, 30, 1);

    // Stray beats between and around bursts, each taken and ignored
    stray_r_percent = 40;
    set_random(40, 2, 14, 20, 70);
    repeat (30) @(negedge clk);
    run_clean("stray beats, random", 32'h000d_0000, 150, 1);
    set_random(10, 1, 3, 0, 100);
    run_clean("stray beats, slow AR", 32'h000d_4000, 60, 2);
    set_random(70, 1, 12, 20, 70);
    run_error("stray beats, error response", 32'h000d_8000, 80, 3 * 30 + 2, AXI_RESP_SLVERR, 0);
    run_stop("stray beats, stop", 32'h000d_c000, 120, 10, 0);

    // Some seeds send few strays or none in an AR handshake cycle, so run on until both show
    for (int extra = 0; extra < 8 && (cov_stray_with_ar == 0 || strays_sent <= 30); extra++) begin
      set_random(40, 2, 14, 20, 70);
      run_clean("stray beats, more", 32'h000e_0000 + 32'(extra) * 32'h1000, 60, extra % N_CTX);
    end
    stray_r_percent = 0;
    repeat (4) @(negedge clk);
    check(stray_events == strays_sent && strays_sent > 30, $sformatf(
          "%0d stray events for %0d stray beats", stray_events, strays_sent));
    check(cov_stray_idle > 0 && cov_stray_with_ar > 0, $sformatf(
          "stray beats while idle %0d, in the cycle of an AR handshake %0d", cov_stray_idle,
          cov_stray_with_ar));
    $display("stray beats: %0d, %0d while idle, %0d in the cycle of an AR handshake", strays_sent,
             cov_stray_idle, cov_stray_with_ar);

    // Reset in the middle of a restore
    begin_restore(32'h000c_0000, 200, 2);
    while (taken < 30 || bursts.size() == 0) @(negedge clk);
    do_reset(3);
    check(records === '0 && busy === 1'b0, "o_records and o_busy after reset");
    run_clean("restore after reset", 32'h000c_8000, 90, 0);

    repeat (10) @(negedge clk);
    check(most_outstanding >= 2, $sformatf("at most %0d bursts were outstanding", most_outstanding
          ));
    check(short_bursts > 0, "no burst shorter than eight beats");
    $display("bursts: up to %0d outstanding, %0d cut at 4 KB, %0d shorter than eight beats",
             most_outstanding, page_cut_bursts, short_bursts);
    $display("ath_ctx_restore: %0d checks, %0d failed", checks, failed);
    if (failed != 0) $fatal(1, "ath_ctx_restore unit test failed");
    $display("PASS tb_ath_ctx_restore");
    $finish;
  end

endmodule
