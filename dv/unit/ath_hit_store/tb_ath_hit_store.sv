// Unit testbench of the hit store against a golden array, with list walks driven from the link
`timescale 1ns / 1ps

module tb_ath_hit_store;
  import ath_pkg::*;

  localparam int WATCHDOG_CYCLES = 1_000_000;
  localparam int MAX_REPORTS = 20;
  localparam int NO_ENTRY = -1;
  localparam int LIST_MAX = 64;

  typedef struct {
    int entry;
    hit_rec_t rec;
    hit_entry_t link;
  } write_t;

  logic clk;
  logic rst_n;
  logic wr_valid;
  hit_entry_t wr_entry;
  hit_rec_t wr_data;
  hit_entry_t wr_link;
  logic rd_valid;
  hit_entry_t rd_entry;
  hit_entry_t rd_entry_drv;
  logic rd_follow;
  hit_rec_t rd_data;
  hit_entry_t rd_link;

  // Golden state. A write is taken at one edge and reaches the array at the next.
  hit_rec_t mem_rec[HIT_ENTRIES];
  hit_entry_t mem_link[HIT_ENTRIES];
  bit written[HIT_ENTRIES];
  bit landing_valid;
  int landing_entry;
  hit_rec_t landing_rec;
  hit_entry_t landing_link;
  bit expect_valid;
  hit_rec_t expect_rec;
  hit_entry_t expect_link;
  int last_rd_entry;
  bit read_last_edge;
  write_t script_q[$];

  // List walk
  int walk_list[$];
  int walk_index;
  bit walking;
  bit walk_stall_allowed;

  // Stimulus controls
  int wr_pct;
  int rd_pct;
  bit stop_traffic;
  int reset_left;

  // Results
  int passed;
  int failed;
  int cycles;
  int reset_cycles;
  int reads_checked;
  int holds_checked;
  int holds_over_write;
  int walk_steps;
  int walks_done;
  int both_ports;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // The walk feeds the link straight back, as the drain does
  assign rd_entry = rd_follow ? rd_link : rd_entry_drv;

  ath_hit_store u_dut (
      .i_clk     (clk),
      .i_rst_n   (rst_n),
      .i_wr_valid(wr_valid),
      .i_wr_entry(wr_entry),
      .i_wr_data (wr_data),
      .i_wr_link (wr_link),
      .i_rd_valid(rd_valid),
      .i_rd_entry(rd_entry),
      .o_rd_data (rd_data),
      .o_rd_link (rd_link)
  );

  function automatic hit_rec_t random_rec();
    return hit_rec_t'({$urandom, $urandom, $urandom, $urandom, $urandom, $urandom});
  endfunction

  function automatic void report_failure(string message);
    failed++;
    if (failed <= MAX_REPORTS) $display("FAIL cycle %0d: %s", cycles, message);
  endfunction

  // An entry may be read when it has landed and no write to it is pending or presented
  function automatic bit readable(int entry, bit next_wr_valid, int next_wr_entry);
    if (!written[entry]) return 1'b0;
    if (landing_valid && landing_entry == entry) return 1'b0;
    if (next_wr_valid && next_wr_entry == entry) return 1'b0;
    return 1'b1;
  endfunction

  function automatic int pick_readable(bit next_wr_valid, int next_wr_entry);
    int entry;
    for (int attempt = 0; attempt < 32; attempt++) begin
      entry = $urandom_range(HIT_ENTRIES - 1);
      if (readable(entry, next_wr_valid, next_wr_entry)) return entry;
    end
    return NO_ENTRY;
  endfunction

  function automatic bit in_walk(int entry);
    foreach (walk_list[index]) if (walk_list[index] == entry) return 1'b1;
    return 1'b0;
  endfunction

  always @(posedge clk) begin
    cycles <= cycles + 1;

    // Read data: held from the cycle after a read until the next read
    if (expect_valid) begin
      if (rd_data !== expect_rec || rd_link !== expect_link) begin
        report_failure(
            $sformatf(
            "read data %h link %0d, expected %h link %0d", rd_data, rd_link, expect_rec, expect_link
            ));
      end else begin
        passed++;
        if (!read_last_edge) holds_checked++;
      end
    end

    // Land the write taken at the last edge
    if (landing_valid) begin
      if (expect_valid && landing_entry == last_rd_entry) holds_over_write++;
      mem_rec[landing_entry]  = landing_rec;
      mem_link[landing_entry] = landing_link;
      written[landing_entry]  = 1'b1;
    end

    // Read at this edge sees every landed write
    if (rd_valid) begin
      if (landing_valid && landing_entry == int'(rd_entry))
        report_failure("testbench read an entry at its write");
      if (wr_valid && wr_entry == rd_entry) report_failure("testbench read an entry at its write");
      if (!written[rd_entry]) report_failure("testbench read an unwritten entry");
      expect_valid  = 1'b1;
      expect_rec    = mem_rec[rd_entry];
      expect_link   = mem_link[rd_entry];
      last_rd_entry = int'(rd_entry);
      reads_checked++;
      if (wr_valid) both_ports++;
      if (walking) begin
        if (int'(rd_entry) != walk_list[walk_index]) begin
          report_failure($sformatf(
                         "walk step %0d read entry %0d, expected %0d",
                         walk_index,
                         rd_entry,
                         walk_list[walk_index]
                         ));
        end
        walk_index++;
        walk_steps++;
      end
    end
    read_last_edge = rd_valid;

    landing_valid = wr_valid && rst_n;
    landing_entry = int'(wr_entry);
    landing_rec = wr_data;
    landing_link = wr_link;

    if (!rst_n) begin
      reset_cycles <= reset_cycles + 1;
      wr_valid <= 1'b0;
      rd_valid <= 1'b0;
      rd_follow <= 1'b0;
      if (reset_left > 0) reset_left--;
      else rst_n <= 1'b1;
    end else begin
      bit next_wr_valid;
      int next_wr_entry;
      int next_rd;
      reset_cycles <= 0;

      // Next write, from the script or random but never to an entry of the list being walked
      if (script_q.size() > 0) begin
        write_t write;
        write = script_q.pop_front();
        next_wr_valid = 1'b1;
        next_wr_entry = write.entry;
        wr_data <= write.rec;
        wr_link <= write.link;
      end else begin
        next_wr_valid = !stop_traffic && ($urandom_range(99) < wr_pct);
        next_wr_entry = $urandom_range(HIT_ENTRIES - 1);
        while (walking && in_walk(next_wr_entry)) next_wr_entry = $urandom_range(HIT_ENTRIES - 1);
        wr_data <= random_rec();
        wr_link <= hit_entry_t'($urandom);
      end
      wr_valid <= next_wr_valid;
      wr_entry <= hit_entry_t'(next_wr_entry);

      // Next read
      if (walking) begin
        if (walk_index == walk_list.size()) begin
          walking = 1'b0;
          walks_done++;
          rd_valid  <= 1'b0;
          rd_follow <= 1'b0;
        end else if (walk_stall_allowed && $urandom_range(99) < 30) begin
          rd_valid  <= 1'b0;
          rd_follow <= 1'b1;
        end else begin
          rd_valid <= 1'b1;
          rd_follow <= (walk_index != 0);
          rd_entry_drv <= hit_entry_t'(walk_list[0]);
        end
      end else begin
        rd_follow <= 1'b0;
        next_rd = NO_ENTRY;
        if (!stop_traffic && $urandom_range(99) < rd_pct)
          next_rd = pick_readable(next_wr_valid, next_wr_entry);
        rd_valid <= (next_rd != NO_ENTRY);
        rd_entry_drv <= hit_entry_t'((next_rd == NO_ENTRY) ? $urandom : next_rd);
      end

      if (reset_left > 0) rst_n <= 1'b0;
    end
  end

  task automatic run_phase(string name, int length, int wr, int rd);
    int start_reads;
    start_reads = reads_checked;
    wr_pct = wr;
    rd_pct = rd;
    stop_traffic = 1'b0;
    repeat (length) @(posedge clk);
    stop_traffic = 1'b1;
    repeat (3) @(posedge clk);
    $display("phase %-24s %0d reads checked", name, reads_checked - start_reads);
  endtask

  // Lay a list of distinct entries with links through the write port, then walk it with
  // the read address taken from the link, while other entries are written every cycle
  task automatic run_walk(int length, bit stalls);
    int order[HIT_ENTRIES];
    int steps_before;
    for (int entry = 0; entry < HIT_ENTRIES; entry++) order[entry] = entry;
    order.shuffle();
    walk_list.delete();
    for (int index = 0; index < length; index++) walk_list.push_back(order[index]);

    stop_traffic = 1'b1;
    for (int index = 0; index < length; index++) begin
      write_t write;
      write.entry = walk_list[index];
      write.rec   = random_rec();
      write.link  = hit_entry_t'((index + 1 < length) ? walk_list[index+1] : order[length]);
      script_q.push_back(write);
    end
    while (script_q.size() > 0) @(posedge clk);
    repeat (3) @(posedge clk);

    steps_before = walk_steps;
    walk_index = 0;
    walk_stall_allowed = stalls;
    walking = 1'b1;
    wr_pct = 100;
    stop_traffic = 1'b0;
    while (walking) @(posedge clk);
    stop_traffic = 1'b1;
    repeat (2) @(posedge clk);
    if (walk_steps - steps_before != length) begin
      report_failure($sformatf(
                     "walk of %0d entries took %0d steps", length, walk_steps - steps_before));
    end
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
    holds_checked = 0;
    holds_over_write = 0;
    walk_steps = 0;
    walks_done = 0;
    both_ports = 0;
    landing_valid = 1'b0;
    expect_valid = 1'b0;
    last_rd_entry = NO_ENTRY;
    read_last_edge = 1'b0;
    walking = 1'b0;
    walk_index = 0;
    walk_stall_allowed = 1'b0;
    stop_traffic = 1'b1;
    wr_pct = 0;
    rd_pct = 0;
    wr_valid = 1'b0;
    rd_valid = 1'b0;
    rd_follow = 1'b0;
    wr_entry = '0;
    wr_link = '0;
    wr_data = '0;
    rd_entry_drv = '0;
    for (int entry = 0; entry < HIT_ENTRIES; entry++) written[entry] = 1'b0;

    rst_n = 1'b0;
    reset_left = 3;
    repeat (6) @(posedge clk);

    run_phase("fill", 2000, 100, 20);
    run_phase("random", 10_000, 60, 60);
    run_phase("both ports every cycle", 10_000, 100, 100);
    run_phase("sparse reads", 5000, 90, 10);

    for (int walk = 0; walk < 20; walk++) run_walk($urandom_range(LIST_MAX, 2), 1'b0);
    $display("phase %-24s %0d steps", "list walks", walk_steps);
    for (int walk = 0; walk < 20; walk++) run_walk($urandom_range(LIST_MAX, 2), 1'b1);
    $display("phase %-24s %0d steps", "list walks with stalls", walk_steps);

    // Reset in traffic: the array keeps its contents, and a write taken before the reset
    // edge still lands
    wr_pct = 80;
    rd_pct = 80;
    stop_traffic = 1'b0;
    repeat (500) @(posedge clk);
    reset_left = 2;
    repeat (6) @(posedge clk);
    if (rst_n !== 1'b1) report_failure("reset sequence did not run");
    run_phase("random after reset", 5000, 70, 70);

    $display("reads %0d, reads after a held cycle %0d, holds across a write %0d, walk steps %0d",
             reads_checked, holds_checked, holds_over_write, walk_steps);
    if (walks_done != 40 || holds_checked < 1000 || holds_over_write < 10 || both_ports < 5000) begin
      report_failure("stimulus missed a walk, a held read or a cycle with both ports");
    end
    $display("ath_hit_store: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1);
    $finish;
  end

  always @(posedge clk) begin
    if (cycles > WATCHDOG_CYCLES) begin
      $display("FAIL: watchdog at %0d cycles", cycles);
      $display("ath_hit_store: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1);
    end
  end

endmodule
