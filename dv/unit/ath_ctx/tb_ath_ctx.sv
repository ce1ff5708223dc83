// Unit testbench for the context state machine and close marker queue
module tb_ath_ctx;
  import ath_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 200_000;
  localparam int unsigned RANDOM_CYCLES = 40_000;
  localparam int unsigned MARK_DEPTH = N_CTX + 1;

  logic clk;
  logic rst_n;

  // Commands
  logic cmd_valid;
  cmd_e cmd;
  logic [CTX_W-1:0] cmd_ctx;
  logic [AXI_ADDR_W-1:0] save_addr;
  logic [AXI_ADDR_W-1:0] restore_addr;
  logic [RECORD_COUNT_W-1:0] restore_count;

  // Context state
  ctx_state_e ctx_state[N_CTX];
  logic [COUNT_W-1:0] occupancy[N_CTX];
  logic [N_CTX-1:0] dispatch_busy;

  // Markers
  logic mark_valid;
  logic mark_ready;
  mark_cause_e mark_cause;
  logic [CTX_W-1:0] mark_ctx;

  // Save and restore side
  logic restore_valid;
  logic restore_ready;
  payload_t restore_data;
  logic save_valid;
  logic save_ready;
  payload_t save_data;

  // AXI4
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

  // Status and events
  logic save_busy;
  logic restore_busy;
  logic [RECORD_COUNT_W-1:0] save_records;
  logic [RECORD_COUNT_W-1:0] restore_records;
  logic [N_CTX-1:0] ev_abort_done;
  logic [N_CTX-1:0] ev_save_done;
  logic ev_restore_done;
  logic ev_save_error;
  logic ev_restore_error;
  logic ev_cmd_error;
  logic ev_saved;

  ath_ctx u_dut (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_cmd_valid       (cmd_valid),
      .i_cmd             (cmd),
      .i_cmd_ctx         (cmd_ctx),
      .i_save_addr       (save_addr),
      .i_restore_addr    (restore_addr),
      .i_restore_count   (restore_count),
      .o_ctx_state       (ctx_state),
      .i_occupancy       (occupancy),
      .i_dispatch_busy   (dispatch_busy),
      .o_mark_valid      (mark_valid),
      .i_mark_ready      (mark_ready),
      .o_mark_cause      (mark_cause),
      .o_mark_ctx        (mark_ctx),
      .o_restore_valid   (restore_valid),
      .i_restore_ready   (restore_ready),
      .o_restore_data    (restore_data),
      .i_save_valid      (save_valid),
      .o_save_ready      (save_ready),
      .i_save_data       (save_data),
      .o_axi_awvalid     (axi_awvalid),
      .i_axi_awready     (axi_awready),
      .o_axi_awid        (axi_awid),
      .o_axi_awaddr      (axi_awaddr),
      .o_axi_awlen       (axi_awlen),
      .o_axi_awsize      (axi_awsize),
      .o_axi_awburst     (axi_awburst),
      .o_axi_awcache     (axi_awcache),
      .o_axi_awprot      (axi_awprot),
      .o_axi_wvalid      (axi_wvalid),
      .i_axi_wready      (axi_wready),
      .o_axi_wdata       (axi_wdata),
      .o_axi_wstrb       (axi_wstrb),
      .o_axi_wlast       (axi_wlast),
      .i_axi_bvalid      (axi_bvalid),
      .o_axi_bready      (axi_bready),
      .i_axi_bid         (axi_bid),
      .i_axi_bresp       (axi_bresp),
      .o_axi_arvalid     (axi_arvalid),
      .i_axi_arready     (axi_arready),
      .o_axi_arid        (axi_arid),
      .o_axi_araddr      (axi_araddr),
      .o_axi_arlen       (axi_arlen),
      .o_axi_arsize      (axi_arsize),
      .o_axi_arburst     (axi_arburst),
      .o_axi_arcache     (axi_arcache),
      .o_axi_arprot      (axi_arprot),
      .i_axi_rvalid      (axi_rvalid),
      .o_axi_rready      (axi_rready),
      .i_axi_rid         (axi_rid),
      .i_axi_rdata       (axi_rdata),
      .i_axi_rresp       (axi_rresp),
      .i_axi_rlast       (axi_rlast),
      .o_save_busy       (save_busy),
      .o_restore_busy    (restore_busy),
      .o_save_records    (save_records),
      .o_restore_records (restore_records),
      .o_ev_abort_done   (ev_abort_done),
      .o_ev_save_done    (ev_save_done),
      .o_ev_restore_done (ev_restore_done),
      .o_ev_save_error   (ev_save_error),
      .o_ev_restore_error(ev_restore_error),
      .o_ev_cmd_error    (ev_cmd_error),
      .o_ev_saved        (ev_saved)
  );

  // Clock and watchdog
  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle = 0;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $display("tb_ath_ctx: watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  // Results
  int passed = 0;
  int failed = 0;
  int model_checks = 0;

  task automatic check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL at cycle %0d: %s", cycle, what);
    end
  endtask

  task automatic model_check(input bit ok, input string what);
    if (ok) begin
      model_checks++;
    end else begin
      failed++;
      $display("FAIL (model) at cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference model, written from the command table. It samples the inputs at every rising edge,
  // checks the outputs against its own state, then steps.
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    mark_cause_e cause;
    int ctx;
  } marker_t;

  ctx_state_e m_state[N_CTX];
  marker_t m_queue[$];
  logic [N_CTX-1:0] m_done;
  int m_max_queue = 0;
  int accepted_count = 0;
  marker_t accepted[$];

  function automatic bit queue_has_marker_of(input int c);
    foreach (m_queue[i]) begin
      if (m_queue[i].cause != MARK_FLUSH && m_queue[i].ctx == c) return 1;
    end
    return 0;
  endfunction

  function automatic bit queue_has_flush();
    foreach (m_queue[i]) if (m_queue[i].cause == MARK_FLUSH) return 1;
    return 0;
  endfunction

  task automatic model_reset();
    for (int c = 0; c < N_CTX; c++) m_state[c] = CTX_DISABLED;
    m_queue.delete();
    m_done = '0;
  endtask

  task automatic model_compare();
    for (int c = 0; c < N_CTX; c++) begin
      model_check(ctx_state[c] === m_state[c], $sformatf(
                  "context %0d state %s, model %s", c, ctx_state[c].name(), m_state[c].name()));
    end
    model_check(mark_valid === (m_queue.size() != 0), $sformatf(
                "mark valid %b, model queue %0d", mark_valid, m_queue.size()));
    if (m_queue.size() != 0) begin
      model_check(
          mark_cause === m_queue[0].cause && 32'(mark_ctx) === m_queue[0].ctx ||
                  mark_cause === MARK_FLUSH && m_queue[0].cause == MARK_FLUSH,
          $sformatf(
          "marker %s ctx %0d, model %s ctx %0d",
          mark_cause.name(),
          mark_ctx,
          m_queue[0].cause.name(),
          m_queue[0].ctx
          ));
    end
    model_check(ev_abort_done === m_done, $sformatf("abort done %b, model %b", ev_abort_done, m_done
                ));

    // Save and restore side idle
    model_check(restore_valid === 1'b0 && save_ready === 1'b1,
                "restore valid low, save ready high");
    model_check(restore_data === '0, "restore data zero");
    model_check(save_busy === 1'b0 && restore_busy === 1'b0, "engines not busy");
    model_check(save_records === '0 && restore_records === '0, "record counts zero");
    model_check(
        ev_save_done === '0 && ev_restore_done === 1'b0 && ev_save_error === 1'b0 &&
                ev_restore_error === 1'b0 && ev_saved === 1'b0,
        "save and restore events low");
    model_check(axi_awvalid === 1'b0 && axi_wvalid === 1'b0 && axi_arvalid === 1'b0,
                "AXI valids low");
    model_check(axi_bready === 1'b1 && axi_rready === 1'b1, "AXI BREADY and RREADY high");
    model_check(
        axi_awid === '0 && axi_awaddr === '0 && axi_awlen === '0 && axi_awsize === '0 &&
                axi_awburst === '0 && axi_awcache === '0 && axi_awprot === '0,
        "AXI AW outputs zero");
    model_check(axi_wdata === '0 && axi_wstrb === '0 && axi_wlast === 1'b0, "AXI W outputs zero");
    model_check(
        axi_arid === '0 && axi_araddr === '0 && axi_arlen === '0 && axi_arsize === '0 &&
                axi_arburst === '0 && axi_arcache === '0 && axi_arprot === '0,
        "AXI AR outputs zero");
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_check(
          mark_valid === 1'b0 && restore_valid === 1'b0 && axi_awvalid === 1'b0 &&
                  axi_wvalid === 1'b0 && axi_arvalid === 1'b0 && save_ready === 1'b0 &&
                  axi_bready === 1'b0 && axi_rready === 1'b0,
          "valid and ready low in reset");
      model_reset();
    end else begin
      logic [N_CTX-1:0] done_next;
      logic error_next;
      ctx_state_e state_before[N_CTX];
      bit waiting_before[N_CTX];
      done_next  = '0;
      error_next = 1'b0;
      model_compare();
      state_before = m_state;
      for (int c = 0; c < N_CTX; c++) waiting_before[c] = queue_has_marker_of(c);

      // Marker handshake
      if (m_queue.size() != 0 && mark_ready) begin
        accepted.push_back(m_queue[0]);
        accepted_count++;
        void'(m_queue.pop_front());
      end

      // Abort completion, with the marker accepted in an earlier cycle
      for (int c = 0; c < N_CTX; c++) begin
        if (state_before[c] == CTX_ABORTING && !waiting_before[c] && occupancy[c] == 0 &&
            !dispatch_busy[c]) begin
          m_state[c]   = CTX_DISABLED;
          done_next[c] = 1'b1;
        end
      end

      // Command table
      if (cmd_valid) begin
        ctx_state_e s;
        s = state_before[cmd_ctx];
        case (cmd)
          CMD_ENABLE: begin
            if (s == CTX_DISABLED) m_state[cmd_ctx] = CTX_ACTIVE;
            else if (s != CTX_ACTIVE) error_next = 1'b1;
          end
          CMD_DISABLE: begin
            if (s == CTX_ACTIVE) m_state[cmd_ctx] = CTX_DISABLED;
            else if (s != CTX_DISABLED) error_next = 1'b1;
          end
          CMD_FLUSH: begin
            if (!queue_has_flush()) m_queue.push_back('{cause: MARK_FLUSH, ctx: 0});
          end
          CMD_ABORT: begin
            if (s == CTX_ACTIVE) begin
              m_state[cmd_ctx] = CTX_ABORTING;
              m_queue.push_back('{cause: MARK_ABORT, ctx: int'(cmd_ctx)});
            end else if (s != CTX_ABORTING) begin
              error_next = 1'b1;
            end
          end
          default: error_next = 1'b1;
        endcase
      end
      model_check(ev_cmd_error === error_next, $sformatf(
                  "command error %b, model %b", ev_cmd_error, error_next));
      if (m_queue.size() > m_max_queue) m_max_queue = m_queue.size();
      model_check(m_queue.size() <= MARK_DEPTH, "marker queue within its depth");
      m_done = done_next;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Drivers. Inputs change at the falling edge.
  // ---------------------------------------------------------------------------------------------
  bit random_ready = 1'b0;
  int ready_percent = 50;

  always @(negedge clk) begin
    if (random_ready) mark_ready = ($urandom_range(0, 99) < ready_percent);
    // Stray AXI traffic that must be drained and ignored
    axi_awready = 1'($urandom);
    axi_wready = 1'($urandom);
    axi_arready = 1'($urandom);
    axi_bvalid = ($urandom_range(0, 9) == 0);
    axi_bid = 4'($urandom);
    axi_bresp = 2'($urandom);
    axi_rvalid = ($urandom_range(0, 9) == 0);
    axi_rid = 4'($urandom);
    axi_rdata = {$urandom, $urandom, $urandom, $urandom};
    axi_rresp = 2'($urandom);
    axi_rlast = 1'($urandom);
    restore_ready = 1'($urandom);
    save_valid = 1'($urandom);
    save_data = payload_t'(PAYLOAD_W'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    }));
    save_addr = $urandom;
    restore_addr = $urandom;
    restore_count = 16'($urandom);
  end

  // Issue one command in the next cycle
  task automatic send(input cmd_e command, input int c);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = command;
    cmd_ctx = 2'(c);
    @(negedge clk);
    cmd_valid = 1'b0;
    cmd = cmd_e'(3'($urandom_range(0, 5)));
    cmd_ctx = 2'($urandom);
  endtask

  task automatic idle(input int cycles);
    repeat (cycles) @(negedge clk);
  endtask

  task automatic reset_dut(input int cycles);
    @(negedge clk);
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    repeat (cycles) @(negedge clk);
    rst_n = 1'b1;
  endtask

  task automatic set_load(input int c, input int occ, input bit busy);
    occupancy[c] = 12'(occ);
    dispatch_busy[c] = busy;
  endtask

  // Wait until the marker queue drains, with ready forced high
  task automatic drain_markers();
    bit saved_random = random_ready;
    random_ready = 1'b0;
    @(negedge clk);
    mark_ready = 1'b1;
    repeat (MARK_DEPTH + 2) @(negedge clk);
    check(mark_valid == 1'b0, "marker queue drained");
    mark_ready   = 1'b0;
    random_ready = saved_random;
  endtask

  // Bring context c to a state with markers drained and the context kept loaded
  task automatic bring_to(input int c, input ctx_state_e target);
    set_load(c, 1, 1'b0);
    case (ctx_state[c])
      CTX_ABORTING: begin
        drain_markers();
        set_load(c, 0, 1'b0);
        idle(2);
        set_load(c, 1, 1'b0);
      end
      CTX_ACTIVE: if (target != CTX_ACTIVE && target != CTX_ABORTING) send(CMD_DISABLE, c);
      default: ;
    endcase
    if (target == CTX_ACTIVE || target == CTX_ABORTING) begin
      if (ctx_state[c] == CTX_DISABLED) send(CMD_ENABLE, c);
    end
    if (target == CTX_ABORTING) send(CMD_ABORT, c);
    drain_markers();
    idle(1);
    check(ctx_state[c] == target, $sformatf(
          "context %0d brought to %s, is %s", c, target.name(), ctx_state[c].name()));
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  task automatic test_reset_values();
    for (int c = 0; c < N_CTX; c++) check(ctx_state[c] == CTX_DISABLED, "DISABLED after reset");
    check(mark_valid == 1'b0, "no marker after reset");
    check(ev_abort_done == '0 && ev_cmd_error == 1'b0, "no event after reset");
    check(save_ready == 1'b1 && axi_bready == 1'b1 && axi_rready == 1'b1,
          "save ready, BREADY and RREADY high after reset");
  endtask

  // The command table, entry by entry
  task automatic test_command_table();
    ctx_state_e states[3] = '{CTX_DISABLED, CTX_ACTIVE, CTX_ABORTING};
    cmd_e commands[6] = '{CMD_ENABLE, CMD_DISABLE, CMD_FLUSH, CMD_ABORT, CMD_SAVE, CMD_RESTORE};
    // Expected next state, command error and marker, indexed [command][state]
    ctx_state_e expect_state[6][3] = '{
        '{CTX_ACTIVE, CTX_ACTIVE, CTX_ABORTING},
        '{CTX_DISABLED, CTX_DISABLED, CTX_ABORTING},
        '{CTX_DISABLED, CTX_ACTIVE, CTX_ABORTING},
        '{CTX_DISABLED, CTX_ABORTING, CTX_ABORTING},
        '{CTX_DISABLED, CTX_ACTIVE, CTX_ABORTING},
        '{CTX_DISABLED, CTX_ACTIVE, CTX_ABORTING}
    };
    bit expect_error[6][3] = '{
        '{0, 0, 1},
        '{0, 0, 1},
        '{0, 0, 0},
        '{1, 0, 0},
        '{1, 1, 1},
        '{1, 1, 1}
    };
    int expect_marker[6][3] = '{  // -1 none, else cause
        '{-1, -1, -1},
        '{-1, -1, -1},
        '{MARK_FLUSH, MARK_FLUSH, MARK_FLUSH},
        '{-1, MARK_ABORT, -1},
        '{-1, -1, -1},
        '{-1, -1, -1}
    };
    for (int c = 0; c < N_CTX; c++) begin
      for (int k = 0; k < 6; k++) begin
        for (int s = 0; s < 3; s++) begin
          int errors_seen = 0;
          int markers_before;
          bring_to(c, states[s]);
          markers_before = accepted_count;
          @(negedge clk);
          cmd_valid = 1'b1;
          cmd = commands[k];
          cmd_ctx = 2'(c);
          // The refusal shows in the arrival cycle, the new state in the next one
          #2;
          check(ev_cmd_error == expect_error[k][s], $sformatf(
                "%s in %s: command error %b, expected %b",
                commands[k].name(),
                states[s].name(),
                ev_cmd_error,
                expect_error[k][s]
                ));
          @(negedge clk);
          cmd_valid = 1'b0;
          #2;
          check(ctx_state[c] == expect_state[k][s], $sformatf(
                "%s in %s on context %0d: state %s, expected %s",
                commands[k].name(),
                states[s].name(),
                c,
                ctx_state[c].name(),
                expect_state[k][s].name()
                ));
          check(ev_cmd_error == 1'b0, "command error is one pulse");
          check(mark_valid == (expect_marker[k][s] >= 0), $sformatf(
                "%s in %s: marker valid %b", commands[k].name(), states[s].name(), mark_valid));
          if (expect_marker[k][s] >= 0) begin
            check(
                int'(mark_cause) == expect_marker[k][s] &&
                      (mark_cause == MARK_FLUSH || mark_ctx == 2'(c)),
                $sformatf(
                "%s in %s: marker %s ctx %0d",
                commands[k].name(),
                states[s].name(),
                mark_cause.name(),
                mark_ctx
                ));
          end
          @(negedge clk);
          check(ctx_state[c] == expect_state[k][s], "state holds");
          // Other contexts unaffected
          for (int other = 0; other < N_CTX; other++) begin
            if (other != c && other < c) begin
              check(ctx_state[other] == CTX_DISABLED, "other contexts untouched");
            end
          end
          drain_markers();
        end
      end
      bring_to(c, CTX_DISABLED);
    end
  endtask

  // Encodings outside the six commands
  task automatic test_illegal_commands();
    ctx_state_e states[3] = '{CTX_DISABLED, CTX_ACTIVE, CTX_ABORTING};
    for (int c = 0; c < N_CTX; c++) begin
      for (int s = 0; s < 3; s++) begin
        for (int code = 6; code < 8; code++) begin
          ctx_state_e old_state[N_CTX];
          bring_to(c, states[s]);
          old_state = ctx_state;
          @(negedge clk);
          cmd_valid = 1'b1;
          cmd = cmd_e'(3'(code));
          cmd_ctx = 2'(c);
          #2;
          check(ev_cmd_error == 1'b1, $sformatf(
                "encoding %0d in %s: command error %b, expected 1", code, states[s].name(),
                ev_cmd_error));
          @(negedge clk);
          cmd_valid = 1'b0;
          #2;
          check(ev_cmd_error == 1'b0, "command error is one pulse");
          check(mark_valid == 1'b0, $sformatf(
                "encoding %0d in %s: no marker", code, states[s].name()));
          for (int k = 0; k < N_CTX; k++) begin
            check(ctx_state[k] == old_state[k], $sformatf(
                  "encoding %0d in %s: context %0d state %s, was %s", code, states[s].name(), k,
                  ctx_state[k].name(), old_state[k].name()));
          end
        end
      end
      bring_to(c, CTX_DISABLED);
    end
  endtask

  // Markers keep command order and merge flushes
  task automatic test_marker_order();
    int first;
    for (int c = 0; c < N_CTX; c++) begin
      set_load(c, 3, 1'b1);
      send(CMD_ENABLE, c);
    end
    mark_ready = 1'b0;
    first = accepted.size();
    send(CMD_FLUSH, 2);
    send(CMD_ABORT, 1);
    send(CMD_FLUSH, 0);
    send(CMD_ABORT, 3);
    send(CMD_FLUSH, 3);
    send(CMD_ABORT, 0);
    send(CMD_ABORT, 2);
    idle(3);
    check(mark_valid && mark_cause == MARK_FLUSH, "first marker waits with ready low");
    @(negedge clk);
    mark_ready = 1'b1;
    idle(8);
    mark_ready = 1'b0;
    check(accepted.size() == first + 5, $sformatf(
          "five markers after merging, saw %0d", accepted.size() - first));
    if (accepted.size() == first + 5) begin
      check(accepted[first].cause == MARK_FLUSH, "order 0 flush");
      check(accepted[first+1].cause == MARK_ABORT && accepted[first+1].ctx == 1, "order 1 abort 1");
      check(accepted[first+2].cause == MARK_ABORT && accepted[first+2].ctx == 3, "order 2 abort 3");
      check(accepted[first+3].cause == MARK_ABORT && accepted[first+3].ctx == 0, "order 3 abort 0");
      check(accepted[first+4].cause == MARK_ABORT && accepted[first+4].ctx == 2, "order 4 abort 2");
    end

    // A flush in the cycle its waiting twin is accepted queues a new one
    first = accepted.size();
    send(CMD_FLUSH, 0);
    @(negedge clk);
    mark_ready = 1'b1;
    cmd_valid = 1'b1;
    cmd = CMD_FLUSH;
    @(negedge clk);
    cmd_valid = 1'b0;
    check(mark_valid && mark_cause == MARK_FLUSH, "second flush queued behind the accepted one");
    @(negedge clk);
    mark_ready = 1'b0;
    check(accepted.size() == first + 2, "two flush markers");

    // A flush after the waiting one left is not merged
    first = accepted.size();
    send(CMD_FLUSH, 1);
    @(negedge clk);
    mark_ready = 1'b1;
    @(negedge clk);
    mark_ready = 1'b0;
    send(CMD_FLUSH, 1);
    idle(1);
    mark_ready = 1'b1;
    idle(2);
    mark_ready = 1'b0;
    check(accepted.size() == first + 2, "flush after acceptance is a new marker");

    for (int c = 0; c < N_CTX; c++) set_load(c, 0, 1'b0);
    idle(3);
    for (int c = 0; c < N_CTX; c++) check(ctx_state[c] == CTX_DISABLED, "aborts complete");
  endtask

  // Completion needs state, accepted marker, zero occupancy and idle dispatch all at once
  task automatic test_abort_completion();
    int c = 2;
    set_load(c, 10, 1'b0);
    send(CMD_ENABLE, c);
    mark_ready = 1'b0;
    send(CMD_ABORT, c);
    check(ctx_state[c] == CTX_ABORTING && mark_valid, "aborting, marker waits");

    // Empty and idle while the marker still waits: no completion
    set_load(c, 0, 1'b0);
    idle(5);
    check(ctx_state[c] == CTX_ABORTING && ev_abort_done == '0, "no completion before the marker");

    // Marker taken while the context is loaded again
    set_load(c, 4, 1'b0);
    @(negedge clk);
    mark_ready = 1'b1;
    @(negedge clk);
    mark_ready = 1'b0;
    check(!mark_valid, "marker accepted");
    idle(3);
    check(ctx_state[c] == CTX_ABORTING, "occupancy holds the abort");

    // Occupancy reaches zero while dispatch still holds a ray
    set_load(c, 0, 1'b1);
    idle(6);
    check(ctx_state[c] == CTX_ABORTING && ev_abort_done == '0, "dispatch busy holds the abort");

    // Dispatch idle but a slot allocated again
    set_load(c, 1, 1'b0);
    idle(4);
    check(ctx_state[c] == CTX_ABORTING, "new occupancy holds the abort");

    // Both zero for one cycle completes it
    set_load(c, 0, 1'b0);
    @(negedge clk);
    set_load(c, 2, 1'b1);
    check(ctx_state[c] == CTX_DISABLED && ev_abort_done == 4'b0100, "completion with a pulse");
    @(negedge clk);
    check(ev_abort_done == '0, "done pulse lasts one cycle");
    idle(3);
    check(ctx_state[c] == CTX_DISABLED, "stays disabled");
    set_load(c, 0, 1'b0);

    // Marker accepted in the same cycle as occupancy and dispatch go idle
    send(CMD_ENABLE, c);
    set_load(c, 1, 1'b0);
    send(CMD_ABORT, c);
    @(negedge clk);
    set_load(c, 0, 1'b0);
    mark_ready = 1'b1;
    @(negedge clk);
    mark_ready = 1'b0;
    check(ctx_state[c] == CTX_ABORTING, "no completion in the acceptance cycle");
    @(negedge clk);
    check(ctx_state[c] == CTX_DISABLED && ev_abort_done[c], "completion in the next cycle");

    // Every context at once
    for (int k = 0; k < N_CTX; k++) begin
      set_load(k, 5, 1'b0);
      send(CMD_ENABLE, k);
      send(CMD_ABORT, k);
    end
    drain_markers();
    for (int k = 0; k < N_CTX; k++) set_load(k, 0, 1'b0);
    @(negedge clk);
    check(ev_abort_done == 4'b1111, "four completions in one cycle");
  endtask

  // Random commands, loads and ready against the model
  task automatic test_random(input int cycles);
    random_ready = 1'b1;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (n % 2000 == 0) ready_percent = $urandom_range(5, 95);
      cmd_valid = ($urandom_range(0, 3) == 0);
      cmd = cmd_e'(3'($urandom_range(0, 5)));
      if ($urandom_range(0, 2) == 0) cmd = CMD_ABORT;
      cmd_ctx = 2'($urandom);
      for (int c = 0; c < N_CTX; c++) begin
        if ($urandom_range(0, 7) == 0)
          occupancy[c] = ($urandom_range(0, 2) == 0) ? 12'($urandom_range(1, 2048)) : 12'd0;
        if ($urandom_range(0, 5) == 0) dispatch_busy[c] = 1'($urandom);
      end
    end
    @(negedge clk);
    cmd_valid = 1'b0;
    random_ready = 1'b0;
  endtask

  // Reset with markers waiting and contexts aborting, then a command in the first cycle after
  task automatic test_reset_mid_traffic();
    mark_ready = 1'b0;
    for (int c = 0; c < N_CTX; c++) begin
      set_load(c, 7, 1'b1);
      send(CMD_ENABLE, c);
    end
    send(CMD_ABORT, 1);
    send(CMD_FLUSH, 0);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = CMD_ABORT;
    cmd_ctx = 2'd3;
    rst_n = 1'b0;
    @(negedge clk);
    cmd_valid = 1'b0;
    check(mark_valid == 1'b0 && save_ready == 1'b0 && axi_bready == 1'b0 && axi_rready == 1'b0,
          "valid and ready low in reset");
    idle(2);
    rst_n = 1'b1;
    cmd_valid = 1'b1;
    cmd = CMD_ENABLE;
    cmd_ctx = 2'd1;
    @(negedge clk);
    cmd_valid = 1'b0;
    check(ctx_state[1] == CTX_ACTIVE, "command in the first cycle after reset");
    check(
        ctx_state[0] == CTX_DISABLED && ctx_state[2] == CTX_DISABLED &&
              ctx_state[3] == CTX_DISABLED,
        "reset clears every context");
    check(mark_valid == 1'b0, "reset empties the marker queue");
    for (int c = 0; c < N_CTX; c++) set_load(c, 0, 1'b0);
    send(CMD_DISABLE, 1);
  endtask

  initial begin
    void'($urandom(32'd1));
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = CMD_ENABLE;
    cmd_ctx = '0;
    mark_ready = 1'b0;
    for (int c = 0; c < N_CTX; c++) occupancy[c] = '0;
    dispatch_busy = '0;
    reset_dut(4);

    test_reset_values();
    test_command_table();
    test_illegal_commands();
    test_marker_order();
    test_abort_completion();
    test_random(RANDOM_CYCLES);
    test_reset_mid_traffic();
    idle(4);

    check(m_max_queue >= 4, $sformatf("marker queue reached %0d entries", m_max_queue));
    check(model_checks > 100_000, $sformatf("model compared %0d values", model_checks));
    $display("model comparisons: %0d, deepest marker queue %0d", model_checks, m_max_queue);
    $display("ath_ctx: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ath_ctx unit test failed");
    $finish;
  end

endmodule
