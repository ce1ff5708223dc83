// AXI4 slave memory with random readies, latency, error injection and protocol checks
`timescale 1ps / 1ps

module tb_axi_memory
  import ath_pkg::*;
#(
    parameter int unsigned SKEW = 200
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  awvalid,
    output logic                  awready,
    input  logic [  AXI_ID_W-1:0] awid,
    input  logic [AXI_ADDR_W-1:0] awaddr,
    input  logic [           7:0] awlen,
    input  logic [           2:0] awsize,
    input  logic [           1:0] awburst,
    input  logic [           3:0] awcache,
    input  logic [           2:0] awprot,
    input  logic                  wvalid,
    output logic                  wready,
    input  logic [AXI_DATA_W-1:0] wdata,
    input  logic [AXI_STRB_W-1:0] wstrb,
    input  logic                  wlast,
    output logic                  bvalid,
    input  logic                  bready,
    output logic [  AXI_ID_W-1:0] bid,
    output logic [           1:0] bresp,
    input  logic                  arvalid,
    output logic                  arready,
    input  logic [  AXI_ID_W-1:0] arid,
    input  logic [AXI_ADDR_W-1:0] araddr,
    input  logic [           7:0] arlen,
    input  logic [           2:0] arsize,
    input  logic [           1:0] arburst,
    input  logic [           3:0] arcache,
    input  logic [           2:0] arprot,
    output logic                  rvalid,
    input  logic                  rready,
    output logic [  AXI_ID_W-1:0] rid,
    output logic [AXI_DATA_W-1:0] rdata,
    output logic [           1:0] rresp,
    output logic                  rlast
);

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned addr;
    int unsigned beats;
    int unsigned done_beats;
    int unsigned index;
    logic [1:0] resp;
    longint start_cycle;
    longint due;
  } burst_t;

  // One entry per burst, in handshake order, for tests and the scoreboard
  typedef struct {
    longint unsigned addr;
    int unsigned beats;
    logic [1:0] resp;
    longint start_cycle;
    longint end_cycle;
  } burst_log_t;

  // Settings
  int unsigned latency_min = 20;
  int unsigned latency_max = 20;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;
  int unsigned ar_ready_percent = 100;
  int unsigned r_gap_percent = 0;
  bit serialize = 0;
  bit expect_idle = 1;
  bit verbose = 0;

  // Counters since reset_counts()
  int unsigned write_bursts = 0;
  int unsigned read_bursts = 0;
  int unsigned write_beats = 0;
  int unsigned read_beats = 0;
  int unsigned max_write_outstanding = 0;
  int unsigned max_read_outstanding = 0;
  burst_log_t write_log[$];
  burst_log_t read_log[$];

  // Live transaction state, cleared by reset
  int unsigned write_outstanding = 0;
  int unsigned read_outstanding = 0;

  // Memory in 16-byte lines, kept over reset
  logic [AXI_DATA_W-1:0] memory[longint unsigned];

  logic [1:0] error_write[int unsigned];
  logic [1:0] error_read[int unsigned];

  longint cycle = 0;
  bit was_reset = 0;
  int unsigned reset_cycles = 0;
  int unsigned run_cycles = 0;

  burst_t w_queue[$];
  burst_t b_queue[$];
  burst_t r_queue[$];

  // Responses that belong to no burst, sent when their channel is free
  logic [1:0] stray_b_queue[$];
  logic [1:0] stray_r_queue[$];
  bit b_stray_now = 0;
  bit r_stray_now = 0;
  bit r_gap_drawn = 0;
  bit read_turn = 0;

  function void inject_write_error(int unsigned burst, logic [1:0] resp);
    error_write[burst] = resp;
  endfunction

  function void inject_read_error(int unsigned beat, logic [1:0] resp);
    error_read[beat] = resp;
  endfunction

  // A B response or a single R beat (RLAST high) that answers no burst
  function void inject_stray_b(logic [1:0] resp);
    stray_b_queue.push_back(resp);
  endfunction

  function void inject_stray_r(logic [1:0] resp);
    stray_r_queue.push_back(resp);
  endfunction

  function void clear_errors();
    error_write.delete();
    error_read.delete();
  endfunction

  function void reset_counts();
    write_bursts = 0;
    read_bursts = 0;
    write_beats = 0;
    read_beats = 0;
    max_write_outstanding = write_outstanding;
    max_read_outstanding = read_outstanding;
    write_log.delete();
    read_log.delete();
  endfunction

  function void write_line(longint unsigned addr, logic [127:0] data);
    memory[addr>>4] = data;
  endfunction

  function logic [127:0] read_line(longint unsigned addr);
    return memory.exists(addr >> 4) ? memory[addr>>4] : '0;
  endfunction

  function automatic int unsigned draw_latency();
    if (latency_max <= latency_min) return latency_min;
    return $urandom_range(latency_min, latency_max);
  endfunction

  function automatic bit chance(input int unsigned percent);
    if (percent >= 100) return 1;
    return ($urandom % 100) < percent;
  endfunction

  initial begin
    awready = 1'b0;
    wready  = 1'b0;
    bvalid  = 1'b0;
    bid     = '0;
    bresp   = '0;
    arready = 1'b0;
    rvalid  = 1'b0;
    rid     = '0;
    rdata   = '0;
    rresp   = '0;
    rlast   = 1'b0;
  end

  always @(posedge clk) cycle++;

  // Channel payloads as sampled in the previous cycle
  typedef struct packed {
    logic [AXI_ID_W-1:0] id;
    logic [AXI_ADDR_W-1:0] addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic [3:0] cache;
    logic [2:0] prot;
  } address_t;

  address_t aw_now, ar_now, aw_held, ar_held;
  logic [AXI_DATA_W+AXI_STRB_W:0] w_now, w_held;
  bit aw_waiting, w_waiting, ar_waiting;
  bit aw_fire, w_fire, b_fire, ar_fire, r_fire;
  longint event_cycle;

  // A reset low at one edge only is seen neither at the falling edge nor SKEW after the
  // rising one, so the rising edge itself is sampled too
  bit reset_edge = 0;
  bit reset_edge_before = 0;

  function automatic void check_address(input string channel, input address_t a);
    if (a.len >= AXI_BURST_MAX)
      $fatal(1, "axi: %sLEN %0d above %0d beats at cycle %0d", channel, a.len, AXI_BURST_MAX,
             event_cycle);
    if (a.size != AXI_SIZE_BEAT || a.burst != AXI_BURST_INCR)
      $fatal(1, "axi: %s size %0d burst %0d at cycle %0d, expected INCR of 16-byte beats", channel,
             a.size, a.burst, event_cycle);
    if (a.id != 0 || a.cache != AXI_CACHE_MODIFIABLE || a.prot != AXI_PROT_DATA)
      $fatal(1, "axi: %s ID %0d cache %04b prot %03b at cycle %0d", channel, a.id, a.cache, a.prot,
             event_cycle);
    if (a.addr[3:0] != 0)
      $fatal(1, "axi: %s address 0x%08h not beat aligned at cycle %0d", channel, a.addr,
             event_cycle);
    if (int'(a.addr[11:0]) + AXI_BEAT_BYTES * (int'(a.len) + 1) > AXI_PAGE_BYTES)
      $fatal(1, "axi: %s burst at 0x%08h of %0d beats crosses 4 KB at cycle %0d", channel, a.addr,
             a.len + 1, event_cycle);
  endfunction

  function automatic void log_line(input string text);
    if (verbose) $display("axi: cycle %0d %s", event_cycle, text);
  endfunction

  // Sample at the falling edge, act just after the rising edge
  initial begin
    forever begin
      @(negedge clk);
      event_cycle = cycle + 1;
      aw_now = {awid, awaddr, awlen, awsize, awburst, awcache, awprot};
      ar_now = {arid, araddr, arlen, arsize, arburst, arcache, arprot};
      w_now = {wlast, wstrb, wdata};

      if (rst_n === 1'b0) begin
        was_reset = 1;
        reset_cycles++;
        run_cycles = 0;
        // The block's flip-flops are not reset yet in the first reset cycle
        if (reset_cycles > 1 && {awvalid, wvalid, arvalid, bready, rready} !== 5'b0)
          $fatal(1, "axi: master valid or ready high during reset at cycle %0d", event_cycle);
      end else if (was_reset) begin
        reset_cycles = 0;
        run_cycles++;
        if ($isunknown({awvalid, wvalid, arvalid, bready, rready}))
          $fatal(1, "axi: X on a master handshake at cycle %0d", event_cycle);

        if (expect_idle) begin
          if (awvalid || wvalid || arvalid)
            $fatal(1, "axi: master not idle at cycle %0d (awvalid %b wvalid %b arvalid %b)",
                   event_cycle, awvalid, wvalid, arvalid);
        end

        // Valid held and payload stable until the handshake
        if (aw_waiting && (awvalid !== 1'b1 || aw_now !== aw_held))
          $fatal(1, "axi: AW dropped or changed before its handshake at cycle %0d", event_cycle);
        if (w_waiting && (wvalid !== 1'b1 || w_now !== w_held))
          $fatal(1, "axi: W dropped or changed before its handshake at cycle %0d", event_cycle);
        if (ar_waiting && (arvalid !== 1'b1 || ar_now !== ar_held))
          $fatal(1, "axi: AR dropped or changed before its handshake at cycle %0d", event_cycle);

        if (awvalid && $isunknown(aw_now))
          $fatal(1, "axi: X on AW payload at cycle %0d", event_cycle);
        if (arvalid && $isunknown(ar_now))
          $fatal(1, "axi: X on AR payload at cycle %0d", event_cycle);
        if (wvalid && $isunknown(w_now)) $fatal(1, "axi: X on W payload at cycle %0d", event_cycle);
        if (awvalid) check_address("AW", aw_now);
        if (arvalid) check_address("AR", ar_now);
        if (wvalid && wstrb !== '1)
          $fatal(1, "axi: WSTRB %04h is not all ones at cycle %0d", wstrb, event_cycle);
        if (wvalid && w_queue.size() == 0 && !awvalid)
          $fatal(1, "axi: W beat offered before its AW at cycle %0d", event_cycle);

        // Responses are never held back after the first cycle out of reset
        if (run_cycles > 1 && bvalid && bready !== 1'b1)
          $fatal(1, "axi: BREADY low with a write response offered at cycle %0d", event_cycle);
        if (run_cycles > 1 && rvalid && rready !== 1'b1)
          $fatal(1, "axi: RREADY low with read data offered at cycle %0d", event_cycle);
      end

      aw_fire = rst_n === 1'b1 && awvalid === 1'b1 && awready;
      w_fire = rst_n === 1'b1 && wvalid === 1'b1 && wready;
      b_fire = rst_n === 1'b1 && bvalid && bready === 1'b1;
      ar_fire = rst_n === 1'b1 && arvalid === 1'b1 && arready;
      r_fire = rst_n === 1'b1 && rvalid && rready === 1'b1;
      aw_waiting = rst_n === 1'b1 && awvalid === 1'b1 && !awready;
      w_waiting = rst_n === 1'b1 && wvalid === 1'b1 && !wready;
      ar_waiting = rst_n === 1'b1 && arvalid === 1'b1 && !arready;
      aw_held = aw_now;
      w_held = w_now;
      ar_held = ar_now;

      @(posedge clk);
      reset_edge_before = reset_edge;
      reset_edge = rst_n !== 1'b1;
      #(SKEW);
      if (rst_n !== 1'b1 || (reset_edge && !reset_edge_before)) begin
        was_reset = 1;
        run_cycles = 0;
        w_queue.delete();
        b_queue.delete();
        r_queue.delete();
        stray_b_queue.delete();
        stray_r_queue.delete();
        b_stray_now = 0;
        r_stray_now = 0;
        write_outstanding = 0;
        read_outstanding = 0;
        r_gap_drawn = 0;
        aw_waiting = 0;
        w_waiting = 0;
        ar_waiting = 0;
        awready = 1'b0;
        wready = 1'b0;
        bvalid = 1'b0;
        arready = 1'b0;
        rvalid = 1'b0;
        rlast = 1'b0;
        continue;
      end

      // Write address
      if (aw_fire) begin
        burst_t burst;
        burst.id = aw_held.id;
        burst.addr = longint'(aw_held.addr);
        burst.beats = aw_held.len + 1;
        burst.done_beats = 0;
        burst.index = write_bursts;
        burst.resp = error_write.exists(write_bursts) ? error_write[write_bursts] : AXI_RESP_OKAY;
        burst.start_cycle = event_cycle;
        burst.due = 0;
        w_queue.push_back(burst);
        write_bursts++;
        write_outstanding++;
        if (write_outstanding > max_write_outstanding) max_write_outstanding = write_outstanding;
        if (write_outstanding > AXI_OUTSTANDING)
          $fatal(1, "axi: %0d write bursts outstanding at cycle %0d, at most %0d", write_outstanding,
                 event_cycle, AXI_OUTSTANDING);
        log_line($sformatf("AW 0x%08h len %0d", burst.addr, burst.beats));
      end

      // Write data
      if (w_fire) begin
        logic [AXI_DATA_W-1:0] data;
        bit last;
        data = w_held[AXI_DATA_W-1:0];
        last = w_held[AXI_DATA_W+AXI_STRB_W];
        if (w_queue.size() == 0) $fatal(1, "axi: write data before its address at cycle %0d", event_cycle);
        memory[(w_queue[0].addr>>4)+w_queue[0].done_beats] = data;
        w_queue[0].done_beats++;
        write_beats++;
        if ((w_queue[0].done_beats == w_queue[0].beats) != last)
          $fatal(1, "axi: WLAST %0d on beat %0d of a %0d-beat burst at cycle %0d", last,
                 w_queue[0].done_beats, w_queue[0].beats, event_cycle);
        if (last) begin
          burst_t done;
          done = w_queue.pop_front();
          done.due = event_cycle + draw_latency();
          b_queue.push_back(done);
        end
      end

      // Write response
      if (b_fire && b_stray_now) begin
        b_stray_now = 0;
        bvalid = 1'b0;
        log_line("B with no burst");
      end else if (b_fire) begin
        burst_t done;
        burst_log_t entry;
        done = b_queue.pop_front();
        entry.addr = done.addr;
        entry.beats = done.beats;
        entry.resp = done.resp;
        entry.start_cycle = done.start_cycle;
        entry.end_cycle = event_cycle;
        write_log.push_back(entry);
        write_outstanding--;
        bvalid = 1'b0;
        log_line($sformatf("B 0x%08h len %0d resp %0d", done.addr, done.beats, done.resp));
      end
      if (!bvalid && stray_b_queue.size() != 0) begin
        bvalid = 1'b1;
        bid = 4'($urandom);
        bresp = stray_b_queue.pop_front();
        b_stray_now = 1;
      end else if (!bvalid && b_queue.size() != 0 && b_queue[0].due <= cycle) begin
        bvalid = 1'b1;
        bid = b_queue[0].id;
        bresp = b_queue[0].resp;
      end

      // Read address
      if (ar_fire) begin
        burst_t burst;
        burst.id = ar_held.id;
        burst.addr = longint'(ar_held.addr);
        burst.beats = ar_held.len + 1;
        burst.done_beats = 0;
        burst.index = read_bursts;
        burst.resp = AXI_RESP_OKAY;
        burst.start_cycle = event_cycle;
        burst.due = event_cycle + draw_latency();
        r_queue.push_back(burst);
        read_bursts++;
        read_outstanding++;
        if (read_outstanding > max_read_outstanding) max_read_outstanding = read_outstanding;
        if (read_outstanding > AXI_OUTSTANDING)
          $fatal(1, "axi: %0d read bursts outstanding at cycle %0d, at most %0d", read_outstanding,
                 event_cycle, AXI_OUTSTANDING);
        log_line($sformatf("AR 0x%08h len %0d", burst.addr, burst.beats));
      end

      // Read data
      if (r_fire && r_stray_now) begin
        r_stray_now = 0;
        rvalid = 1'b0;
        log_line("R with no burst");
      end else if (r_fire) begin
        if (rresp != AXI_RESP_OKAY && r_queue[0].resp == AXI_RESP_OKAY) r_queue[0].resp = rresp;
        r_queue[0].done_beats++;
        read_beats++;
        rvalid = 1'b0;
        r_gap_drawn = 0;
        if (r_queue[0].done_beats == r_queue[0].beats) begin
          burst_t done;
          burst_log_t entry;
          done = r_queue.pop_front();
          entry.addr = done.addr;
          entry.beats = done.beats;
          entry.resp = done.resp;
          entry.start_cycle = done.start_cycle;
          entry.end_cycle = event_cycle;
          read_log.push_back(entry);
          read_outstanding--;
          log_line($sformatf("R 0x%08h len %0d resp %0d", done.addr, done.beats, done.resp));
        end
      end
      if (!rvalid && stray_r_queue.size() != 0) begin
        rvalid = 1'b1;
        rid = 4'($urandom);
        rdata = {$urandom, $urandom, $urandom, $urandom};
        rresp = stray_r_queue.pop_front();
        rlast = 1'b1;
        r_stray_now = 1;
      end else if (!rvalid && r_queue.size() != 0 && r_queue[0].due <= cycle) begin
        // An idle cycle is drawn once per beat, so r_gap_percent 100 still makes progress
        if (!r_gap_drawn && chance(r_gap_percent)) begin
          r_gap_drawn = 1;
        end else begin
          rvalid = 1'b1;
          rid = r_queue[0].id;
          rdata = read_line(r_queue[0].addr + 16 * r_queue[0].done_beats);
          rresp = error_read.exists(read_beats) ? error_read[read_beats] : AXI_RESP_OKAY;
          rlast = r_queue[0].done_beats + 1 == r_queue[0].beats;
        end
      end

      // Readies for the next cycle. In serialize mode one transaction runs at a time, and
      // the channel that waited longer goes first when both offer.
      begin
        bit write_busy, read_busy, take_write, take_read;
        write_busy = w_queue.size() != 0 || b_queue.size() != 0;
        read_busy = r_queue.size() != 0;
        take_write = 1;
        take_read = 1;
        if (serialize) begin
          take_write = !write_busy && !read_busy;
          take_read = !write_busy && !read_busy;
          if (take_write && take_read && awvalid === 1'b1 && arvalid === 1'b1) begin
            take_write = !read_turn;
            take_read = read_turn;
            read_turn = !read_turn;
          end else if (take_write && take_read) begin
            take_write = awvalid === 1'b1;
            take_read = !take_write;
          end
        end
        awready = take_write && chance(aw_ready_percent);
        arready = take_read && chance(ar_ready_percent);
        wready = w_queue.size() != 0 && chance(w_ready_percent);
      end
    end
  end

endmodule
