// Unit testbench of the payload store against a golden array and a skid occupancy model
`timescale 1ns / 1ps

module tb_ath_store
  import ath_pkg::*;
#(
    parameter bit PAYLOAD_FP16 = 1'b0
);

  localparam int WORD_W = store_width(PAYLOAD_FP16);
  localparam int WORD_CHUNKS = (WORD_W + 31) / 32;
  localparam string BUILD_NAME = PAYLOAD_FP16 ? "FP16" : "FP32";
  localparam int WATCHDOG_CYCLES = 2_000_000;
  localparam int MAX_REPORTS = 20;
  localparam int N_BANKS = 4;
  localparam int NO_SLOT = -1;

  typedef logic [WORD_W-1:0] word_t;

  typedef struct {
    int slot;
    int issue_cycle;
    word_t data;
  } read_t;

  logic clk;
  logic rst_n;
  logic wr_valid;
  logic wr_ready;
  slot_t wr_slot;
  word_t wr_data;
  logic rd_valid;
  slot_t rd_slot;
  logic rd_data_valid;
  word_t rd_data;

  // Golden state
  word_t mem[N_SLOTS];
  bit written[N_SLOTS];
  int written_list[$];
  read_t read_q[$];
  bit skid_full[N_BANKS];
  int skid_slot[N_BANKS];
  bit busy[N_BANKS];
  bit hit_pending[N_BANKS];
  bit hit_waiting[N_BANKS];
  bit skid_was_full[N_BANKS];
  bit avoid_hot;
  int reset_left;
  int first_accesses;

  // Stimulus controls
  int wr_pct;
  int rd_pct;
  int rd_bank_pct;
  int wr_bank_pct;
  int hot_bank;
  int follow_pct;
  bit stop_traffic;
  bit presenting;
  int last_write;
  int pending_slot;

  // Results and coverage
  int passed;
  int failed;
  int cycles;
  int reset_cycles;
  int reads_checked;
  int writes_done;
  int skid_hits;
  int drain_in_flight;
  int meet_other_slot;
  int skid_entries;
  int stalls;
  int stalls_other_bank;
  int same_cycle;
  bit probe_ready;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  ath_store #(
      .PAYLOAD_FP16(PAYLOAD_FP16)
  ) u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .o_wr_ready(wr_ready),
      .i_wr_slot (wr_slot),
      .i_wr_data (wr_data),
      .i_rd_valid(rd_valid),
      .i_rd_slot (rd_slot),
      .o_rd_valid(rd_data_valid),
      .o_rd_data (rd_data)
  );

  // Random bits over the whole word
  function automatic word_t random_word();
    logic [WORD_CHUNKS*32-1:0] bits;
    for (int chunk = 0; chunk < WORD_CHUNKS; chunk++) bits = {$urandom, bits[WORD_CHUNKS*32-1:32]};
    return word_t'(bits);
  endfunction

  function automatic int bank_of(int slot);
    return slot % N_BANKS;
  endfunction

  function automatic int pick_slot(int bank_pct);
    int slot;
    slot = $urandom_range(N_SLOTS - 1);
    if ($urandom_range(99) < bank_pct) slot = slot - bank_of(slot) + hot_bank;
    else if (avoid_hot && bank_of(slot) == hot_bank) slot = slot ^ 1;
    return slot;
  endfunction

  function automatic int pick_written(int bank_pct);
    int slot;
    if (written_list.size() == 0) return NO_SLOT;
    for (int attempt = 0; attempt < 64; attempt++) begin
      slot = written_list[$urandom_range(written_list.size()-1)];
      if ($urandom_range(99) >= bank_pct || bank_of(slot) == hot_bank) return slot;
    end
    return slot;
  endfunction

  function automatic void report_failure(string message);
    failed++;
    if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycles, message);
  endfunction

  function automatic void mark_written(int slot);
    if (!written[slot]) written_list.push_back(slot);
    written[slot] = 1'b1;
  endfunction

  // After a reset the writes still waiting in skid entries are lost
  function automatic void forget_skids();
    for (int bank = 0; bank < N_BANKS; bank++) begin
      if (skid_full[bank]) begin
        written[skid_slot[bank]] = 1'b0;
        foreach (written_list[index]) begin
          if (written_list[index] == skid_slot[bank]) begin
            written_list.delete(index);
            break;
          end
        end
      end
      skid_full[bank] = 1'b0;
      busy[bank] = 1'b0;
      hit_pending[bank] = 1'b0;
      hit_waiting[bank] = 1'b0;
    end
  endfunction

  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (!rst_n) begin
      reset_cycles <= reset_cycles + 1;
      if (wr_ready !== 1'b0) report_failure("o_wr_ready high during reset");
      if (reset_cycles > 0 && rd_data_valid !== 1'b0)
        report_failure("o_rd_valid high during reset");
      read_q.delete();
      forget_skids();
      presenting = 1'b0;
      wr_valid <= 1'b0;
      rd_valid <= 1'b0;
      if (reset_left > 0) begin
        reset_left--;
      end else begin
        // Release, with a write and a read waiting for the first cycle out of reset
        rst_n <= 1'b1;
        wr_valid <= 1'b1;
        pending_slot = pick_slot(wr_bank_pct);
        wr_slot <= slot_t'(pending_slot);
        wr_data <= random_word();
        presenting = 1'b1;
        if (written_list.size() > 0) begin
          rd_valid <= 1'b1;
          rd_slot  <= slot_t'(pick_written(0));
        end
        first_accesses++;
      end
    end else begin
      int wr_bank;
      bit expect_ready;
      bit write_taken;
      bit next_busy[N_BANKS];
      reset_cycles <= 0;

      // Write handshake against the skid rule
      wr_bank = bank_of(int'(wr_slot));
      expect_ready = !(skid_full[wr_bank] && busy[wr_bank]);
      if (wr_ready !== expect_ready) begin
        report_failure($sformatf(
                       "o_wr_ready %b, expected %b for bank %0d", wr_ready, expect_ready, wr_bank));
      end
      write_taken = wr_valid && wr_ready;
      if (wr_valid && !wr_ready) begin
        stalls++;
        if (!(skid_full[wr_bank] && busy[wr_bank])) stalls_other_bank++;
      end

      // Skid model: an entry drains whenever its bank is not read, and a write to a busy bank
      // or to a bank whose entry is draining takes the entry
      for (int bank = 0; bank < N_BANKS; bank++) begin
        skid_was_full[bank] = skid_full[bank];
        if (hit_waiting[bank] && skid_full[bank] && !busy[bank]) drain_in_flight++;
        hit_waiting[bank] = hit_pending[bank];
        hit_pending[bank] = 1'b0;
        if (skid_full[bank] && !busy[bank]) skid_full[bank] = 1'b0;
      end
      if (write_taken) begin
        if (busy[wr_bank] && skid_was_full[wr_bank])
          report_failure("write accepted into a full skid");
        if (busy[wr_bank] || skid_was_full[wr_bank]) begin
          skid_entries++;
          skid_full[wr_bank] = 1'b1;
          skid_slot[wr_bank] = int'(wr_slot);
        end
        if (busy[wr_bank]) meet_other_slot++;
        mem[wr_slot] = wr_data;
        mark_written(int'(wr_slot));
        writes_done++;
        last_write = int'(wr_slot);
        presenting = 1'b0;
      end

      // Read request: sees every write accepted up to this cycle
      for (int bank = 0; bank < N_BANKS; bank++) next_busy[bank] = 1'b0;
      if (rd_valid) begin
        read_t request;
        request.slot = int'(rd_slot);
        request.issue_cycle = cycles;
        request.data = mem[rd_slot];
        if (!written[rd_slot]) report_failure("testbench read an unwritten slot");
        if (write_taken && wr_slot == rd_slot) same_cycle++;
        read_q.push_back(request);
        next_busy[bank_of(request.slot)] = 1'b1;
      end

      // Output at the fixed latency
      if (read_q.size() > 0 && read_q[0].issue_cycle == cycles - STORE_RD_LAT) begin
        read_t expected;
        expected = read_q.pop_front();
        if (rd_data_valid !== 1'b1) begin
          report_failure($sformatf("no read data for slot %0d", expected.slot));
        end else if (rd_data !== expected.data) begin
          report_failure($sformatf(
                         "slot %0d read %h, expected %h", expected.slot, rd_data, expected.data));
        end else begin
          passed++;
        end
        reads_checked++;
      end else if (rd_data_valid !== 1'b0) begin
        report_failure("read data with no request three cycles before");
      end

      // Bank occupancy and skid hits for the next cycle
      for (int bank = 0; bank < N_BANKS; bank++) begin
        busy[bank] = next_busy[bank];
        if (busy[bank] && skid_full[bank] && rd_valid && skid_slot[bank] == int'(rd_slot)) begin
          skid_hits++;
          hit_pending[bank] = 1'b1;
        end
      end

      // Next write
      if (!presenting) begin
        if (!stop_traffic && $urandom_range(99) < wr_pct) begin
          wr_valid <= 1'b1;
          pending_slot = pick_slot(wr_bank_pct);
          wr_slot <= slot_t'(pending_slot);
          wr_data <= random_word();
          presenting = 1'b1;
        end else begin
          wr_valid <= 1'b0;
          wr_slot  <= slot_t'($urandom);
          wr_data  <= random_word();
        end
      end

      // Next read, often the slot just written
      if (!stop_traffic && $urandom_range(99) < rd_pct) begin
        int slot;
        if (write_taken && $urandom_range(99) < follow_pct) slot = last_write;
        else if (presenting && written[pending_slot] && $urandom_range(99) < follow_pct / 4)
          slot = pending_slot;
        else slot = pick_written(rd_bank_pct);
        rd_valid <= (slot != NO_SLOT);
        rd_slot  <= slot_t'((slot == NO_SLOT) ? 0 : slot);
      end else begin
        rd_valid <= 1'b0;
        rd_slot  <= slot_t'($urandom);
      end

      // The store still samples reset high at this edge, so the cycle above ran as any other
      if (reset_left > 0) begin
        rst_n <= 1'b0;
        reset_left--;
      end
    end
  end

  // Ready must not follow i_wr_valid: flip it mid-cycle and compare
  always @(negedge clk) begin
    if (probe_ready && rst_n) begin
      bit   ready_before;
      bit   ready_flipped;
      logic valid_saved;
      ready_before = wr_ready;
      valid_saved = wr_valid;
      wr_valid = !valid_saved;
      #0.25;
      ready_flipped = wr_ready;
      wr_valid = valid_saved;
      #0.25;
      if (ready_before !== ready_flipped || wr_ready !== ready_before) begin
        report_failure("o_wr_ready follows i_wr_valid");
      end
    end
  end

  task automatic set_traffic(int wr, int rd, int rd_bank, int wr_bank, int follow);
    wr_pct = wr;
    rd_pct = rd;
    rd_bank_pct = rd_bank;
    wr_bank_pct = wr_bank;
    follow_pct = follow;
  endtask

  task automatic run_phase(string name, int length);
    int start_reads;
    start_reads  = reads_checked;
    stop_traffic = 1'b0;
    repeat (length) @(posedge clk);
    stop_traffic = 1'b1;
    while (read_q.size() > 0 || presenting) @(posedge clk);
    $display("phase %-26s %0d reads checked", name, reads_checked - start_reads);
  endtask

  // Reads on every cycle to one bank. Writes to the other banks go first and never stall,
  // then a write to the read bank takes its skid and the next one waits.
  task automatic run_hot_reads(int length);
    int stalls_before;
    int writes_before;
    int writes_idle;
    int stalled_cycles[N_BANKS];
    for (int bank = 0; bank < N_BANKS; bank++) stalled_cycles[bank] = 0;
    stalls_before = stalls;
    writes_before = writes_done;
    avoid_hot = 1'b1;
    set_traffic(100, 100, 100, 0, 0);
    stop_traffic = 1'b0;
    for (int cycle = 0; cycle < length; cycle++) begin
      if (cycle == length / 2) begin
        writes_idle = writes_done - writes_before;
        avoid_hot   = 1'b0;
        wr_bank_pct = 30;
      end
      @(posedge clk);
      if (wr_valid && !wr_ready) stalled_cycles[bank_of(int'(wr_slot))]++;
    end
    stop_traffic = 1'b1;
    while (read_q.size() > 0 || presenting) @(posedge clk);
    for (int bank = 0; bank < N_BANKS; bank++) begin
      if (bank != hot_bank && stalled_cycles[bank] != 0) begin
        report_failure($sformatf(
                       "write to idle bank %0d stalled %0d cycles", bank, stalled_cycles[bank]));
      end
    end
    if (writes_idle < length / 2 - 2) begin
      report_failure($sformatf("%0d writes to idle banks in %0d cycles", writes_idle, length / 2));
    end else if (stalled_cycles[hot_bank] == 0) begin
      report_failure("no write waited on the read-only bank");
    end else begin
      passed++;
    end
    $display("phase %-26s %0d writes to idle banks in %0d cycles, %0d stall cycles on bank %0d",
             "full-rate reads", writes_idle, length / 2, stalls - stalls_before, hot_bank);
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    cycles = 0;
    reset_cycles = 0;
    reads_checked = 0;
    writes_done = 0;
    skid_hits = 0;
    drain_in_flight = 0;
    meet_other_slot = 0;
    skid_entries = 0;
    stalls = 0;
    stalls_other_bank = 0;
    same_cycle = 0;
    presenting = 1'b0;
    avoid_hot = 1'b0;
    reset_left = 0;
    first_accesses = 0;
    stop_traffic = 1'b1;
    probe_ready = 1'b0;
    hot_bank = 0;
    last_write = 0;
    pending_slot = 0;
    wr_valid = 1'b0;
    rd_valid = 1'b0;
    wr_slot = '0;
    rd_slot = '0;
    wr_data = '0;
    set_traffic(0, 0, 0, 0, 0);
    for (int slot = 0; slot < N_SLOTS; slot++) written[slot] = 1'b0;
    for (int bank = 0; bank < N_BANKS; bank++) begin
      skid_full[bank] = 1'b0;
      busy[bank] = 1'b0;
      hit_pending[bank] = 1'b0;
      hit_waiting[bank] = 1'b0;
    end

    rst_n = 1'b0;
    reset_left = 4;
    repeat (6) @(posedge clk);

    probe_ready = 1'b1;
    set_traffic(100, 30, 0, 0, 10);
    run_phase("fill", 3000);
    set_traffic(60, 60, 0, 0, 20);
    run_phase("random", 10_000);
    probe_ready = 1'b0;

    for (int bank = 0; bank < N_BANKS; bank++) begin
      hot_bank = bank;
      set_traffic(70, 90, 90, 70, 30);
      run_phase($sformatf("conflicts on bank %0d", bank), 5000);
    end

    hot_bank = 1;
    set_traffic(100, 100, 95, 95, 60);
    run_phase("read after write via skid", 10_000);
    set_traffic(100, 50, 100, 100, 100);
    run_phase("follow every write", 10_000);

    for (int bank = 0; bank < N_BANKS; bank++) begin
      hot_bank = bank;
      run_hot_reads(3000);
    end

    // Reset with skid entries and reads in flight, then traffic from the first cycle
    hot_bank = 2;
    set_traffic(100, 100, 90, 90, 50);
    stop_traffic = 1'b0;
    repeat (500) @(posedge clk);
    reset_left = 3;
    repeat (5) @(posedge clk);
    if (rst_n !== 1'b1 || first_accesses != 2) report_failure("reset sequence did not run");
    repeat (1000) @(posedge clk);
    stop_traffic = 1'b1;
    while (read_q.size() > 0 || presenting) @(posedge clk);
    $display("phase %-26s done", "reset in traffic");

    set_traffic(80, 80, 50, 50, 30);
    run_phase("random after reset", 10_000);

    $display("writes %0d, skid entries %0d, skid hits %0d, drains with read in flight %0d",
             writes_done, skid_entries, skid_hits, drain_in_flight);
    $display(
        "writes meeting a read in their bank %0d, reads of a slot written in the same cycle %0d",
        meet_other_slot, same_cycle);
    if (skid_hits < 500 || drain_in_flight < 100 || meet_other_slot < 1000 || stalls < 100 ||
        same_cycle < 20) begin
      report_failure(
          "stimulus missed a skid hit, drain in flight, bank meeting or same-cycle read");
    end
    if (stalls_other_bank != 0) report_failure("stalls outside the skid rule");
    $display("ath_store %s: %0d passed, %0d failed", BUILD_NAME, passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  // Watchdog
  always @(posedge clk) begin
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at %0d cycles", cycles);
      $display("ath_store %s: %0d passed, %0d failed", BUILD_NAME, passed, failed + 1);
      $fatal(1);
    end
  end

endmodule
