// ============================================================================
// aks_ecmp_tb.sv
// Top-level testbench of Aksu-ECMP
// ============================================================================

module aks_ecmp_tb;

  import aks_ecmp_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Build
  // --------------------------------------------------------------------------
`ifdef AKS_TB_GROUP_COUNT
  localparam int unsigned GROUP_COUNT = `AKS_TB_GROUP_COUNT;
`else
  localparam int unsigned GROUP_COUNT = 1024;
`endif
`ifdef AKS_TB_BUCKET_COUNT
  localparam int unsigned BUCKET_COUNT = `AKS_TB_BUCKET_COUNT;
`else
  localparam int unsigned BUCKET_COUNT = 8192;
`endif
  localparam int unsigned SWEEP_LENGTH = GROUP_COUNT > BUCKET_COUNT ? GROUP_COUNT : BUCKET_COUNT;
  localparam int unsigned ROW_COUNT = BUCKET_COUNT / ROW_BUCKETS;

  // Random commands stay in the last buckets and groups, out of the way of
  // the groups that the host procedures keep
  localparam int unsigned SCRATCH_BUCKETS = 128;
  localparam int unsigned SCRATCH_GROUPS = 4;
  localparam int unsigned SCRATCH_BASE = BUCKET_COUNT - SCRATCH_BUCKETS;
  localparam int unsigned GROUP_LIMIT = GROUP_COUNT - SCRATCH_GROUPS;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic                     clk;
  logic                     rst_n;

  logic [TB_REQ_DATA_W-1:0] req_tdata;
  logic [TB_REQ_USER_W-1:0] req_tuser;
  logic                     req_tvalid;
  logic                     req_tready;
  logic [  TB_RESULT_W-1:0] res_tdata;
  logic                     res_tvalid;
  logic                     res_tready;

  logic [    TB_ADDR_W-1:0] axil_awaddr;
  logic [              2:0] axil_awprot;
  logic                     axil_awvalid;
  logic                     axil_awready;
  logic [             31:0] axil_wdata;
  logic [              3:0] axil_wstrb;
  logic                     axil_wvalid;
  logic                     axil_wready;
  logic [              1:0] axil_bresp;
  logic                     axil_bvalid;
  logic                     axil_bready;
  logic [    TB_ADDR_W-1:0] axil_araddr;
  logic [              2:0] axil_arprot;
  logic                     axil_arvalid;
  logic                     axil_arready;
  logic [             31:0] axil_rdata;
  logic [              1:0] axil_rresp;
  logic                     axil_rvalid;
  logic                     axil_rready;
  logic                     irq;

  // --------------------------------------------------------------------------
  // Clock, cycle count and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Asserted just after time zero, so that a random start state sees a real
  // reset edge. Tests release and apply it between clock edges.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  // The formatter cannot take a port list passed through a macro
  // verilog_format: off
  `define AKS_ECMP_TB_PORTS \
      .clk_i           (clk), \
      .rst_ni          (rst_n), \
      .s_req_tdata_i   (req_tdata), \
      .s_req_tuser_i   (req_tuser), \
      .s_req_tvalid_i  (req_tvalid), \
      .s_req_tready_o  (req_tready), \
      .m_res_tdata_o   (res_tdata), \
      .m_res_tvalid_o  (res_tvalid), \
      .m_res_tready_i  (res_tready), \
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
  // The netlist is the shipped build and has no parameters
  if (GROUP_COUNT != 1024 || BUCKET_COUNT != 8192) begin : g_gate_size
    $fatal(1, "the netlist is built with 1024 groups and 8192 buckets");
  end

  aks_ecmp u_dut (
      `AKS_ECMP_TB_PORTS
  );
`else
  aks_ecmp #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_dut (
      `AKS_ECMP_TB_PORTS
  );
