// Unit testbench of the run generator
module tb_ath_rungen;
  import ath_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;
  localparam int unsigned PIPE_SLACK = 48;

  logic clk;
  logic rst_n;
  logic in_valid;
  logic in_ready;
  sort_elem_t in_data;
  logic out_valid;
  logic out_ready;
  sort_elem_t out_data;

  ath_rungen u_dut (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_valid(in_valid),
      .o_ready(in_ready),
      .i_data (in_data),
      .o_valid(out_valid),
      .i_ready(out_ready),
      .o_data (out_data)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Stimulus and expected streams
  sort_elem_t stim_q[$];
  sort_elem_t expect_q[$];
  int unsigned drive_index;
  int unsigned check_index;
  int unsigned gap_percent;
  int unsigned stall_percent;
  int unsigned long_stall_per_mille;
  int unsigned stall_left;
  int unsigned sequence_number;
  int unsigned passed;
  int unsigned failed;
  int unsigned batch_errors;
  int unsigned cycle;
  bit running;

  // Keys: random, few distinct values, all equal, rising, falling
  typedef enum int {
    KEYS_RANDOM,
    KEYS_FEW,
    KEYS_EQUAL,
    KEYS_RISING,
    KEYS_FALLING
  } key_mode_e;

  function automatic key_t draw_key(key_mode_e mode, int unsigned position);
    key_t key;
    case (mode)
      KEYS_RANDOM: key = key_t'({$urandom(), $urandom()});
      KEYS_FEW: key = key_t'({$urandom_range(3), 31'h0} | 35'($urandom_range(2)));
      KEYS_EQUAL: key = key_t'(35'h2_1234_5678);
      KEYS_RISING: key = key_t'(position);
      default: key = key_t'(35'h7_FFFF_FFFF - 35'(position));
    endcase
    return key;
  endfunction

  // Reference: aligned chunks of 16, each stable-sorted by key
  task automatic add_batch(int unsigned length, key_mode_e mode);
    sort_elem_t batch[$];
    sort_elem_t chunk[$];
    sort_elem_t element;
    int unsigned position;
    for (int unsigned i = 0; i < length; i++) begin
      element.pair.key   = draw_key(mode, i);
      element.pair.slot  = slot_t'(sequence_number);
      element.batch_last = (i == length - 1);
      sequence_number++;
      stim_q.push_back(element);
      batch.push_back(element);
    end
    position = 0;
    while (position < length) begin
      chunk.delete();
      for (int unsigned i = position; i < length && i < position + RUN_LEN; i++) begin
        element = batch[i];
        element.batch_last = 1'b0;
        chunk.push_back(element);
      end
      // insertion sort keeps equal keys in arrival order
      for (int i = 1; i < chunk.size(); i++) begin
        element = chunk[i];
        for (int j = i - 1; j >= 0; j--) begin
          if (chunk[j].pair.key > element.pair.key) begin
            chunk[j+1] = chunk[j];
            chunk[j]   = element;
          end else begin
            break;
          end
        end
      end
      foreach (chunk[i]) begin
        expect_q.push_back(chunk[i]);
      end
      position += RUN_LEN;
    end
    expect_q[expect_q.size()-1].batch_last = 1'b1;
  endtask

  // Driver
  always @(posedge clk) begin
    if (!rst_n || !running) begin
      in_valid <= 1'b0;
    end else begin
      if (in_valid && in_ready) begin
        drive_index++;
      end
      if (in_valid && !in_ready) begin
        in_valid <= 1'b1;
      end else if (drive_index < stim_q.size() && $urandom_range(99) >= gap_percent) begin
        in_valid <= 1'b1;
        in_data  <= stim_q[drive_index];
      end else begin
        in_valid <= 1'b0;
        in_data  <= sort_elem_t'({$urandom(), $urandom()});
      end
    end
  end

  // Monitor and output backpressure
  always @(posedge clk) begin
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("watchdog: %0d cycles, %0d of %0d checked", cycle, check_index, expect_q.size());
      $display("ath_rungen: %0d passed, %0d failed", passed, failed + 1);
      $fatal(1, "watchdog expired");
    end
    if (!rst_n) begin
      out_ready <= 1'b0;
      if (in_ready || out_valid) begin
        batch_errors++;
        $display("error: ready or valid high in reset at cycle %0d", cycle);
      end
    end else begin
      if (out_valid && out_ready) begin
        if (check_index >= expect_q.size()) begin
          batch_errors++;
          $display("error: unexpected output %h at cycle %0d", out_data, cycle);
        end else if (out_data !== expect_q[check_index]) begin
          batch_errors++;
          $display("error: output %0d is %h, expected %h", check_index, out_data,
                   expect_q[check_index]);
        end else if (out_data.batch_last) begin
          passed++;
        end
        check_index++;
      end
      if (stall_left != 0) begin
        stall_left--;
        out_ready <= 1'b0;
      end else if (long_stall_per_mille != 0 && $urandom_range(999) < long_stall_per_mille) begin
        stall_left = $urandom_range(3000, 500);
        out_ready <= 1'b0;
      end else begin
        out_ready <= ($urandom_range(99) >= stall_percent);
      end
    end
  end

  task automatic clear_streams();
    stim_q.delete();
    expect_q.delete();
    drive_index = 0;
    check_index = 0;
    stall_left  = 0;
  endtask

  task automatic finish_case(string name);
    if (batch_errors != 0) begin
      failed += batch_errors;
      $display("case %s: %0d errors", name, batch_errors);
      $display("ath_rungen: %0d passed, %0d failed", passed, failed);
      $fatal(1, "case %s failed", name);
    end
    $display("case %s: done at cycle %0d", name, cycle);
  endtask

  // Run the queued stream to completion
  task automatic run_case(string name, int unsigned gaps, int unsigned stalls,
                          int unsigned long_stalls);
    gap_percent = gaps;
    stall_percent = stalls;
    long_stall_per_mille = long_stalls;
    running = 1'b1;
    while (check_index < expect_q.size()) begin
      @(posedge clk);
    end
    repeat (50) @(posedge clk);
    if (check_index != expect_q.size() || out_valid) begin
      batch_errors++;
      $display("error: %0d outputs, expected %0d", check_index, expect_q.size());
    end
    running = 1'b0;
    finish_case(name);
    clear_streams();
  endtask

  task automatic reset_dut(int unsigned cycles);
    #0.1 rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #0.1 rst_n = 1'b1;
  endtask

  initial begin
    int unsigned start_cycle;
    int unsigned elapsed;
    int unsigned seed;
    // fixed seed unless +seed=N asks for another
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    passed = 0;
    failed = 0;
    batch_errors = 0;
    cycle = 0;
    sequence_number = 0;
    running = 1'b0;
    clear_streams();
    reset_dut(4);

    // Aligned lengths around one run
    for (int i = 0; i < 17; i++) begin
      int unsigned lengths[17] = '{1, 15, 16, 17, 2, 31, 32, 33, 1, 1, 1, 64, 3, 8, 9, 7, 1};
      add_batch(lengths[i], KEYS_RANDOM);
    end
    run_case("short_random", 0, 0, 0);

    for (int i = 0; i < 17; i++) begin
      int unsigned lengths[17] = '{1, 15, 16, 17, 2, 31, 32, 33, 1, 1, 1, 64, 3, 8, 9, 7, 1};
      add_batch(lengths[i], KEYS_EQUAL);
      add_batch(lengths[i], KEYS_FALLING);
      add_batch(lengths[i], KEYS_FEW);
    end
    run_case("short_ties", 20, 20, 0);

    // Full batches back to back must stream at one pair per cycle
    for (int i = 0; i < 4; i++) begin
      add_batch(BATCH_MAX, (i == 0) ? KEYS_FALLING : KEYS_RANDOM);
    end
    start_cycle = cycle;
    run_case("throughput", 0, 0, 0);
    elapsed = cycle - start_cycle - 50;
    $display("throughput: %0d pairs in %0d cycles", 4 * BATCH_MAX, elapsed);
    if (elapsed > 4 * BATCH_MAX + PIPE_SLACK) begin
      failed++;
      $display("ath_rungen: %0d passed, %0d failed", passed, failed);
      $fatal(1, "throughput below one pair per cycle");
    end
    passed++;

    // Random lengths, gaps and backpressure
    for (int i = 0; i < 60; i++) begin
      int unsigned length;
      int band;
      band = $urandom_range(3);
      case (band)
        0: length = $urandom_range(40, 1);
        1: length = $urandom_range(BATCH_MAX, 1);
        2: length = 16 * $urandom_range(8, 1) + $urandom_range(2) - 1;
        default: length = $urandom_range(200, 1);
      endcase
      add_batch(length, key_mode_e'($urandom_range(4)));
    end
    run_case("random", 30, 30, 0);

    // Long output stalls, as when bank 0 is busy
    for (int i = 0; i < 30; i++) begin
      add_batch($urandom_range(BATCH_MAX, 1), ($urandom_range(1) != 0) ? KEYS_FEW : KEYS_RANDOM);
    end
    run_case("long_stalls", 10, 10, 2);

    // Reset in mid-traffic, then a clean case
    for (int i = 0; i < 10; i++) begin
      add_batch($urandom_range(300, 1), KEYS_RANDOM);
    end
    gap_percent = 10;
    stall_percent = 40;
    running = 1'b1;
    repeat (700) @(posedge clk);
    reset_dut(3);
    running = 1'b0;
    clear_streams();
    @(posedge clk);
    for (int i = 0; i < 6; i++) begin
      add_batch($urandom_range(100, 1), KEYS_FEW);
    end
    run_case("after_reset", 0, 20, 0);

    $display("ath_rungen: %0d passed, %0d failed", passed, failed);
    $finish;
  end

endmodule
