// Per-context state machine, close marker queue and the two AXI4 engines. Each software command
// is judged against the state before the cycle it arrives in, and flush, abort and save send a
// close marker that waits in a small queue until ingest takes it. A saving context hands its
// rays to the save writer and returns to disabled once its rays have drained, it holds no hit
// and the writer is idle, while the restore reader feeds saved records back to ingest for an
// active context.
module ath_ctx
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // commands
    input logic i_cmd_valid,
    input cmd_e i_cmd,
    input logic [CTX_W-1:0] i_cmd_ctx,
    input logic [AXI_ADDR_W-1:0] i_save_addr,
    input logic [AXI_ADDR_W-1:0] i_restore_addr,
    input logic [RECORD_COUNT_W-1:0] i_restore_count,
    // context state
    output ctx_state_e o_ctx_state[N_CTX],
    input logic [COUNT_W-1:0] i_occupancy[N_CTX],
    input logic [N_CTX-1:0] i_dispatch_busy,
    input logic [HIT_COUNT_W-1:0] i_hits_held[N_CTX],
    input logic [N_CTX-1:0] i_hit_admit,
    input logic [N_CTX-1:0] i_ray_admit,
    // close markers
    output logic o_mark_valid,
    input logic i_mark_ready,
    output mark_cause_e o_mark_cause,
    output logic [CTX_W-1:0] o_mark_ctx,
    input logic i_mark_passed,
    input logic [CTX_W-1:0] i_mark_passed_ctx,
    // restored rays
    output logic o_restore_valid,
    input logic i_restore_ready,
    output payload_t o_restore_data,
    // saved rays
    input logic i_save_valid,
    output logic o_save_ready,
    input payload_t i_save_data,
    // AXI4 master
    output logic o_axi_awvalid,
    input logic i_axi_awready,
    output logic [AXI_ID_W-1:0] o_axi_awid,
    output logic [AXI_ADDR_W-1:0] o_axi_awaddr,
    output logic [7:0] o_axi_awlen,
    output logic [2:0] o_axi_awsize,
    output logic [1:0] o_axi_awburst,
    output logic [3:0] o_axi_awcache,
    output logic [2:0] o_axi_awprot,
    output logic o_axi_wvalid,
    input logic i_axi_wready,
    output logic [AXI_DATA_W-1:0] o_axi_wdata,
    output logic [AXI_STRB_W-1:0] o_axi_wstrb,
    output logic o_axi_wlast,
    input logic i_axi_bvalid,
    output logic o_axi_bready,
    input logic [AXI_ID_W-1:0] i_axi_bid,
    input logic [1:0] i_axi_bresp,
    output logic o_axi_arvalid,
    input logic i_axi_arready,
    output logic [AXI_ID_W-1:0] o_axi_arid,
    output logic [AXI_ADDR_W-1:0] o_axi_araddr,
    output logic [7:0] o_axi_arlen,
    output logic [2:0] o_axi_arsize,
    output logic [1:0] o_axi_arburst,
    output logic [3:0] o_axi_arcache,
    output logic [2:0] o_axi_arprot,
    input logic i_axi_rvalid,
    output logic o_axi_rready,
    input logic [AXI_ID_W-1:0] i_axi_rid,
    input logic [AXI_DATA_W-1:0] i_axi_rdata,
    input logic [1:0] i_axi_rresp,
    input logic i_axi_rlast,
    // status and events
    output logic o_save_busy,
    output logic o_restore_busy,
    output logic [RECORD_COUNT_W-1:0] o_save_records,
    output logic [RECORD_COUNT_W-1:0] o_restore_records,
    output logic [N_CTX-1:0] o_ev_abort_done,
    output logic [N_CTX-1:0] o_ev_save_done,
    output logic o_ev_restore_done,
    output logic o_ev_save_error,
    output logic o_ev_restore_error,
    output logic o_ev_cmd_error,
    output logic o_ev_saved,
    output logic o_ev_stray_b,
    output logic o_ev_stray_r
);

  // At most one flush and one abort or save marker per context wait at a clock edge. The FIFO
  // refuses a push at its depth even when it pops in the same cycle, so we give it a sixth entry
  // for a FLUSH that arrives as the waiting flush leaves a full queue.
  localparam int unsigned MARK_MAX = N_CTX + 1;
  localparam int unsigned MARK_DEPTH = MARK_MAX + 1;
  localparam int unsigned MARK_W = $bits(mark_cause_e) + CTX_W;
  localparam int unsigned MARK_CNT_W = $clog2(MARK_DEPTH + 1);

  typedef struct packed {
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
  } mark_t;

  // State
  ctx_state_e state_r[N_CTX];
  ctx_state_e state_nxt[N_CTX];
  logic [N_CTX-1:0] mark_waiting_r;
  logic [N_CTX-1:0] mark_waiting_nxt;
  logic [N_CTX-1:0] mark_inside_r;
  logic [N_CTX-1:0] mark_inside_nxt;
  logic flush_waiting_r;
  logic flush_waiting_nxt;
  logic [N_CTX-1:0] ev_abort_done_r;
  logic [N_CTX-1:0] ev_abort_done_nxt;
  logic cmd_error;

  // Save engine state
  logic save_busy_r;
  logic save_busy_nxt;
  logic save_failed_r;
  logic save_failed_nxt;
  logic [CTX_W-1:0] save_ctx_r;
  logic save_start;
  logic [N_CTX-1:0] ev_save_done_r;
  logic [N_CTX-1:0] ev_save_done_nxt;
  logic ev_save_error_r;
  logic ev_save_error_nxt;

  // Restore engine state
  logic [CTX_W-1:0] restore_ctx_r;
  logic restore_running;
  logic restore_start;
  logic restore_stop;

  // Engine status
  logic writer_idle;
  logic writer_error;
  logic writer_failed;
  logic writer_ray_ready;
  logic reader_busy;
  logic reader_done;
  logic reader_error;
  logic reader_ray_valid;

  // Marker queue
  logic mark_push;
  mark_t mark_push_data;
  logic mark_push_ready;
  logic mark_pop_valid;
  mark_t mark_pop_data;
  logic mark_pop;
  logic [MARK_CNT_W-1:0] mark_count;

  ath_fifo #(
      .WIDTH(MARK_W),
      .DEPTH(MARK_DEPTH)
  ) u_mark_fifo (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(mark_push),
      .o_push_ready(mark_push_ready),
      .i_push_data (mark_push_data),
      .o_pop_valid (mark_pop_valid),
      .i_pop_ready (i_mark_ready),
      .o_pop_data  (mark_pop_data),
      .o_count     (mark_count)
  );

  assign o_mark_valid = i_rst_n && mark_pop_valid;
  assign o_mark_cause = mark_pop_data.cause;
  assign o_mark_ctx = mark_pop_data.ctx;
  assign mark_pop = o_mark_valid && i_mark_ready;

  // Drain and completion conditions
  // The reader is busy from the cycle after its start. That is the earliest cycle another
  // command can arrive in, so its busy flag alone covers the whole restore.
  assign restore_running = reader_busy;

  logic [N_CTX-1:0] rays_drained;
  logic [N_CTX-1:0] drained;
  logic [N_CTX-1:0] restore_into;
  logic [N_CTX-1:0] failed_save;
  logic [N_CTX-1:0] abort_complete;

  for (genvar c = 0; c < N_CTX; c++) begin : g_complete
    assign rays_drained[c] = !mark_waiting_r[c] && !mark_inside_r[c] &&
        (i_occupancy[c] == '0) && !i_dispatch_busy[c] && !i_ray_admit[c];
    assign drained[c] = rays_drained[c] && (i_hits_held[c] == '0) && !i_hit_admit[c];
    assign restore_into[c] = restore_running && (restore_ctx_r == CTX_W'(c));
    assign failed_save[c] = save_failed_r && (save_ctx_r == CTX_W'(c));
    assign abort_complete[c] = (state_r[c] == CTX_ABORTING) && drained[c] && !restore_into[c] &&
        (!failed_save[c] || writer_idle);
  end

  // The engine reads as busy until its done or error event has reached IRQ_STATUS, so software
  // never sees the engine free before it sees why
  logic save_engine_busy;

  assign save_engine_busy = save_busy_r || (ev_save_done_r != '0) || ev_save_error_r;

  // Command decision and transitions
  ctx_state_e cmd_state;
  logic cmd_restore_target;
  logic flush_popped;

  assign cmd_state = state_r[i_cmd_ctx];
  assign cmd_restore_target = restore_into[i_cmd_ctx];
  assign flush_popped = mark_pop && (mark_pop_data.cause == MARK_FLUSH);

  always_comb begin
    state_nxt = state_r;
    ev_abort_done_nxt = '0;
    ev_save_done_nxt = '0;
    ev_save_error_nxt = 1'b0;
    save_busy_nxt = save_busy_r;
    save_failed_nxt = save_failed_r;
    save_start = 1'b0;
    restore_start = 1'b0;
    restore_stop = 1'b0;
    cmd_error = 1'b0;
    mark_push = 1'b0;
    mark_push_data = '{cause: MARK_FLUSH, ctx: '0};

    // Completions and write errors
    for (int c = 0; c < N_CTX; c++) begin
      if (abort_complete[c]) begin
        state_nxt[c] = CTX_DISABLED;
        if (failed_save[c]) begin
          ev_save_error_nxt = 1'b1;
          save_busy_nxt = 1'b0;
          save_failed_nxt = 1'b0;
        end else begin
          ev_abort_done_nxt[c] = 1'b1;
        end
      end
      if (state_r[c] == CTX_SAVING) begin
        if (writer_error) begin
          state_nxt[c] = CTX_ABORTING;
          save_failed_nxt = 1'b1;
        end else if (drained[c] && writer_idle) begin
          state_nxt[c] = CTX_DISABLED;
          ev_save_done_nxt[c] = 1'b1;
          save_busy_nxt = 1'b0;
        end
      end
    end

    // Commands see the state before this cycle's changes. None of them changes an aborting or
    // saving context, and SAVE needs an idle save engine, so they never collide with the above.
    if (i_cmd_valid) begin
      case (i_cmd)
        CMD_ENABLE: begin
          if (cmd_state == CTX_DISABLED) begin
            state_nxt[i_cmd_ctx] = CTX_ACTIVE;
          end else if (cmd_state != CTX_ACTIVE) begin
            cmd_error = 1'b1;
          end
        end
        CMD_DISABLE: begin
          if (cmd_state == CTX_ACTIVE && !cmd_restore_target) begin
            state_nxt[i_cmd_ctx] = CTX_DISABLED;
          end else if (cmd_state != CTX_DISABLED) begin
            cmd_error = 1'b1;
          end
        end
        CMD_FLUSH: begin
          // A flush joins one that still waits
          if (!flush_waiting_r || flush_popped) begin
            mark_push = 1'b1;
            mark_push_data = '{cause: MARK_FLUSH, ctx: '0};
          end
        end
        CMD_ABORT: begin
          if (cmd_state == CTX_ACTIVE) begin
            state_nxt[i_cmd_ctx] = CTX_ABORTING;
            mark_push = 1'b1;
            mark_push_data = '{cause: MARK_ABORT, ctx: i_cmd_ctx};
            restore_stop = cmd_restore_target;
          end else if (cmd_state != CTX_ABORTING) begin
            cmd_error = 1'b1;
          end
        end
        CMD_SAVE: begin
          if (cmd_state == CTX_ACTIVE && !save_engine_busy && !cmd_restore_target) begin
            state_nxt[i_cmd_ctx] = CTX_SAVING;
            mark_push = 1'b1;
            mark_push_data = '{cause: MARK_SAVE, ctx: i_cmd_ctx};
            save_start = 1'b1;
            save_busy_nxt = 1'b1;
          end else begin
            cmd_error = 1'b1;
          end
        end
        CMD_RESTORE: begin
          if (cmd_state == CTX_ACTIVE && !restore_running) begin
            restore_start = 1'b1;
          end else begin
            cmd_error = 1'b1;
          end
        end
        default: cmd_error = 1'b1;
      endcase
    end
  end

  // Waiting markers
  // An abort or save marker counts as gone only once it leaves the input for the key pipeline,
  // because a ray accepted before it may still wait at the input head for a slot.
  always_comb begin
    mark_waiting_nxt  = mark_waiting_r;
    mark_inside_nxt   = mark_inside_r;
    flush_waiting_nxt = flush_waiting_r;
    if (i_mark_passed) begin
      mark_inside_nxt[i_mark_passed_ctx] = 1'b0;
    end
    if (mark_pop) begin
      if (mark_pop_data.cause == MARK_FLUSH) begin
        flush_waiting_nxt = 1'b0;
      end else begin
        mark_waiting_nxt[mark_pop_data.ctx] = 1'b0;
        mark_inside_nxt[mark_pop_data.ctx]  = 1'b1;
      end
    end
    if (mark_push) begin
      if (mark_push_data.cause == MARK_FLUSH) begin
        flush_waiting_nxt = 1'b1;
      end else begin
        mark_waiting_nxt[mark_push_data.ctx] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= '{default: CTX_DISABLED};
      mark_waiting_r <= '0;
      mark_inside_r <= '0;
      flush_waiting_r <= 1'b0;
      ev_abort_done_r <= '0;
      ev_save_done_r <= '0;
      ev_save_error_r <= 1'b0;
      save_busy_r <= 1'b0;
      save_failed_r <= 1'b0;
      save_ctx_r <= '0;
      restore_ctx_r <= '0;
    end else begin
      state_r <= state_nxt;
      mark_waiting_r <= mark_waiting_nxt;
      mark_inside_r <= mark_inside_nxt;
      flush_waiting_r <= flush_waiting_nxt;
      ev_abort_done_r <= ev_abort_done_nxt;
      ev_save_done_r <= ev_save_done_nxt;
      ev_save_error_r <= ev_save_error_nxt;
      save_busy_r <= save_busy_nxt;
      save_failed_r <= save_failed_nxt;
      if (save_start) begin
        save_ctx_r <= i_cmd_ctx;
      end
      if (restore_start) begin
        restore_ctx_r <= i_cmd_ctx;
      end
    end
  end

  assign o_ctx_state = state_r;
  assign o_ev_abort_done = ev_abort_done_r;
  assign o_ev_save_done = ev_save_done_r;
  assign o_ev_save_error = ev_save_error_r;
  // The refusal goes out in the arrival cycle, so a register read right after the command
  // write already finds CMD_ERROR set
  assign o_ev_cmd_error = i_rst_n && cmd_error;
  assign o_save_busy = save_engine_busy;
  assign o_restore_busy = restore_running;

  // Save writer
  ath_ctx_save u_save (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (save_start),
      .i_addr       (i_save_addr),
      .i_drained    (save_busy_r && rays_drained[save_ctx_r]),
      .o_idle       (writer_idle),
      .o_error      (writer_error),
      .o_failed     (writer_failed),
      .o_records    (o_save_records),
      .o_ev_saved   (o_ev_saved),
      .i_ray_valid  (i_save_valid),
      .o_ray_ready  (writer_ray_ready),
      .i_ray_data   (i_save_data),
      .o_axi_awvalid(o_axi_awvalid),
      .i_axi_awready(i_axi_awready),
      .o_axi_awid   (o_axi_awid),
      .o_axi_awaddr (o_axi_awaddr),
      .o_axi_awlen  (o_axi_awlen),
      .o_axi_awsize (o_axi_awsize),
      .o_axi_awburst(o_axi_awburst),
      .o_axi_awcache(o_axi_awcache),
      .o_axi_awprot (o_axi_awprot),
      .o_axi_wvalid (o_axi_wvalid),
      .i_axi_wready (i_axi_wready),
      .o_axi_wdata  (o_axi_wdata),
      .o_axi_wstrb  (o_axi_wstrb),
      .o_axi_wlast  (o_axi_wlast),
      .i_axi_bvalid (i_axi_bvalid),
      .o_axi_bready (o_axi_bready),
      .i_axi_bid    (i_axi_bid),
      .i_axi_bresp  (i_axi_bresp),
      .o_ev_stray   (o_ev_stray_b)
  );

  assign o_save_ready = i_rst_n && writer_ray_ready;

  // Restore reader
  ath_ctx_restore u_restore (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_start      (restore_start),
      .i_addr       (i_restore_addr),
      .i_count      (i_restore_count),
      .i_ctx        (i_cmd_ctx),
      .i_stop       (restore_stop),
      .o_busy       (reader_busy),
      .o_ev_done    (reader_done),
      .o_ev_error   (reader_error),
      .o_records    (o_restore_records),
      .o_ray_valid  (reader_ray_valid),
      .i_ray_ready  (i_restore_ready),
      .o_ray_data   (o_restore_data),
      .o_axi_arvalid(o_axi_arvalid),
      .i_axi_arready(i_axi_arready),
      .o_axi_arid   (o_axi_arid),
      .o_axi_araddr (o_axi_araddr),
      .o_axi_arlen  (o_axi_arlen),
      .o_axi_arsize (o_axi_arsize),
      .o_axi_arburst(o_axi_arburst),
      .o_axi_arcache(o_axi_arcache),
      .o_axi_arprot (o_axi_arprot),
      .i_axi_rvalid (i_axi_rvalid),
      .o_axi_rready (o_axi_rready),
      .i_axi_rid    (i_axi_rid),
      .i_axi_rdata  (i_axi_rdata),
      .i_axi_rresp  (i_axi_rresp),
      .i_axi_rlast  (i_axi_rlast),
      .o_ev_stray   (o_ev_stray_r)
  );

  assign o_restore_valid = i_rst_n && reader_ray_valid;
  assign o_ev_restore_done = reader_done;
  assign o_ev_restore_error = reader_error;

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  a_mark_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_mark_valid && !i_mark_ready |=> o_mark_valid && $stable(
      o_mark_cause
  ) && $stable(
      o_mark_ctx
  ));

  a_mark_no_overflow :
  assert property (@(posedge i_clk) disable iff (in_reset) mark_push |-> mark_push_ready);

  a_flush_single :
  assert property (@(posedge i_clk) disable iff (in_reset)
      mark_push && (mark_push_data.cause == MARK_FLUSH) |-> !flush_waiting_r || flush_popped);

  a_mark_count :
  assert property (@(posedge i_clk) disable iff (in_reset) 32'(mark_count) == $countones(
      mark_waiting_r
  ) + 32'(flush_waiting_r));

  a_mark_bound :
  assert property (@(posedge i_clk) disable iff (in_reset) mark_count <= MARK_CNT_W'(MARK_MAX));

  // Save engine ownership
  logic [N_CTX-1:0] saving;
  for (genvar c = 0; c < N_CTX; c++) begin : g_saving
    assign saving[c] = (state_r[c] == CTX_SAVING);
  end

  a_save_owner :
  assert property (@(posedge i_clk) disable iff (in_reset)
      save_busy_r |-> (save_failed_r ?
          (saving == '0 && state_r[save_ctx_r] == CTX_ABORTING) :
          (saving == (N_CTX'(1) << save_ctx_r))));

  a_save_idle_owner :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !save_busy_r |-> saving == '0 && !save_failed_r);

  a_save_start_idle :
  assert property (@(posedge i_clk) disable iff (in_reset) save_start |-> !save_engine_busy);

  a_mark_passed_inside :
  assert property (@(posedge i_clk) disable iff (in_reset)
      i_mark_passed |-> mark_inside_r[i_mark_passed_ctx]);

  a_restore_start_idle :
  assert property (@(posedge i_clk) disable iff (in_reset) restore_start |-> !restore_running);

  a_restore_target_state :
  assert property (@(posedge i_clk) disable iff (in_reset)
      restore_running |->
          state_r[restore_ctx_r] == CTX_ACTIVE || state_r[restore_ctx_r] == CTX_ABORTING);

  // Engine contracts
  logic restore_start_prev_r;
  logic save_failed_prev_r;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      restore_start_prev_r <= 1'b0;
      save_failed_prev_r   <= 1'b0;
    end else begin
      restore_start_prev_r <= restore_start;
      save_failed_prev_r   <= save_failed_r;
    end
  end

  a_writer_error_while_saving :
  assert property (@(posedge i_clk) disable iff (in_reset)
      writer_error |-> save_busy_r && !save_failed_r && state_r[save_ctx_r] == CTX_SAVING);

  a_writer_failed_level :
  assert property (@(posedge i_clk) disable iff (in_reset) save_failed_r |-> writer_failed);

  a_reader_busy_after_start :
  assert property (@(posedge i_clk) disable iff (in_reset) restore_start_prev_r |-> reader_busy);

  a_reader_end_while_busy :
  assert property (@(posedge i_clk) disable iff (in_reset)
      reader_done || reader_error |-> reader_busy);

  a_save_error_event :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_ev_save_error |->
          save_failed_prev_r && !save_failed_r && state_r[save_ctx_r] == CTX_DISABLED);

  // An explicit previous state, because $past of an unpacked array element misbehaves in
  // Verilator
  for (genvar c = 0; c < N_CTX; c++) begin : g_state_check
    ctx_state_e state_prev_r;
    logic mark_waiting_prev_r;
    logic failed_save_prev_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_prev_r <= CTX_DISABLED;
        mark_waiting_prev_r <= 1'b0;
        failed_save_prev_r <= 1'b0;
      end else begin
        state_prev_r <= state_r[c];
        mark_waiting_prev_r <= mark_waiting_r[c] || mark_inside_r[c];
        failed_save_prev_r <= failed_save[c];
      end
    end

    a_legal_transition :
    assert property (@(posedge i_clk) disable iff (in_reset)
        (state_r[c] == state_prev_r) ||
        (state_prev_r == CTX_DISABLED && state_r[c] == CTX_ACTIVE) ||
        (state_prev_r == CTX_ACTIVE && state_r[c] != CTX_ACTIVE) ||
        (state_prev_r == CTX_ABORTING && state_r[c] == CTX_DISABLED) ||
        (state_prev_r == CTX_SAVING && state_r[c] == CTX_DISABLED) ||
        (state_prev_r == CTX_SAVING && state_r[c] == CTX_ABORTING && failed_save[c]));

    a_done_from_aborting :
    assert property (@(posedge i_clk) disable iff (in_reset)
        o_ev_abort_done[c] |->
            state_prev_r == CTX_ABORTING && state_r[c] == CTX_DISABLED && !failed_save_prev_r);

    a_save_done_from_saving :
    assert property (@(posedge i_clk) disable iff (in_reset)
        o_ev_save_done[c] |-> state_prev_r == CTX_SAVING && state_r[c] == CTX_DISABLED);

    a_save_error_from_aborting :
    assert property (@(posedge i_clk) disable iff (in_reset)
        o_ev_save_error && save_ctx_r == CTX_W'(c) |->
            state_prev_r == CTX_ABORTING && state_r[c] == CTX_DISABLED && failed_save_prev_r);

    a_marker_gone_before_done :
    assert property (@(posedge i_clk) disable iff (in_reset)
        o_ev_abort_done[c] || o_ev_save_done[c] |-> !mark_waiting_prev_r);

    // The admitted ray shows in the occupancy only from the next cycle
    a_no_done_on_ray_admit :
    assert property (@(posedge i_clk) disable iff (in_reset)
        i_ray_admit[c] |=> !o_ev_save_done[c] && !o_ev_abort_done[c] &&
            !(state_r[c] == CTX_DISABLED &&
              (state_prev_r == CTX_SAVING || state_prev_r == CTX_ABORTING)));

    a_waiting_needs_state :
    assert property (@(posedge i_clk) disable iff (in_reset)
        mark_waiting_r[c] || mark_inside_r[c] |->
            state_r[c] == CTX_ABORTING || state_r[c] == CTX_SAVING);

    a_marker_in_one_place :
    assert property (@(posedge i_clk) disable iff (in_reset)
        !(mark_waiting_r[c] && mark_inside_r[c]));
  end
  a_quiet_in_reset :
  assert property (@(posedge i_clk) !i_rst_n |-> !o_axi_awvalid && !o_axi_wvalid && !o_axi_bready
      && !o_axi_arvalid && !o_axi_rready);
`endif

endmodule
