// Save writer. Diverted rays wait as whole 282-bit records in a small flip-flop buffer and leave
// as three 16-byte beats each through one W output register, record n at SAVE_ADDR + 48 n. A
// burst is cut at 16 beats or at the next 4 KB boundary, and its AW is issued only once all of its
// beats are buffered. Each burst carries the count of records that end inside it, which is added
// to o_records when the burst is acknowledged. A B response counts only once its burst has had
// both its AW and its last W beat, and any other B is taken, flagged and otherwise ignored.
module ath_ctx_save
  import ath_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // control
    input logic i_start,
    input logic [AXI_ADDR_W-1:0] i_addr,
    input logic i_drained,
    output logic o_idle,
    output logic o_error,
    output logic o_failed,
    output logic [RECORD_COUNT_W-1:0] o_records,
    output logic o_ev_saved,
    // diverted rays
    input logic i_ray_valid,
    output logic o_ray_ready,
    input payload_t i_ray_data,
    // AXI4 write channels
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
    output logic o_ev_stray
);

  // Buffer depth in records, the smallest that keeps W busy in every cycle at full rate
  localparam int unsigned DEPTH = 7;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned HELD_W = $clog2(DEPTH + 1);
  localparam int unsigned OPEN_W = $clog2(RECORD_BEATS * DEPTH + 1);

  // Beat addresses and bursts
  localparam int unsigned OFFSET_W = $clog2(AXI_BEAT_BYTES);
  localparam int unsigned BEAT_ADDR_W = AXI_ADDR_W - OFFSET_W;
  localparam int unsigned PAGE_BEATS = AXI_PAGE_BYTES / AXI_BEAT_BYTES;
  localparam int unsigned PAGE_W = $clog2(PAGE_BEATS);
  localparam int unsigned LEN_W = $clog2(AXI_BURST_MAX);
  localparam int unsigned BURST_W = $clog2(AXI_BURST_MAX + 1);
  localparam int unsigned QUEUE_W = $clog2(AXI_OUTSTANDING);
  localparam int unsigned OUT_W = $clog2(AXI_OUTSTANDING + 1);

  // Record ends in one burst: a burst that starts on the last beat of a record holds six
  localparam int unsigned MAX_ENDS = (AXI_BURST_MAX + RECORD_BEATS - 1) / RECORD_BEATS;
  localparam int unsigned ENDS_W = $clog2(MAX_ENDS + 1);
  localparam int unsigned SUM_W = $clog2(AXI_BURST_MAX + RECORD_BEATS);

  localparam int unsigned PHASE_W = 2;
  localparam logic [PHASE_W-1:0] LAST_PHASE = PHASE_W'(RECORD_BEATS - 1);
  localparam int unsigned PAD_W = AXI_DATA_W - TUSER_W;

  // Record buffer
  payload_t mem_r[DEPTH];
  logic [PTR_W-1:0] wr_ptr_r;
  logic [PTR_W-1:0] wr_ptr_nxt;
  logic [PTR_W-1:0] rd_ptr_r;
  logic [PTR_W-1:0] rd_ptr_nxt;
  logic [PHASE_W-1:0] rd_phase_r;
  logic [PHASE_W-1:0] rd_phase_nxt;
  logic [HELD_W-1:0] held_r;
  logic [HELD_W-1:0] held_nxt;
  logic ready_r;
  logic ready_nxt;

  // Beats not yet in a burst
  logic [OPEN_W-1:0] open_beats_r;
  logic [OPEN_W-1:0] open_beats_nxt;
  logic [PHASE_W-1:0] open_phase_r;
  logic [PHASE_W-1:0] open_phase_nxt;
  logic [BEAT_ADDR_W-1:0] next_addr_r;
  logic [BEAT_ADDR_W-1:0] next_addr_nxt;

  // AW register
  logic aw_valid_r;
  logic aw_valid_nxt;
  logic [BEAT_ADDR_W-1:0] aw_addr_r;
  logic [BEAT_ADDR_W-1:0] aw_addr_nxt;
  logic [LEN_W-1:0] aw_len_r;
  logic [LEN_W-1:0] aw_len_nxt;

  // Issued bursts, in order
  logic [LEN_W-1:0] burst_len_r[AXI_OUTSTANDING];
  logic [ENDS_W-1:0] burst_ends_r[AXI_OUTSTANDING];
  logic [QUEUE_W-1:0] issue_ptr_r;
  logic [QUEUE_W-1:0] issue_ptr_nxt;
  logic [QUEUE_W-1:0] w_ptr_r;
  logic [QUEUE_W-1:0] w_ptr_nxt;
  logic [QUEUE_W-1:0] b_ptr_r;
  logic [QUEUE_W-1:0] b_ptr_nxt;
  logic [OUT_W-1:0] outstanding_r;
  logic [OUT_W-1:0] outstanding_nxt;
  logic [OUT_W-1:0] w_due_r;
  logic [OUT_W-1:0] w_due_nxt;
  logic [LEN_W-1:0] w_beat_r;
  logic [LEN_W-1:0] w_beat_nxt;

  // Bursts past their AW handshake, and past their last W beat, whose B has not come
  logic [OUT_W-1:0] aw_open_r;
  logic [OUT_W-1:0] wlast_open_r;
  logic b_due;

  // W output register
  logic w_valid_r;
  logic w_valid_nxt;
  logic [AXI_DATA_W-1:0] w_data_r;
  logic [AXI_DATA_W-1:0] w_data_nxt;
  logic w_last_r;
  logic w_last_nxt;
  logic w_end_r;
  logic w_end_nxt;

  // Status
  logic b_ready_r;
  logic [RECORD_COUNT_W-1:0] records_r;
  logic [RECORD_COUNT_W-1:0] records_nxt;
  logic failed_r;
  logic failed_nxt;
  logic ev_saved_r;
  logic ev_stray_r;

  // Handshakes
  logic ray_take;
  logic ray_keep;
  logic b_take;
  logic b_stray;
  logic b_fail;
  logic first_fail;

  assign ray_take = i_ray_valid && ready_r;
  assign ray_keep = ray_take && (!failed_r || i_start);
  // AXI4 lets a slave answer only after both handshakes, so both counts hold from the next cycle
  assign b_due = (aw_open_r != '0) && (wlast_open_r != '0);
  assign b_take = i_axi_bvalid && b_ready_r && b_due;
  assign b_stray = i_axi_bvalid && b_ready_r && !b_due;
  assign b_fail = b_take && i_axi_bresp[1];
  assign first_fail = b_fail && !failed_r;

  // Burst cut
  logic [PAGE_W-1:0] page_pos;
  logic [BURST_W-1:0] cut;
  logic full_burst;
  logic [BURST_W-1:0] burst_beats;
  logic issue;

  assign page_pos = next_addr_r[PAGE_W-1:0];
  assign cut = (page_pos > PAGE_W'(PAGE_BEATS - AXI_BURST_MAX)) ?
      BURST_W'(PAGE_BEATS - 32'(page_pos)) : BURST_W'(AXI_BURST_MAX);
  assign full_burst = (open_beats_r >= OPEN_W'(cut));

  // A short burst takes every open beat, which is below the cut
  assign burst_beats = full_burst ? cut : BURST_W'(open_beats_r);
  assign issue = !failed_r && !first_fail && (outstanding_r != OUT_W'(AXI_OUTSTANDING)) &&
      (!aw_valid_r || i_axi_awready) && (full_burst || (i_drained && (open_beats_r != '0)));

  // Records that end in the new burst, and the phase after it
  logic [  SUM_W-1:0] phase_sum;
  logic [ ENDS_W-1:0] burst_ends;
  logic [PHASE_W-1:0] end_phase;

  assign phase_sum = SUM_W'(open_phase_r) + SUM_W'(burst_beats);

  always_comb begin
    burst_ends = '0;
    end_phase  = PHASE_W'(phase_sum);
    for (int k = 1; k <= MAX_ENDS; k++) begin
      if (phase_sum >= SUM_W'(RECORD_BEATS * k)) begin
        burst_ends = ENDS_W'(k);
        end_phase  = PHASE_W'(phase_sum - SUM_W'(RECORD_BEATS * k));
      end
    end
  end

  // Beat select
  payload_t head;
  logic [AXI_DATA_W-1:0] beat;
  logic w_load;
  logic w_burst_end;
  logic rec_done;
  logic flush;

  assign head = mem_r[rd_ptr_r];

  always_comb begin
    case (rd_phase_r)
      2'd0: beat = head.data[AXI_DATA_W-1:0];
      2'd1: beat = head.data[TDATA_W-1:AXI_DATA_W];
      default: beat = {PAD_W'(0), head.user};
    endcase
  end

  assign w_load = (w_due_r != '0) && (!w_valid_r || i_axi_wready);
  assign w_burst_end = (w_beat_r == burst_len_r[w_ptr_r]);
  assign rec_done = w_load && (rd_phase_r == LAST_PHASE);

  // After a write error the buffer is emptied once the issued bursts have left
  assign flush = failed_r && !i_start && (w_due_r == '0);

  function automatic logic [PTR_W-1:0] next_ptr(input logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_comb begin
    wr_ptr_nxt = wr_ptr_r;
    rd_ptr_nxt = rd_ptr_r;
    rd_phase_nxt = rd_phase_r;
    open_beats_nxt = i_start ? '0 : open_beats_r;
    open_phase_nxt = i_start ? '0 : open_phase_r;
    next_addr_nxt = next_addr_r;
    aw_valid_nxt = aw_valid_r;
    aw_addr_nxt = aw_addr_r;
    aw_len_nxt = aw_len_r;
    issue_ptr_nxt = issue_ptr_r;
    w_ptr_nxt = w_ptr_r;
    b_ptr_nxt = b_ptr_r;
    w_beat_nxt = w_beat_r;
    w_valid_nxt = w_valid_r;
    w_data_nxt = w_data_r;
    w_last_nxt = w_last_r;
    w_end_nxt = w_end_r;

    // Ray intake
    if (ray_keep) begin
      wr_ptr_nxt = next_ptr(wr_ptr_r);
      open_beats_nxt = open_beats_nxt + OPEN_W'(RECORD_BEATS);
    end

    // New burst
    if (issue) begin
      aw_valid_nxt = 1'b1;
      aw_addr_nxt = next_addr_r;
      aw_len_nxt = LEN_W'(burst_beats - 1'b1);
      next_addr_nxt = next_addr_r + BEAT_ADDR_W'(burst_beats);
      open_beats_nxt = open_beats_nxt - OPEN_W'(burst_beats);
      open_phase_nxt = end_phase;
      issue_ptr_nxt = issue_ptr_r + 1'b1;
    end else if (i_axi_awready) begin
      aw_valid_nxt = 1'b0;
    end
    if (i_start) begin
      next_addr_nxt = i_addr[AXI_ADDR_W-1:OFFSET_W];
    end

    // Data of no issued burst is dropped on the first error
    if (first_fail) begin
      open_beats_nxt = '0;
      open_phase_nxt = '0;
    end

    // W beat
    if (w_load) begin
      w_valid_nxt = 1'b1;
      w_data_nxt  = beat;
      w_last_nxt  = w_burst_end;
      w_end_nxt   = (rd_phase_r == LAST_PHASE);
      if (rd_phase_r == LAST_PHASE) begin
        rd_phase_nxt = '0;
        rd_ptr_nxt   = next_ptr(rd_ptr_r);
      end else begin
        rd_phase_nxt = rd_phase_r + 1'b1;
      end
      if (w_burst_end) begin
        w_beat_nxt = '0;
        w_ptr_nxt  = w_ptr_r + 1'b1;
      end else begin
        w_beat_nxt = w_beat_r + 1'b1;
      end
    end else if (i_axi_wready) begin
      w_valid_nxt = 1'b0;
    end

    if (b_take) begin
      b_ptr_nxt = b_ptr_r + 1'b1;
    end

    // Counts
    held_nxt = held_r + HELD_W'(ray_keep) - HELD_W'(rec_done);
    outstanding_nxt = outstanding_r + OUT_W'(issue) - OUT_W'(b_take);
    w_due_nxt = w_due_r + OUT_W'(issue) - OUT_W'(w_load && w_burst_end);

    if (flush) begin
      wr_ptr_nxt = rd_ptr_r;
      rd_phase_nxt = '0;
      held_nxt = '0;
    end

    // Status
    failed_nxt  = !i_start && (failed_r || first_fail);
    records_nxt = records_r;
    if (i_start) begin
      records_nxt = '0;
    end else if (b_take && !b_fail && !failed_r) begin
      records_nxt = records_r + RECORD_COUNT_W'(burst_ends_r[b_ptr_r]);
    end
    ready_nxt = failed_nxt || (held_nxt != HELD_W'(DEPTH));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      wr_ptr_r <= '0;
      rd_ptr_r <= '0;
      rd_phase_r <= '0;
      held_r <= '0;
      ready_r <= 1'b0;
      open_beats_r <= '0;
      open_phase_r <= '0;
      next_addr_r <= '0;
      aw_valid_r <= 1'b0;
      aw_addr_r <= '0;
      aw_len_r <= '0;
      issue_ptr_r <= '0;
      w_ptr_r <= '0;
      b_ptr_r <= '0;
      outstanding_r <= '0;
      w_due_r <= '0;
      w_beat_r <= '0;
      w_valid_r <= 1'b0;
      w_last_r <= 1'b0;
      w_end_r <= 1'b0;
      b_ready_r <= 1'b0;
      records_r <= '0;
      failed_r <= 1'b0;
      ev_saved_r <= 1'b0;
      ev_stray_r <= 1'b0;
      aw_open_r <= '0;
      wlast_open_r <= '0;
    end else begin
      wr_ptr_r <= wr_ptr_nxt;
      rd_ptr_r <= rd_ptr_nxt;
      rd_phase_r <= rd_phase_nxt;
      held_r <= held_nxt;
      ready_r <= ready_nxt;
      open_beats_r <= open_beats_nxt;
      open_phase_r <= open_phase_nxt;
      next_addr_r <= next_addr_nxt;
      aw_valid_r <= aw_valid_nxt;
      aw_addr_r <= aw_addr_nxt;
      aw_len_r <= aw_len_nxt;
      issue_ptr_r <= issue_ptr_nxt;
      w_ptr_r <= w_ptr_nxt;
      b_ptr_r <= b_ptr_nxt;
      outstanding_r <= outstanding_nxt;
      w_due_r <= w_due_nxt;
      w_beat_r <= w_beat_nxt;
      w_valid_r <= w_valid_nxt;
      w_last_r <= w_last_nxt;
      w_end_r <= w_end_nxt;
      b_ready_r <= 1'b1;
      records_r <= records_nxt;
      failed_r <= failed_nxt;
      ev_saved_r <= w_valid_r && i_axi_wready && w_end_r;
      ev_stray_r <= b_stray;
      aw_open_r <= aw_open_r + OUT_W'(aw_valid_r && i_axi_awready) - OUT_W'(b_take);
      wlast_open_r <= wlast_open_r + OUT_W'(w_valid_r && i_axi_wready && w_last_r) - OUT_W'(b_take);
    end
  end

  // Storage and W data are not reset
  always_ff @(posedge i_clk) begin
    if (ray_keep) begin
      mem_r[wr_ptr_r] <= i_ray_data;
    end
    if (issue) begin
      burst_len_r[issue_ptr_r]  <= aw_len_nxt;
      burst_ends_r[issue_ptr_r] <= burst_ends;
    end
    w_data_r <= w_data_nxt;
  end

  // Outputs
  assign o_idle = (outstanding_r == '0) && (w_due_r == '0) && !w_valid_r && (held_r == '0);
  assign o_error = first_fail;
  assign o_failed = failed_r || first_fail;
  assign o_records = records_r;
  assign o_ev_saved = ev_saved_r;
  assign o_ev_stray = ev_stray_r;
  assign o_ray_ready = ready_r;

  assign o_axi_awvalid = i_rst_n && aw_valid_r;
  assign o_axi_awid = '0;
  assign o_axi_awaddr = {aw_addr_r, OFFSET_W'(0)};
  assign o_axi_awlen = 8'(aw_len_r);
  assign o_axi_awsize = AXI_SIZE_BEAT;
  assign o_axi_awburst = AXI_BURST_INCR;
  assign o_axi_awcache = AXI_CACHE_MODIFIABLE;
  assign o_axi_awprot = AXI_PROT_DATA;
  assign o_axi_wvalid = i_rst_n && w_valid_r;
  assign o_axi_wdata = w_data_r;
  assign o_axi_wstrb = '1;
  assign o_axi_wlast = w_last_r;
  assign o_axi_bready = i_rst_n && b_ready_r;

  // The low address bits are 0 by the specification, and BID is not checked
  logic unused;
  assign unused = ^{i_addr[OFFSET_W-1:0], i_axi_bid, i_axi_bresp[0]};

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on

  // Protocol monitor
  localparam int unsigned MON_W = QUEUE_W + 1;

  logic mon_aw_wait_r;
  logic [LEN_W-1:0] mon_len_r[2**MON_W];
  logic [MON_W-1:0] mon_offered_r;
  logic [MON_W-1:0] mon_written_r;
  logic [LEN_W-1:0] mon_beat_r;
  logic mon_error_seen_r;
  logic mon_aw_new;
  logic mon_w_has_aw;
  logic [LEN_W-1:0] mon_expect_len;

  assign mon_aw_new = o_axi_awvalid && !mon_aw_wait_r;
  assign mon_w_has_aw = (mon_offered_r != mon_written_r) || mon_aw_new;
  assign mon_expect_len = (mon_offered_r != mon_written_r) ? mon_len_r[mon_written_r] :
      o_axi_awlen[LEN_W-1:0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mon_aw_wait_r <= 1'b0;
      mon_offered_r <= '0;
      mon_written_r <= '0;
      mon_beat_r <= '0;
      mon_error_seen_r <= 1'b0;
    end else begin
      mon_aw_wait_r <= o_axi_awvalid && !i_axi_awready;
      if (mon_aw_new) begin
        mon_len_r[mon_offered_r] <= o_axi_awlen[LEN_W-1:0];
        mon_offered_r <= mon_offered_r + 1'b1;
      end
      if (o_axi_wvalid && i_axi_wready) begin
        if (o_axi_wlast) begin
          mon_beat_r <= '0;
          mon_written_r <= mon_written_r + 1'b1;
        end else begin
          mon_beat_r <= mon_beat_r + 1'b1;
        end
      end
      if (i_start) begin
        mon_error_seen_r <= 1'b0;
      end else if (o_error) begin
        mon_error_seen_r <= 1'b1;
      end
    end
  end

  a_aw_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_axi_awvalid && !i_axi_awready |=> o_axi_awvalid && $stable(
      o_axi_awaddr
  ) && $stable(
      o_axi_awlen
  ));
  a_w_stable :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_axi_wvalid && !i_axi_wready |=> o_axi_wvalid && $stable(
      o_axi_wdata
  ) && $stable(
      o_axi_wlast
  ));
  a_wlast_on_last_beat :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_axi_wvalid |-> (o_axi_wlast == (mon_beat_r == mon_expect_len)));
  a_w_after_aw :
  assert property (@(posedge i_clk) disable iff (in_reset) o_axi_wvalid |-> mon_w_has_aw);
  a_w_no_gap :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_axi_wvalid && i_axi_wready && !o_axi_wlast |=> o_axi_wvalid);
  a_awlen_max :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_axi_awvalid |-> o_axi_awlen < 8'(AXI_BURST_MAX));
  a_no_page_cross :
  assert property (@(posedge i_clk) disable iff (in_reset)
      o_axi_awvalid |-> (32'(o_axi_awaddr[PAGE_W+OFFSET_W-1:OFFSET_W]) + 32'(o_axi_awlen)) <
      PAGE_BEATS);
  a_outstanding_max :
  assert property (@(posedge i_clk) disable iff (in_reset) aw_open_r <= OUT_W'(AXI_OUTSTANDING));
  a_b_due_issued :
  assert property (@(posedge i_clk) disable iff (in_reset)
      (aw_open_r <= outstanding_r) && (wlast_open_r <= outstanding_r));
  a_error_once :
  assert property (@(posedge i_clk) disable iff (in_reset) o_error |-> !mon_error_seen_r);
  a_no_overflow :
  assert property (@(posedge i_clk) disable iff (in_reset) ray_keep |-> held_r != HELD_W'(DEPTH));
  a_open_held :
  assert property (@(posedge i_clk) disable iff (in_reset)
      !failed_r |-> 32'(open_beats_r) <= RECORD_BEATS * 32'(held_r));
  m_ray_stable :
  assume property (@(posedge i_clk) disable iff (in_reset)
      i_ray_valid && !o_ray_ready |=> i_ray_valid && $stable(
      i_ray_data
  ));
  m_start_idle :
  assume property (@(posedge i_clk) disable iff (in_reset) i_start |-> o_idle);
`endif

endmodule
