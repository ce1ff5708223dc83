// Unit testbench of the merge tree at the block key width and at the formal key width

module tb_ath_merge #(
    parameter int unsigned SEED = 1
);

  localparam int unsigned BLOCK_KEY_W = 35;
  localparam int unsigned FORMAL_KEY_W = 4;
  localparam int WATCHDOG_CYCLES = 2_000_000;

  logic clk;
  logic wide_done;
  logic narrow_done;
  int   wide_passed;
  int   wide_failed;
  int   narrow_passed;
  int   narrow_failed;
  int   cycles;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  tb_ath_merge_env #(
      .KEY_W(BLOCK_KEY_W),
      .SEED (SEED),
      .NAME ("key35")
  ) u_wide (
      .i_clk   (clk),
      .o_done  (wide_done),
      .o_passed(wide_passed),
      .o_failed(wide_failed)
  );

  tb_ath_merge_env #(
      .KEY_W(FORMAL_KEY_W),
      .SEED (SEED + 1),
      .NAME ("key4")
  ) u_narrow (
      .i_clk   (clk),
      .o_done  (narrow_done),
      .o_passed(narrow_passed),
      .o_failed(narrow_failed)
  );

  // Watchdog
  initial begin
    cycles = 0;
    while (cycles < WATCHDOG_CYCLES) begin
      @(posedge clk);
      cycles++;
    end
    $fatal(1, "tb_ath_merge: watchdog after %0d cycles", WATCHDOG_CYCLES);
  end

  initial begin
    #2;
    wait (wide_done === 1'b1 && narrow_done === 1'b1);
    $display("ath_merge: %0d passed, %0d failed", wide_passed + narrow_passed,
             wide_failed + narrow_failed);
    if (wide_failed + narrow_failed != 0) begin
      $fatal(1, "ath_merge: failures");
    end
    $finish;
  end

endmodule
