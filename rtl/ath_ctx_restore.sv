// Restore reader. It reads the records of a restore in INCR bursts and offers each record to the
// input once its third beat has arrived, with the target context written into its TUSER. A burst
// is requested only when the record buffer has room for all of its beats, so RREADY never drops.
// After an error response or a stop we request nothing more and drop the beats still due. An R
// beat counts only while a burst past its AR handshake still lacks beats, and any other beat is
// taken, flagged and otherwise ignored.
module ath_ctx_restore
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // control
    input logic i_start,
    input logic [AXI_ADDR_W-1:0] i_addr,
    input logic [RECORD_COUNT_W-1:0] i_count,
    input logic [CTX_W-1:0] i_ctx,
    input logic i_stop,
    output logic o_busy,
    output logic o_ev_done,
    output logic o_ev_error,
    output logic [RECORD_COUNT_W-1:0] o_records,
    // restored rays
    output logic o_ray_valid,
    input logic i_ray_ready,
    output payload_t o_ray_data,
    // AXI4 read channels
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
    output logic o_ev_stray
);

  // Record buffer
  localparam int unsigned DEPTH = 8;
  localparam int unsigned DEPTH_BEATS = DEPTH * RECORD_BEATS;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned FILL_W = $clog2(DEPTH + 1);
  localparam int unsigned ROOM_W = $clog2(DEPTH_BEATS + 1);

  // Bursts. A burst shorter than MIN_BURST is requested only where the 4 KB boundary or the end
  // of the restore cuts it.
  localparam int unsigned MIN_BURST = 8;
  localparam int unsigned LEN_W = $clog2(AXI_BURST_MAX + 1);
  localparam int unsigned ARLEN_W = $clog2(AXI_BURST_MAX);
  localparam int unsigned BEAT_SHIFT = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - BEAT_SHIFT;
  localparam int unsigned PAGE_BEATS = AXI_PAGE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned BEATS_W = RECORD_COUNT_W + 2;
  localparam int unsigned BURSTS_W = $clog2(AXI_OUTSTANDING + 1);

  typedef enum logic [1:0] {
    BEAT_LOW  = 2'd0,
    BEAT_HIGH = 2'd1,
    BEAT_USER = 2'd2
  } beat_e;

  // Engine state
  logic busy_r;
  logic busy_nxt;
  logic error_r;
  logic error_nxt;
  logic stop_r;
  logic stop_nxt;
  logic [CTX_W-1:0] ctx_r;
  logic [RECORD_COUNT_W-1:0] count_r;
  logic [RECORD_COUNT_W-1:0] records_r;
  logic [RECORD_COUNT_W-1:0] records_nxt;
  logic discard;
  logic end_done;
  logic end_error;
  logic end_stop;
  logic ending;
  logic stop_now;

  // Request side
  logic [BEAT_ADDR_W-1:0] addr_r;
  logic [BEAT_ADDR_W-1:0] addr_nxt;
  logic [BEATS_W-1:0] beats_left_r;
  logic [BEATS_W-1:0] beats_left_nxt;
  logic [PAGE_W:0] page_left;
  logic [LEN_W-1:0] plan_len;
  logic [LEN_W-1:0] plan_len_r;
  logic plan_valid_r;
  logic [ROOM_W-1:0] free_r;
  logic [ROOM_W-1:0] free_nxt;
  logic [LEN_W-1:0] burst_floor;
  logic [LEN_W-1:0] issue_len;
  logic issue;
  logic arvalid_r;
  logic [BEAT_ADDR_W-1:0] araddr_r;
  logic [ARLEN_W-1:0] arlen_r;

  // Outstanding bursts
  logic burst_room;
  logic burst_due;
  logic [ARLEN_W-1:0] burst_last_index;
  logic [BURSTS_W-1:0] burst_count;
  logic [ARLEN_W-1:0] burst_beat_r;
  logic burst_end;
  logic [BURSTS_W-1:0] ar_open_r;
  logic r_due;

  // Read data side
  logic rready_r;
  logic beat;
  logic beat_stray;
  logic ev_stray_r;
  logic beat_error;
  beat_e sel_r;
  logic record_end;
  tuser_t restored_user;

  // Buffer entries and pointers
  payload_t mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [FILL_W-1:0] fill_r;
  logic [FILL_W-1:0] fill_nxt;
  logic pop;

  // Ends of a restore
  assign discard = error_r || stop_r;
  assign end_done = busy_r && !discard && (records_r == count_r);
  assign end_error = busy_r && error_r && !stop_r && (burst_count == '0) && (fill_r == '0);
  assign end_stop = busy_r && stop_r && (burst_count == '0);
  assign ending = end_done || end_error || end_stop;
  assign stop_now = i_stop && busy_r && !ending;

  // AXI4 lets a slave send data only after the AR handshake, so a burst is due from the next cycle
  assign r_due = (ar_open_r != '0);
  assign beat = i_axi_rvalid && rready_r && r_due;
  assign beat_stray = i_axi_rvalid && rready_r && !r_due;
  assign beat_error = beat && i_axi_rresp[1];

  // Burst plan, one cycle behind the address
  assign page_left = (PAGE_W + 1)'(PAGE_BEATS) - (PAGE_W + 1)'(addr_r[PAGE_W-1:0]);

  always_comb begin
    plan_len = LEN_W'(AXI_BURST_MAX);
    if (page_left < (PAGE_W + 1)'(plan_len)) begin
      plan_len = LEN_W'(page_left);
    end
    if (beats_left_r < BEATS_W'(plan_len)) begin
      plan_len = LEN_W'(beats_left_r);
    end
  end

  // An error beat or a stop in this cycle already blocks the request, so no AR leaves after either.
  assign burst_floor = (plan_len_r < LEN_W'(MIN_BURST)) ? plan_len_r : LEN_W'(MIN_BURST);
  assign issue_len = (LEN_W'(free_r) < plan_len_r) ? LEN_W'(free_r) : plan_len_r;
  assign issue = busy_r && !discard && !i_stop && !beat_error && plan_valid_r
      && (plan_len_r != '0) && !arvalid_r && burst_room && (LEN_W'(free_r) >= burst_floor);

  // Burst lengths in flight, oldest first
  ath_fifo #(
      .WIDTH(ARLEN_W),
      .DEPTH(AXI_OUTSTANDING)
  ) u_bursts (
      .i_clk       (i_clk),
      .i_rst_n     (i_rst_n),
      .i_push_valid(issue),
      .o_push_ready(burst_room),
      .i_push_data (ARLEN_W'(issue_len - 1'b1)),
      .o_pop_valid (burst_due),
      .i_pop_ready (burst_end),
      .o_pop_data  (burst_last_index),
      .o_count     (burst_count)
  );

  assign burst_end = beat && burst_due && (burst_beat_r == burst_last_index);

  // Record assembly
  assign record_end = beat && !discard && !i_axi_rresp[1] && (sel_r == BEAT_USER);
  assign pop = o_ray_valid && i_ray_ready;

  always_comb begin
    restored_user = tuser_t'(i_axi_rdata[TUSER_W-1:0]);
    restored_user.ctx = ctx_r;
  end

  // Next state
  always_comb begin
    busy_nxt = busy_r;
    error_nxt = error_r || beat_error;
    stop_nxt = stop_r || stop_now;
    records_nxt = records_r;
    addr_nxt = addr_r;
    beats_left_nxt = beats_left_r;
    free_nxt = free_r;
    fill_nxt = fill_r;

    if (pop) begin
      records_nxt = records_r + 1'b1;
    end
    if (issue) begin
      addr_nxt = addr_r + BEAT_ADDR_W'(issue_len);
      beats_left_nxt = beats_left_r - BEATS_W'(issue_len);
    end
    free_nxt = free_r - (issue ? ROOM_W'(issue_len) : '0) + (pop ? ROOM_W'(RECORD_BEATS) : '0);
    fill_nxt = fill_r + FILL_W'(record_end) - FILL_W'(pop);

    // A stop empties the buffer. A record on offer can still be taken in the stop cycle, ahead
    // of the abort marker, and is withdrawn from the next cycle if it was not.
    if (stop_now) begin
      fill_nxt = '0;
    end
    if (ending) begin
      busy_nxt = 1'b0;
    end

    if (i_start) begin
      busy_nxt = 1'b1;
      error_nxt = 1'b0;
      stop_nxt = 1'b0;
      records_nxt = '0;
      addr_nxt = i_addr[AXI_ADDR_W-1:BEAT_SHIFT];
      beats_left_nxt = {i_count, 1'b0} + BEATS_W'(i_count);
      free_nxt = ROOM_W'(DEPTH_BEATS);
      fill_nxt = '0;
    end
  end

  // Control registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      error_r <= 1'b0;
      stop_r <= 1'b0;
      records_r <= '0;
      beats_left_r <= '0;
      plan_len_r <= '0;
      plan_valid_r <= 1'b0;
      free_r <= ROOM_W'(DEPTH_BEATS);
      arvalid_r <= 1'b0;
      rready_r <= 1'b0;
      burst_beat_r <= '0;
      ar_open_r <= '0;
      ev_stray_r <= 1'b0;
      sel_r <= BEAT_LOW;
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      fill_r <= '0;
    end else begin
      busy_r <= busy_nxt;
      error_r <= error_nxt;
      stop_r <= stop_nxt;
      records_r <= records_nxt;
      beats_left_r <= beats_left_nxt;
      plan_len_r <= plan_len;
      plan_valid_r <= !i_start && !issue;
      free_r <= free_nxt;
      rready_r <= 1'b1;
      fill_r <= fill_nxt;

      if (issue) begin
        arvalid_r <= 1'b1;
      end else if (i_axi_arready) begin
        arvalid_r <= 1'b0;
      end

      if (burst_end) begin
        burst_beat_r <= '0;
      end else if (beat) begin
        burst_beat_r <= burst_beat_r + 1'b1;
      end
      ar_open_r  <= ar_open_r + BURSTS_W'(arvalid_r && i_axi_arready) - BURSTS_W'(burst_end);
      ev_stray_r <= beat_stray;

      if (i_start) begin
        sel_r <= BEAT_LOW;
        wr_ptr_r <= '0;
        rd_ptr_r <= '0;
      end else begin
        if (beat && !discard) begin
          sel_r <= (sel_r == BEAT_USER) ? BEAT_LOW : beat_e'(sel_r + 1'b1);
        end
        if (record_end) begin
          wr_ptr_r <= wr_ptr_r + 1'b1;
        end
        if (pop) begin
          rd_ptr_r <= rd_ptr_r + 1'b1;
        end
      end
    end
  end

  // Data registers, not reset
  always_ff @(posedge i_clk) begin
    if (i_start) begin
      addr_r  <= addr_nxt;
      ctx_r   <= i_ctx;
      count_r <= i_count;
    end else if (issue) begin
      addr_r <= addr_nxt;
    end
    if (issue) begin
      araddr_r <= addr_r;
      arlen_r  <= ARLEN_W'(issue_len - 1'b1);
    end
  end

  // Beats go straight into their record entry. The entry under wr_ptr_r never holds a record
  // that waits for the input, because every beat due has its room reserved.
  always_ff @(posedge i_clk) begin
    if (beat && !discard) begin
      unique case (sel_r)
        BEAT_LOW:  mem_r[wr_ptr_r].data[AXI_DATA_W-1:0] <= i_axi_rdata;
        BEAT_HIGH: mem_r[wr_ptr_r].data[TDATA_W-1:AXI_DATA_W] <= i_axi_rdata;
        default:   mem_r[wr_ptr_r].user <= restored_user;
      endcase
    end
  end

  // Outputs
  assign o_busy = busy_r;
  assign o_ev_done = end_done;
  assign o_ev_error = end_error;
  assign o_records = records_r;
  assign o_ev_stray = ev_stray_r;
  assign o_ray_valid = (fill_r != '0);
  assign o_ray_data = mem_r[rd_ptr_r];

  assign o_axi_arvalid = i_rst_n && arvalid_r;
  assign o_axi_arid = '0;
  assign o_axi_araddr = {araddr_r, BEAT_SHIFT'(0)};
  assign o_axi_arlen = 8'(arlen_r);
  assign o_axi_arsize = AXI_SIZE_BEAT;
  assign o_axi_arburst = AXI_BURST_INCR;
  assign o_axi_arcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_arprot = AXI_PROT_DATA;
  assign o_axi_rready = i_rst_n && rready_r;

  // RID and RLAST are not checked, and bits [127:26] of beat 2 are dropped
  logic unused;
  assign unused = ^{
      i_addr[BEAT_SHIFT-1:0],
      i_axi_rid,
      i_axi_rlast,
      i_axi_rresp[0],
      i_axi_rdata[AXI_DATA_W-1:TUSER_W]
  };

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  // Beats requested and not yet arrived
  int unsigned beats_due;
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_due <= 0;
    end else begin
      beats_due <= beats_due + (issue ? int'(issue_len) : 0) - (beat ? 1 : 0);
    end
  end

  a_ar_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_axi_arvalid && !i_axi_arready |=> o_axi_arvalid && $stable(
      o_axi_araddr
  ) && $stable(
      o_axi_arlen
  ));
  a_ar_page :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_axi_arvalid |-> (32'(o_axi_araddr[11:BEAT_SHIFT]) + 32'(o_axi_arlen)) < PAGE_BEATS);
  a_ar_len :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_axi_arvalid |-> o_axi_arlen < 8'(AXI_BURST_MAX));
  a_bursts_bound :
  assert property (@(posedge i_clk) disable iff (in_reset)
      burst_count <= BURSTS_W'(AXI_OUTSTANDING));
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (in_reset)
      beats_due + RECORD_BEATS * 32'(fill_r) + (discard ? 0 : 32'(sel_r)) <= DEPTH_BEATS);
  a_beat_expected :
  assert property (@(posedge i_clk) disable iff (in_reset) beat |-> burst_due && (beats_due != 0));
  a_open_issued :
  assert property (@(posedge i_clk) disable iff (in_reset) ar_open_r <= burst_count);
  a_ray_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_ray_valid && !i_ray_ready && !stop_now |=> o_ray_valid && $stable(
      o_ray_data
  ));
  a_stop_withdraws :
  assert property (@(posedge i_clk) disable iff (in_reset) stop_now |=> !o_ray_valid);
  a_no_take_after_stop :
  assert property (@(posedge i_clk) disable iff (in_reset) stop_r |-> !o_ray_valid);
  a_one_end :
  assert property (@(posedge i_clk) disable iff (in_reset) !(o_ev_done && o_ev_error));
  a_rready :
  assert property (@(posedge i_clk) disable iff (in_reset) $past(i_rst_n) |-> o_axi_rready);
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (in_reset) i_start |-> !busy_r);
  a_offer_busy :
  assert property (@(posedge i_clk) disable iff (in_reset) o_ray_valid |-> busy_r);
  a_done_drained :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_ev_done |-> (burst_count == '0) && (beats_left_r == '0) && !o_axi_arvalid);
`endif

endmodule
