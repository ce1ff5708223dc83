// Per-context state machine and close marker queue. Each software command is judged against the
// context's state in the cycle it arrives, and flush, abort and save send a close marker that
// waits in a small queue until ingest takes it. An aborting context returns to disabled once its
// marker has gone, it holds no slot and dispatch holds none of its rays. The save and restore
// engines are not built yet, so their commands are refused and the AXI4 master stays idle.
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
    // close markers
    output logic o_mark_valid,
    input logic i_mark_ready,
    output mark_cause_e o_mark_cause,
    output logic [CTX_W-1:0] o_mark_ctx,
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
    output logic o_ev_saved
);

  // One flush plus one abort or save marker per context can wait at a time
  localparam int unsigned MARK_DEPTH = N_CTX + 1;
  localparam int unsigned MARK_W = $bits(mark_cause_e) + CTX_W;
  localparam int unsigned MARK_CNT_W = $clog2(MARK_DEPTH + 1);

  typedef struct packed {
    mark_cause_e cause;
    logic [CTX_W-1:0] ctx;
  } mark_t;

  // Engine hooks
  // No save or restore engine in this release: neither takes a command and neither finishes.
  logic save_engine_ready;
  logic restore_engine_ready;
  logic [N_CTX-1:0] save_engine_done;
  logic [N_CTX-1:0] save_engine_failed;

  assign save_engine_ready = 1'b0;
  assign restore_engine_ready = 1'b0;
  assign save_engine_done = '0;
  assign save_engine_failed = '0;

  // State
  ctx_state_e state_r[N_CTX];
  ctx_state_e state_nxt[N_CTX];
  logic [N_CTX-1:0] mark_waiting_r;
  logic [N_CTX-1:0] mark_waiting_nxt;
  logic flush_waiting_r;
  logic flush_waiting_nxt;
  logic [N_CTX-1:0] ev_abort_done_r;
  logic [N_CTX-1:0] ev_abort_done_nxt;
  logic cmd_error;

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

  // Abort completion
  logic [N_CTX-1:0] abort_complete;

  for (genvar c = 0; c < N_CTX; c++) begin : g_complete
    assign abort_complete[c] = (state_r[c] == CTX_ABORTING) && !mark_waiting_r[c] &&
        (i_occupancy[c] == '0) && !i_dispatch_busy[c];
  end

  // Command decision and transitions
  ctx_state_e cmd_state;
  logic flush_popped;

  assign cmd_state = state_r[i_cmd_ctx];
  assign flush_popped = mark_pop && (mark_pop_data.cause == MARK_FLUSH);

  always_comb begin
    state_nxt = state_r;
    ev_abort_done_nxt = '0;
    cmd_error = 1'b0;
    mark_push = 1'b0;
    mark_push_data = '{cause: MARK_FLUSH, ctx: '0};

    // Completions
    for (int c = 0; c < N_CTX; c++) begin
      if (abort_complete[c]) begin
        state_nxt[c] = CTX_DISABLED;
        ev_abort_done_nxt[c] = 1'b1;
      end
      if (state_r[c] == CTX_SAVING) begin
        if (save_engine_failed[c]) begin
          state_nxt[c] = CTX_ABORTING;
        end else if (save_engine_done[c]) begin
          state_nxt[c] = CTX_DISABLED;
        end
      end
    end

    // Commands see the state before this cycle's completions, and none of them changes an
    // aborting or saving context, so the two never collide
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
          if (cmd_state == CTX_ACTIVE) begin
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
          end else if (cmd_state != CTX_ABORTING) begin
            cmd_error = 1'b1;
          end
        end
        CMD_SAVE: begin
          if (cmd_state == CTX_ACTIVE && save_engine_ready) begin
            state_nxt[i_cmd_ctx] = CTX_SAVING;
            mark_push = 1'b1;
            mark_push_data = '{cause: MARK_SAVE, ctx: i_cmd_ctx};
          end else begin
            cmd_error = 1'b1;
          end
        end
        CMD_RESTORE: begin
          if (!(cmd_state == CTX_ACTIVE && restore_engine_ready)) begin
            cmd_error = 1'b1;
          end
        end
        default: cmd_error = 1'b1;
      endcase
    end
  end

  // Waiting markers
  always_comb begin
    mark_waiting_nxt  = mark_waiting_r;
    flush_waiting_nxt = flush_waiting_r;
    if (mark_pop) begin
      if (mark_pop_data.cause == MARK_FLUSH) begin
        flush_waiting_nxt = 1'b0;
      end else begin
        mark_waiting_nxt[mark_pop_data.ctx] = 1'b0;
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
      flush_waiting_r <= 1'b0;
      ev_abort_done_r <= '0;
    end else begin
      state_r <= state_nxt;
      mark_waiting_r <= mark_waiting_nxt;
      flush_waiting_r <= flush_waiting_nxt;
      ev_abort_done_r <= ev_abort_done_nxt;
    end
  end

  assign o_ctx_state = state_r;
  assign o_ev_abort_done = ev_abort_done_r;
  // The refusal goes out in the arrival cycle, so a register read right after the command
  // write already finds CMD_ERROR set
  assign o_ev_cmd_error = i_rst_n && cmd_error;

  // Save and restore side, idle
  // BREADY and RREADY stay high so any stray response is drained.
  assign o_restore_valid = 1'b0;
  assign o_restore_data = '0;
  assign o_save_ready = i_rst_n;
  assign o_save_busy = 1'b0;
  assign o_restore_busy = 1'b0;
  assign o_save_records = '0;
  assign o_restore_records = '0;
  assign o_ev_save_done = '0;
  assign o_ev_restore_done = 1'b0;
  assign o_ev_save_error = 1'b0;
  assign o_ev_restore_error = 1'b0;
  assign o_ev_saved = 1'b0;

  // AXI4 master, idle
  assign o_axi_awvalid = 1'b0;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = '0;
  assign o_axi_awlen = '0;
  assign o_axi_awsize = '0;
  assign o_axi_awburst = '0;
  assign o_axi_awcache = '0;
  assign o_axi_awprot = '0;
  assign o_axi_wvalid = 1'b0;
  assign o_axi_wdata = '0;
  assign o_axi_wstrb = '0;
  assign o_axi_wlast = 1'b0;
  assign o_axi_bready = i_rst_n;
  assign o_axi_arvalid = 1'b0;
  assign o_axi_arid = '0;
  assign o_axi_araddr = '0;
  assign o_axi_arlen = '0;
  assign o_axi_arsize = '0;
  assign o_axi_arburst = '0;
  assign o_axi_arcache = '0;
  assign o_axi_arprot = '0;
  assign o_axi_rready = i_rst_n;

  // Inputs of the engines still to come
  logic unused_engine_inputs;
  assign unused_engine_inputs = ^{
      i_save_addr,
      i_restore_addr,
      i_restore_count,
      i_restore_ready,
      i_save_valid,
      i_save_data,
      i_axi_awready,
      i_axi_wready,
      i_axi_bvalid,
      i_axi_bid,
      i_axi_bresp,
      i_axi_arready,
      i_axi_rvalid,
      i_axi_rid,
      i_axi_rdata,
      i_axi_rresp,
      i_axi_rlast,
      mark_count
  };

