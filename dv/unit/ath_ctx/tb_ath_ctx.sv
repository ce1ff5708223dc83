// Unit testbench for the context unit with its save writer and restore reader
module tb_ath_ctx;
  import ath_pkg::*;

  localparam int unsigned WATCHDOG_CYCLES = 600_000;
  localparam int unsigned RANDOM_CYCLES = 60_000;
  localparam int unsigned MARK_DEPTH = N_CTX + 1;
  localparam int WAIT_LIMIT = 5_000;
  localparam int BEAT_LSB = 4;
  localparam logic [31:0] SAVE_AREA = 32'h1000_0000;
  localparam logic [31:0] RESTORE_AREA = 32'h2000_0000;
  // Cycles allowed from the last record taken to RESTORE_DONE or RESTORE_ERROR
  localparam int RESTORE_END_SLACK = 3;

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
  logic [HIT_COUNT_W-1:0] hits_held[N_CTX];
  logic [N_CTX-1:0] hit_admit;
  logic [N_CTX-1:0] ray_admit;

  // Markers
  logic mark_valid;
  logic mark_ready;
  mark_cause_e mark_cause;
  logic [CTX_W-1:0] mark_ctx;
  logic mark_passed;
  logic [CTX_W-1:0] mark_passed_ctx;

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
  logic ev_stray_b;
  logic ev_stray_r;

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
      .i_hits_held       (hits_held),
      .i_hit_admit       (hit_admit),
      .i_ray_admit       (ray_admit),
      .o_mark_valid      (mark_valid),
      .i_mark_ready      (mark_ready),
      .o_mark_cause      (mark_cause),
      .o_mark_ctx        (mark_ctx),
      .i_mark_passed     (mark_passed),
      .i_mark_passed_ctx (mark_passed_ctx),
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
      .o_ev_saved        (ev_saved),
      .o_ev_stray_b      (ev_stray_b),
      .o_ev_stray_r      (ev_stray_r)
  );

  // Engine ports
  // The engines' status outputs are inputs of the context rules, so the model reads them here
  // like it reads occupancy. The scoreboards below check them against the AXI and ray traffic.
  logic writer_start;
  logic [AXI_ADDR_W-1:0] writer_addr;
  logic writer_drained;
  logic writer_idle;
  logic writer_error;
  logic reader_start;
  logic [AXI_ADDR_W-1:0] reader_addr;
  logic [RECORD_COUNT_W-1:0] reader_count;
  logic [CTX_W-1:0] reader_ctx;
  logic reader_stop;
  logic reader_busy;
  logic reader_done;
  logic reader_error;

  assign writer_start = u_dut.u_save.i_start;
  assign writer_addr = u_dut.u_save.i_addr;
  assign writer_drained = u_dut.u_save.i_drained;
  assign writer_idle = u_dut.u_save.o_idle;
  assign writer_error = u_dut.u_save.o_error;
  assign reader_start = u_dut.u_restore.i_start;
  assign reader_addr = u_dut.u_restore.i_addr;
  assign reader_count = u_dut.u_restore.i_count;
  assign reader_ctx = u_dut.u_restore.i_ctx;
  assign reader_stop = u_dut.u_restore.i_stop;
  assign reader_busy = u_dut.u_restore.o_busy;
  assign reader_done = u_dut.u_restore.o_ev_done;
  assign reader_error = u_dut.u_restore.o_ev_error;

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
      if (failed < 200) $display("FAIL (model) at cycle %0d: %s", cycle, what);
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Memory and records
  // ---------------------------------------------------------------------------------------------
  logic [AXI_DATA_W-1:0] mem[int unsigned];

  // Beats never written read back as a pattern of their address
  function automatic logic [AXI_DATA_W-1:0] mem_read(input int unsigned beat);
    if (mem.exists(beat)) return mem[beat];
    return {beat ^ 32'h5A5A_0F0F, ~beat, beat * 32'd2654435761, beat + 32'h1234_5678};
  endfunction

  function automatic logic [AXI_DATA_W-1:0] record_beat(input payload_t ray, input int k);
    case (k)
      0: return ray.data[AXI_DATA_W-1:0];
      1: return ray.data[TDATA_W-1:AXI_DATA_W];
      default: return AXI_DATA_W'(ray.user);
    endcase
  endfunction

  // The ray a restore into ctx makes of the record at addr
  function automatic payload_t record_ray(input logic [31:0] addr, input logic [CTX_W-1:0] ctx);
    payload_t ray;
    logic [AXI_DATA_W-1:0] tail;
    int unsigned beat = addr >> BEAT_LSB;
    ray.data = {mem_read(beat + 1), mem_read(beat)};
    tail = mem_read(beat + 2);
    ray.user = tuser_t'(tail[TUSER_W-1:0]);
    ray.user.ctx = ctx;
    return ray;
  endfunction

  function automatic payload_t random_ray(input int c);
    payload_t ray;
    ray = payload_t'(PAYLOAD_W'({
      $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
    }));
    ray.user.ctx = CTX_W'(c);
    return ray;
  endfunction

  // Records with junk above the TUSER bits of beat 2, which a restore must ignore
  task automatic fill_records(input logic [31:0] addr, input int count);
    for (int n = 0; n < count; n++) begin
      int unsigned beat = (addr >> BEAT_LSB) + 3 * n;
      mem[beat]   = {$urandom, $urandom, $urandom, $urandom};
      mem[beat+1] = {$urandom, $urandom, $urandom, $urandom};
      mem[beat+2] = {$urandom, $urandom, $urandom, $urandom};
    end
  endtask

  // ---------------------------------------------------------------------------------------------
  // Reference model of the context rules. It samples the inputs at every rising edge, checks the
  // outputs against its own state, then steps.
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    mark_cause_e cause;
    int ctx;
  } marker_t;

  ctx_state_e m_state[N_CTX];
  marker_t m_queue[$];
  logic [N_CTX-1:0] m_abort_done;
  logic [N_CTX-1:0] m_save_done;
  bit m_save_error;
  bit m_save_busy;
  bit m_save_failed;
  int m_save_ctx;
  bit m_restore_started;
  int m_restore_ctx;
  int m_max_queue = 0;
  int accepted_count = 0;
  marker_t accepted[$];

  // Abort and save markers taken by the input but not yet passed on to the key pipeline
  typedef struct {
    int ctx;
    longint due;
  } inside_t;
  inside_t m_inside[$];
  longint passed_cycle = 0;

  // Coincidences the tests must reach
  int cover_cmd_meets_write_error = 0;
  int cover_enable_meets_abort_done = 0;
  int cover_save_meets_save_done = 0;
  int cover_restore_right_after = 0;
  int cover_abort_meets_restore_end = 0;
  int cover_save_error = 0;
  int cover_restore_stopped = 0;
  int cover_admit_holds_save = 0;

  function automatic bit queue_has_marker_of(input int c);
    foreach (m_queue[i]) begin
      if (m_queue[i].cause != MARK_FLUSH && m_queue[i].ctx == c) return 1;
    end
    return 0;
  endfunction

  function automatic bit inside_has_marker_of(input int c);
    foreach (m_inside[i]) if (m_inside[i].ctx == c) return 1;
    return 0;
  endfunction

  function automatic bit queue_has_flush();
    foreach (m_queue[i]) if (m_queue[i].cause == MARK_FLUSH) return 1;
    return 0;
  endfunction

  function automatic bit model_restore_running();
    return m_restore_started || reader_busy;
  endfunction

  task automatic model_reset();
    for (int c = 0; c < N_CTX; c++) m_state[c] = CTX_DISABLED;
    m_queue.delete();
    m_inside.delete();
    m_abort_done = '0;
    m_save_done = '0;
    m_save_error = 1'b0;
    m_save_busy = 1'b0;
    m_save_failed = 1'b0;
    m_save_ctx = 0;
    m_restore_started = 1'b0;
    m_restore_ctx = 0;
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
    model_check(ev_abort_done === m_abort_done, $sformatf(
                "abort done %b, model %b", ev_abort_done, m_abort_done));
    model_check(ev_save_done === m_save_done, $sformatf(
                "save done %b, model %b", ev_save_done, m_save_done));
    model_check(ev_save_error === m_save_error, $sformatf(
                "save error %b, model %b", ev_save_error, m_save_error));
    model_check(save_busy === (m_save_busy || m_save_done != '0 || m_save_error), $sformatf(
                "save busy %b, model %b", save_busy, m_save_busy || m_save_done != '0 || m_save_error));
    model_check(restore_busy === model_restore_running(), $sformatf(
                "restore busy %b, model %b", restore_busy, model_restore_running()));
    model_check(ev_restore_done === reader_done && ev_restore_error === reader_error,
                "restore events pass through");
    // The responders here answer only bursts that are due
    model_check(ev_stray_b === 1'b0 && ev_stray_r === 1'b0, "no stray response event");
  endtask

  task automatic model_step(output bit start_save, output bit start_restore);
    logic [N_CTX-1:0] abort_done_next;
    logic [N_CTX-1:0] save_done_next;
    logic [N_CTX-1:0] rays_drained;
    logic [N_CTX-1:0] drained;
    logic [N_CTX-1:0] restore_into;
    logic save_error_next;
    logic error_next;
    logic stop_restore;
    ctx_state_e state_before[N_CTX];
    bit waiting_before[N_CTX];
    bit save_busy_before;
    bit engine_busy_before;
    bit save_failed_before;
    int save_ctx_before;
    bit running;

    abort_done_next = '0;
    save_done_next = '0;
    save_error_next = 1'b0;
    error_next = 1'b0;
    start_save = 1'b0;
    start_restore = 1'b0;
    stop_restore = 1'b0;
    state_before = m_state;
    for (int c = 0; c < N_CTX; c++)
      waiting_before[c] = queue_has_marker_of(c) || inside_has_marker_of(c);
    save_busy_before = m_save_busy;
    engine_busy_before = m_save_busy || m_save_done != '0 || m_save_error;
    save_failed_before = m_save_failed;
    save_ctx_before = m_save_ctx;
    running = model_restore_running();

    // Marker leaves the input, then the handshake of the next one
    if (mark_passed) begin
      model_check(m_inside.size() != 0 && m_inside[0].ctx == int'(mark_passed_ctx),
                  "testbench: marker passed in order");
      void'(m_inside.pop_front());
    end
    if (m_queue.size() != 0 && mark_ready) begin
      if (m_queue[0].cause != MARK_FLUSH)
        m_inside.push_back('{ctx: m_queue[0].ctx, due: cycle + longint'($urandom_range(1, 6))});
      accepted.push_back(m_queue[0]);
      accepted_count++;
      void'(m_queue.pop_front());
    end

    // Completions and the write error, with the marker accepted in an earlier cycle
    for (int c = 0; c < N_CTX; c++) begin
      bit failed_here;
      rays_drained[c] = !waiting_before[c] && occupancy[c] == 0 && !dispatch_busy[c] &&
          !ray_admit[c];
      drained[c] = rays_drained[c] && hits_held[c] == 0 && !hit_admit[c];
      if (state_before[c] == CTX_SAVING && ray_admit[c] && !waiting_before[c] &&
          occupancy[c] == 0 && !dispatch_busy[c] && hits_held[c] == 0 && !hit_admit[c] &&
          writer_idle && !writer_error)
        cover_admit_holds_save++;
      restore_into[c] = running && m_restore_ctx == c;
      failed_here = save_failed_before && save_ctx_before == c;
      if (state_before[c] == CTX_ABORTING && drained[c] && !restore_into[c] &&
          (!failed_here || writer_idle)) begin
        m_state[c] = CTX_DISABLED;
        if (failed_here) begin
          save_error_next = 1'b1;
          m_save_busy = 1'b0;
          m_save_failed = 1'b0;
        end else begin
          abort_done_next[c] = 1'b1;
        end
      end
      if (state_before[c] == CTX_SAVING) begin
        if (writer_error) begin
          m_state[c] = CTX_ABORTING;
          m_save_failed = 1'b1;
        end else if (drained[c] && writer_idle) begin
          m_state[c] = CTX_DISABLED;
          save_done_next[c] = 1'b1;
          m_save_busy = 1'b0;
        end
      end
    end

    // Command table and the engine rules
    if (cmd_valid) begin
      ctx_state_e s;
      bit target;
      s = state_before[cmd_ctx];
      target = restore_into[cmd_ctx];
      if (writer_error && save_busy_before && cmd_ctx == 2'(save_ctx_before))
        cover_cmd_meets_write_error++;
      if (cmd == CMD_ENABLE && s == CTX_ABORTING && m_state[cmd_ctx] == CTX_DISABLED)
        cover_enable_meets_abort_done++;
      if (cmd == CMD_SAVE && save_busy_before && !m_save_busy) cover_save_meets_save_done++;
      if (cmd == CMD_RESTORE && m_restore_started) cover_restore_right_after++;
      if (cmd == CMD_ABORT && target && (reader_done || reader_error))
        cover_abort_meets_restore_end++;
      case (cmd)
        CMD_ENABLE: begin
          if (s == CTX_DISABLED) m_state[cmd_ctx] = CTX_ACTIVE;
          else if (s != CTX_ACTIVE) error_next = 1'b1;
        end
        CMD_DISABLE: begin
          if (s == CTX_ACTIVE && !target) m_state[cmd_ctx] = CTX_DISABLED;
          else if (s != CTX_DISABLED) error_next = 1'b1;
        end
        CMD_FLUSH: begin
          if (!queue_has_flush()) m_queue.push_back('{cause: MARK_FLUSH, ctx: 0});
        end
        CMD_ABORT: begin
          if (s == CTX_ACTIVE) begin
            m_state[cmd_ctx] = CTX_ABORTING;
            m_queue.push_back('{cause: MARK_ABORT, ctx: int'(cmd_ctx)});
            stop_restore = target;
          end else if (s != CTX_ABORTING) begin
            error_next = 1'b1;
          end
        end
        CMD_SAVE: begin
          if (s == CTX_ACTIVE && !engine_busy_before && !target) begin
            m_state[cmd_ctx] = CTX_SAVING;
            m_queue.push_back('{cause: MARK_SAVE, ctx: int'(cmd_ctx)});
            m_save_busy = 1'b1;
            start_save  = 1'b1;
          end else begin
            error_next = 1'b1;
          end
        end
        CMD_RESTORE: begin
          if (s == CTX_ACTIVE && !running) start_restore = 1'b1;
          else error_next = 1'b1;
        end
        default: error_next = 1'b1;
      endcase
    end

    model_check(ev_cmd_error === error_next, $sformatf(
                "command error %b, model %b", ev_cmd_error, error_next));
    model_check(writer_start === start_save, $sformatf(
                "save start %b, model %b", writer_start, start_save));
    if (start_save) model_check(writer_addr === save_addr, "save start address");
    // The writer waits for rays only, never for hits
    model_check(writer_drained === (save_busy_before && rays_drained[save_ctx_before]), $sformatf(
                "writer drained %b, model %b", writer_drained,
                save_busy_before && rays_drained[save_ctx_before]));
    model_check(reader_start === start_restore, $sformatf(
                "restore start %b, model %b", reader_start, start_restore));
    if (start_restore) begin
      model_check(
          reader_addr === restore_addr && reader_count === restore_count && reader_ctx === cmd_ctx,
          "restore start address, count and target");
    end
    model_check(reader_stop === stop_restore, $sformatf(
                "restore stop %b, model %b", reader_stop, stop_restore));

    if (m_queue.size() > m_max_queue) m_max_queue = m_queue.size();
    model_check(m_queue.size() <= MARK_DEPTH, "marker queue within its depth");
    m_abort_done = abort_done_next;
    m_save_done = save_done_next;
    m_save_error = save_error_next;
    m_restore_started = start_restore;
    if (start_restore) m_restore_ctx = int'(cmd_ctx);
    if (start_save) m_save_ctx = int'(cmd_ctx);
  endtask

  // ---------------------------------------------------------------------------------------------
  // AXI responders and the dispatch stand-in
  // ---------------------------------------------------------------------------------------------
  typedef struct {
    logic [31:0] addr;
    int beats;
    int done;
    bit aw_taken;
  } burst_t;

  // Responder knobs
  int aw_ready_percent = 100;
  int w_ready_percent = 100;
  int ar_ready_percent = 100;
  int b_percent = 100;
  int r_percent = 100;
  int b_delay_max = 0;
  int r_delay_max = 0;
  bit b_hold = 1'b0;
  bit r_hold = 1'b0;
  int b_error_index = -1;  // response number of the current save that fails
  int r_error_beat = -1;  // beat number of the current restore that fails
  int b_error_percent = 0;
  int r_error_percent = 0;
  int restore_ready_percent = 100;

  // Responder state, written at the rising edge by the monitor
  burst_t w_bursts[$];
  int b_beats[$];
  int b_ready_at[$];
  burst_t r_bursts[$];
  int r_ready_at[$];
  bit b_taken = 1'b0;
  int aw_handshakes = 0;
  int b_responses = 0;
  bit r_taken = 1'b0;

  // Dispatch stand-in: moves rays of the saving context from its occupancy to the save port
  bit divert_on = 1'b0;
  bit divert_follow = 1'b0;
  int divert_ctx = 0;
  int divert_percent = 100;
  int divert_budget = -1;
  bit save_taken = 1'b0;

  function automatic bit dispatch_owns(input int c);
    if (divert_follow) return (m_save_busy || save_valid) && c == divert_ctx;
    return divert_on && c == divert_ctx;
  endfunction

  // Save and restore scoreboard state
  bit sv_active = 1'b0;
  bit sv_failed = 1'b0;
  int sv_ctx;
  logic [31:0] sv_base;
  payload_t sv_rays[$];
  int sv_aw_beats;
  int sv_w_beats;
  int sv_ok_beats;
  int sv_b_count;
  int sv_saved_events;
  int sv_start_cycle;
  int sv_abort_due = -1;
  int sv_final_records = 0;
  int sv_last_b_cycle;
  bit sv_drained_seen;

  bit rs_active = 1'b0;
  bit rs_stopped;
  int rs_ctx;
  logic [31:0] rs_base;
  int rs_count;
  int rs_taken;
  int rs_first_error;
  int rs_ar_beats;
  int rs_start_cycle;
  int rs_stop_cycle;
  int rs_taken_at_stop;
  int rs_last_take_cycle;
  int rs_final_records = 0;
  int rs_zero_due = -1;

  int saves_done = 0;
  int saves_failed = 0;
  int restores_done = 0;
  int restores_failed = 0;
  int restores_stopped = 0;
  int records_saved = 0;
  int records_restored = 0;

  task automatic responders_reset();
    w_bursts.delete();
    b_beats.delete();
    b_ready_at.delete();
    r_bursts.delete();
    r_ready_at.delete();
    b_taken = 1'b0;
    r_taken = 1'b0;
    save_taken = 1'b0;
    aw_handshakes = 0;
    b_responses = 0;
    sv_active = 1'b0;
    rs_active = 1'b0;
    sv_final_records = 0;
    rs_final_records = 0;
    sv_abort_due = -1;
    rs_zero_due = -1;
  endtask

  always @(negedge clk) begin
    // Write channels
    axi_awready = ($urandom_range(0, 99) < aw_ready_percent);
    axi_wready  = ($urandom_range(0, 99) < w_ready_percent);
    if (b_taken) begin
      axi_bvalid = 1'b0;
      b_taken = 1'b0;
    end
    if (!rst_n) begin
      axi_bvalid = 1'b0;
    end else if (!axi_bvalid && b_beats.size() != 0 && int'(cycle) >= b_ready_at[0] && !b_hold &&
                 $urandom_range(
            0, 99
        ) < b_percent) begin
      bit bad;
      bad = (sv_b_count == b_error_index) || ($urandom_range(0, 99) < b_error_percent);
      axi_bvalid = 1'b1;
      axi_bid = '0;
      if (bad) axi_bresp = $urandom_range(0, 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      else axi_bresp = $urandom_range(0, 3) == 0 ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
    end

    // Read channels
    axi_arready = ($urandom_range(0, 99) < ar_ready_percent);
    if (r_taken) begin
      axi_rvalid = 1'b0;
      r_taken = 1'b0;
    end
    if (!rst_n) begin
      axi_rvalid = 1'b0;
    end else if (!axi_rvalid && r_bursts.size() != 0 && int'(cycle) >= r_ready_at[0] &&
                 !r_hold && $urandom_range(
            0, 99
        ) < r_percent) begin
      int unsigned beat;
      int index;
      bit bad;
      beat = (r_bursts[0].addr >> BEAT_LSB) + r_bursts[0].done;
      index = int'(beat - (rs_base >> BEAT_LSB));
      bad = (index == r_error_beat) || ($urandom_range(0, 99) < r_error_percent);
      axi_rvalid = 1'b1;
      axi_rid = '0;
      axi_rdata = mem_read(beat);
      axi_rlast = (r_bursts[0].done == r_bursts[0].beats - 1);
      if (bad) axi_rresp = $urandom_range(0, 1) ? AXI_RESP_SLVERR : AXI_RESP_DECERR;
      else axi_rresp = $urandom_range(0, 3) == 0 ? AXI_RESP_EXOKAY : AXI_RESP_OKAY;
    end

    // Restored rays
    restore_ready = ($urandom_range(0, 99) < restore_ready_percent);

    // Diverted rays
    if (save_taken) begin
      save_valid = 1'b0;
      save_taken = 1'b0;
    end
    if (!rst_n) save_valid = 1'b0;
    if (divert_follow && m_save_busy && !save_valid) divert_ctx = m_save_ctx;
    if ((divert_on || divert_follow) && dispatch_owns(divert_ctx) && rst_n) begin
      if (!save_valid && occupancy[divert_ctx] != 0 && divert_budget != 0 && $urandom_range(
              0, 99
          ) < divert_percent) begin
        if (ctx_state[divert_ctx] == CTX_SAVING) begin
          occupancy[divert_ctx]--;
          if (divert_budget > 0) divert_budget--;
          save_valid = 1'b1;
          save_data  = random_ray(divert_ctx);
        end else if (ctx_state[divert_ctx] == CTX_ABORTING) begin
          occupancy[divert_ctx]--;
          if (divert_budget > 0) divert_budget--;
        end
      end
      dispatch_busy[divert_ctx] = save_valid;
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Monitor: model step, AXI checks and the save and restore scoreboards
  // ---------------------------------------------------------------------------------------------
  logic rst_n_prev = 1'b1;
  logic awvalid_prev = 1'b0;
  logic arvalid_prev = 1'b0;
  logic wvalid_prev = 1'b0;
  logic awready_prev = 1'b0;
  logic wready_prev = 1'b0;
  logic arready_prev = 1'b0;
  logic restore_valid_prev = 1'b0;
  logic restore_ready_prev = 1'b0;
  logic [AXI_ADDR_W-1:0] awaddr_prev;
  logic [7:0] awlen_prev;
  logic [AXI_ADDR_W-1:0] araddr_prev;
  logic [7:0] arlen_prev;
  logic [AXI_DATA_W-1:0] wdata_prev;
  logic wlast_prev;
  payload_t restore_data_prev;

  function automatic bit okay(input logic [1:0] resp);
    return resp == AXI_RESP_OKAY || resp == AXI_RESP_EXOKAY;
  endfunction

  task automatic check_burst(input string channel, input logic [31:0] addr, input logic [7:0] len,
                             input logic [AXI_ID_W-1:0] id, input logic [2:0] size,
                             input logic [1:0] burst, input logic [3:0] cache,
                             input logic [2:0] prot);
    int beats = int'(len) + 1;
    model_check(beats <= AXI_BURST_MAX, $sformatf("%s burst of %0d beats", channel, beats));
    model_check(int'(addr[11:0]) + AXI_BEAT_BYTES * beats <= AXI_PAGE_BYTES, $sformatf(
                "%s burst at %h of %0d beats crosses 4 KB", channel, addr, beats));
    model_check(addr[BEAT_LSB-1:0] == '0, $sformatf("%s address %h aligned", channel, addr));
    model_check(
        id == '0 && size == AXI_SIZE_BEAT && burst == AXI_BURST_INCR &&
                    cache == AXI_CACHE_MODIFIABLE && prot == AXI_PROT_DATA,
        $sformatf(
        "%s id %0d size %0d burst %0d cache %b prot %0d", channel, id, size, burst, cache, prot));
  endtask

  // The writer is idle by its ports when every ray it took has been written and answered.
  // After a write error only the beats of issued bursts are still owed.
  function automatic bit writer_idle_by_ports();
    if (!sv_active) return 1'b1;
    if (w_bursts.size() != 0 || b_beats.size() != 0) return 1'b0;
    if (sv_failed) return 1'b1;
    return sv_w_beats == 3 * sv_rays.size();
  endfunction

  task automatic save_start_scoreboard();
    sv_active = 1'b1;
    sv_failed = 1'b0;
    sv_ctx = int'(cmd_ctx);
    sv_base = save_addr;
    sv_rays.delete();
    sv_aw_beats = 0;
    sv_w_beats = 0;
    sv_ok_beats = 0;
    sv_b_count = 0;
    sv_saved_events = 0;
    sv_start_cycle = int'(cycle);
    sv_abort_due = -1;
    sv_last_b_cycle = int'(cycle);
    sv_drained_seen = 1'b0;
  endtask

  task automatic restore_start_scoreboard();
    rs_active = 1'b1;
    rs_stopped = 1'b0;
    rs_ctx = int'(cmd_ctx);
    rs_base = restore_addr;
    rs_count = int'(restore_count);
    rs_taken = 0;
    rs_first_error = -1;
    rs_ar_beats = 0;
    rs_start_cycle = int'(cycle);
    rs_stop_cycle = -1;
    rs_taken_at_stop = 0;
    rs_last_take_cycle = int'(cycle);
    if (restore_count == 0) rs_zero_due = int'(cycle) + 1;
  endtask

  // Records acknowledged with OKAY must hold the rays in the order the writer took them
  task automatic check_saved_records(input int count);
    for (int n = 0; n < count && n < sv_rays.size(); n++) begin
      for (int k = 0; k < RECORD_BEATS; k++) begin
        int unsigned beat = (sv_base >> BEAT_LSB) + 3 * n + k;
        model_check(mem_read(beat) === record_beat(sv_rays[n], k), $sformatf(
                    "save record %0d beat %0d at %h", n, k, beat << BEAT_LSB));
      end
    end
  endtask

  task automatic save_end(input bit error);
    int expect_records;
    model_check(sv_active, "save ends while one runs");
    model_check(w_bursts.size() == 0 && b_beats.size() == 0,
                "no burst outstanding when the save ends");
    model_check(sv_w_beats == sv_aw_beats, "every issued W beat sent");
    model_check(error == sv_failed, $sformatf(
                "save ends with error %b, write error seen %b", error, sv_failed));
    if (!sv_failed) begin
      expect_records = sv_rays.size();
      model_check(sv_w_beats == 3 * sv_rays.size(), $sformatf(
                  "save wrote %0d beats for %0d rays", sv_w_beats, sv_rays.size()));
      saves_done++;
    end else begin
      expect_records = sv_ok_beats / RECORD_BEATS;
      saves_failed++;
    end
    model_check(int'(save_records) == expect_records, $sformatf(
                "SAVE_RECORDS %0d, expected %0d", save_records, expect_records));
    model_check(sv_saved_events == sv_w_beats / RECORD_BEATS, $sformatf(
                "%0d saved events for %0d beats", sv_saved_events, sv_w_beats));
    check_saved_records(expect_records);
    records_saved += expect_records;
    sv_final_records = expect_records;
    sv_active = 1'b0;
  endtask

  task automatic restore_end(input int how);  // 0 done, 1 error, 2 stopped
    if (how == 0) begin
      model_check(!rs_stopped, "a stopped restore sets no RESTORE_DONE");
      model_check(rs_first_error < 0, "RESTORE_DONE after a read error");
      model_check(rs_taken == rs_count, $sformatf(
                  "RESTORE_DONE after %0d of %0d records", rs_taken, rs_count));
      model_check(int'(cycle) - rs_last_take_cycle <= RESTORE_END_SLACK || rs_count == 0, $sformatf(
                  "RESTORE_DONE %0d cycles after the last record", int'(cycle) - rs_last_take_cycle
                  ));
      restores_done++;
    end else if (how == 1) begin
      model_check(!rs_stopped, "a stopped restore sets no RESTORE_ERROR");
      model_check(rs_first_error >= 0, "RESTORE_ERROR without a read error");
      model_check(rs_taken == rs_first_error / RECORD_BEATS, $sformatf(
                  "RESTORE_ERROR after %0d records, error on beat %0d", rs_taken, rs_first_error));
      restores_failed++;
    end else begin
      model_check(rs_stopped, "restore ended with neither RESTORE_DONE nor RESTORE_ERROR");
      restores_stopped++;
      cover_restore_stopped++;
    end
    // A record taken in the stop cycle is counted, and none is taken later
    if (how == 2) begin
      model_check(rs_taken == rs_taken_at_stop, $sformatf(
                  "%0d records taken after the stop", rs_taken - rs_taken_at_stop));
    end
    model_check(int'(restore_records) == rs_taken, $sformatf(
                "RESTORE_RECORDS %0d, taken %0d", restore_records, rs_taken));
    model_check(r_bursts.size() == 0, "no read burst outstanding when the restore ends");
    records_restored += rs_taken;
    rs_final_records = int'(restore_records);
    rs_active = 1'b0;
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      model_check(mark_valid === 1'b0 && restore_valid === 1'b0 && save_ready === 1'b0,
                  "marker, restore valid and save ready low in reset");
      // Engine outputs come from flip-flops, so they are low from the second reset cycle
      if (!rst_n_prev) begin
        model_check(
            axi_awvalid === 1'b0 && axi_wvalid === 1'b0 && axi_arvalid === 1'b0 &&
                    axi_bready === 1'b0 && axi_rready === 1'b0,
            "AXI valid and ready low in reset");
        model_check(save_busy === 1'b0 && restore_busy === 1'b0, "engines idle in reset");
      end
      model_reset();
      responders_reset();
    end else begin
      bit start_save;
      bit start_restore;
      bit idle_by_ports;
      bit drained_now;

      // Port-level view of the writer, from the cycles before this one
      idle_by_ports = writer_idle_by_ports();
      drained_now = sv_active && !queue_has_marker_of(sv_ctx) && occupancy[sv_ctx] == 0 &&
          !dispatch_busy[sv_ctx] && !ray_admit[sv_ctx];
      if (drained_now) sv_drained_seen = 1'b1;
      if (writer_idle) begin
        model_check(idle_by_ports, $sformatf(
                    "writer idle with %0d bursts unwritten, %0d unanswered, %0d of %0d beats",
                    w_bursts.size(),
                    b_beats.size(),
                    sv_w_beats,
                    3 * sv_rays.size()
                    ));
      end
      if (sv_active && !sv_failed && idle_by_ports && drained_now) begin
        model_check(writer_idle, "writer idle once drained, written and answered");
      end

      // Write error turns the context to ABORTING in the next cycle
      if (sv_abort_due == int'(cycle)) begin
        model_check(
            ctx_state[sv_ctx] == CTX_ABORTING, $sformatf(
            "context %0d %s in the cycle after the write error", sv_ctx, ctx_state[sv_ctx].name()));
        sv_abort_due = -1;
      end

      // Events, before this cycle's starts
      if (ev_save_done != '0) begin
        model_check($onehot(ev_save_done) && sv_active && ev_save_done[sv_ctx],
                    "SAVE_DONE for the saving context");
        save_end(1'b0);
      end
      if (ev_save_error) begin
        cover_save_error++;
        save_end(1'b1);
      end
      if (ev_restore_done) begin
        model_check(rs_active, "RESTORE_DONE while a restore runs");
        if (rs_active) restore_end(0);
      end
      if (ev_restore_error) begin
        model_check(rs_active, "RESTORE_ERROR while a restore runs");
        if (rs_active) restore_end(1);
      end
      if (rs_zero_due == int'(cycle)) begin
        model_check(ev_restore_done, "RESTORE_COUNT 0 completes in the cycle after the command");
        rs_zero_due = -1;
      end
      if (rs_active && !restore_busy && int'(cycle) > rs_start_cycle) restore_end(2);

      // Write channels
      // A burst is tracked from the first cycle its AW is offered, because its W beats may
      // start then. The B response waits for both the AW handshake and the last W beat.
      if (axi_awvalid && !(awvalid_prev && !awready_prev)) begin
        check_burst("AW", axi_awaddr, axi_awlen, axi_awid, axi_awsize, axi_awburst, axi_awcache,
                    axi_awprot);
        model_check(sv_active, "AW only during a save");
        model_check(!sv_failed, "no AW after a write error");
        model_check(axi_awaddr == sv_base + AXI_BEAT_BYTES * sv_aw_beats, $sformatf(
                    "AW address %h, expected %h", axi_awaddr, sv_base + AXI_BEAT_BYTES * sv_aw_beats
                    ));
        // A burst cut short of 16 beats and of the 4 KB boundary ends the save
        if (int'(axi_awlen) + 1 < AXI_BURST_MAX &&
            int'(axi_awaddr[11:0]) + AXI_BEAT_BYTES * (int'(axi_awlen) + 1) < AXI_PAGE_BYTES) begin
          model_check(sv_drained_seen, "short burst only once the context has drained");
        end
        w_bursts.push_back('{addr: axi_awaddr, beats: int'(axi_awlen) + 1, done: 0, aw_taken: 0
                           });
        sv_aw_beats += int'(axi_awlen) + 1;
      end
      if (axi_awvalid && axi_awready) begin
        int k;
        k = 0;
        while (k < w_bursts.size() && w_bursts[k].aw_taken) k++;
        model_check(k < w_bursts.size(), "AW handshake of an offered burst");
        if (k < w_bursts.size()) w_bursts[k].aw_taken = 1'b1;
        aw_handshakes++;
      end
      if (axi_wvalid && axi_wready) begin
        int k;
        k = 0;
        while (k < w_bursts.size() && w_bursts[k].done == w_bursts[k].beats) k++;
        model_check(k < w_bursts.size(), "W beat no earlier than its AW");
        model_check(axi_wstrb == '1, "WSTRB all ones");
        if (k < w_bursts.size()) begin
          int unsigned beat;
          beat = (w_bursts[k].addr >> BEAT_LSB) + w_bursts[k].done;
          mem[beat] = axi_wdata;
          model_check(axi_wlast == (w_bursts[k].done == w_bursts[k].beats - 1), "WLAST");
          w_bursts[k].done++;
          sv_w_beats++;
        end
      end
      while (w_bursts.size() != 0 && w_bursts[0].aw_taken &&
             w_bursts[0].done == w_bursts[0].beats) begin
        b_beats.push_back(w_bursts[0].beats);
        b_ready_at.push_back(int'(cycle) + 1 + $urandom_range(0, b_delay_max));
        void'(w_bursts.pop_front());
      end
      foreach (w_bursts[k]) begin
        if (w_bursts[k].done != 0 && w_bursts[k].done != w_bursts[k].beats) begin
          model_check(axi_wvalid, "WVALID stays high inside a burst");
        end
      end
      if (axi_bvalid && axi_bready) begin
        model_check(b_beats.size() != 0, "B response for a written burst");
        if (b_beats.size() != 0) begin
          if (okay(axi_bresp)) begin
            if (!sv_failed) sv_ok_beats += b_beats[0];
          end else if (!sv_failed) begin
            sv_failed = 1'b1;
            sv_abort_due = int'(cycle) + 1;
          end
          void'(b_beats.pop_front());
          void'(b_ready_at.pop_front());
        end
        sv_b_count++;
        b_responses++;
        sv_last_b_cycle = int'(cycle);
        b_taken = 1'b1;
      end
      model_check(aw_handshakes - b_responses <= AXI_OUTSTANDING,
                  "at most four write bursts outstanding");
      if (ev_saved) sv_saved_events++;

      // Read channels
      // RREADY rises in the second cycle after reset, before any AR can be issued
      if (rst_n_prev) model_check(axi_rready === 1'b1, "RREADY high outside reset");
      if (axi_arvalid && axi_arready) begin
        check_burst("AR", axi_araddr, axi_arlen, axi_arid, axi_arsize, axi_arburst, axi_arcache,
                    axi_arprot);
        model_check(rs_active, "AR only during a restore");
        model_check(axi_araddr == rs_base + AXI_BEAT_BYTES * rs_ar_beats, $sformatf(
                    "AR address %h, expected %h", axi_araddr, rs_base + AXI_BEAT_BYTES * rs_ar_beats
                    ));
        rs_ar_beats += int'(axi_arlen) + 1;
        model_check(rs_ar_beats <= RECORD_BEATS * rs_count, $sformatf(
                    "read %0d beats for %0d records", rs_ar_beats, rs_count));
        r_bursts.push_back('{addr: axi_araddr, beats: int'(axi_arlen) + 1, done: 0, aw_taken: 1
                           });
        r_ready_at.push_back(int'(cycle) + 1 + $urandom_range(0, r_delay_max));
      end
      if (axi_arvalid && !arvalid_prev) begin
        model_check(rs_first_error < 0, "no AR after a read error");
        model_check(!rs_stopped, "no AR after a stop");
      end
      if (axi_rvalid && axi_rready) begin
        model_check(r_bursts.size() != 0, "R beat for an issued burst");
        if (r_bursts.size() != 0) begin
          int unsigned beat;
          beat = (r_bursts[0].addr >> BEAT_LSB) + r_bursts[0].done;
          if (!okay(axi_rresp) && rs_first_error < 0) begin
            rs_first_error = int'(beat - (rs_base >> BEAT_LSB));
          end
          r_bursts[0].done++;
          if (r_bursts[0].done == r_bursts[0].beats) begin
            void'(r_bursts.pop_front());
            void'(r_ready_at.pop_front());
          end
        end
        r_taken = 1'b1;
      end
      model_check(r_bursts.size() <= AXI_OUTSTANDING, "at most four read bursts outstanding");

      // Restored rays
      if (restore_valid && restore_ready) begin
        model_check(rs_active && rs_taken < rs_count, "restored ray while records remain");
        if (rs_first_error >= 0) begin
          model_check(rs_taken < rs_first_error / RECORD_BEATS,
                      "no record at or after a read error");
        end
        if (rs_stopped) model_check(0, "record taken after the stop");
        if (rs_active) begin
          payload_t want;
          want = record_ray(rs_base + RECORD_BYTES * rs_taken, CTX_W'(rs_ctx));
          model_check(restore_data === want, $sformatf(
                      "restored record %0d data %h, expected %h", rs_taken, restore_data, want));
          rs_taken++;
          rs_last_take_cycle = int'(cycle);
        end
      end

      // Diverted rays
      if (save_valid && save_ready) begin
        model_check(sv_active, "save port takes rays only during a save");
        sv_rays.push_back(save_data);
        save_taken = 1'b1;
      end

      // Stream and AXI stability
      if (awvalid_prev && !awready_prev) begin
        model_check(axi_awvalid && axi_awaddr == awaddr_prev && axi_awlen == awlen_prev,
                    "AW held until taken");
      end
      if (wvalid_prev && !wready_prev) begin
        model_check(axi_wvalid && axi_wdata == wdata_prev && axi_wlast == wlast_prev,
                    "W held until taken");
      end
      if (arvalid_prev && !arready_prev) begin
        model_check(axi_arvalid && axi_araddr == araddr_prev && axi_arlen == arlen_prev,
                    "AR held until taken");
      end
      // The stop withdraws the record on offer from the next cycle
      if (rs_stopped) begin
        model_check(!restore_valid, "record offered after the stop");
      end else if (restore_valid_prev && !restore_ready_prev) begin
        model_check(restore_valid && restore_data == restore_data_prev,
                    "restored ray held until taken");
      end

      // Record counts hold between runs, and a start clears them
      if (!sv_active && !writer_start) begin
        model_check(int'(save_records) == sv_final_records, $sformatf(
                    "SAVE_RECORDS %0d between saves, expected %0d", save_records, sv_final_records
                    ));
      end
      if (sv_active && int'(cycle) == sv_start_cycle + 1) begin
        model_check(save_records == '0, "SAVE clears SAVE_RECORDS");
      end
      if (!rs_active && !reader_start) begin
        model_check(
            int'(restore_records) == rs_final_records, $sformatf(
            "RESTORE_RECORDS %0d between restores, expected %0d", restore_records, rs_final_records
            ));
      end
      if (rs_active && int'(cycle) == rs_start_cycle + 1) begin
        model_check(restore_records == '0, "RESTORE clears RESTORE_RECORDS");
      end

      // Context rules
      model_compare();
      model_step(start_save, start_restore);
      if (start_save) save_start_scoreboard();
      if (start_restore) restore_start_scoreboard();
      if (reader_stop && rs_active) begin
        rs_stopped = 1'b1;
        rs_stop_cycle = int'(cycle);
        rs_taken_at_stop = rs_taken;
      end
    end

    rst_n_prev <= rst_n;
    awvalid_prev <= axi_awvalid;
    awready_prev <= axi_awready;
    awaddr_prev <= axi_awaddr;
    awlen_prev <= axi_awlen;
    wvalid_prev <= axi_wvalid;
    wready_prev <= axi_wready;
    wdata_prev <= axi_wdata;
    wlast_prev <= axi_wlast;
    arvalid_prev <= axi_arvalid;
    arready_prev <= axi_arready;
    araddr_prev <= axi_araddr;
    arlen_prev <= axi_arlen;
    restore_valid_prev <= restore_valid;
    restore_ready_prev <= restore_ready;
    restore_data_prev <= restore_data;
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus helpers. Inputs change at the falling edge.
  // ---------------------------------------------------------------------------------------------
  bit random_ready = 1'b0;
  int ready_percent = 50;

  always @(negedge clk) begin
    mark_passed = rst_n && m_inside.size() != 0 && m_inside[0].due <= longint'(cycle);
    mark_passed_ctx = (m_inside.size() != 0) ? CTX_W'(m_inside[0].ctx) : '0;
    if (random_ready) mark_ready = ($urandom_range(0, 99) < ready_percent);
  end

  task automatic axi_fast();
    aw_ready_percent = 100;
    w_ready_percent = 100;
    ar_ready_percent = 100;
    b_percent = 100;
    r_percent = 100;
    b_delay_max = 0;
    r_delay_max = 0;
    b_error_percent = 0;
    r_error_percent = 0;
    b_error_index = -1;
    r_error_beat = -1;
    restore_ready_percent = 100;
  endtask

  task automatic axi_slow();
    aw_ready_percent = 60;
    w_ready_percent = 70;
    ar_ready_percent = 50;
    b_percent = 60;
    r_percent = 70;
    b_delay_max = 12;
    r_delay_max = 12;
    restore_ready_percent = 60;
  endtask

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

  // Issue one command and check its refusal flag in the arrival cycle
  task automatic send_expect(input cmd_e command, input int c, input bit refused,
                             input string what);
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = command;
    cmd_ctx = 2'(c);
    #2;
    check(ev_cmd_error == refused, $sformatf(
          "%s: %s of context %0d command error %b, expected %b",
          what,
          command.name(),
          c,
          ev_cmd_error,
          refused
          ));
    @(negedge clk);
    cmd_valid = 1'b0;
  endtask

  task automatic wait_markers_passed();
    int n = 0;
    while (m_inside.size() != 0 && n < WAIT_LIMIT) begin
      @(negedge clk);
      n++;
    end
    check(m_inside.size() == 0, "markers passed on by the input");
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

  task automatic wait_save_idle(input string what);
    int n = 0;
    while (save_busy && n < WAIT_LIMIT) begin
      @(negedge clk);
      n++;
    end
    check(!save_busy, $sformatf("%s: save engine idle", what));
  endtask

  task automatic wait_restore_idle(input string what);
    int n = 0;
    while (restore_busy && n < WAIT_LIMIT) begin
      @(negedge clk);
      n++;
    end
    check(!restore_busy, $sformatf("%s: restore engine idle", what));
  endtask

  task automatic wait_state(input int c, input ctx_state_e target, input string what);
    int n = 0;
    while (ctx_state[c] != target && n < WAIT_LIMIT) begin
      @(negedge clk);
      n++;
    end
    check(ctx_state[c] == target, $sformatf(
          "%s: context %0d reaches %s, is %s", what, c, target.name(), ctx_state[c].name()));
  endtask

  // Wait until the marker queue drains, with ready forced high
  task automatic drain_markers();
    bit saved_random = random_ready;
    bit saved_ready = mark_ready;
    random_ready = 1'b0;
    @(negedge clk);
    mark_ready = 1'b1;
    repeat (MARK_DEPTH + 2) @(negedge clk);
    check(mark_valid == 1'b0, "marker queue drained");
    mark_ready   = saved_ready;
    random_ready = saved_random;
  endtask

  // Bring context c to a state with markers drained and the context kept loaded
  task automatic bring_to(input int c, input ctx_state_e target);
    if (restore_busy) wait_restore_idle("bring_to");
    case (ctx_state[c])
      CTX_ABORTING: begin
        drain_markers();
        set_load(c, 0, 1'b0);
        wait_state(c, CTX_DISABLED, "bring_to");
      end
      CTX_SAVING: begin
        drain_markers();
        set_load(c, 0, 1'b0);
        wait_state(c, CTX_DISABLED, "bring_to");
      end
      default: ;
    endcase
    set_load(c, 1, 1'b0);
    if (ctx_state[c] == CTX_ACTIVE && target != CTX_ACTIVE && target != CTX_ABORTING &&
        target != CTX_SAVING) begin
      send(CMD_DISABLE, c);
    end
    if (target != CTX_DISABLED && ctx_state[c] == CTX_DISABLED) send(CMD_ENABLE, c);
    if (target == CTX_ABORTING) send(CMD_ABORT, c);
    if (target == CTX_SAVING) send(CMD_SAVE, c);
    drain_markers();
    idle(1);
    check(ctx_state[c] == target, $sformatf(
          "context %0d brought to %s, is %s", c, target.name(), ctx_state[c].name()));
  endtask

  // Enable c, load it with rays and start a save that the dispatch stand-in feeds
  task automatic start_save(input int c, input int rays, input logic [31:0] addr,
                            input int budget = -1);
    if (ctx_state[c] != CTX_ACTIVE) begin
      set_load(c, 0, 1'b0);
      send(CMD_ENABLE, c);
    end
    set_load(c, rays, 1'b0);
    save_addr = addr;
    divert_ctx = c;
    divert_on = 1'b1;
    divert_budget = budget;
    send(CMD_SAVE, c);
    check(ctx_state[c] == CTX_SAVING, $sformatf("context %0d saving", c));
    check(save_busy, "save engine busy after SAVE");
  endtask

  task automatic finish_save(input string what);
    bit saved_random = random_ready;
    random_ready = 1'b0;
    mark_ready   = 1'b1;
    wait_save_idle(what);
    mark_ready = 1'b0;
    random_ready = saved_random;
    divert_on = 1'b0;
  endtask

  // ---------------------------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------------------------
  task automatic test_reset_values();
    for (int c = 0; c < N_CTX; c++) check(ctx_state[c] == CTX_DISABLED, "DISABLED after reset");
    check(mark_valid == 1'b0, "no marker after reset");
    check(
        ev_abort_done == '0 && ev_cmd_error == 1'b0 && ev_save_done == '0 &&
              !ev_save_error && !ev_restore_done && !ev_restore_error,
        "no event after reset");
    check(!save_busy && !restore_busy, "engines idle after reset");
    check(save_records == '0 && restore_records == '0, "record counts 0 after reset");
    check(!axi_awvalid && !axi_wvalid && !axi_arvalid, "AXI master idle after reset");
  endtask

  // The command table, entry by entry
  task automatic test_command_table();
    ctx_state_e states[4] = '{CTX_DISABLED, CTX_ACTIVE, CTX_ABORTING, CTX_SAVING};
    cmd_e commands[6] = '{CMD_ENABLE, CMD_DISABLE, CMD_FLUSH, CMD_ABORT, CMD_SAVE, CMD_RESTORE};
    // Expected next state, command error and marker, indexed [command][state]
    ctx_state_e expect_state[6][4] = '{
        '{CTX_ACTIVE, CTX_ACTIVE, CTX_ABORTING, CTX_SAVING},
        '{CTX_DISABLED, CTX_DISABLED, CTX_ABORTING, CTX_SAVING},
        '{CTX_DISABLED, CTX_ACTIVE, CTX_ABORTING, CTX_SAVING},
        '{CTX_DISABLED, CTX_ABORTING, CTX_ABORTING, CTX_SAVING},
        '{CTX_DISABLED, CTX_SAVING, CTX_ABORTING, CTX_SAVING},
        '{CTX_DISABLED, CTX_ACTIVE, CTX_ABORTING, CTX_SAVING}
    };
    bit expect_error[6][4] = '{
        '{0, 0, 1, 1},
        '{0, 0, 1, 1},
        '{0, 0, 0, 0},
        '{1, 0, 0, 1},
        '{1, 0, 1, 1},
        '{1, 0, 1, 1}
    };
    int expect_marker[6][4] = '{  // -1 none, else cause
        '{-1, -1, -1, -1},
        '{-1, -1, -1, -1},
        '{MARK_FLUSH, MARK_FLUSH, MARK_FLUSH, MARK_FLUSH},
        '{-1, MARK_ABORT, -1, -1},
        '{-1, MARK_SAVE, -1, -1},
        '{-1, -1, -1, -1}
    };
    axi_fast();
    restore_count = '0;
    restore_addr = RESTORE_AREA;
    save_addr = SAVE_AREA;
    for (int c = 0; c < N_CTX; c++) begin
      for (int k = 0; k < 6; k++) begin
        for (int s = 0; s < 4; s++) begin
          bring_to(c, states[s]);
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
          check(save_busy == (expect_state[k][s] == CTX_SAVING), $sformatf(
                "%s in %s: save busy %b", commands[k].name(), states[s].name(), save_busy));
          @(negedge clk);
          check(ctx_state[c] == expect_state[k][s], "state holds");
          for (int other = 0; other < N_CTX; other++) begin
            if (other < c) check(ctx_state[other] == CTX_DISABLED, "other contexts untouched");
          end
          drain_markers();
        end
      end
      bring_to(c, CTX_DISABLED);
    end
  endtask

  // Encodings outside the six commands
  task automatic test_illegal_commands();
    ctx_state_e states[4] = '{CTX_DISABLED, CTX_ACTIVE, CTX_ABORTING, CTX_SAVING};
    for (int c = 0; c < N_CTX; c++) begin
      for (int s = 0; s < 4; s++) begin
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
                "encoding %0d in %s: command error %b, expected 1",
                code,
                states[s].name(),
                ev_cmd_error
                ));
          @(negedge clk);
          cmd_valid = 1'b0;
          #2;
          check(ev_cmd_error == 1'b0, "command error is one pulse");
          check(mark_valid == 1'b0, $sformatf(
                "encoding %0d in %s: no marker", code, states[s].name()));
          for (int k = 0; k < N_CTX; k++) begin
            check(ctx_state[k] == old_state[k], $sformatf(
                  "encoding %0d in %s: context %0d state %s, was %s",
                  code,
                  states[s].name(),
                  k,
                  ctx_state[k].name(),
                  old_state[k].name()
                  ));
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
    send(CMD_SAVE, 0);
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
      check(accepted[first+3].cause == MARK_SAVE && accepted[first+3].ctx == 0, "order 3 save 0");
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
    for (int c = 0; c < N_CTX; c++) check(ctx_state[c] == CTX_DISABLED, "aborts and save complete");
    check(!save_busy, "save of no rays complete");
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
    while (m_inside.size() != 0) begin
      check(ctx_state[c] == CTX_ABORTING, "no completion while the marker is inside the input");
      @(negedge clk);
    end
    check(ctx_state[c] == CTX_ABORTING, "no completion in the cycle the marker leaves");
    @(negedge clk);
    check(ctx_state[c] == CTX_DISABLED && ev_abort_done[c],
          "completion in the cycle after the marker left the input");

    // ENABLE in the cycle the abort completes is decided on ABORTING
    send(CMD_ENABLE, c);
    set_load(c, 1, 1'b0);
    send(CMD_ABORT, c);
    drain_markers();
    @(negedge clk);
    set_load(c, 0, 1'b0);
    cmd_valid = 1'b1;
    cmd = CMD_ENABLE;
    cmd_ctx = 2'(c);
    #2;
    check(ev_cmd_error, "ENABLE refused in the cycle the abort completes");
    @(negedge clk);
    cmd_valid = 1'b0;
    check(ctx_state[c] == CTX_DISABLED, "abort completed, ENABLE had no effect");

    // Every context at once
    for (int k = 0; k < N_CTX; k++) begin
      set_load(k, 5, 1'b0);
      send(CMD_ENABLE, k);
      send(CMD_ABORT, k);
    end
    drain_markers();
    wait_markers_passed();
    for (int k = 0; k < N_CTX; k++) set_load(k, 0, 1'b0);
    @(negedge clk);
    check(ev_abort_done == 4'b1111, "four completions in one cycle");
  endtask

  // A save completes only when the marker is gone, occupancy is 0, dispatch is idle and the
  // writer is idle, and each of these alone holds it
  task automatic test_save_completion();
    int c = 1;
    int n;
    axi_fast();
    mark_ready = 1'b0;

    // Sixteen rays fill three whole bursts, so the writer goes idle while the marker waits
    start_save(c, 16, SAVE_AREA);
    check(mark_valid && mark_cause == MARK_SAVE && mark_ctx == 2'(c), "save marker waits");
    idle(200);
    check(occupancy[c] == 0 && !dispatch_busy[c] && writer_idle, "rays written, writer idle");
    check(ctx_state[c] == CTX_SAVING && ev_save_done == '0, "marker holds the save");
    @(negedge clk);
    mark_ready = 1'b1;
    @(negedge clk);
    mark_ready = 1'b0;
    check(ctx_state[c] == CTX_SAVING && save_busy, "no completion in the marker's cycle");

    // The marker still holds the save until it leaves the input
    n = 0;
    while (m_inside.size() != 0 && n < WAIT_LIMIT) begin
      check(ctx_state[c] == CTX_SAVING, "marker inside the input holds the save");
      @(negedge clk);
      n++;
    end
    check(ctx_state[c] == CTX_SAVING, "no completion in the cycle the marker leaves");
    @(negedge clk);
    check(ctx_state[c] == CTX_DISABLED && ev_save_done == 4'(1 << c),
          "save done in the cycle after the marker left the input");
    check(save_busy, "save engine busy until SAVE_DONE reaches the registers");
    check(save_records == 16, $sformatf("SAVE_RECORDS %0d after 16 rays", save_records));
    @(negedge clk);
    check(ev_save_done == '0 && ev_abort_done == '0, "save done is one pulse, no abort done");
    check(!save_busy, "save engine free once SAVE_DONE is out");
    divert_on  = 1'b0;

    // Occupancy alone holds it
    mark_ready = 1'b1;
    set_load(c, 0, 1'b0);
    send(CMD_ENABLE, c);
    set_load(c, 17, 1'b0);
    save_addr = SAVE_AREA + 32'h0000_2000;
    divert_ctx = c;
    divert_on = 1'b1;
    divert_budget = 16;
    send(CMD_SAVE, c);
    idle(200);
    check(occupancy[c] == 1 && writer_idle && !mark_valid, "one slot left, all else idle");
    check(ctx_state[c] == CTX_SAVING, "occupancy holds the save");
    divert_on = 1'b0;
    occupancy[c] = 0;
    @(negedge clk);
    check(ctx_state[c] == CTX_DISABLED && ev_save_done[c], "save done once occupancy is 0");

    // Dispatch busy alone holds it
    send(CMD_ENABLE, c);
    set_load(c, 17, 1'b0);
    save_addr = SAVE_AREA + 32'h0000_3000;
    divert_on = 1'b1;
    divert_budget = 16;
    send(CMD_SAVE, c);
    idle(200);
    divert_on = 1'b0;
    check(writer_idle && ctx_state[c] == CTX_SAVING, "sixteen rays saved, one slot left");
    set_load(c, 0, 1'b1);
    idle(5);
    check(ctx_state[c] == CTX_SAVING, "dispatch busy holds the save");
    dispatch_busy[c] = 1'b0;
    @(negedge clk);
    check(ctx_state[c] == CTX_DISABLED && ev_save_done[c], "save done once dispatch is idle");

    // The writer alone holds it: responses held back, then released
    send(CMD_ENABLE, c);
    set_load(c, 20, 1'b0);
    save_addr = SAVE_AREA + 32'h0000_4000;
    b_hold = 1'b1;
    divert_on = 1'b1;
    divert_budget = -1;
    send(CMD_SAVE, c);
    idle(300);
    check(occupancy[c] == 0 && !dispatch_busy[c] && !mark_valid, "context drained");
    check(!writer_idle && ctx_state[c] == CTX_SAVING, "responses due hold the save");
    check(sv_aw_beats == 60, $sformatf(
          "final short burst written once drained, %0d beats", sv_aw_beats));
    b_hold = 1'b0;
    n = 0;
    while (ctx_state[c] == CTX_SAVING && n < 100) begin
      @(negedge clk);
      n++;
    end
    check(ctx_state[c] == CTX_DISABLED && ev_save_done[c], "save done after the last response");
    check(int'(cycle) - sv_last_b_cycle <= 2, $sformatf(
          "save done %0d cycles after the last response", int'(cycle) - sv_last_b_cycle));
    check(save_records == 20, $sformatf("SAVE_RECORDS %0d after 20 rays", save_records));
    divert_on = 1'b0;

    // A longer save with slow memory across a 4 KB boundary
    axi_slow();
    start_save(c, 150, SAVE_AREA + 32'h0000_5F40);
    divert_percent = 40;
    finish_save("slow save");
    divert_percent = 100;
    check(ctx_state[c] == CTX_DISABLED && save_records == 150, $sformatf(
          "slow save: SAVE_RECORDS %0d of 150", save_records));
    axi_fast();
    mark_ready = 1'b0;
  endtask

  // ABORT and SAVE complete only in a cycle with no held hit as well, and in the first cycle in
  // which every condition holds. The writer's final burst does not wait for the hits.
  task automatic test_held_hits();
    int c = 3;
    axi_fast();
    mark_ready = 1'b1;

    // Abort: hits held after the rays are gone
    set_load(c, 0, 1'b0);
    hits_held[c] = 8'd5;
    send(CMD_ENABLE, c);
    send(CMD_ABORT, c);
    drain_markers();
    wait_markers_passed();
    idle(10);
    check(ctx_state[c] == CTX_ABORTING && ev_abort_done == '0, "held hits hold the abort");
    hits_held[c] = 8'd1;
    idle(3);
    check(ctx_state[c] == CTX_ABORTING, "one held hit holds the abort");

    // A hit admitted in the cycle the count reaches 0 holds the abort for that cycle
    hits_held[c] = 8'd0;
    hit_admit[c] = 1'b1;
    @(negedge clk);
    check(ctx_state[c] == CTX_ABORTING, "a hit admitted with no hit held holds the abort");
    hit_admit[c] = 1'b0;
    @(negedge clk);
    check(ctx_state[c] == CTX_DISABLED, "abort completes in the cycle the last hit leaves");
    check(ev_abort_done == 4'(1 << c), "ABORT_DONE one cycle after DISABLED");
    @(negedge clk);

    // Abort: the hits and the last slot go in one cycle, after cycles in which each alone held it
    send(CMD_ENABLE, c);
    set_load(c, 3, 1'b0);
    hits_held[c] = 8'd2;
    send(CMD_ABORT, c);
    drain_markers();
    wait_markers_passed();
    idle(2);
    hits_held[c] = 8'd0;
    idle(3);
    check(ctx_state[c] == CTX_ABORTING, "occupancy holds the abort with no hit held");
    hits_held[c] = 8'd7;
    set_load(c, 0, 1'b0);
    idle(3);
    check(ctx_state[c] == CTX_ABORTING, "held hits hold the abort with no slot held");
    set_load(c, 0, 1'b1);
    hits_held[c] = 8'd0;
    idle(3);
    check(ctx_state[c] == CTX_ABORTING, "dispatch holds the abort with no hit held");
    set_load(c, 0, 1'b0);
    hits_held[c] = 8'd0;
    @(negedge clk);
    hits_held[c] = 8'd9;
    check(ctx_state[c] == CTX_DISABLED, "abort completes in the first cycle all conditions hold");
    check(ev_abort_done == 4'(1 << c), "one ABORT_DONE");
    @(negedge clk);
    check(ctx_state[c] == CTX_DISABLED && ev_abort_done == '0, "held hits after completion");
    hits_held[c] = 8'd0;

    // Hits of another context do not hold it
    send(CMD_ENABLE, c);
    hits_held[0] = 8'd200;
    hits_held[1] = 8'd1;
    send(CMD_ABORT, c);
    drain_markers();
    wait_markers_passed();
    idle(2);
    check(ctx_state[c] == CTX_DISABLED, "hits of other contexts do not hold the abort");
    hits_held[0] = 8'd0;
    hits_held[1] = 8'd0;

    // Save: the rays are written, the final short burst goes out while hits are held, and the
    // save completes in the cycle the last hit leaves
    hits_held[c] = 8'd4;
    start_save(c, 5, SAVE_AREA + 32'h0000_6000);
    drain_markers();
    wait_markers_passed();
    idle(200);
    check(occupancy[c] == 0 && !dispatch_busy[c] && writer_idle, "rays saved, writer idle");
    check(sv_aw_beats == 15, $sformatf("final short burst written with hits held, %0d beats",
                                       sv_aw_beats));
    check(ctx_state[c] == CTX_SAVING && ev_save_done == '0, "held hits hold the save");
    hits_held[c] = 8'd0;
    @(negedge clk);
    check(ctx_state[c] == CTX_DISABLED && ev_save_done == 4'(1 << c),
          "save completes in the cycle the last hit leaves");
    check(save_records == 5, $sformatf("SAVE_RECORDS %0d after 5 rays", save_records));
    divert_on = 1'b0;
    @(negedge clk);

    // Save: the last hit leaves in the cycle of the last response
    hits_held[c] = 8'd1;
    b_hold = 1'b1;
    start_save(c, 7, SAVE_AREA + 32'h0000_7000);
    drain_markers();
    wait_markers_passed();
    idle(100);
    check(ctx_state[c] == CTX_SAVING && !writer_idle, "responses and hits hold the save");
    b_hold = 1'b0;
    while (!writer_idle) begin
      @(negedge clk);
    end
    check(ctx_state[c] == CTX_SAVING, "hits hold the save once the writer is idle");
    idle(4);
    hits_held[c] = 8'd0;
    @(negedge clk);
    check(ctx_state[c] == CTX_DISABLED && ev_save_done == 4'(1 << c), "save done after the hit");
    divert_on  = 1'b0;
    mark_ready = 1'b0;
  endtask

  // A ray admitted in a cycle in which the saving context holds no slot keeps the save running,
  // and the save completes only once that ray has been saved. Aborting contexts admit no ray,
  // so there is no abort counterpart.
  task automatic test_save_admit();
    int c = 0;
    int n;
    int covered;
    axi_fast();
    mark_ready = 1'b1;
    covered = cover_admit_holds_save;

    // Last slot freed in the cycle a new ray takes one
    start_save(c, 17, SAVE_AREA + 32'h0009_0000, 16);
    wait_markers_passed();
    idle(200);
    divert_on = 1'b0;
    check(occupancy[c] == 1 && !dispatch_busy[c] && writer_idle && ctx_state[c] == CTX_SAVING,
          "sixteen rays saved, one slot left");
    @(negedge clk);
    occupancy[c] = 0;
    ray_admit[c] = 1'b1;
    @(negedge clk);
    occupancy[c] = 1;
    ray_admit[c] = 1'b0;
    check(cover_admit_holds_save == covered + 1, "admission with every other condition met");
    check(ctx_state[c] == CTX_SAVING && ev_save_done == '0,
          "a ray admitted as the last slot is freed holds the save");
    idle(5);
    check(ctx_state[c] == CTX_SAVING && ev_save_done == '0, "the admitted ray holds the save");
    divert_on = 1'b1;
    divert_budget = -1;
    n = 0;
    while (ctx_state[c] == CTX_SAVING && n < WAIT_LIMIT) begin
      @(negedge clk);
      n++;
    end
    check(ctx_state[c] == CTX_DISABLED && ev_save_done == 4'(1 << c),
          "save done once the admitted ray is saved");
    check(save_records == 17 && sv_aw_beats == 51, $sformatf(
          "admitted ray saved: SAVE_RECORDS %0d, %0d beats", save_records, sv_aw_beats));
    divert_on = 1'b0;
    @(negedge clk);

    // Last held hit leaves in the cycle a new ray takes a slot, after the final short burst
    hits_held[c] = 8'd3;
    start_save(c, 4, SAVE_AREA + 32'h000A_0000);
    wait_markers_passed();
    idle(100);
    divert_on = 1'b0;
    check(occupancy[c] == 0 && !dispatch_busy[c] && writer_idle && ctx_state[c] == CTX_SAVING,
          "rays saved, held hits hold the save");
    check(sv_aw_beats == 12, $sformatf(
          "final short burst written with hits held, %0d beats", sv_aw_beats));
    @(negedge clk);
    hits_held[c] = 8'd0;
    ray_admit[c] = 1'b1;
    @(negedge clk);
    occupancy[c] = 1;
    ray_admit[c] = 1'b0;
    check(cover_admit_holds_save == covered + 2, "admission with every other condition met");
    check(ctx_state[c] == CTX_SAVING && ev_save_done == '0,
          "a ray admitted as the last hit leaves holds the save");
    divert_on = 1'b1;
    n = 0;
    while (ctx_state[c] == CTX_SAVING && n < WAIT_LIMIT) begin
      @(negedge clk);
      n++;
    end
    check(ctx_state[c] == CTX_DISABLED && ev_save_done == 4'(1 << c),
          "save done once the ray admitted after the short burst is saved");
    check(save_records == 5 && sv_aw_beats == 15, $sformatf(
          "admitted ray saved: SAVE_RECORDS %0d, %0d beats", save_records, sv_aw_beats));
    divert_on  = 1'b0;
    mark_ready = 1'b0;
  endtask

  // SAVE refusals: engine busy, restore target, and acceptance right after a completion
  task automatic test_save_refusals();
    axi_fast();
    mark_ready = 1'b1;
    set_load(0, 0, 1'b0);
    set_load(3, 0, 1'b0);
    send(CMD_ENABLE, 0);
    send(CMD_ENABLE, 3);
    start_save(0, 17, SAVE_AREA + 32'h0001_0000, 16);
    send_expect(CMD_SAVE, 3, 1'b1, "save engine busy");
    check(ctx_state[3] == CTX_ACTIVE, "refused SAVE leaves the context active");

    // SAVE of another context in the completion cycle is refused, in the next cycle accepted
    idle(100);
    divert_on = 1'b0;
    check(occupancy[0] == 1 && writer_idle && ctx_state[0] == CTX_SAVING,
          "sixteen rays saved, one slot left");
    @(negedge clk);
    set_load(0, 0, 1'b0);
    cmd_valid = 1'b1;
    cmd = CMD_SAVE;
    cmd_ctx = 2'd3;
    #2;
    check(ev_cmd_error, "SAVE refused in the cycle the running save completes");
    @(negedge clk);
    check(ctx_state[0] == CTX_DISABLED && save_busy, "first save complete, SAVE_DONE on its way");
    #2;
    check(ev_cmd_error, "SAVE refused while SAVE_DONE is on its way");
    @(negedge clk);
    check(!save_busy, "save engine free");
    #2;
    check(!ev_cmd_error, "SAVE accepted once SAVE_DONE is out");
    @(negedge clk);
    cmd_valid = 1'b0;
    check(ctx_state[3] == CTX_SAVING && save_busy, "second save runs");
    set_load(3, 0, 1'b0);
    wait_save_idle("empty save");
    check(save_records == 0, "empty save writes no record");

    // The restore's target cannot be saved
    fill_records(RESTORE_AREA, 4);
    restore_addr = RESTORE_AREA;
    restore_count = 4;
    r_hold = 1'b1;
    send(CMD_ENABLE, 3);
    send(CMD_RESTORE, 3);
    send_expect(CMD_SAVE, 3, 1'b1, "restore target");
    check(ctx_state[3] == CTX_ACTIVE && !save_busy, "SAVE of the target refused");
    r_hold = 1'b0;
    wait_restore_idle("restore of 4");
    send_expect(CMD_SAVE, 3, 1'b0, "restore finished");
    set_load(3, 0, 1'b0);
    wait_save_idle("save after restore");
    mark_ready = 1'b0;
  endtask

  // A write error turns the context to ABORTING and the save ends with SAVE_ERROR once drained
  task automatic test_save_error();
    int c = 2;
    axi_fast();
    mark_ready = 1'b1;
    b_error_index = 1;
    b_hold = 1'b1;
    start_save(c, 40, SAVE_AREA + 32'h0002_0000);
    divert_percent = 30;
    idle(60);
    b_hold = 1'b0;
    wait_state(c, CTX_ABORTING, "write error");
    check(save_busy, "save engine busy while the failed save drains");
    // Commands on the failed context
    send_expect(CMD_ENABLE, c, 1'b1, "failed save");
    send_expect(CMD_DISABLE, c, 1'b1, "failed save");
    send_expect(CMD_ABORT, c, 1'b0, "failed save");
    send_expect(CMD_SAVE, c, 1'b1, "failed save");
    send_expect(CMD_RESTORE, c, 1'b1, "failed save");
    send_expect(CMD_SAVE, 0, 1'b1, "save engine busy with a failed save");
    divert_percent = 100;
    wait_save_idle("failed save");
    check(ctx_state[c] == CTX_DISABLED, "failed save ends DISABLED");
    check(save_records == 5, $sformatf("SAVE_RECORDS %0d, 16 beats acknowledged", save_records));
    divert_on = 1'b0;
    b_error_index = -1;

    // A new save and a restore right after the error
    set_load(0, 0, 1'b0);
    send(CMD_ENABLE, 0);
    start_save(0, 30, SAVE_AREA + 32'h0003_0000);
    finish_save("save after an error");
    check(save_records == 30, $sformatf("SAVE_RECORDS %0d after the new save", save_records));
    send(CMD_ENABLE, 1);
    restore_addr  = SAVE_AREA + 32'h0003_0000;
    restore_count = 30;
    send_expect(CMD_RESTORE, 1, 1'b0, "restore of the new save");
    wait_restore_idle("restore of the new save");
    check(restore_records == 30, $sformatf("RESTORE_RECORDS %0d of 30", restore_records));

    // Error on the third of four responses
    b_error_index = 2;
    start_save(c, 20, SAVE_AREA + 32'h0004_0000);
    finish_save("error on the final burst");
    check(ctx_state[c] == CTX_DISABLED && save_records == 10, $sformatf(
          "SAVE_RECORDS %0d after an error on the third response", save_records));
    b_error_index = -1;
    mark_ready = 1'b0;
  endtask

  // RESTORE acceptance, refusals and the target's commands
  task automatic test_restore();
    int c = 1;
    axi_fast();
    mark_ready = 1'b1;
    for (int k = 0; k < N_CTX; k++) set_load(k, 0, 1'b0);
    bring_to(c, CTX_ACTIVE);
    bring_to(2, CTX_ACTIVE);
    fill_records(RESTORE_AREA + 32'h100, 10);
    restore_addr = RESTORE_AREA + 32'h100;
    restore_count = 10;
    restore_ready_percent = 50;
    send_expect(CMD_RESTORE, c, 1'b0, "restore");
    check(restore_busy, "restore engine busy");
    send_expect(CMD_RESTORE, 2, 1'b1, "restore engine busy");
    send_expect(CMD_DISABLE, c, 1'b1, "restore target");
    send_expect(CMD_SAVE, c, 1'b1, "restore target");
    send_expect(CMD_ENABLE, c, 1'b0, "restore target");
    send_expect(CMD_DISABLE, 2, 1'b0, "other context");
    check(ctx_state[c] == CTX_ACTIVE && ctx_state[2] == CTX_DISABLED, "target stays active");
    wait_restore_idle("restore of 10");
    check(restore_records == 10 && restores_done > 0, "restore of 10 done");
    send_expect(CMD_DISABLE, c, 1'b0, "restore over");
    send_expect(CMD_RESTORE, c, 1'b1, "disabled target");

    // A RESTORE in the cycle right after an accepted one is refused
    send(CMD_ENABLE, c);
    restore_count = 0;
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = CMD_RESTORE;
    cmd_ctx = 2'(c);
    #2;
    check(!ev_cmd_error, "RESTORE of 0 records accepted");
    @(negedge clk);
    #2;
    check(ev_cmd_error, "RESTORE in the next cycle refused");
    @(negedge clk);
    cmd_valid = 1'b0;
    wait_restore_idle("restore of 0");

    // Slow memory across a 4 KB boundary
    axi_slow();
    fill_records(RESTORE_AREA + 32'h0FA0, 60);
    restore_addr  = RESTORE_AREA + 32'h0FA0;
    restore_count = 60;
    send_expect(CMD_RESTORE, c, 1'b0, "slow restore");
    wait_restore_idle("slow restore");
    check(restore_records == 60, $sformatf("RESTORE_RECORDS %0d of 60", restore_records));
    axi_fast();
    mark_ready = 1'b0;
  endtask

  // A read error ends the restore after the records that arrived whole
  task automatic test_restore_error();
    int c = 3;
    axi_fast();
    mark_ready = 1'b1;
    bring_to(c, CTX_ACTIVE);
    fill_records(RESTORE_AREA + 32'h2000, 40);
    restore_addr = RESTORE_AREA + 32'h2000;
    restore_count = 40;
    r_error_beat = 7;
    restore_ready_percent = 30;
    send_expect(CMD_RESTORE, c, 1'b0, "restore with an error");
    wait_restore_idle("restore with an error");
    check(restores_failed > 0 && restore_records == 2, $sformatf(
          "RESTORE_RECORDS %0d after an error on beat 7", restore_records));
    r_error_beat = 45;
    axi_slow();
    send_expect(CMD_RESTORE, c, 1'b0, "restore right after the error");
    wait_restore_idle("second restore with an error");
    check(restore_records == 15, $sformatf(
          "RESTORE_RECORDS %0d after an error on beat 45", restore_records));
    r_error_beat = -1;
    axi_fast();
    send_expect(CMD_RESTORE, c, 1'b0, "clean restore after errors");
    wait_restore_idle("clean restore");
    check(restore_records == 40, "clean restore after errors");
    mark_ready = 1'b0;
  endtask

  // ABORT of the target stops the restore, and the abort completes once the reader is idle
  task automatic test_restore_abort();
    int c = 0;
    int stopped_before;
    axi_fast();
    mark_ready = 1'b1;
    bring_to(c, CTX_ACTIVE);
    set_load(c, 0, 1'b0);
    fill_records(RESTORE_AREA + 32'h3000, 50);
    restore_addr = RESTORE_AREA + 32'h3000;
    restore_count = 50;
    restore_ready_percent = 100;
    r_percent = 30;
    r_delay_max = 20;
    stopped_before = restores_stopped;
    send_expect(CMD_RESTORE, c, 1'b0, "restore to abort");
    idle(40);
    r_hold = 1'b1;
    send_expect(CMD_ABORT, c, 1'b0, "abort of the target");
    check(ctx_state[c] == CTX_ABORTING, "target aborting");
    idle(30);
    check(restore_busy && ctx_state[c] == CTX_ABORTING && ev_abort_done == '0,
          "abort waits for the reader");
    r_hold = 1'b0;
    wait_state(c, CTX_DISABLED, "abort after the stop");
    check(restores_stopped == stopped_before + 1, "restore ended stopped");
    check(!restore_busy, "reader idle when the abort completes");
    axi_fast();

    // ABORT of the target right as the restore ends
    for (int delay = 0; delay < 4; delay++) begin
      bring_to(c, CTX_ACTIVE);
      set_load(c, 0, 1'b0);
      restore_count = 2;
      send(CMD_RESTORE, c);
      while (!(restore_valid && restore_ready && rs_taken == 1)) @(negedge clk);
      idle(delay);
      send(CMD_ABORT, c);
      wait_state(c, CTX_DISABLED, "abort near the restore's end");
      wait_restore_idle("abort near the restore's end");
    end
    mark_ready = 1'b0;
  endtask

  // Commands in the cycle of a write error are decided on SAVING
  task automatic test_command_meets_write_error();
    cmd_e commands[5] = '{CMD_ENABLE, CMD_DISABLE, CMD_ABORT, CMD_SAVE, CMD_RESTORE};
    int   c = 3;
    axi_fast();
    mark_ready = 1'b1;
    for (int k = 0; k < 5; k++) begin
      for (int offset = 0; offset < 3; offset++) begin
        int n = 0;
        b_error_index = 0;
        b_hold = 1'b1;
        start_save(c, 30, SAVE_AREA + 32'h0005_0000);
        while (b_beats.size() == 0 && n < WAIT_LIMIT) begin
          @(negedge clk);
          n++;
        end
        b_hold = 1'b0;
        n = 0;
        // Let the responder run at this edge, so the loop stops with the error response offered
        #1;
        while (!(axi_bvalid && axi_bready) && n < WAIT_LIMIT) begin
          @(negedge clk);
          #1;
          n++;
        end
        repeat (offset) @(negedge clk);
        cmd_valid = 1'b1;
        cmd = commands[k];
        cmd_ctx = 2'(c);
        @(negedge clk);
        cmd_valid = 1'b0;
        wait_save_idle("command near a write error");
        divert_on = 1'b0;
        b_error_index = -1;
        bring_to(c, CTX_DISABLED);
      end
    end
    mark_ready = 1'b0;
  endtask

  // Round trip through memory into another context
  task automatic test_round_trip();
    payload_t saved[$];
    axi_slow();
    mark_ready = 1'b1;
    start_save(2, 70, SAVE_AREA + 32'h0006_0FF0);
    divert_percent = 60;
    finish_save("round trip save");
    divert_percent = 100;
    saved = sv_rays;
    check(save_records == 70, "round trip: 70 records saved");
    bring_to(1, CTX_ACTIVE);
    restore_addr  = SAVE_AREA + 32'h0006_0FF0;
    restore_count = 70;
    send_expect(CMD_RESTORE, 1, 1'b0, "round trip restore");
    wait_restore_idle("round trip restore");
    check(restore_records == 70, "round trip: 70 records restored");
    for (int n = 0; n < saved.size(); n++) begin
      payload_t want = saved[n];
      want.user.ctx = 2'd1;
      check(record_ray(SAVE_AREA + 32'h0006_0FF0 + RECORD_BYTES * n, 2'd1) === want, $sformatf(
            "round trip record %0d", n));
    end
    axi_fast();
    mark_ready = 1'b0;
  endtask

  // Random commands, loads, responses and errors against the model and the scoreboards
  task automatic test_random(input int cycles);
    int admitted = -1;
    random_ready = 1'b1;
    divert_follow = 1'b1;
    divert_on = 1'b0;
    divert_budget = -1;
    for (int n = 0; n < cycles; n++) begin
      @(negedge clk);
      if (n % 2000 == 0) begin
        ready_percent = $urandom_range(5, 95);
        if ($urandom_range(0, 1)) axi_fast();
        else axi_slow();
        b_error_percent = $urandom_range(0, 2) == 0 ? 5 : 0;
        r_error_percent = $urandom_range(0, 2) == 0 ? 2 : 0;
        divert_percent  = $urandom_range(20, 100);
      end
      cmd_valid = ($urandom_range(0, 3) == 0);
      cmd = cmd_e'(3'($urandom_range(0, 5)));
      if ($urandom_range(0, 2) == 0) cmd = CMD_ABORT;
      cmd_ctx = 2'($urandom);
      save_addr = SAVE_AREA + 32'(($urandom_range(0, 4095)) << BEAT_LSB);
      restore_addr = RESTORE_AREA + 32'(($urandom_range(0, 4095)) << BEAT_LSB);
      restore_count = 16'($urandom_range(0, 12));
      for (int c = 0; c < N_CTX; c++) begin
        if (dispatch_owns(c)) continue;
        if ($urandom_range(0, 7) == 0)
          occupancy[c] = ($urandom_range(0, 2) == 0) ? 12'($urandom_range(1, 40)) : 12'd0;
        if ($urandom_range(0, 5) == 0) dispatch_busy[c] = 1'($urandom);
        if ($urandom_range(0, 9) == 0)
          hits_held[c] = ($urandom_range(0, 2) == 0) ? 8'($urandom_range(1, 224)) : 8'd0;
        hit_admit[c] = ($urandom_range(0, 19) == 0);
      end

      // Ray admissions
      // Ingest admits at most one ray a cycle, only for an active or saving context, and the
      // ray holds its slot from the next cycle.
      if (admitted >= 0) occupancy[admitted]++;
      ray_admit = '0;
      admitted  = $urandom_range(0, N_CTX - 1);
      if (ctx_state[admitted] != CTX_ACTIVE && ctx_state[admitted] != CTX_SAVING) admitted = -1;
      else if ($urandom_range(0, 9) != 0) admitted = -1;
      if (admitted >= 0) ray_admit[admitted] = 1'b1;
    end
    @(negedge clk);
    if (admitted >= 0) occupancy[admitted]++;
    ray_admit = '0;
    cmd_valid = 1'b0;
    random_ready = 1'b0;
    divert_follow = 1'b0;
    axi_fast();
    // Let every context drain so the runs end
    mark_ready = 1'b1;
    for (int c = 0; c < N_CTX; c++) begin
      if (!dispatch_owns(c)) set_load(c, 0, 1'b0);
      hits_held[c] = '0;
      hit_admit[c] = 1'b0;
    end
    divert_follow = 1'b1;
    wait_save_idle("random");
    wait_restore_idle("random");
    divert_follow = 1'b0;
    for (int c = 0; c < N_CTX; c++) set_load(c, 0, 1'b0);
    idle(5);
    mark_ready = 1'b0;
  endtask

  // Reset in the middle of a save and a restore, then a command in the first cycle after
  task automatic test_reset_mid_traffic();
    axi_slow();
    mark_ready = 1'b1;
    fill_records(RESTORE_AREA, 30);
    bring_to(1, CTX_ACTIVE);
    start_save(2, 60, SAVE_AREA + 32'h0007_0000);
    restore_addr  = RESTORE_AREA;
    restore_count = 30;
    send(CMD_RESTORE, 1);
    send(CMD_ENABLE, 0);
    send(CMD_ENABLE, 3);
    occupancy[0] = 7;
    occupancy[3] = 7;
    mark_ready   = 1'b0;
    send(CMD_ABORT, 3);
    send(CMD_FLUSH, 0);
    idle(40);
    check(save_busy && restore_busy, "both engines busy before the reset");
    @(negedge clk);
    cmd_valid = 1'b1;
    cmd = CMD_ABORT;
    cmd_ctx = 2'd1;
    rst_n = 1'b0;
    divert_on = 1'b0;
    @(negedge clk);
    cmd_valid = 1'b0;
    check(mark_valid == 1'b0 && save_ready == 1'b0 && restore_valid == 1'b0,
          "valid and ready low in reset");
    idle(2);
    check(!axi_awvalid && !axi_wvalid && !axi_arvalid && !axi_bready && !axi_rready,
          "AXI valid and ready low in reset");
    for (int c = 0; c < N_CTX; c++) set_load(c, 0, 1'b0);
    save_valid = 1'b0;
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
    check(!save_busy && !restore_busy, "reset frees both engines");
    check(save_records == '0 && restore_records == '0, "record counts read 0 after reset");
    axi_fast();
    send(CMD_DISABLE, 1);

    // The engines work again after the reset
    mark_ready = 1'b1;
    start_save(2, 10, SAVE_AREA + 32'h0008_0000);
    finish_save("save after reset");
    check(save_records == 10, "save after reset");
    mark_ready = 1'b0;
  endtask

  // ABORT of the target while a record is on offer and the input holds it off. The reader is to
  // discard the records in its buffer, so the input takes no record of the stopped restore.
  task automatic test_restore_abort_offer();
    int c = 0;
    int n;
    int after_abort = 0;
    int marker_cycle = -1;
    int record_cycle = -1;
    int done_cycle = -1;
    axi_fast();
    mark_ready = 1'b1;
    bring_to(c, CTX_ACTIVE);
    set_load(c, 0, 1'b0);
    fill_records(RESTORE_AREA + 32'h5000, 20);
    restore_addr = RESTORE_AREA + 32'h5000;
    restore_count = 20;
    restore_ready_percent = 0;
    send_expect(CMD_RESTORE, c, 1'b0, "restore held at the input");
    n = 0;
    while (!restore_valid && n < WAIT_LIMIT) begin
      @(negedge clk);
      n++;
    end
    check(restore_valid && rs_taken == 0, "a record on offer, none taken");
    mark_ready = 1'b0;
    send_expect(CMD_ABORT, c, 1'b0, "abort with a record on offer");

    // Marker taken first, input held off for a while, then ready in every cycle
    for (int k = 0; k < 60; k++) begin
      @(negedge clk);
      #2;
      if (restore_valid && restore_ready) begin
        after_abort++;
        record_cycle = int'(cycle);
      end
      if (ev_abort_done[c] && done_cycle < 0) done_cycle = int'(cycle);
      if (k == 0) begin
        check(mark_valid && mark_cause == MARK_ABORT, "abort marker waits");
        mark_ready = 1'b1;
        marker_cycle = int'(cycle);
      end
      if (k == 10) restore_ready_percent = 100;
    end
    $display("abort with a record on offer: marker taken in cycle %0d, record in %0d, %s %0d",
             marker_cycle, record_cycle, "ABORT_DONE in", done_cycle);
    check(after_abort == 0, $sformatf(
          "restore stopped with a record on offer: %0d records taken after the ABORT, expected 0",
          after_abort));
    wait_restore_idle("abort with a record on offer");
    wait_state(c, CTX_DISABLED, "abort with a record on offer");
    check(restore_records == 0, $sformatf("RESTORE_RECORDS %0d, expected 0", restore_records));
    restore_ready_percent = 100;
    mark_ready = 1'b0;
  endtask

  // ABORT of the target in the cycle the input takes the last record. The command sees the restore
  // still running, so the restore ends stopped, and the record taken then is counted.
  task automatic test_restore_abort_last_take();
    int c = 1;
    int count = 3;
    int n;
    int done_before;
    int stopped_before;
    axi_fast();
    mark_ready = 1'b1;
    bring_to(c, CTX_ACTIVE);
    set_load(c, 0, 1'b0);
    fill_records(RESTORE_AREA + 32'h6000, count);
    restore_addr = RESTORE_AREA + 32'h6000;
    restore_count = RECORD_COUNT_W'(count);
    restore_ready_percent = 0;
    done_before = restores_done;
    stopped_before = restores_stopped;
    send_expect(CMD_RESTORE, c, 1'b0, "restore to abort at its last record");

    // Take all but the last record, then leave the last one on offer
    n = 0;
    while (!(restore_valid && rs_taken == count - 1) && n < WAIT_LIMIT) begin
      @(negedge clk);
      #1;
      if (restore_valid && rs_taken < count - 1) restore_ready = 1'b1;
      n++;
    end
    check(restore_valid && rs_taken == count - 1, "last record on offer");

    // The take and the ABORT in one cycle
    #1;
    restore_ready = 1'b1;
    cmd_valid = 1'b1;
    cmd = CMD_ABORT;
    cmd_ctx = 2'(c);
    #1;
    check(!ev_cmd_error, "ABORT of the target accepted");
    @(negedge clk);
    cmd_valid = 1'b0;
    #1;
    check(rs_taken == count && rs_stopped, "last record taken in the stop cycle");
    check(!restore_valid, "nothing on offer after the stop");
    wait_restore_idle("abort at the last record");
    wait_state(c, CTX_DISABLED, "abort at the last record");
    check(restores_done == done_before && restores_stopped == stopped_before + 1,
          "abort at the last record ends the restore stopped");
    check(restore_records == RECORD_COUNT_W'(count), $sformatf(
          "RESTORE_RECORDS %0d after the abort at the last record, expected %0d", restore_records,
          count));
    restore_ready_percent = 100;
    mark_ready = 1'b0;
  endtask

  // The marker queue full with the flush at its head, and FLUSH in the cycle the input takes that
  // flush. Whether the new FLUSH merges or queues, a later FLUSH must still send a marker.
  task automatic test_flush_meets_full_queue();
    for (int c = 0; c < N_CTX; c++) begin
      set_load(c, 3, 1'b1);
      if (ctx_state[c] == CTX_DISABLED) send(CMD_ENABLE, c);
    end
    mark_ready = 1'b0;
    send(CMD_FLUSH, 0);
    for (int c = 0; c < N_CTX; c++) send(CMD_ABORT, c);
    check(m_queue.size() == MARK_DEPTH, $sformatf("marker queue full, %0d", m_queue.size()));
    @(negedge clk);
    mark_ready = 1'b1;
    cmd_valid = 1'b1;
    cmd = CMD_FLUSH;
    cmd_ctx = 2'd0;
    @(negedge clk);
    cmd_valid = 1'b0;
    idle(MARK_DEPTH + 2);
    check(!mark_valid, "marker queue drained");
    mark_ready = 1'b0;

    // A later FLUSH
    send(CMD_FLUSH, 0);
    idle(2);
    check(mark_valid && mark_cause == MARK_FLUSH, "FLUSH after the full queue sends a marker");
    drain_markers();
    for (int c = 0; c < N_CTX; c++) set_load(c, 0, 1'b0);
    idle(4);
    mark_ready = 1'b0;
    for (int c = 0; c < N_CTX; c++) check(ctx_state[c] == CTX_DISABLED, "aborts complete");
  endtask

  initial begin
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    cmd_valid = 1'b0;
    cmd = CMD_ENABLE;
    cmd_ctx = '0;
    mark_ready = 1'b0;
    save_valid = 1'b0;
    save_data = '0;
    save_addr = SAVE_AREA;
    restore_addr = RESTORE_AREA;
    restore_count = '0;
    restore_ready = 1'b1;
    axi_bvalid = 1'b0;
    axi_bid = '0;
    axi_bresp = '0;
    axi_rvalid = 1'b0;
    axi_rid = '0;
    axi_rdata = '0;
    axi_rresp = '0;
    axi_rlast = 1'b0;
    for (int c = 0; c < N_CTX; c++) occupancy[c] = '0;
    for (int c = 0; c < N_CTX; c++) hits_held[c] = '0;
    hit_admit = '0;
    ray_admit = '0;
    dispatch_busy = '0;
    reset_dut(4);

    test_reset_values();
    test_command_table();
    test_illegal_commands();
    test_marker_order();
    test_abort_completion();
    test_save_completion();
    test_held_hits();
    test_save_admit();
    test_save_refusals();
    test_save_error();
    test_restore();
    test_restore_error();
    test_restore_abort();
    test_command_meets_write_error();
    test_round_trip();
    test_random(RANDOM_CYCLES);
    test_reset_mid_traffic();
    test_restore_abort_offer();
    test_restore_abort_last_take();
    test_flush_meets_full_queue();
    idle(4);

    check(m_max_queue >= 4, $sformatf("marker queue reached %0d entries", m_max_queue));
    check(model_checks > 100_000, $sformatf("model compared %0d values", model_checks));
    check(cover_cmd_meets_write_error > 0, "a command met a write error");
    check(cover_enable_meets_abort_done > 0, "ENABLE met an abort completion");
    check(cover_save_meets_save_done > 0, "SAVE met a save completion");
    check(cover_restore_right_after > 0, "RESTORE right after an accepted one");
    check(cover_abort_meets_restore_end > 0, "ABORT of the target met the restore's end");
    check(cover_save_error > 0 && cover_restore_stopped > 0, "save errors and stopped restores");
    check(cover_admit_holds_save >= 2, $sformatf(
          "%0d ray admissions held an otherwise complete save", cover_admit_holds_save));
    $display("model comparisons: %0d, deepest marker queue %0d, saves held by an admitted ray %0d",
             model_checks, m_max_queue, cover_admit_holds_save);
    $display(
        "saves: %0d done, %0d failed, %0d records; restores: %0d done, %0d failed, %0d stopped, %0d records",
        saves_done, saves_failed, records_saved, restores_done, restores_failed, restores_stopped,
        records_restored);
    $display("ath_ctx: %0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "ath_ctx unit test failed");
    $finish;
  end

endmodule
