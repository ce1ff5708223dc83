// Unit testbench for the save writer, with its own AXI4 write slave and memory image
module tb_ath_ctx_save;
  import ath_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 4_000_000;
  localparam int unsigned SAVE_TIMEOUT = 500_000;
  localparam int unsigned PAGE_BEATS = AXI_PAGE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned PAD_W = AXI_DATA_W - TUSER_W;

  // Writer issue latency. A ray taken in cycle c raises the open beat count in cycle c + 1, where
  // the issue decision is made, and the AW register offers the burst in cycle c + 2.
  localparam int ISSUE_LATENCY = 2;

  logic clk;
  logic rst_n;

  // Control
  logic start;
  logic [AXI_ADDR_W-1:0] addr;
  logic drained;
  logic idle;
  logic error;
  logic failed_out;
  logic [RECORD_COUNT_W-1:0] records;
  logic ev_saved;
  logic ev_stray;

  // Rays
  logic ray_valid;
  logic ray_ready;
  payload_t ray_data;

  // AXI4 write
  logic axi_awvalid;
  logic axi_awready;
  logic [AXI_ID_W-1:0] axi_awid;
  logic [AXI_ADDR_W-1:0] axi_awaddr;
  logic [7:0] axi_awlen;
  logic [2:0] axi_awsize;
  logic [1:0] axi_awburst;
  logic [3:0] axi_awcache;
  logic [2:0] axi_awprot;
  logic axi_wvalid;
  logic axi_wready;
  logic [AXI_DATA_W-1:0] axi_wdata;
  logic [AXI_STRB_W-1:0] axi_wstrb;
  logic axi_wlast;
  logic axi_bvalid;
  logic axi_bready;
  logic [AXI_ID_W-1:0] axi_bid;
  logic [1:0] axi_bresp;

  ath_ctx_save u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_start      (start),
      .i_addr       (addr),
      .i_drained    (drained),
      .o_idle       (idle),
      .o_error      (error),
      .o_failed     (failed_out),
      .o_records    (records),
      .o_ev_saved   (ev_saved),
      .i_ray_valid  (ray_valid),
      .o_ray_ready  (ray_ready),
      .i_ray_data   (ray_data),
      .o_axi_awvalid(axi_awvalid),
      .i_axi_awready(axi_awready),
      .o_axi_awid   (axi_awid),
      .o_axi_awaddr (axi_awaddr),
      .o_axi_awlen  (axi_awlen),
      .o_axi_awsize (axi_awsize),
      .o_axi_awburst(axi_awburst),
      .o_axi_awcache(axi_awcache),
      .o_axi_awprot (axi_awprot),
      .o_axi_wvalid (axi_wvalid),
      .i_axi_wready (axi_wready),
      .o_axi_wdata  (axi_wdata),
      .o_axi_wstrb  (axi_wstrb),
      .o_axi_wlast  (axi_wlast),
      .i_axi_bvalid (axi_bvalid),
      .o_axi_bready (axi_bready),
      .i_axi_bid    (axi_bid),
      .i_axi_bresp  (axi_bresp),
      .o_ev_stray   (ev_stray)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_ath_ctx_save: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Results
  int passed = 0;
  int failed = 0;
  int errors = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= 30) $display("FAIL at cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_true(input bit ok, input string what);
    if (!ok) fail(what);
  endtask

  // ---------------------------------------------------------------------------------------------
  // Stimulus settings
  // ---------------------------------------------------------------------------------------------
  int aw_ready_pct = 100;
  int w_ready_pct = 100;
  int b_latency_min = 0;
  int b_latency_max = 0;
  int ray_valid_pct = 100;
  bit drained_in_gaps = 1'b0;
  int error_burst = -1;
  logic [1:0] error_resp = AXI_RESP_SLVERR;
  bit error_when_full = 1'b0;  // hold the error response until four bursts are outstanding
  int w_stall_cycles = 0;  // WREADY low this long from the error response
  bit end_drained = 1'b0;
  bit aw_hold_to_error = 1'b0;  // AWREADY low from the first AW handshake to the error response
  int stray_b_pct = 0;  // chance per cycle of a stray B while no response is due

  // ---------------------------------------------------------------------------------------------
  // Slave and scoreboard state of the current save
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int len;
    int offer_cycle;
    bit taken;
    bit w_done;
    bit b_scheduled;
    int b_due;
    logic [1:0] resp;
  } burst_t;

  payload_t src_q[$];
  bit ray_taken = 1'b0;
  payload_t accepted[$];
  int take_cycles[$];
  burst_t bursts[$];
  logic [31:0] base = '0;
  logic [31:0] running_addr = '0;
  int w_burst = 0;
  int w_beat = 0;
  int b_next = 0;
  int outstanding = 0;
  int max_outstanding = 0;
  bit aw_waiting = 1'b0;
  bit w_waiting = 1'b0;
  logic [AXI_DATA_W-1:0] w_held_data;
  bit w_held_last;
  int unsigned write_count[int unsigned];
  int writes = 0;
  int ends_written = 0;
  bit model_failed = 1'b0;
  int error_cycle = -1;
  int error_outstanding = 0;
  int error_w_pending = 0;
  bit error_aw_waiting = 1'b0;
  int error_pulses = 0;
  int ev_saved_count = 0;
  int rays_after_error = 0;
  int expect_records = 0;
  bit expect_ev_saved = 1'b0;
  bit drained_prev = 1'b0;
  int w_hold_until = 0;
  bit save_done = 1'b0;
  int reset_cycles = 0;
  int run_cycles = 0;
  int short_bursts = 0;
  int page_cut_bursts = 0;

  // Issue timing of full bursts
  bit writer_free;
  bit writer_free_prev = 1'b0;
  int last_free_cycle = -1;
  int prompt_bursts = 0;

  // Throughput figures
  int take_count = 0;
  int first_take = -1;
  int last_take = -1;
  int max_take_gap = 0;
  int first_w = -1;
  int last_w = -1;
  int w_transfers = 0;

  // Coverage over the whole run
  int cov_max_outstanding = 0;
  int cov_short_mid_save = 0;
  int cov_page_cuts = 0;
  int cov_aw_waiting_at_error = 0;
  int cov_w_pending_at_error = 0;
  int cov_exokay = 0;
  int cov_w_before_aw_taken = 0;
  int cov_held_bursts = 0;
  int cov_error_meets_drain = 0;

  // Stray B responses
  bit stray_b_now = 1'b0;
  bit expect_ev_stray = 1'b0;
  int strays_sent = 0;
  int stray_events = 0;
  int cov_stray_idle = 0;
  int cov_stray_aw_only = 0;
  int cov_stray_w_only = 0;
  int cov_stray_slverr = 0;

  function automatic logic [AXI_DATA_W-1:0] record_beat(input payload_t ray, input int beat);
    case (beat)
      0: return ray.data[AXI_DATA_W-1:0];
      1: return ray.data[TDATA_W-1:AXI_DATA_W];
      default: return {PAD_W'(0), ray.user};
    endcase
  endfunction

  function automatic int page_room(input logic [31:0] a);
    return PAGE_BEATS - int'(a[11:4]);
  endfunction

  function automatic int burst_cut(input logic [31:0] a);
    return (page_room(a) < AXI_BURST_MAX) ? page_room(a) : AXI_BURST_MAX;
  endfunction

  function automatic payload_t random_ray();
    return payload_t'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    });
  endfunction

  // A response is due for the oldest burst without one once both its AW and its last W beat
  // have been taken in an earlier cycle
  function automatic bit b_due();
    return b_next < bursts.size() && bursts[b_next].taken && bursts[b_next].w_done;
  endfunction

  function automatic int w_pending_count();
    int n = 0;
    foreach (bursts[i]) if (!bursts[i].w_done) n++;
    return n;
  endfunction

  // A full burst is due ISSUE_LATENCY cycles after the ray holding its last beat is taken, and no
  // earlier than one cycle after the previous AW. Its AW must then come one cycle after the first
  // cycle, from one before the due cycle on, in which the writer is free to issue.
  task automatic check_issue_time(input burst_t b);
    int last_beat;
    int record;
    int due;
    last_beat = int'((b.addr - base) / AXI_BEAT_BYTES) + b.len - 1;
    record = last_beat / RECORD_BEATS;
    if (record >= take_cycles.size()) begin
      fail($sformatf("full burst at %h offered before record %0d was taken", b.addr, record));
      return;
    end
    due = take_cycles[record] + ISSUE_LATENCY;
    if (bursts.size() != 0 && bursts[$].offer_cycle + 1 > due) due = bursts[$].offer_cycle + 1;
    expect_true(cycle >= due, $sformatf(
                "full burst at %h offered in cycle %0d, due in cycle %0d", b.addr, cycle, due));
    expect_true(last_free_cycle < due - 1, $sformatf(
                "full burst at %h offered in cycle %0d, due in cycle %0d, writer free in cycle %0d",
                b.addr,
                cycle,
                due,
                last_free_cycle
                ));
    if (cycle == due) prompt_bursts++;
    else cov_held_bursts++;
  endtask

  task automatic clear_save_model();
    accepted.delete();
    take_cycles.delete();
    bursts.delete();
    write_count.delete();
    w_burst = 0;
    w_beat = 0;
    b_next = 0;
    outstanding = 0;
    max_outstanding = 0;
    aw_waiting = 1'b0;
    w_waiting = 1'b0;
    writes = 0;
    ends_written = 0;
    model_failed = 1'b0;
    error_cycle = -1;
    error_outstanding = 0;
    error_w_pending = 0;
    error_aw_waiting = 1'b0;
    error_pulses = 0;
    ev_saved_count = 0;
    rays_after_error = 0;
    short_bursts = 0;
    page_cut_bursts = 0;
    prompt_bursts = 0;
    take_count = 0;
    first_take = -1;
    last_take = -1;
    max_take_gap = 0;
    first_w = -1;
    last_w = -1;
    w_transfers = 0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Monitor, slave and scoreboard. Samples every rising edge, checks, then steps the model.
  // ---------------------------------------------------------------------------------------------
  always @(posedge clk) begin
    if (!rst_n) begin
      // The reset is synchronous, so outputs are checked from the second reset edge on
      if (reset_cycles > 0) begin
        expect_true(axi_awvalid === 1'b0 && axi_wvalid === 1'b0, "AWVALID and WVALID low in reset");
        expect_true(axi_bready === 1'b0 && ray_ready === 1'b0, "BREADY and ray ready low in reset");
        expect_true(error === 1'b0 && ev_saved === 1'b0, "no event in reset");
      end
      reset_cycles++;
      run_cycles = 0;
      clear_save_model();
      expect_records = 0;
      expect_ev_saved = 1'b0;
      expect_ev_stray = 1'b0;
      ray_taken = 1'b0;
      writer_free_prev = 1'b0;
    end else begin
      int next_records;
      bit next_ev_saved;
      bit failed_before;
      reset_cycles  = 0;
      next_records  = expect_records;
      next_ev_saved = 1'b0;
      failed_before = model_failed;

      // Registered outputs against the model of the previous cycle
      expect_true(records === RECORD_COUNT_W'(expect_records), $sformatf(
                  "SAVE_RECORDS %0d, expected %0d", records, expect_records));
      expect_true(ev_saved === expect_ev_saved, $sformatf(
                  "o_ev_saved %b, expected %b", ev_saved, expect_ev_saved));
      if (ev_saved === 1'b1) ev_saved_count++;
      expect_true(ev_stray === expect_ev_stray, $sformatf(
                  "o_ev_stray %b, expected %b", ev_stray, expect_ev_stray));
      if (ev_stray === 1'b1) stray_events++;
      expect_ev_stray = 1'b0;

      // Idle only when nothing is due
      if (idle === 1'b1) begin
        expect_true(outstanding == 0 && b_next == bursts.size(), $sformatf(
                    "o_idle with %0d bursts outstanding", outstanding));
        expect_true(w_pending_count() == 0 && !axi_awvalid && !axi_wvalid,
                    "o_idle with an AW or W beat pending");
        if (!model_failed) begin
          expect_true(writes == RECORD_BEATS * accepted.size(), $sformatf(
                      "o_idle with %0d of %0d beats written", writes, RECORD_BEATS * accepted.size()
                      ));
        end
      end
      if (failed_before) begin
        expect_true(ray_ready === 1'b1, "rays are taken after a write error");
      end

      // Save start
      // The failed flag of the previous save still shows in the start cycle
      if (start) begin
        expect_true(idle === 1'b1, "testbench starts a save only when the writer is idle");
        clear_save_model();
        model_failed = failed_before;
        base = addr;
        running_addr = addr;
        next_records = 0;
      end

      // AW channel
      if (axi_awvalid) begin
        if (!aw_waiting) begin
          burst_t b;
          b.addr = axi_awaddr;
          b.len = int'(axi_awlen) + 1;
          b.offer_cycle = cycle;
          b.taken = 1'b0;
          b.w_done = 1'b0;
          b.b_scheduled = 1'b0;
          b.b_due = 0;
          b.resp = AXI_RESP_OKAY;
          expect_true(
              axi_awid === '0 && axi_awsize === AXI_SIZE_BEAT &&
                          axi_awburst === AXI_BURST_INCR && axi_awcache === AXI_CACHE_MODIFIABLE &&
                          axi_awprot === AXI_PROT_DATA,
              "AW attributes");
          expect_true(axi_awlen < AXI_BURST_MAX, $sformatf("AWLEN %0d", axi_awlen));
          expect_true(int'(axi_awaddr[11:4]) + b.len <= PAGE_BEATS, $sformatf(
                      "burst at %h of %0d beats crosses 4 KB", axi_awaddr, b.len));
          expect_true(axi_awaddr === running_addr, $sformatf(
                      "burst at %h, expected %h", axi_awaddr, running_addr));
          expect_true(error_cycle < 0, "no new AW after the error response");
          if (b.len < burst_cut(b.addr)) begin
            expect_true(drained_prev, $sformatf(
                        "short burst of %0d beats at %h while not drained", b.len, b.addr));
            short_bursts++;
            if (!end_drained) cov_short_mid_save++;
          end
          if (b.len == page_room(b.addr) && b.len < AXI_BURST_MAX) begin
            page_cut_bursts++;
            cov_page_cuts++;
          end
          if (b.len == burst_cut(b.addr) && error_cycle < 0 && !failed_before) begin
            check_issue_time(b);
          end
          running_addr = running_addr + 32'(AXI_BEAT_BYTES * b.len);
          bursts.push_back(b);
        end else begin
          expect_true(axi_awaddr === bursts[$].addr && int'(axi_awlen) + 1 == bursts[$].len,
                      "AW stable while not taken");
        end
        if (axi_awready) begin
          bursts[$].taken = 1'b1;
          outstanding++;
          if (outstanding > max_outstanding) max_outstanding = outstanding;
          if (outstanding > cov_max_outstanding) cov_max_outstanding = outstanding;
          expect_true(outstanding <= AXI_OUTSTANDING, $sformatf(
                      "%0d bursts outstanding", outstanding));
          aw_waiting = 1'b0;
        end else begin
          aw_waiting = 1'b1;
        end
      end else begin
        expect_true(!aw_waiting, "AWVALID dropped before AWREADY");
        aw_waiting = 1'b0;
      end

      // W channel
      if (w_beat != 0) begin
        expect_true(axi_wvalid === 1'b1, "WVALID dropped inside a burst");
      end
      if (w_waiting) begin
        expect_true(axi_wvalid === 1'b1 && axi_wdata === w_held_data && axi_wlast === w_held_last,
                    "W stable while not taken");
      end
      w_waiting = 1'b0;
      if (axi_wvalid) begin
        expect_true(axi_wstrb === '1, "WSTRB all ones");
        if (w_burst >= bursts.size()) begin
          fail("W beat offered before its AW");
        end else begin
          if (!bursts[w_burst].taken) cov_w_before_aw_taken++;
          if (axi_wready) begin
            logic [31:0] a;
            logic [31:0] offset;
            int n;
            int k;
            a = bursts[w_burst].addr + 32'(AXI_BEAT_BYTES * w_beat);
            expect_true(axi_wlast === (w_beat == bursts[w_burst].len - 1), $sformatf(
                        "WLAST %b on beat %0d of %0d", axi_wlast, w_beat, bursts[w_burst].len));
            offset = a - base;
            n = int'(offset / RECORD_BYTES);
            k = int'((offset % RECORD_BYTES) / AXI_BEAT_BYTES);
            if (n >= accepted.size()) begin
              fail($sformatf(
                   "beat at %h belongs to record %0d, only %0d rays taken", a, n, accepted.size()));
            end else begin
              expect_true(axi_wdata === record_beat(accepted[n], k), $sformatf(
                          "record %0d beat %0d: %h, expected %h",
                          n,
                          k,
                          axi_wdata,
                          record_beat(
                              accepted[n], k
                          )
                          ));
            end
            if (write_count.exists(a)) fail($sformatf("address %h written twice", a));
            write_count[a] = 1;
            writes++;
            if (k == RECORD_BEATS - 1) begin
              next_ev_saved = 1'b1;
              ends_written++;
            end
            if (first_w < 0) first_w = cycle;
            last_w = cycle;
            w_transfers++;
            if (axi_wlast === 1'b1) begin
              bursts[w_burst].w_done = 1'b1;
              w_burst++;
              w_beat = 0;
            end else begin
              w_beat++;
            end
          end else begin
            w_waiting   = 1'b1;
            w_held_data = axi_wdata;
            w_held_last = axi_wlast;
          end
        end
      end

      // Whether the writer could issue a burst in this cycle
      writer_free = !failed_before && !(axi_bvalid && axi_bready && !stray_b_now && axi_bresp[1]) &&
          (!axi_awvalid || axi_awready) && (bursts.size() - b_next < AXI_OUTSTANDING);

      // B channel. BREADY is a flip-flop, so it rises one cycle after the reset.
      if (run_cycles > 0) expect_true(axi_bready === 1'b1, "BREADY high outside reset");
      run_cycles++;
      if (axi_bvalid && axi_bready && stray_b_now) begin
        // Taken and ignored: no burst retires, no error, no record
        expect_true(error === 1'b0, "o_error from a stray response");
        expect_ev_stray = 1'b1;
        if (outstanding == 0 && w_burst >= bursts.size()) cov_stray_idle++;
        if (b_next < bursts.size() && bursts[b_next].taken && !bursts[b_next].w_done)
          cov_stray_aw_only++;
        if (b_next < bursts.size() && !bursts[b_next].taken && bursts[b_next].w_done)
          cov_stray_w_only++;
        if (axi_bresp[1]) cov_stray_slverr++;
      end else if (axi_bvalid && axi_bready) begin
        burst_t b;
        b = bursts[b_next];
        outstanding--;
        if (b.resp[1] && error_cycle < 0) begin
          error_cycle = cycle;
          error_outstanding = outstanding + 1;
          error_w_pending = w_pending_count();
          error_aw_waiting = aw_waiting;
          // Drained with beats in no burst yet: the final short burst is due in this very cycle
          if (drained &&
              RECORD_BEATS * accepted.size() > int'((running_addr - base) / AXI_BEAT_BYTES))
            cov_error_meets_drain++;
          if (error_w_pending != 0) cov_w_pending_at_error++;
          if (error_aw_waiting) cov_aw_waiting_at_error++;
          model_failed = 1'b1;
          expect_true(error === 1'b1, "o_error with the first error response");
        end else begin
          expect_true(error === 1'b0, "o_error only on the first error response");
          if (!b.resp[1] && error_cycle < 0) begin
            next_records = int'((b.addr + 32'(AXI_BEAT_BYTES * b.len) - base) / RECORD_BYTES);
          end
        end
        if (b.resp == AXI_RESP_EXOKAY) cov_exokay++;
        b_next++;
      end else begin
        expect_true(error === 1'b0, "o_error without a response");
      end
      if (error === 1'b1) error_pulses++;
      expect_true(failed_out === model_failed, $sformatf(
                  "o_failed %b, expected %b", failed_out, model_failed));

      // Ray input
      if (ray_valid && ray_ready) begin
        accepted.push_back(ray_data);
        take_cycles.push_back(cycle);
        ray_taken = 1'b1;
        if (model_failed) rays_after_error++;
        if (first_take >= 0 && cycle - last_take > max_take_gap && take_count >= 24) begin
          max_take_gap = cycle - last_take;
        end
        if (first_take < 0) first_take = cycle;
        last_take = cycle;
        take_count++;
      end

      // Responses are scheduled once the burst's AW and last W beat are both in
      foreach (bursts[i]) begin
        if (bursts[i].taken && bursts[i].w_done && !bursts[i].b_scheduled) begin
          if (i == error_burst) begin
            if (!error_when_full || (outstanding == AXI_OUTSTANDING && b_next == i)) begin
              bursts[i].b_scheduled = 1'b1;
              bursts[i].b_due = cycle +
                  (error_when_full ? 1 : $urandom_range(b_latency_min, b_latency_max));
              bursts[i].resp = error_resp;
              w_hold_until = cycle + 1 + w_stall_cycles;
            end
          end else begin
            bursts[i].b_scheduled = 1'b1;
            bursts[i].b_due = cycle + $urandom_range(b_latency_min, b_latency_max);
            bursts[i].resp = ($urandom_range(0, 3) == 0) ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
          end
        end
      end

      if (end_drained && drained && idle && src_q.size() == 0 && !ray_valid) save_done = 1'b1;
      drained_prev = drained;
      if (writer_free_prev) last_free_cycle = cycle - 1;
      writer_free_prev = writer_free;
      expect_records = next_records;
      expect_ev_saved = next_ev_saved;
      if (start) model_failed = 1'b0;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Drivers. Inputs change at the falling edge.
  // ---------------------------------------------------------------------------------------------
  always @(negedge clk) begin
    if (!rst_n) begin
      ray_valid = 1'b0;
      drained = 1'b0;
      axi_bvalid = 1'b0;
      stray_b_now = 1'b0;
      axi_awready = 1'($urandom);
      axi_wready = 1'($urandom);
    end else begin
      // Ray source: data is held until taken
      if (ray_taken) begin
        ray_valid = 1'b0;
        ray_taken = 1'b0;
      end
      if (!ray_valid && src_q.size() != 0 && $urandom_range(0, 99) < ray_valid_pct) begin
        ray_valid = 1'b1;
        ray_data  = src_q.pop_front();
      end
      if (!ray_valid) ray_data = random_ray();

      // Drained never while a ray is offered
      if (ray_valid) begin
        drained = 1'b0;
      end else if (end_drained && src_q.size() == 0) begin
        drained = 1'b1;
      end else if (drained_in_gaps) begin
        drained = drained ? ($urandom_range(0, 3) != 0) : ($urandom_range(0, 9) == 0);
      end else begin
        drained = 1'b0;
      end

      // Slave readiness and responses
      axi_awready = ($urandom_range(0, 99) < aw_ready_pct) &&
          !(aw_hold_to_error && bursts.size() != 0 && bursts[0].taken && error_cycle < 0);
      axi_wready = (cycle >= w_hold_until) && ($urandom_range(0, 99) < w_ready_pct);
      stray_b_now = 1'b0;
      if (b_next < bursts.size() && bursts[b_next].b_scheduled && cycle >= bursts[b_next].b_due)
      begin
        axi_bvalid = 1'b1;
        axi_bresp  = bursts[b_next].resp;
      end else if (!b_due() && $urandom_range(0, 99) < stray_b_pct) begin
        axi_bvalid = 1'b1;
        axi_bresp = 2'($urandom);
        stray_b_now = 1'b1;
        strays_sent++;
      end else begin
        axi_bvalid = 1'b0;
        axi_bresp  = 2'($urandom);
      end
      axi_bid = 4'($urandom);
    end
    // SAVE_ADDR is sampled only with i_start
    if (!start) addr = $urandom;
  end

  // ---------------------------------------------------------------------------------------------
  // Tasks
  // ---------------------------------------------------------------------------------------------
  task automatic set_traffic(input int aw_pct, input int w_pct, input int b_min, input int b_max,
                             input int ray_pct, input bit gaps);
    aw_ready_pct = aw_pct;
    w_ready_pct = w_pct;
    b_latency_min = b_min;
    b_latency_max = b_max;
    ray_valid_pct = ray_pct;
    drained_in_gaps = gaps;
  endtask

  task automatic set_error(input int burst, input logic [1:0] resp, input bit when_full,
                           input int stall);
    error_burst = burst;
    error_resp = resp;
    error_when_full = when_full;
    w_stall_cycles = stall;
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    src_q.delete();
    end_drained = 1'b0;
    start = 1'b0;
    w_hold_until = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic start_save(input logic [31:0] save_base, input int rays);
    @(negedge clk);
    start = 1'b1;
    addr  = save_base;
    @(negedge clk);
    start = 1'b0;
    save_done = 1'b0;
    for (int i = 0; i < rays; i++) src_q.push_back(random_ray());
  endtask

  // All rays taken, then drained until the writer is idle
  task automatic finish_save(input string name);
    int waited = 0;
    while ((src_q.size() != 0 || ray_valid) && waited < SAVE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    end_drained = 1'b1;
    while (!save_done && waited < SAVE_TIMEOUT) begin
      @(negedge clk);
      waited++;
    end
    end_drained = 1'b0;
    if (!save_done) fail($sformatf("%s: save did not complete", name));
    @(negedge clk);
  endtask

  task automatic check_clean(input string name, input int rays);
    expect_true(accepted.size() == rays, $sformatf(
                "%s: %0d rays taken, %0d sent", name, accepted.size(), rays));
    expect_true(writes == RECORD_BEATS * rays, $sformatf(
                "%s: %0d beats written, expected %0d", name, writes, RECORD_BEATS * rays));
    for (int n = 0; n < rays; n++) begin
      for (int k = 0; k < RECORD_BEATS; k++) begin
        logic [31:0] a;
        a = base + 32'(RECORD_BYTES * n + AXI_BEAT_BYTES * k);
        if (!write_count.exists(a)) begin
          fail($sformatf("%s: record %0d beat %0d at %h not written", name, n, k, a));
          break;
        end
      end
    end
    expect_true(int'(records) == rays, $sformatf(
                "%s: SAVE_RECORDS %0d, expected %0d", name, records, rays));
    expect_true(ev_saved_count == rays, $sformatf(
                "%s: %0d saved events, expected %0d", name, ev_saved_count, rays));
    expect_true(error_pulses == 0 && failed_out === 1'b0, $sformatf("%s: no error", name));
    expect_true(b_next == bursts.size() && outstanding == 0, $sformatf(
                "%s: every burst answered", name));
  endtask

  task automatic check_failed(input string name, input int rays);
    int records_expected;
    records_expected = 0;
    for (int i = 0; i < bursts.size() && i < error_burst; i++) begin
      records_expected = int'((bursts[i].addr + 32'(AXI_BEAT_BYTES * bursts[i].len) - base) /
                              RECORD_BYTES);
    end
    expect_true(error_cycle >= 0, $sformatf("%s: error response given", name));
    expect_true(bursts.size() > error_burst, $sformatf("%s: error burst issued", name));
    expect_true(error_pulses == 1, $sformatf("%s: %0d error pulses", name, error_pulses));
    expect_true(failed_out === 1'b1, $sformatf("%s: o_failed high", name));
    expect_true(int'(records) == records_expected, $sformatf(
                "%s: SAVE_RECORDS %0d, expected %0d", name, records, records_expected));
    expect_true(accepted.size() == rays, $sformatf(
                "%s: %0d rays taken, %0d sent", name, accepted.size(), rays));
    expect_true(w_pending_count() == 0 && w_burst == bursts.size(), $sformatf(
                "%s: W beats of every issued burst sent", name));
    expect_true(b_next == bursts.size() && outstanding == 0, $sformatf(
                "%s: every burst answered", name));
    expect_true(rays_after_error > 0, $sformatf("%s: rays taken after the error", name));
    expect_true(ev_saved_count == ends_written, $sformatf(
                "%s: %0d saved events, %0d last beats written", name, ev_saved_count, ends_written
                ));
  endtask

  task automatic begin_case(output int errors_before);
    errors_before = errors;
  endtask

  task automatic end_case(input string name, input int errors_before);
    if (errors == errors_before) begin
      passed++;
      $display("PASS %s", name);
    end else begin
      failed++;
      $display("FAIL %s (%0d errors)", name, errors - errors_before);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------------------------
  task automatic clean_save(input string name, input logic [31:0] save_base, input int rays);
    start_save(save_base, rays);
    finish_save(name);
    check_clean(name, rays);
  endtask

  task automatic case_aligned();
    int e;
    begin_case(e);
    set_traffic(100, 100, 0, 3, 100, 0);
    clean_save("aligned_300", 32'h0001_0000, 300);
    set_traffic(70, 70, 0, 10, 60, 0);
    clean_save("aligned_random_300", 32'h0002_0000, 300);
    end_case("aligned_base", e);
  endtask

  task automatic case_page_boundary();
    int e;
    begin_case(e);
    // Record 3 straddles the boundary at 0x2000
    set_traffic(100, 100, 0, 3, 100, 0);
    clean_save("page_straddle", 32'h0000_2000 - 32'(RECORD_BYTES * 3 + 16), 40);
    expect_true(page_cut_bursts > 0, "a burst was cut at 4 KB");
    // Records end exactly on the boundary
    clean_save("page_exact", 32'h0000_4000 - 32'(RECORD_BYTES * 5), 40);
    expect_true(page_cut_bursts > 0, "a burst was cut at 4 KB");
    // Several pages with random readiness
    set_traffic(60, 60, 0, 12, 70, 0);
    clean_save("page_many", 32'h0003_0000 - 32'(RECORD_BYTES * 2 + 32), 400);
    expect_true(page_cut_bursts > 0, $sformatf("%0d page cuts", page_cut_bursts));
    end_case("page_boundary", e);
  endtask

  task automatic case_short_last();
    int e;
    begin_case(e);
    set_traffic(100, 100, 0, 3, 100, 0);
    for (int rays = 1; rays <= 12; rays++) begin
      clean_save($sformatf("short_last_%0d", rays), 32'h0004_0000 + 32'(rays * 'h1000), rays);
      expect_true(short_bursts == ((RECORD_BEATS * rays % AXI_BURST_MAX) != 0 ? 1 : 0), $sformatf(
                  "%0d rays: %0d short bursts", rays, short_bursts));
      expect_true(bursts.size() == (RECORD_BEATS * rays + AXI_BURST_MAX - 1) / AXI_BURST_MAX,
                  $sformatf("%0d rays: %0d bursts", rays, bursts.size()));
    end
    // The same with slow rays: nothing may go out short before the drain
    set_traffic(100, 100, 0, 3, 10, 0);
    clean_save("short_last_slow", 32'h0005_0000, 23);
    expect_true(short_bursts == 1, $sformatf("slow rays: %0d short bursts", short_bursts));
    end_case("short_last_burst", e);
  endtask

  task automatic full_rate(input string name, input logic [31:0] save_base, input int rays,
                           input int b_min, input int b_max);
    real rate;
    real w_rate;
    set_traffic(100, 100, b_min, b_max, 100, 0);
    start_save(save_base, rays);
    finish_save(name);
    check_clean(name, rays);
    rate   = real'(take_count) / real'(last_take - first_take + 1);
    w_rate = real'(w_transfers) / real'(last_w - first_w + 1);
    $display("MEASURE save_%s rays=%0d rays_per_cycle=%.4f w_beats_per_cycle=%.4f max_gap=%0d",
             name, rays, rate, w_rate, max_take_gap);
    expect_true(rate >= 0.33, $sformatf("%s: %.4f rays per cycle", name, rate));
    expect_true(max_take_gap <= RECORD_BEATS, $sformatf(
                "%s: %0d cycles between rays", name, max_take_gap));
    expect_true(prompt_bursts > 0, $sformatf("%s: no full burst issued at its due cycle", name));
  endtask

  task automatic case_full_rate();
    int e;
    begin_case(e);
    full_rate("full_rate_aligned", 32'h0010_0000, 3000, 1, 6);
    full_rate("full_rate_unaligned", 32'h0020_0F40, 3000, 1, 6);
    full_rate("full_rate_page_end", 32'h0030_0FF0, 3000, 0, 2);
    full_rate("full_rate_slow_b", 32'h0040_0020, 3000, 30, 40);
    full_rate("full_rate_b44", 32'h0050_0020, 3000, 44, 44);
    end_case("full_rate", e);
  endtask

  task automatic case_random();
    int e;
    begin_case(e);
    for (int s = 0; s < 8; s++) begin
      logic [31:0] save_base;
      int rays;
      save_base = $urandom & 32'h0FFF_FFF0;
      if (s % 2 == 1) save_base = (save_base & 32'hFFFF_F000) - 32'(16 * $urandom_range(1, 40));
      rays = $urandom_range(150, 700);
      set_traffic($urandom_range(20, 100), $urandom_range(20, 100), 0, $urandom_range(0, 40),
                  $urandom_range(20, 100), 1'b1);
      clean_save($sformatf("random_%0d", s), save_base, rays);
    end
    expect_true(cov_short_mid_save > 0, "a short burst while drained mid-save");
    expect_true(cov_page_cuts > 16, $sformatf("%0d bursts cut at 4 KB", cov_page_cuts));
    expect_true(cov_max_outstanding == AXI_OUTSTANDING, $sformatf(
                "four bursts outstanding, seen %0d", cov_max_outstanding));
    expect_true(cov_exokay > 0, "EXOKAY responses counted");
    expect_true(cov_w_before_aw_taken > 0, "W beats offered before their AW was taken");
    expect_true(cov_held_bursts > 0, "full bursts held past their due cycle");
    end_case("random_traffic", e);
  endtask

  task automatic error_save(input string name, input logic [31:0] save_base, input int rays,
                            input int burst, input logic [1:0] resp, input bit when_full,
                            input int stall);
    set_error(burst, resp, when_full, stall);
    start_save(save_base, rays);
    finish_save(name);
    check_failed(name, rays);
    set_error(-1, AXI_RESP_SLVERR, 1'b0, 0);
  endtask

  task automatic case_error_first();
    int e;
    begin_case(e);
    // The next AW is held back until the error response, then random readiness
    for (int s = 0; s < 6; s++) begin
      if (s == 0) begin
        set_traffic(100, 100, 30, 40, 100, 1'b0);
        aw_hold_to_error = 1'b1;
      end else begin
        set_traffic($urandom_range(10, 60), $urandom_range(40, 100), 0, $urandom_range(0, 12), 100,
                    1'b0);
        aw_hold_to_error = 1'b0;
      end
      error_save($sformatf("error_first_%0d", s), 32'h0006_0000 + 32'(s * 'h1000), 60, 0,
                 (s % 2 == 0) ? AXI_RESP_SLVERR : AXI_RESP_DECERR, 1'b0, 0);
      expect_true(records == 0, "no record counted before an error on the first burst");
      if (s == 0) begin
        expect_true(error_aw_waiting, "AW waiting at the error response");
        expect_true(bursts.size() == 2, $sformatf("%0d bursts issued, expected 2", bursts.size()));
      end
    end
    aw_hold_to_error = 1'b0;
    expect_true(cov_aw_waiting_at_error > 0, "an AW was waiting at the error response");
    end_case("error_first_burst", e);
  endtask

  // At full rate a burst is issued every 16 cycles, so sweeping the response latency over 20
  // values puts the error response in the cycle of an issue at least once
  task automatic case_error_timing();
    int e;
    begin_case(e);
    for (int latency = 0; latency < 20; latency++) begin
      set_traffic(100, 100, latency, latency, 100, 1'b0);
      error_save($sformatf("error_latency_%0d", latency), 32'h000D_0000 + 32'(latency * 'h1000), 60,
                 1, AXI_RESP_SLVERR, 1'b0, 0);
    end
    end_case("error_response_timing", e);
  endtask

  task automatic case_error_middle();
    int e;
    begin_case(e);
    set_traffic(100, 100, 20, 30, 100, 1'b0);
    error_save("error_middle_decerr", 32'h0007_0000, 200, 5, AXI_RESP_DECERR, 1'b1, 20);
    expect_true(error_outstanding == AXI_OUTSTANDING, $sformatf(
                "%0d bursts outstanding at the error", error_outstanding));
    expect_true(error_w_pending > 0, "W beats still due at the error response");
    expect_true(bursts.size() == 5 + AXI_OUTSTANDING, $sformatf(
                "%0d bursts issued, expected %0d", bursts.size(), 5 + AXI_OUTSTANDING));
    set_traffic(100, 60, 20, 30, 100, 1'b0);
    error_save("error_middle_slverr", 32'h0008_0000 - 32'(RECORD_BYTES * 7), 200, 4,
               AXI_RESP_SLVERR, 1'b1, 40);
    expect_true(error_outstanding == AXI_OUTSTANDING, $sformatf(
                "%0d bursts outstanding at the error", error_outstanding));
    end_case("error_middle_burst", e);
  endtask

  task automatic case_after_failure();
    int e;
    begin_case(e);
    set_traffic(80, 80, 0, 10, 80, 1'b0);
    error_save("error_then_clean", 32'h0009_0000, 100, 2, AXI_RESP_SLVERR, 1'b0, 0);
    clean_save("clean_after_error", 32'h000A_0000 + 32'h30, 250);
    end_case("clean_after_failed_save", e);
  endtask

  // The first error response in the cycle the context drains with a short burst still open. No
  // AW may follow the response, and the open beats are dropped.
  task automatic case_error_meets_drain();
    int e;
    begin_case(e);
    for (int run = 0; run < 80; run++) begin
      string name;
      int latency;
      latency = run % 40;
      name = $sformatf("error_meets_drain_%0d", run);
      set_traffic(100, 100, latency, latency, (run < 40) ? 100 : 30, 1'b0);
      set_error(0, AXI_RESP_SLVERR, 1'b0, 0);
      start_save(32'h000E_0000 + 32'(run * 'h1000), 12);
      finish_save(name);
      expect_true(error_cycle >= 0 && error_pulses == 1, $sformatf("%s: one error pulse", name));
      expect_true(failed_out === 1'b1 && records == 0, $sformatf(
                  "%s: o_failed %b, SAVE_RECORDS %0d, expected 1 and 0", name, failed_out, records
                  ));
      expect_true(accepted.size() == 12, $sformatf("%s: %0d rays taken", name, accepted.size()));
      expect_true(w_pending_count() == 0 && w_burst == bursts.size(), $sformatf(
                  "%s: W beats of every issued burst sent", name));
      expect_true(b_next == bursts.size() && outstanding == 0, $sformatf(
                  "%s: every burst answered", name));
      expect_true(ev_saved_count == ends_written, $sformatf(
                  "%s: %0d saved events, %0d last beats written", name, ev_saved_count, ends_written
                  ));
      set_error(-1, AXI_RESP_SLVERR, 1'b0, 0);
    end
    expect_true(cov_error_meets_drain > 0, "an error response met the drain of a short burst");
    $display("error responses in the cycle of a due short burst: %0d", cov_error_meets_drain);
    clean_save("clean_after_error_meets_drain", 32'h000F_0010, 40);
    end_case("error_meets_drain", e);
  endtask

  // Stray responses while idle, between AW and the last W beat, and with W ahead of AW. Each is
  // taken with no effect, whatever its BRESP, and the saves around them complete exactly.
  task automatic case_stray_b();
    int e;
    int sent_before;
    begin_case(e);
    sent_before = strays_sent;
    stray_b_pct = 30;
    repeat (40) @(negedge clk);
    set_traffic(50, 20, 0, 12, 80, 1'b1);
    clean_save("stray_random", 32'h000D_0000, 200);
    set_traffic(30, 90, 2, 6, 100, 1'b0);
    clean_save("stray_aw_slow", 32'h000D_8FD0, 120);
    set_traffic(100, 100, 0, 0, 100, 1'b0);
    clean_save("stray_full_rate", 32'h000E_0000, 100);
    set_traffic(3, 100, 0, 2, 100, 1'b0);
    clean_save("stray_aw_late", 32'h000E_4000, 60);
    set_traffic(70, 50, 0, 10, 90, 1'b0);
    error_save("stray_with_error", 32'h000E_8000, 150, 2, AXI_RESP_SLVERR, 1'b0, 0);
    stray_b_pct = 0;
    repeat (4) @(negedge clk);
    expect_true(stray_events == strays_sent, $sformatf(
                "%0d stray events for %0d stray responses", stray_events, strays_sent));
    expect_true(strays_sent - sent_before > 50, "stray responses sent");
    expect_true(cov_stray_idle > 0 && cov_stray_aw_only > 0 && cov_stray_w_only > 0 &&
                cov_stray_slverr > 0, $sformatf(
                "stray responses idle %0d, after AW only %0d, after W only %0d, SLVERR %0d",
                cov_stray_idle, cov_stray_aw_only, cov_stray_w_only, cov_stray_slverr));
    $display("stray responses: %0d, idle %0d, after AW only %0d, after W only %0d",
             strays_sent - sent_before, cov_stray_idle, cov_stray_aw_only, cov_stray_w_only);
    end_case("stray_b", e);
  endtask

  task automatic case_reset_mid_save();
    int e;
    begin_case(e);
    set_traffic(70, 70, 0, 20, 90, 1'b0);
    start_save(32'h000B_0000, 400);
    repeat ($urandom_range(200, 600)) @(negedge clk);
    expect_true(bursts.size() > 0 && !idle, "save in progress at the reset");
    reset_dut(3);
    @(negedge clk);
    expect_true(records == 0 && idle === 1'b1 && failed_out === 1'b0, "reset values");
    clean_save("clean_after_reset", 32'h000C_0000, 300);
    end_case("reset_mid_save", e);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    start = 1'b0;
    addr = '0;
    ray_valid = 1'b0;
    ray_data = '0;
    drained = 1'b0;
    axi_awready = 1'b0;
    axi_wready = 1'b0;
    axi_bvalid = 1'b0;
    axi_bid = '0;
    axi_bresp = '0;
    reset_dut(4);
    @(negedge clk);

    case_aligned();
    case_page_boundary();
    case_short_last();
    case_full_rate();
    case_random();
    case_error_first();
    case_error_timing();
    case_error_middle();
    case_after_failure();
    case_error_meets_drain();
    case_stray_b();
    case_reset_mid_save();

    $display("tb_ath_ctx_save: %0d passed, %0d failed, %0d errors", passed, failed, errors);
    if (failed != 0 || errors != 0) $fatal(1, "ath_ctx_save unit test failed");
    $display("PASS tb_ath_ctx_save");
    $finish;
  end

endmodule