`endif

  `undef AKS_ECMP_TB_PORTS
  // verilog_format: on

  // --------------------------------------------------------------------------
  // Bus-functional models and monitor
  // --------------------------------------------------------------------------
  aks_bfm_axis_source #(
      .DATA_W(TB_REQ_DATA_W),
      .USER_W(TB_REQ_USER_W)
  ) u_source (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_o (req_tdata),
      .tuser_o (req_tuser),
      .tvalid_o(req_tvalid),
      .tready_i(req_tready)
  );

  aks_bfm_axis_sink #(
      .DATA_W(TB_RESULT_W)
  ) u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_i (res_tdata),
      .tvalid_i(res_tvalid),
      .tready_o(res_tready)
  );

  aks_bfm_axil_host #(
      .ADDR_W(TB_ADDR_W)
  ) u_host (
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

  aks_ecmp_tb_monitor #(
      .GROUP_COUNT (GROUP_COUNT),
      .BUCKET_COUNT(BUCKET_COUNT)
  ) u_monitor (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .req_tdata_i (req_tdata),
      .req_tuser_i (req_tuser),
      .req_tvalid_i(req_tvalid),
      .req_tready_i(req_tready),
      .res_tdata_i (res_tdata),
      .res_tvalid_i(res_tvalid),
      .res_tready_i(res_tready),
      .awaddr_i    (axil_awaddr),
      .awvalid_i   (axil_awvalid),
      .awready_i   (axil_awready),
      .wdata_i     (axil_wdata),
      .wstrb_i     (axil_wstrb),
      .wvalid_i    (axil_wvalid),
      .wready_i    (axil_wready),
      .bresp_i     (axil_bresp),
      .bvalid_i    (axil_bvalid),
      .bready_i    (axil_bready),
      .araddr_i    (axil_araddr),
      .arvalid_i   (axil_arvalid),
      .arready_i   (axil_arready),
      .rdata_i     (axil_rdata),
      .rresp_i     (axil_rresp),
      .rvalid_i    (axil_rvalid),
      .rready_i    (axil_rready)
  );

  aks_ecmp_tb_feed feed = new();

  initial begin
    u_source.feed = feed;
    u_source.errors_forwarded = 1;
    u_source.record_accepted = 0;
    u_sink.errors_forwarded = 1;
    u_sink.record_received = 0;
    u_host.errors_forwarded = 1;
  end

  task automatic forward_model_errors();
    while (u_source.error_messages.size() > 0) begin
      tb_error({"request source: ", u_source.error_messages.pop_front()});
    end
    while (u_sink.error_messages.size() > 0) begin
      tb_error({"result sink: ", u_sink.error_messages.pop_front()});
    end
    while (u_host.error_messages.size() > 0) begin
      tb_error({"control host: ", u_host.error_messages.pop_front()});
    end
  endtask

  always @(u_source.error_raised or u_sink.error_raised or u_host.error_raised) begin
    forward_model_errors();
  end

  // --------------------------------------------------------------------------
  // Port checks in reset and in the sweep
  // --------------------------------------------------------------------------
  // Every valid, ready and irq_o must be low from the fall of rst_n until the
  // internal reset ends, sampled at both clock edges. s_req_tready_o must
  // stay low through the sweep, SWEEP_LENGTH more edges.
  bit              reset_window_open = 0;
  int unsigned     edges_after_release = 0;
  int unsigned     sweep_edges = 0;
  longint unsigned release_cycle = 0;
  longint unsigned reset_end_cycle = 0;

  always @(negedge rst_n) begin
    reset_window_open   = 1;
    edges_after_release = 0;
    sweep_edges         = 0;
  end

  task automatic check_reset_outputs(string edge_name);
    logic [7:0] outputs;
    outputs = {
      req_tready, res_tvalid, axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, irq
    };
    if (outputs !== 8'h0) begin
      tb_error($sformatf(
               "in reset at a %s edge (%s): s_req_tready %b, m_res_tvalid %b, AWREADY %b WREADY %b BVALID %b ARREADY %b RVALID %b, irq %b",
               edge_name,
               rst_n ? $sformatf(
                   "%0d rising edges after release", edges_after_release
               ) : "rst_n low",
               req_tready,
               res_tvalid,
               axil_awready,
               axil_wready,
               axil_bvalid,
               axil_arready,
               axil_rvalid,
               irq
               ));
    end
  endtask

  always @(posedge clk) begin
    if (reset_window_open) begin
      check_reset_outputs("rising");
      if (rst_n) begin
        edges_after_release = edges_after_release + 1;
        if (edges_after_release == 1) release_cycle = cycle;
        if (edges_after_release >= RESET_RELEASE_EDGES) begin
          reset_window_open = 0;
          reset_end_cycle   = cycle;
        end
      end
    end else if (rst_n === 1'b1 && sweep_edges < SWEEP_LENGTH) begin
      sweep_edges = sweep_edges + 1;
      if (req_tready !== 1'b0) begin
        tb_error($sformatf(
                 "s_req_tready_o is %b %0d edges after reset, inside the sweep of %0d steps",
                 req_tready,
                 sweep_edges,
                 SWEEP_LENGTH
                 ));
      end
    end
  end

  always @(negedge clk) begin
    if (reset_window_open) check_reset_outputs("falling");
  end

  // Control outputs known at every edge outside reset
  bit known_reported[string];

  function automatic void expect_known(string name, logic value);
    if ($isunknown(value) && !known_reported.exists(name)) begin
      known_reported[name] = 1;
      tb_error($sformatf("%s is unknown after reset", name));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1 && !reset_window_open) begin
      expect_known("s_req_tready_o", req_tready);
      expect_known("m_res_tvalid_o", res_tvalid);
      expect_known("s_axil_awready_o", axil_awready);
      expect_known("s_axil_wready_o", axil_wready);
      expect_known("s_axil_bvalid_o", axil_bvalid);
      expect_known("s_axil_arready_o", axil_arready);
      expect_known("s_axil_rvalid_o", axil_rvalid);
      expect_known("irq_o", irq);
      if (axil_bvalid === 1'b1) expect_known("s_axil_bresp_o", ^axil_bresp);
      if (axil_rvalid === 1'b1) expect_known("s_axil_rresp_o", ^axil_rresp);
    end
  end

  // --------------------------------------------------------------------------
  // Targets and measurements
  // --------------------------------------------------------------------------
  localparam real THROUGHPUT_TARGET = 1.0;
  localparam real THROUGHPUT_COMMANDS_TARGET = 0.99;
  localparam int unsigned LATENCY_TARGET = 16;
  localparam int unsigned LATENCY_SPECIFIED = 8;
  localparam int unsigned COMMAND_LATENCY_TARGET = 64;
  localparam real WEIGHT_ERROR_TARGET = 1.0;
  localparam real SEED_SPLIT_TARGET = 5.0;

  // Request handshakes counted from the first to the last measured request
  bit              perf_count_on = 0;
  longint unsigned perf_first_cycle = 0;
  longint unsigned perf_last_cycle = 0;
  longint unsigned perf_requests_seen = 0;

  always @(posedge clk) begin
    if (perf_count_on && req_tvalid === 1'b1 && req_tready === 1'b1) begin
      if (perf_requests_seen == 0) perf_first_cycle = cycle;
      perf_last_cycle = cycle;
      perf_requests_seen++;
    end
  end

  // Cycles in which a waiting request is refused
  bit              stall_count_on = 0;
  longint unsigned stall_cycles_seen = 0;
  longint unsigned first_stall_cycle = 0;

  always @(posedge clk) begin
    if (stall_count_on && req_tvalid === 1'b1 && req_tready !== 1'b1) begin
      if (stall_cycles_seen == 0) first_stall_cycle = cycle;
      stall_cycles_seen++;
    end
  end

  // Host locks: a command's staging writes and its COMMAND write, and a
  // status pop with its index and payload reads, each go out unbroken
  bit command_lock = 0;
  bit pop_lock = 0;

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // The tests are static methods of a class, so that each call stays a call
  // in the Verilator model instead of a copy of the task at every call site.
  string test_name;

  class aks_ecmp_tb_tests;
    `include "aks_ecmp_tb_host.svh"
    `include "aks_ecmp_tb_procedures.svh"
    `include "aks_ecmp_test_directed.svh"
    `include "aks_ecmp_test_random.svh"
    `include "aks_ecmp_test_reset.svh"
    `include "aks_ecmp_test_migration.svh"
    `include "aks_ecmp_test_perf.svh"
    `include "aks_ecmp_test_axil_reset.svh"
  endclass

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  longint unsigned watchdog_cycles = 2_000_000;
  longint unsigned stall_limit = 50_000;
  longint unsigned last_progress_cycle = 0;
  longint unsigned last_event_count = 0;

  // Progress is a request taken, a result received or an access answered
  always @(posedge clk) begin
    automatic
    longint unsigned
    events = scoreboard.requests_taken + scoreboard.results_seen +
        u_monitor.write_count + u_monitor.read_count;
    if (events != last_event_count || rst_n !== 1'b1) begin
      last_event_count <= events;
      last_progress_cycle <= cycle;
    end else if (cycle - last_progress_cycle > stall_limit) begin
      tb_error($sformatf(
               "watchdog: no request, result or control access for %0d cycles, %0d requests in flight and %0d waiting",
               stall_limit,
               scoreboard.outstanding(),
               feed.pending()
               ));
      aks_ecmp_tb_tests::finish_test();
    end
    if (cycle > watchdog_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
      aks_ecmp_tb_tests::finish_test();
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "smoke";
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
    if ($test$plusargs("NO_ISSUE_RULE")) scoreboard.issue_rule = 0;
    aks_ecmp_tb_model::check_examples();
    scoreboard.configure(GROUP_COUNT, BUCKET_COUNT);
    layout.configure(GROUP_COUNT, BUCKET_COUNT);
    tb_note($sformatf(
            "test %s, GROUP_COUNT %0d, BUCKET_COUNT %0d", test_name, GROUP_COUNT, BUCKET_COUNT));
    aks_ecmp_tb_tests::run_test(test_name);
    aks_ecmp_tb_tests::finish_test();
  end

endmodule