`ifndef SYNTHESIS
  a_mark_stable :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mark_valid && !i_mark_ready |=> o_mark_valid && $stable(
      o_mark_cause
  ) && $stable(
      o_mark_ctx
  ));

  a_mark_no_overflow :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) mark_push |-> mark_push_ready);

  a_flush_single :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      mark_push && (mark_push_data.cause == MARK_FLUSH) |-> !flush_waiting_r || flush_popped);

  a_no_saving :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !save_engine_ready |-> !mark_push || (mark_push_data.cause != MARK_SAVE));

  // An explicit previous state, because $past of an unpacked array element misbehaves in
  // Verilator
  for (genvar c = 0; c < N_CTX; c++) begin : g_state_check
    ctx_state_e state_prev_r;
    logic mark_waiting_prev_r;
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        state_prev_r <= CTX_DISABLED;
        mark_waiting_prev_r <= 1'b0;
      end else begin
        state_prev_r <= state_r[c];
        mark_waiting_prev_r <= mark_waiting_r[c];
      end
    end

    a_legal_transition :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        (state_r[c] == state_prev_r) ||
        (state_prev_r == CTX_DISABLED && state_r[c] == CTX_ACTIVE) ||
        (state_prev_r == CTX_ACTIVE && state_r[c] != CTX_ACTIVE) ||
        (state_prev_r == CTX_ABORTING && state_r[c] == CTX_DISABLED) ||
        (state_prev_r == CTX_SAVING && state_r[c] != CTX_ACTIVE));

    a_done_from_aborting :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ev_abort_done[c] |-> state_prev_r == CTX_ABORTING && state_r[c] == CTX_DISABLED);

    a_marker_gone_before_done :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        o_ev_abort_done[c] |-> !mark_waiting_prev_r);

    a_waiting_needs_state :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
        mark_waiting_r[c] |-> state_r[c] == CTX_ABORTING || state_r[c] == CTX_SAVING);
  end
`endif

endmodule
