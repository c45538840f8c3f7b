// ============================================================================
// aks_tb.sv
// Top-level testbench of both builds
// ============================================================================

module aks_tb;

  import aks_lpm_pkg::*;
  import aks_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Build
  // --------------------------------------------------------------------------
`ifdef AKS_TB_VRF
  localparam int unsigned STREAMS = 2;
  localparam int unsigned VRFS = 16;
  localparam string BUILD_NAME = "vrf";
`else
  localparam int unsigned STREAMS = 1;
  localparam int unsigned VRFS = 1;
  localparam string BUILD_NAME = "single";
`endif
`ifdef AKS_TB_GROUP_COUNT
  localparam int unsigned GROUPS = `AKS_TB_GROUP_COUNT;
`else
  localparam int unsigned GROUPS = GROUP_MAX;
`endif
  localparam int unsigned SLOTS_PER_STREAM = SLOT_COUNT / STREAMS;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic                                     clk;
  logic                                     rst_n;

  logic [   STREAMS-1:0][STREAM_DATA_W-1:0] key_tdata;
  logic [   STREAMS-1:0]                    key_tvalid;
  logic [   STREAMS-1:0]                    key_tready;
  logic [   STREAMS-1:0][STREAM_DATA_W-1:0] res_tdata;
  logic [   STREAMS-1:0]                    res_tvalid;
  logic [   STREAMS-1:0]                    res_tready;

  logic [PORT_COUNT-1:0][     AXI_ID_W-1:0] awid;
  logic [PORT_COUNT-1:0][       ADDR_W-1:0] awaddr;
  logic [PORT_COUNT-1:0][              7:0] awlen;
  logic [PORT_COUNT-1:0][              2:0] awsize;
  logic [PORT_COUNT-1:0][              1:0] awburst;
  logic [PORT_COUNT-1:0]                    awlock;
  logic [PORT_COUNT-1:0][              3:0] awcache;
  logic [PORT_COUNT-1:0][              2:0] awprot;
  logic [PORT_COUNT-1:0][              3:0] awqos;
  logic [PORT_COUNT-1:0]                    awvalid;
  logic [PORT_COUNT-1:0]                    awready;
  logic [PORT_COUNT-1:0][       DATA_W-1:0] wdata;
  logic [PORT_COUNT-1:0][       STRB_W-1:0] wstrb;
  logic [PORT_COUNT-1:0]                    wlast;
  logic [PORT_COUNT-1:0]                    wvalid;
  logic [PORT_COUNT-1:0]                    wready;
  logic [PORT_COUNT-1:0][     AXI_ID_W-1:0] bid;
  logic [PORT_COUNT-1:0][              1:0] bresp;
  logic [PORT_COUNT-1:0]                    bvalid;
  logic [PORT_COUNT-1:0]                    bready;
  logic [PORT_COUNT-1:0][     AXI_ID_W-1:0] arid;
  logic [PORT_COUNT-1:0][       ADDR_W-1:0] araddr;
  logic [PORT_COUNT-1:0][              7:0] arlen;
  logic [PORT_COUNT-1:0][              2:0] arsize;
  logic [PORT_COUNT-1:0][              1:0] arburst;
  logic [PORT_COUNT-1:0]                    arlock;
  logic [PORT_COUNT-1:0][              3:0] arcache;
  logic [PORT_COUNT-1:0][              2:0] arprot;
  logic [PORT_COUNT-1:0][              3:0] arqos;
  logic [PORT_COUNT-1:0]                    arvalid;
  logic [PORT_COUNT-1:0]                    arready;
  logic [PORT_COUNT-1:0][     AXI_ID_W-1:0] rid;
  logic [PORT_COUNT-1:0][       DATA_W-1:0] rdata;
  logic [PORT_COUNT-1:0][              1:0] rresp;
  logic [PORT_COUNT-1:0]                    rlast;
  logic [PORT_COUNT-1:0]                    rvalid;
  logic [PORT_COUNT-1:0]                    rready;

  logic [REG_ADDR_W-1:0]                    axil_awaddr;
  logic [           2:0]                    axil_awprot;
  logic                                     axil_awvalid;
  logic                                     axil_awready;
  logic [          31:0]                    axil_wdata;
  logic [           3:0]                    axil_wstrb;
  logic                                     axil_wvalid;
  logic                                     axil_wready;
  logic [           1:0]                    axil_bresp;
  logic                                     axil_bvalid;
  logic                                     axil_bready;
  logic [REG_ADDR_W-1:0]                    axil_araddr;
  logic [           2:0]                    axil_arprot;
  logic                                     axil_arvalid;
  logic                                     axil_arready;
  logic [          31:0]                    axil_rdata;
  logic [           1:0]                    axil_rresp;
  logic                                     axil_rvalid;
  logic                                     axil_rready;
  logic                                     irq;

  // --------------------------------------------------------------------------
  // Clock, cycle count and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    ->clock_tick;
  end

  // Asserted just after time zero so that every flop sees the edge;
  // tests release and apply it between clock edges
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  `define AKS_TB_MEMORY_AND_HOST_PORTS \
      .m_axi_awid_o    (awid), \
      .m_axi_awaddr_o  (awaddr), \
      .m_axi_awlen_o   (awlen), \
      .m_axi_awsize_o  (awsize), \
      .m_axi_awburst_o (awburst), \
      .m_axi_awlock_o  (awlock), \
      .m_axi_awcache_o (awcache), \
      .m_axi_awprot_o  (awprot), \
      .m_axi_awqos_o   (awqos), \
      .m_axi_awvalid_o (awvalid), \
      .m_axi_awready_i (awready), \
      .m_axi_wdata_o   (wdata), \
      .m_axi_wstrb_o   (wstrb), \
      .m_axi_wlast_o   (wlast), \
      .m_axi_wvalid_o  (wvalid), \
      .m_axi_wready_i  (wready), \
      .m_axi_bid_i     (bid), \
      .m_axi_bresp_i   (bresp), \
      .m_axi_bvalid_i  (bvalid), \
      .m_axi_bready_o  (bready), \
      .m_axi_arid_o    (arid), \
      .m_axi_araddr_o  (araddr), \
      .m_axi_arlen_o   (arlen), \
      .m_axi_arsize_o  (arsize), \
      .m_axi_arburst_o (arburst), \
      .m_axi_arlock_o  (arlock), \
      .m_axi_arcache_o (arcache), \
      .m_axi_arprot_o  (arprot), \
      .m_axi_arqos_o   (arqos), \
      .m_axi_arvalid_o (arvalid), \
      .m_axi_arready_i (arready), \
      .m_axi_rid_i     (rid), \
      .m_axi_rdata_i   (rdata), \
      .m_axi_rresp_i   (rresp), \
      .m_axi_rlast_i   (rlast), \
      .m_axi_rvalid_i  (rvalid), \
      .m_axi_rready_o  (rready), \
      .s_axil_awaddr_i (axil_awaddr), \
      .s_axil_awprot_i (axil_awprot), \
      .s_axil_awvalid_i(axil_awvalid), \
      .s_axil_awready_o(axil_awready), \
      .s_axil_wdata_i  (axil_wdata), \
      .s_axil_wstrb_i  (axil_wstrb), \
      .s_axil_wvalid_i (axil_wvalid), \
      .s_axil_wready_o (axil_wready), \
      .s_axil_bresp_o  (axil_bresp), \
      .s_axil_bvalid_o (axil_bvalid), \
      .s_axil_bready_i (axil_bready), \
      .s_axil_araddr_i (axil_araddr), \
      .s_axil_arprot_i (axil_arprot), \
      .s_axil_arvalid_i(axil_arvalid), \
      .s_axil_arready_o(axil_arready), \
      .s_axil_rdata_o  (axil_rdata), \
      .s_axil_rresp_o  (axil_rresp), \
      .s_axil_rvalid_o (axil_rvalid), \
      .s_axil_rready_i (axil_rready), \
      .irq_o           (irq)

