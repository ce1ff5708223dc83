// Read scheduler of the run memory. Each leaf walks its runs of the current pass, and one
// bank read per cycle goes to the lowest leaf of the first non-empty priority tier. A leaf
// with no run in a group gets an empty marker once nothing of it is in flight. Credits count
// the buffered and in-flight entries of each leaf.
module ath_runmem_sched
  import ath_pkg::*;
#(
    parameter int unsigned LEAF_DEPTH = 5,
    localparam int unsigned ADDR_W = $clog2(BATCH_MAX),
    localparam int unsigned LEAF_W = $clog2(MERGE_WAYS),
    localparam int unsigned CREDIT_W = $clog2(LEAF_DEPTH + 1)
) (
    input  logic                  i_clk,
    input  logic                  i_rst_n,
    // pass starts
    input  logic                  i_pass1_start,
    input  logic                  i_pass2_start,
    input  logic [    ADDR_W-1:0] i_start_last,
    // leaf buffers
    input  logic [MERGE_WAYS-1:0] i_leaf_pop,
    input  logic [  CREDIT_W-1:0] i_leaf_count [MERGE_WAYS],
    output logic [MERGE_WAYS-1:0] o_leaf_mark,
    // bank read
    output logic                  o_pick_valid,
    output logic [    ADDR_W-1:0] o_pick_addr,
    output logic [    LEAF_W-1:0] o_pick_leaf,
    output logic                  o_pick_last,
    // job state
    output logic                  o_reads_done,
    output logic                  o_job_pass2,
    output logic [    ADDR_W-1:0] o_job_last
);

  localparam int unsigned RUN_W = $clog2(RUN_LEN);
  localparam int unsigned PASS1_RUN_W = $clog2(PASS1_RUN_LEN);
  localparam int unsigned GROUP_W = ADDR_W - PASS1_RUN_W;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [GROUP_W-1:0] group_t;
  typedef logic [PASS1_RUN_W-1:0] offset_t;
  typedef logic [LEAF_W-1:0] leaf_t;
  typedef logic [CREDIT_W-1:0] credit_t;

  typedef enum logic [1:0] {
    LEAF_IDLE = 2'd0,
    LEAF_READ = 2'd1,
    LEAF_MARK = 2'd2
  } leaf_state_e;

  // Job
  logic job_start;
  logic job_pass2_r;
  logic job_reading_r;
  addr_t job_last_r;
  group_t job_last_group;
  addr_t start_last;

  // Leaves
  leaf_state_e leaf_state_r[MERGE_WAYS];
  leaf_state_e leaf_state_nxt[MERGE_WAYS];
  group_t leaf_group_r[MERGE_WAYS];
  group_t leaf_group_nxt[MERGE_WAYS];
  offset_t leaf_offset_r[MERGE_WAYS];
  offset_t leaf_offset_nxt[MERGE_WAYS];
  credit_t leaf_credit_r[MERGE_WAYS];
  credit_t leaf_credit_nxt[MERGE_WAYS];
  credit_t leaf_count[MERGE_WAYS];
  addr_t leaf_addr[MERGE_WAYS];
  logic [MERGE_WAYS-1:0] leaf_reading;
  logic [MERGE_WAYS-1:0] leaf_start_exists;
  logic [MERGE_WAYS-1:0] leaf_next_exists;
  logic [MERGE_WAYS-1:0] leaf_more_groups;
  logic [MERGE_WAYS-1:0] leaf_run_end;
  logic [MERGE_WAYS-1:0] leaf_mark;
  logic [MERGE_WAYS-1:0] leaf_pop;

  // Pick
  logic [MERGE_WAYS-1:0] pick_candidate;
  logic [MERGE_WAYS-1:0] pick_current;
  logic [MERGE_WAYS-1:0] pick_empty;
  logic [MERGE_WAYS-1:0] pick_head;
  logic [MERGE_WAYS-1:0] pick_class;
  logic [MERGE_WAYS-1:0] pick_onehot;
  logic pick_valid;
  addr_t pick_addr;
  leaf_t pick_leaf;
  logic pick_last;
  group_t read_group_r;
  logic read_group_busy;

  assign start_last = i_start_last;
  assign leaf_pop = i_leaf_pop;
  assign leaf_count = i_leaf_count;
  assign o_leaf_mark = leaf_mark;
  assign o_pick_valid = pick_valid;
  assign o_pick_addr = pick_addr;
  assign o_pick_leaf = pick_leaf;
  assign o_pick_last = pick_last;
  assign o_job_pass2 = job_pass2_r;
  assign o_job_last = job_last_r;

  // Job start and end
  assign job_start = i_pass1_start || i_pass2_start;
  assign job_last_group = job_last_r[ADDR_W-1-:GROUP_W];
  assign o_reads_done = job_reading_r && !(|leaf_reading);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      job_pass2_r   <= 1'b0;
      job_reading_r <= 1'b0;
      job_last_r    <= '0;
    end else begin
      if (job_start) begin
        job_pass2_r   <= i_pass2_start;
        job_reading_r <= 1'b1;
        job_last_r    <= start_last;
      end else if (o_reads_done) begin
        job_reading_r <= 1'b0;
      end
    end
  end

  // Leaf read state
  for (genvar leaf = 0; leaf < MERGE_WAYS; leaf++) begin : g_leaf_state
    localparam leaf_t LEAF = leaf_t'(leaf);
    group_t group_inc;

    assign group_inc = leaf_group_r[leaf] + 1'b1;
    assign leaf_addr[leaf] = job_pass2_r ? {LEAF, leaf_offset_r[leaf]}
                                         : {leaf_group_r[leaf], LEAF, leaf_offset_r[leaf][RUN_W-1:0]};
    assign leaf_reading[leaf] = (leaf_state_r[leaf] == LEAF_READ);
    // Leaf 0 always has a run because a batch holds at least one pair
    if (leaf == 0) begin : g_first
      assign leaf_start_exists[leaf] = 1'b1;
    end else begin : g_other
      assign leaf_start_exists[leaf] = i_pass2_start ? ({LEAF, offset_t'(0)} <= start_last)
                                                     : ({group_t'(0), LEAF, RUN_W'(0)} <= start_last);
    end
    assign leaf_next_exists[leaf] = ({group_inc, LEAF, RUN_W'(0)} <= job_last_r);
    assign leaf_more_groups[leaf] = !job_pass2_r && (leaf_group_r[leaf] != job_last_group);
    assign leaf_run_end[leaf] = (leaf_addr[leaf] == job_last_r) ||
        (job_pass2_r ? (&leaf_offset_r[leaf]) : (&leaf_offset_r[leaf][RUN_W-1:0]));

    // An empty marker waits until the leaf has nothing in flight, so it lands behind the run.
    assign leaf_mark[leaf] = (leaf_state_r[leaf] == LEAF_MARK) &&
        (leaf_credit_r[leaf] == leaf_count[leaf]) && (leaf_credit_r[leaf] != credit_t'(LEAF_DEPTH));

    always_comb begin
      leaf_state_nxt[leaf]  = leaf_state_r[leaf];
      leaf_group_nxt[leaf]  = leaf_group_r[leaf];
      leaf_offset_nxt[leaf] = leaf_offset_r[leaf];
      if (job_start) begin
        leaf_group_nxt[leaf]  = '0;
        leaf_offset_nxt[leaf] = '0;
        leaf_state_nxt[leaf]  = leaf_start_exists[leaf] ? LEAF_READ : LEAF_MARK;
      end else if (pick_onehot[leaf]) begin
        if (!leaf_run_end[leaf]) begin
          leaf_offset_nxt[leaf] = leaf_offset_r[leaf] + 1'b1;
        end else if (leaf_more_groups[leaf]) begin
          leaf_group_nxt[leaf]  = group_inc;
          leaf_offset_nxt[leaf] = '0;
          leaf_state_nxt[leaf]  = leaf_next_exists[leaf] ? LEAF_READ : LEAF_MARK;
        end else begin
          leaf_state_nxt[leaf] = LEAF_IDLE;
        end
      end else if (leaf_mark[leaf]) begin
        leaf_state_nxt[leaf] = LEAF_IDLE;
      end
    end

    // Credits count buffered plus in-flight entries
    always_comb begin
      leaf_credit_nxt[leaf] = leaf_credit_r[leaf];
      if ((pick_onehot[leaf] || leaf_mark[leaf]) && !leaf_pop[leaf]) begin
        leaf_credit_nxt[leaf] = leaf_credit_r[leaf] + 1'b1;
      end else if (!(pick_onehot[leaf] || leaf_mark[leaf]) && leaf_pop[leaf]) begin
        leaf_credit_nxt[leaf] = leaf_credit_r[leaf] - 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        leaf_state_r[leaf]  <= LEAF_IDLE;
        leaf_group_r[leaf]  <= '0;
        leaf_offset_r[leaf] <= '0;
        leaf_credit_r[leaf] <= '0;
      end else begin
        leaf_state_r[leaf]  <= leaf_state_nxt[leaf];
        leaf_group_r[leaf]  <= leaf_group_nxt[leaf];
        leaf_offset_r[leaf] <= leaf_offset_nxt[leaf];
        leaf_credit_r[leaf] <= leaf_credit_nxt[leaf];
      end
    end
  end

  // Lowest leaf with data and room, in five tiers. Run heads come first, those of the oldest
  // group before the next, because the tree can merge nothing until all eight heads are in.
  // Then an empty leaf of the oldest group, then the oldest group, then the rest.
  always_comb begin
    for (int leaf = 0; leaf < MERGE_WAYS; leaf++) begin
      pick_candidate[leaf] = leaf_reading[leaf] && (leaf_credit_r[leaf] != credit_t'(LEAF_DEPTH));
      pick_current[leaf] = pick_candidate[leaf] && (leaf_group_r[leaf] == read_group_r);
      pick_head[leaf] = pick_candidate[leaf] && (leaf_offset_r[leaf] == '0);
      pick_empty[leaf] = pick_current[leaf] && (leaf_credit_r[leaf] == '0);
    end
    if (|(pick_current & pick_head)) begin
      pick_class = pick_current & pick_head;
    end else if (|pick_head) begin
      pick_class = pick_head;
    end else if (|pick_empty) begin
      pick_class = pick_empty;
    end else if (|pick_current) begin
      pick_class = pick_current;
    end else begin
      pick_class = pick_candidate;
    end
  end

  assign pick_onehot = pick_class & (~pick_class + 1'b1);

  // Oldest group with reads left
  always_comb begin
    read_group_busy = 1'b0;
    for (int leaf = 0; leaf < MERGE_WAYS; leaf++) begin
      if (leaf_reading[leaf] && (leaf_group_r[leaf] == read_group_r)) begin
        read_group_busy = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read_group_r <= '0;
    end else if (job_start) begin
      read_group_r <= '0;
    end else if (job_reading_r && !read_group_busy && (read_group_r != job_last_group)) begin
      read_group_r <= read_group_r + 1'b1;
    end
  end

  assign pick_valid = |pick_candidate;

  always_comb begin
    pick_addr = '0;
    pick_leaf = '0;
    pick_last = 1'b0;
    for (int leaf = 0; leaf < MERGE_WAYS; leaf++) begin
      pick_addr = pick_addr | (leaf_addr[leaf] & {ADDR_W{pick_onehot[leaf]}});
      pick_leaf = pick_leaf | (leaf_t'(leaf) & {LEAF_W{pick_onehot[leaf]}});
      pick_last = pick_last | (leaf_run_end[leaf] && pick_onehot[leaf]);
    end
  end

`ifndef SYNTHESIS
  // Sampled, so that every simulator disables the same attempts around a one-cycle reset
  // verilog_format: off
  let in_reset = !$sampled(i_rst_n);
  // verilog_format: on


  for (genvar leaf = 0; leaf < MERGE_WAYS; leaf++) begin : g_leaf_check
    a_leaf_credit :
    assert property (@(posedge i_clk) disable iff (in_reset)
        leaf_credit_r[leaf] <= credit_t'(LEAF_DEPTH) && leaf_count[leaf] <= leaf_credit_r[leaf]);
    a_leaf_pop_held :
    assert property (@(posedge i_clk) disable iff (in_reset)
        leaf_pop[leaf] |-> leaf_count[leaf] != '0);
  end

  a_one_start :
  assert property (@(posedge i_clk) disable iff (in_reset) !(i_pass1_start && i_pass2_start));
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (in_reset)
      job_start |-> !job_reading_r && !(|leaf_reading) && !(|leaf_mark));
  a_pick_one :
  assert property (@(posedge i_clk) disable iff (in_reset) $onehot0(pick_onehot));
  a_mark_idle_job :
  assert property (@(posedge i_clk) disable iff (in_reset) |leaf_mark |-> !job_start);

`endif

endmodule
