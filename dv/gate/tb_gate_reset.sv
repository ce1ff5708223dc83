// Reset of the synthesized block from an unknown state, for Icarus
`timescale 1ps / 1ps

module tb_gate_reset;
  import ath_pkg::*;

  parameter bit PAYLOAD_FP16 = 1'b0;

  localparam int unsigned HALF_PERIOD = 1302;
  localparam int unsigned SKEW = 200;

  // Edge 1 is the first rising edge, and cycle N is the clock cycle that edge N starts and
  // edge N + 1 samples. i_rst_n is low from time 0 and rises in cycle RESET_EDGES, so it is
  // sampled low at edges 1 to 4 and high from edge 5, as in the example of the
  // specification's "Clock and reset" section.
  localparam int RESET_EDGES = 4;
  localparam int IDLE_CYCLES = 20;
  localparam int READ_CYCLE = RESET_EDGES + 1 + IDLE_CYCLES;
  localparam int READ_COUNT = 2;
  localparam int READ_SPACING = 4;
  localparam int LAST_CYCLE = READ_CYCLE + READ_COUNT * READ_SPACING + 4;

  // Every control output must be low from cycle 1 through cycle 4, the first cycle with
  // i_rst_n high, which edge 5 samples, and known in every cycle after that
  localparam int LOW_TO_CYCLE = RESET_EDGES;

  localparam logic [APB_DATA_W-1:0] ID_RELEASE = 32'h4154_0105;
  localparam int N_CONTROL = 15;

  logic clk = 1'b0;
  always #(HALF_PERIOD) clk = ~clk;

  // Ports
  logic rst_n;
  logic ray_tvalid, ray_tready;
  logic [TDATA_W-1:0] ray_tdata;
  logic [TUSER_W-1:0] ray_tuser;
  logic ray1_tvalid, ray1_tready;
  logic [TDATA_W-1:0] ray1_tdata;
  logic [TUSER_W-1:0] ray1_tuser;
  logic pkt_tvalid, pkt_tready, pkt_tlast, pkt_tdest;
  logic [TDATA_W-1:0] pkt_tdata;
  logic [TUSER_W-1:0] pkt_tuser;
  logic hit_tvalid, hit_tready, hitpkt_tvalid, hitpkt_tready, hitpkt_tlast, hitpkt_tdest;
  logic [HIT_DATA_W-1:0] hit_tdata, hitpkt_tdata;
  logic [HIT_USER_W-1:0] hit_tuser, hitpkt_tuser;
  logic psel, penable, pwrite, pready, pslverr;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata, prdata;
  logic [3:0] pstrb;
  logic [2:0] pprot;
  logic irq;
  logic awvalid, awready, wvalid, wready, wlast, bvalid, bready;
  logic arvalid, arready, rvalid, rready, rlast;
  logic [AXI_ID_W-1:0] awid, bid, arid, rid;
  logic [AXI_ADDR_W-1:0] awaddr, araddr;
  logic [7:0] awlen, arlen;
  logic [2:0] awsize, arsize, awprot, arprot;
  logic [1:0] awburst, arburst, bresp, rresp;
  logic [3:0] awcache, arcache;
  logic [AXI_DATA_W-1:0] wdata, rdata;
  logic [AXI_STRB_W-1:0] wstrb;

  ath_rsu u_dut (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_ray_tvalid (ray_tvalid),
      .o_ray_tready (ray_tready),
      .i_ray_tdata  (ray_tdata),
      .i_ray_tuser  (ray_tuser),
      .i_ray1_tvalid(ray1_tvalid),
      .o_ray1_tready(ray1_tready),
      .i_ray1_tdata (ray1_tdata),
      .i_ray1_tuser (ray1_tuser),
      .o_pkt_tvalid (pkt_tvalid),
      .i_pkt_tready (pkt_tready),
      .o_pkt_tdata  (pkt_tdata),
      .o_pkt_tuser  (pkt_tuser),
      .o_pkt_tlast  (pkt_tlast),
      .o_pkt_tdest  (pkt_tdest),
      .i_hit_tvalid (hit_tvalid),
      .o_hit_tready (hit_tready),
      .i_hit_tdata  (hit_tdata),
      .i_hit_tuser  (hit_tuser),
      .o_hitpkt_tvalid(hitpkt_tvalid),
      .i_hitpkt_tready(hitpkt_tready),
      .o_hitpkt_tdata (hitpkt_tdata),
      .o_hitpkt_tuser (hitpkt_tuser),
      .o_hitpkt_tlast (hitpkt_tlast),
      .o_hitpkt_tdest (hitpkt_tdest),
      .i_apb_psel   (psel),
      .i_apb_penable(penable),
      .i_apb_pwrite (pwrite),
      .i_apb_paddr  (paddr),
      .i_apb_pwdata (pwdata),
      .i_apb_pstrb  (pstrb),
      .i_apb_pprot  (pprot),
      .o_apb_prdata (prdata),
      .o_apb_pready (pready),
      .o_apb_pslverr(pslverr),
      .o_irq        (irq),
      .o_axi_awvalid(awvalid),
      .i_axi_awready(awready),
      .o_axi_awid   (awid),
      .o_axi_awaddr (awaddr),
      .o_axi_awlen  (awlen),
      .o_axi_awsize (awsize),
      .o_axi_awburst(awburst),
      .o_axi_awcache(awcache),
      .o_axi_awprot (awprot),
      .o_axi_wvalid (wvalid),
      .i_axi_wready (wready),
      .o_axi_wdata  (wdata),
      .o_axi_wstrb  (wstrb),
      .o_axi_wlast  (wlast),
      .i_axi_bvalid (bvalid),
      .o_axi_bready (bready),
      .i_axi_bid    (bid),
      .i_axi_bresp  (bresp),
      .o_axi_arvalid(arvalid),
      .i_axi_arready(arready),
      .o_axi_arid   (arid),
      .o_axi_araddr (araddr),
      .o_axi_arlen  (arlen),
      .o_axi_arsize (arsize),
      .o_axi_arburst(arburst),
      .o_axi_arcache(arcache),
      .o_axi_arprot (arprot),
      .i_axi_rvalid (rvalid),
      .o_axi_rready (rready),
      .i_axi_rid    (rid),
      .i_axi_rdata  (rdata),
      .i_axi_rresp  (rresp),
      .i_axi_rlast  (rlast)
  );

  // Control outputs, index 0 first
  logic [N_CONTROL-1:0] control;
  assign control = {hitpkt_tlast, hitpkt_tvalid, hit_tready, rready, arvalid, bready, wvalid,
                    awvalid, irq, pslverr, pready, pkt_tlast, pkt_tvalid, ray1_tready,
                    ray_tready};

  function automatic string control_name(input int index);
    case (index)
      0: return "o_ray_tready";
      1: return "o_ray1_tready";
      2: return "o_pkt_tvalid";
      3: return "o_pkt_tlast";
      4: return "o_apb_pready";
      5: return "o_apb_pslverr";
      6: return "o_irq";
      7: return "o_axi_awvalid";
      8: return "o_axi_wvalid";
      9: return "o_axi_bready";
      10: return "o_axi_arvalid";
      11: return "o_axi_rready";
      12: return "o_hit_tready";
      13: return "o_hitpkt_tvalid";
      14: return "o_hitpkt_tlast";
      default: return "?";
    endcase
  endfunction

  int errors = 0;
  bit reported[N_CONTROL];

  // First failure of each output is printed, every failure is counted
  task automatic fail(input int index, input int cycle, input string what);
    errors++;
    if (!reported[index]) begin
      reported[index] = 1'b1;
      $display("gate_reset: %s is %b in cycle %0d, %s", control_name(index), control[index],
               cycle, what);
    end
  endtask

  task automatic check_control(input int cycle);
    for (int i = 0; i < N_CONTROL; i++) begin
      if (cycle <= LOW_TO_CYCLE && control[i] !== 1'b0) fail(i, cycle, "expected low in reset");
      else if (control[i] !== 1'b0 && control[i] !== 1'b1) fail(i, cycle, "expected 0 or 1");
    end

    // Each TLAST is low whenever its TVALID is
    if (pkt_tvalid === 1'b0 && pkt_tlast !== 1'b0) fail(3, cycle, "expected low with TVALID low");
    if (hitpkt_tvalid === 1'b0 && hitpkt_tlast !== 1'b0)
      fail(14, cycle, "expected low with TVALID low");
  endtask

  // Idle inputs
  initial begin
    rst_n = 1'b0;
    ray_tvalid = 1'b0;
    ray_tdata = '0;
    ray_tuser = '0;
    ray1_tvalid = 1'b0;
    ray1_tdata = '0;
    ray1_tuser = '0;
    pkt_tready = 1'b0;
    hit_tvalid = 1'b0;
    hit_tdata = '0;
    hit_tuser = '0;
    hitpkt_tready = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    arready = 1'b0;
    rvalid = 1'b0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
  end

  // Register reads: the ID, then CONFIG, whose bit 0 tells the build
  function automatic string read_name(input int index);
    return index == 0 ? "ID" : "CONFIG";
  endfunction

  function automatic logic [APB_ADDR_W-1:0] read_address(input int index);
    return index == 0 ? REG_ID : REG_CONFIG;
  endfunction

  function automatic logic [APB_DATA_W-1:0] read_expected(input int index);
    return index == 0 ? ID_RELEASE : APB_DATA_W'(PAYLOAD_FP16);
  endfunction

  // Inputs change SKEW after a rising edge, outputs are checked at the falling edge
  logic [APB_DATA_W-1:0] read_value[READ_COUNT];
  int reads_seen = 0;

  initial begin
    for (int cycle = 1; cycle <= LAST_CYCLE; cycle++) begin
      int read;
      int phase;
      read = (cycle - READ_CYCLE) / READ_SPACING;
      phase = cycle >= READ_CYCLE && read < READ_COUNT ? (cycle - READ_CYCLE) % READ_SPACING : -1;

      @(posedge clk);
      #(SKEW);

      if (cycle == RESET_EDGES) rst_n = 1'b1;

      // Setup, then PREADY low in the first access cycle and high in the second
      if (phase == 0) begin
        psel = 1'b1;
        paddr = read_address(read);
      end
      if (phase == 1) penable = 1'b1;
      if (phase == 3) begin
        psel = 1'b0;
        penable = 1'b0;
      end

      @(negedge clk);
      check_control(cycle);

      if (phase == 1 && pready !== 1'b0) begin
        errors++;
        $display("gate_reset: PREADY is %b in the first access cycle of the %s read", pready,
                 read_name(read));
      end
      if (phase == 2) begin
        reads_seen++;
        read_value[read] = prdata;
        $display("gate_reset: %s reads %h in cycle %0d", read_name(read), prdata, cycle);
        if (pready !== 1'b1 || pslverr !== 1'b0 || prdata !== read_expected(read)) begin
          errors++;
          $display("gate_reset: %s read gave PREADY %b, PSLVERR %b, PRDATA %h, expected 1, 0, %h",
                   read_name(read), pready, pslverr, prdata, read_expected(read));
        end
      end
    end

    if (reads_seen != READ_COUNT) errors++;
    if (errors == 0) begin
      $display("PASS gate_reset: control outputs low to cycle %0d and known to cycle %0d, ID %h, CONFIG %h",
               LOW_TO_CYCLE, LAST_CYCLE, read_value[0], read_value[1]);
      $finish;
    end
    $display("FAIL gate_reset: %0d failed checks", errors);
    $fatal(1, "gate_reset failed");
  end

endmodule