`ifdef AKS_TB_GATE
  // The netlist has no parameters and keeps every group
  if (GROUPS != GROUP_MAX) begin : g_gate_groups
    $fatal(1, "the netlist is built with %0d groups", GROUP_MAX);
  end

`ifdef AKS_TB_VRF
  aks_lpm_vrf u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_key_tdata_i (key_tdata),
      .s_key_tvalid_i(key_tvalid),
      .s_key_tready_o(key_tready),
      .m_res_tdata_o (res_tdata),
      .m_res_tvalid_o(res_tvalid),
      .m_res_tready_i(res_tready),
      `AKS_TB_MEMORY_AND_HOST_PORTS
  );
`else
  aks_lpm_single u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_key_tdata_i (key_tdata[0]),
      .s_key_tvalid_i(key_tvalid[0]),
      .s_key_tready_o(key_tready[0]),
      .m_res_tdata_o (res_tdata[0]),
      .m_res_tvalid_o(res_tvalid[0]),
      .m_res_tready_i(res_tready[0]),
      `AKS_TB_MEMORY_AND_HOST_PORTS
  );
`endif

`else
`ifdef AKS_TB_VRF
  aks_lpm_vrf #(
      .GROUP_COUNT(GROUPS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_key_tdata_i (key_tdata),
      .s_key_tvalid_i(key_tvalid),
      .s_key_tready_o(key_tready),
      .m_res_tdata_o (res_tdata),
      .m_res_tvalid_o(res_tvalid),
      .m_res_tready_i(res_tready),
      `AKS_TB_MEMORY_AND_HOST_PORTS
  );
`else
  aks_lpm_single #(
      .GROUP_COUNT(GROUPS)
  ) u_dut (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .s_key_tdata_i (key_tdata[0]),
      .s_key_tvalid_i(key_tvalid[0]),
      .s_key_tready_o(key_tready[0]),
      .m_res_tdata_o (res_tdata[0]),
      .m_res_tvalid_o(res_tvalid[0]),
      .m_res_tready_i(res_tready[0]),
      `AKS_TB_MEMORY_AND_HOST_PORTS
  );
`endif

`endif

  `undef AKS_TB_MEMORY_AND_HOST_PORTS

  // --------------------------------------------------------------------------
  // Bus-functional models
  // --------------------------------------------------------------------------
  for (genvar stream = 0; stream < STREAMS; stream++) begin : gen_stream
    aks_tb_key_source #(
        .STREAM(stream)
    ) u_source (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .tdata_o (key_tdata[stream]),
        .tvalid_o(key_tvalid[stream]),
        .tready_i(key_tready[stream])
    );

    aks_tb_result_sink #(
        .STREAM(stream)
    ) u_sink (
        .clk_i   (clk),
        .rst_ni  (rst_n),
        .tdata_i (res_tdata[stream]),
        .tvalid_i(res_tvalid[stream]),
        .tready_o(res_tready[stream])
    );
  end

  aks_tb_axi_mem #(
      .PORTS(PORT_COUNT)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awid_i   (awid),
      .awaddr_i (awaddr),
      .awlen_i  (awlen),
      .awsize_i (awsize),
      .awburst_i(awburst),
      .awvalid_i(awvalid),
      .awready_o(awready),
      .wdata_i  (wdata),
      .wstrb_i  (wstrb),
      .wlast_i  (wlast),
      .wvalid_i (wvalid),
      .wready_o (wready),
      .bid_o    (bid),
      .bresp_o  (bresp),
      .bvalid_o (bvalid),
      .bready_i (bready),
      .arid_i   (arid),
      .araddr_i (araddr),
      .arlen_i  (arlen),
      .arsize_i (arsize),
      .arburst_i(arburst),
      .arvalid_i(arvalid),
      .arready_o(arready),
      .rid_o    (rid),
      .rdata_o  (rdata),
      .rresp_o  (rresp),
      .rlast_o  (rlast),
      .rvalid_o (rvalid),
      .rready_i (rready)
  );

  aks_tb_axil_host u_host (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .awaddr_o (axil_awaddr),
      .awprot_o (axil_awprot),
      .awvalid_o(axil_awvalid),
      .awready_i(axil_awready),
      .wdata_o  (axil_wdata),
      .wstrb_o  (axil_wstrb),
      .wvalid_o (axil_wvalid),
      .wready_i (axil_wready),
      .bresp_i  (axil_bresp),
      .bvalid_i (axil_bvalid),
      .bready_o (axil_bready),
      .araddr_o (axil_araddr),
      .arprot_o (axil_arprot),
      .arvalid_o(axil_arvalid),
      .arready_i(axil_arready),
      .rdata_i  (axil_rdata),
      .rresp_i  (axil_rresp),
      .rvalid_i (axil_rvalid),
      .rready_o (axil_rready)
  );

  aks_tb_update_monitor #(
      .STREAMS(STREAMS),
      .VRFS   (VRFS)
  ) u_update_monitor (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .awid_i        (awid),
      .awaddr_i      (awaddr),
      .awvalid_i     (awvalid),
      .awready_i     (awready),
      .wdata_i       (wdata),
      .wstrb_i       (wstrb),
      .wvalid_i      (wvalid),
      .wready_i      (wready),
      .bid_i         (bid),
      .bresp_i       (bresp),
      .bvalid_i      (bvalid),
      .bready_i      (bready),
      .arid_i        (arid),
      .araddr_i      (araddr),
      .arvalid_i     (arvalid),
      .arready_i     (arready),
      .rid_i         (rid),
      .rresp_i       (rresp),
      .rvalid_i      (rvalid),
      .rready_i      (rready),
      .axil_awaddr_i (axil_awaddr),
      .axil_awvalid_i(axil_awvalid),
      .axil_awready_i(axil_awready),
      .axil_wdata_i  (axil_wdata),
      .axil_wvalid_i (axil_wvalid),
      .axil_wready_i (axil_wready),
      .axil_bresp_i  (axil_bresp),
      .axil_bvalid_i (axil_bvalid),
      .axil_bready_i (axil_bready),
      .axil_araddr_i (axil_araddr),
      .axil_arvalid_i(axil_arvalid),
      .axil_arready_i(axil_arready),
      .axil_rdata_i  (axil_rdata),
      .axil_rvalid_i (axil_rvalid),
      .axil_rready_i (axil_rready),
      .key_tdata_i   (key_tdata),
      .key_tvalid_i  (key_tvalid),
      .key_tready_i  (key_tready),
      .res_tdata_i   (res_tdata),
      .res_tvalid_i  (res_tvalid),
      .res_tready_i  (res_tready)
  );

  // --------------------------------------------------------------------------
  // Port checks
  // --------------------------------------------------------------------------
  // The internal reset is asserted as rst_n falls and ends on the second
  // rising edge after rst_n rises. Every valid and ready of the block must be
  // low from the fall on, so they are sampled at both clock edges of the
  // window, the first rising edge after the fall included.
  localparam int unsigned RESET_RELEASE_EDGES = 2;

  // Initialized at declaration, ahead of every process at time zero
  bit          reset_window_open = 0;
  int unsigned edges_after_release = 0;
  int unsigned reset_samples = 0;
  bit          rising_edge_seen = 0;
  bit          reset_before_first_edge = 0;

  always @(negedge rst_n) begin
    reset_window_open   = 1;
    edges_after_release = 0;
    if (!rising_edge_seen) reset_before_first_edge = 1;
  end

  task automatic check_reset_outputs(string edge_name);
    logic [63:0] high;
    high = 64'({
      key_tready,
      res_tvalid,
      awvalid,
      wvalid,
      bready,
      arvalid,
      rready,
      axil_awready,
      axil_wready,
      axil_bvalid,
      axil_arready,
      axil_rvalid,
      irq
    });
    reset_samples++;
    if (high !== 64'h0) begin
      tb_error($sformatf(
               "in reset at a %s edge (%s): key TREADY %b, result TVALID %b, AWVALID %b, WVALID %b, BREADY %b, ARVALID %b, RREADY %b, control AWREADY %b WREADY %b BVALID %b ARREADY %b RVALID %b, irq %b",
               edge_name,
               rst_n ? $sformatf(
                   "%0d rising edges after release", edges_after_release
               ) : "rst_n low",
               key_tready,
               res_tvalid,
               awvalid,
               wvalid,
               bready,
               arvalid,
               rready,
               axil_awready,
               axil_wready,
               axil_bvalid,
               axil_arready,
               axil_rvalid,
               irq
               ));
    end
  endtask

  // Window end counted with a blocking update, so that outputs rising on the
  // edge that ends the reset are outside it
  always @(posedge clk) begin
    rising_edge_seen = 1;
    if (reset_window_open) begin
      check_reset_outputs("rising");
      if (rst_n) begin
        edges_after_release = edges_after_release + 1;
        if (edges_after_release >= RESET_RELEASE_EDGES) reset_window_open = 0;
      end
    end
  end

  always @(negedge clk) begin
    if (reset_window_open) check_reset_outputs("falling");
  end

  // Known control outputs at every edge while rst_n is high, each output
  // named once at its first unknown value. Netlist runs start from X, so they
  // always check; other runs check only where a test asks.
  bit              known_check;
  longint unsigned known_edges;
  bit              known_reported[string];

`ifdef AKS_TB_GATE
  initial known_check = 1;
`endif

  function automatic void expect_known(string name, logic [7:0] value, int unsigned width);
    string label;
    for (int index = 0; index < width; index++) begin
      label = width > 1 ? $sformatf("%s[%0d]", name, index) : name;
      if ($isunknown(value[index]) && !known_reported.exists(label)) begin
        known_reported[label] = 1;
        tb_error($sformatf("%s is unknown at edge %0d after reset", label, known_edges + 1));
      end
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      known_edges <= 0;
    end else if (known_check) begin
      expect_known("s_key_tready_o", 8'(key_tready), STREAMS);
      expect_known("m_res_tvalid_o", 8'(res_tvalid), STREAMS);
      expect_known("m_axi_awvalid_o", 8'(awvalid), PORT_COUNT);
      expect_known("m_axi_wvalid_o", 8'(wvalid), PORT_COUNT);
      expect_known("m_axi_bready_o", 8'(bready), PORT_COUNT);
      expect_known("m_axi_arvalid_o", 8'(arvalid), PORT_COUNT);
      expect_known("m_axi_rready_o", 8'(rready), PORT_COUNT);
      expect_known("s_axil_awready_o", 8'(axil_awready), 1);
      expect_known("s_axil_wready_o", 8'(axil_wready), 1);
      expect_known("s_axil_bvalid_o", 8'(axil_bvalid), 1);
      expect_known("s_axil_arready_o", 8'(axil_arready), 1);
      expect_known("s_axil_rvalid_o", 8'(axil_rvalid), 1);
      expect_known("irq_o", 8'(irq), 1);
      known_edges <= known_edges + 1;
    end
  end

  for (genvar port = 0; port < PORT_COUNT; port++) begin : gen_attribute_check
    ar_attributes :
    assert property (@(posedge clk) disable iff (!rst_n)
                     arvalid[port] |-> !arlock[port] && arcache[port] == 4'b0011 &&
                     arprot[port] == 3'd0 && arqos[port] == 4'd0)
    else
      tb_error($sformatf("port %0d: AR lock, cache, prot or qos differs from the interface", port));

    aw_attributes :
    assert property (@(posedge clk) disable iff (!rst_n)
                     awvalid[port] |-> !awlock[port] && awcache[port] == 4'b0011 &&
                     awprot[port] == 3'd0 && awqos[port] == 4'd0)
    else
      tb_error($sformatf("port %0d: AW lock, cache, prot or qos differs from the interface", port));
  end

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  longint unsigned watchdog_cycles = 2_000_000;
  longint unsigned stall_cycles = 60_000;
  longint unsigned last_progress_cycle;
  longint unsigned last_event_count;

  // Progress is a key taken or a result received while work is waiting
  always @(posedge clk) begin
    automatic longint unsigned events = 0;
    automatic bit waiting = scoreboard.outstanding() > 0;
    for (int stream = 0; stream < STREAMS; stream++) begin
      events += results_received[stream] + keys_accepted[stream];
      waiting |= key_queue[stream].size() > 0 || key_tvalid[stream];
    end
    if (events != last_event_count || !waiting || !rst_n) begin
      last_event_count <= events;
      last_progress_cycle <= cycle;
    end else if (cycle - last_progress_cycle > stall_cycles) begin
      tb_error($sformatf(
               "watchdog: %0d lookups in flight, %0d keys waiting, no progress for %0d cycles",
               scoreboard.outstanding(),
               key_queue[0].size(),
               stall_cycles
               ));
      finish_test();
    end
    if (cycle > watchdog_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
      finish_test();
    end
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  `include "aks_tb_tests.svh"
  `include "aks_test_update.svh"
  `include "aks_test_cover.svh"
  `include "aks_test_snapshot.svh"
  `include "aks_test_gate.svh"
  `include "aks_test_axil_reset.svh"

  // Tests not claimed by a process of their own go to the update tests
  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "static_group";
    if (!$value$plusargs("CASES=%s", cases_dir)) cases_dir = "dv/tests/cases";
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
    tb_note($sformatf(
            "test %s, build %s, %0d stream(s), %0d VRF(s), %0d groups",
            test_name,
            BUILD_NAME,
            STREAMS,
            VRFS,
            GROUPS
            ));
    test_ready = 1;
    #1;
    if (!test_claimed) begin
      run_update_test(test_name);
      finish_test();
    end
  end

  // Included after every other process, so that the random seeds of those
  // processes, and with them every other test, stay as they were
  `include "aks_test_behind.svh"
  `include "aks_test_lookups.svh"

endmodule
