// ============================================================================
// aks_acl_tb.sv
// Top-level testbench of Aksu-ACL
// ============================================================================

module aks_acl_tb;

  import aks_acl_pkg::*;
  import aks_acl_tb_pkg::*;

  // --------------------------------------------------------------------------
  // Build
  // --------------------------------------------------------------------------
`ifdef AKS_TB_ENTRY_COUNT
  localparam int unsigned ENTRY_COUNT = `AKS_TB_ENTRY_COUNT;
`else
  localparam int unsigned ENTRY_COUNT = 512;
`endif
`ifdef AKS_TB_BANK_COUNT
  localparam int unsigned BANK_COUNT = `AKS_TB_BANK_COUNT;
`else
  localparam int unsigned BANK_COUNT = 4;
`endif
  localparam int unsigned BANK_SIZE = ENTRY_COUNT / BANK_COUNT;

  // The internal reset ends on the second rising edge after rst_ni rises
  localparam int unsigned RESET_RELEASE_EDGES = 2;

  // --------------------------------------------------------------------------
  // Signals
  // --------------------------------------------------------------------------
  logic                  clk;
  logic                  rst_n;

  logic [KEY_DATA_W-1:0] key_tdata;
  logic [KEY_USER_W-1:0] key_tuser;
  logic                  key_tvalid;
  logic                  key_tready;
  logic [  RESULT_W-1:0] res_tdata;
  logic                  res_tvalid;
  logic                  res_tready;

  logic [REG_ADDR_W-1:0] axil_awaddr;
  logic [           2:0] axil_awprot;
  logic                  axil_awvalid;
  logic                  axil_awready;
  logic [          31:0] axil_wdata;
  logic [           3:0] axil_wstrb;
  logic                  axil_wvalid;
  logic                  axil_wready;
  logic [           1:0] axil_bresp;
  logic                  axil_bvalid;
  logic                  axil_bready;
  logic [REG_ADDR_W-1:0] axil_araddr;
  logic [           2:0] axil_arprot;
  logic                  axil_arvalid;
  logic                  axil_arready;
  logic [          31:0] axil_rdata;
  logic [           1:0] axil_rresp;
  logic                  axil_rvalid;
  logic                  axil_rready;
  logic                  irq;

  // --------------------------------------------------------------------------
  // Clock, cycle count and reset
  // --------------------------------------------------------------------------
  initial begin
    clk = 1'b0;
    forever #2 clk = ~clk;
  end

  always @(posedge clk) cycle <= cycle + 1;

  // Asserted just after time zero, so that a random start state sees a real
  // reset edge; tests release and apply it between clock edges
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Design under test
  // --------------------------------------------------------------------------
  `define AKS_ACL_TB_PORTS \
      .clk_i           (clk), \
      .rst_ni          (rst_n), \
      .s_key_tdata_i   (key_tdata), \
      .s_key_tuser_i   (key_tuser), \
      .s_key_tvalid_i  (key_tvalid), \
      .s_key_tready_o  (key_tready), \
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
  if (ENTRY_COUNT != 512 || BANK_COUNT != 4) begin : g_gate_size
    $fatal(1, "the netlist is built with 512 entries in 4 banks");
  end

  aks_acl u_dut (
      `AKS_ACL_TB_PORTS
  );
`else
  aks_acl #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_dut (
      `AKS_ACL_TB_PORTS
  );
`endif

  `undef AKS_ACL_TB_PORTS

  // --------------------------------------------------------------------------
  // Bus-functional models and monitor
  // --------------------------------------------------------------------------
  aks_bfm_axis_source #(
      .DATA_W(KEY_DATA_W),
      .USER_W(KEY_USER_W)
  ) u_source (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_o (key_tdata),
      .tuser_o (key_tuser),
      .tvalid_o(key_tvalid),
      .tready_i(key_tready)
  );

  aks_bfm_axis_sink #(
      .DATA_W(RESULT_W)
  ) u_sink (
      .clk_i   (clk),
      .rst_ni  (rst_n),
      .tdata_i (res_tdata),
      .tvalid_i(res_tvalid),
      .tready_o(res_tready)
  );

  aks_bfm_axil_host #(
      .ADDR_W(REG_ADDR_W)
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

  aks_acl_tb_monitor #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_monitor (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .key_tdata_i (key_tdata),
      .key_tuser_i (key_tuser),
      .key_tvalid_i(key_tvalid),
      .key_tready_i(key_tready),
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

  aks_acl_tb_feed feed = new();

  initial begin
    u_source.feed = feed;
    u_source.errors_forwarded = 1;
    u_sink.errors_forwarded = 1;
    u_host.errors_forwarded = 1;
  end

  task automatic forward_model_errors();
    while (u_source.error_messages.size() > 0) begin
      tb_error({"key source: ", u_source.error_messages.pop_front()});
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
  // Port checks in and after reset
  // --------------------------------------------------------------------------
  // Every valid, ready and irq_o must be low from the fall of rst_n until the
  // internal reset ends, sampled at both clock edges. s_key_tready_o must stay
  // low through the counter clear, at least ENTRY_COUNT more edges.
  bit              reset_window_open = 0;
  int unsigned     edges_after_release = 0;
  int unsigned     clear_edges = 0;
  longint unsigned reset_samples = 0;
  longint unsigned release_cycle = 0;

  always @(negedge rst_n) begin
    reset_window_open   = 1;
    edges_after_release = 0;
    clear_edges         = 0;
  end

  task automatic check_reset_outputs(string edge_name);
    logic [7:0] outputs;
    outputs = {
      key_tready, res_tvalid, axil_awready, axil_wready, axil_bvalid, axil_arready, axil_rvalid, irq
    };
    reset_samples++;
    if (outputs !== 8'h0) begin
      tb_error($sformatf(
               "in reset at a %s edge (%s): s_key_tready %b, m_res_tvalid %b, AWREADY %b WREADY %b BVALID %b ARREADY %b RVALID %b, irq %b",
               edge_name,
               rst_n ? $sformatf(
                   "%0d rising edges after release", edges_after_release
               ) : "rst_n low",
               key_tready,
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
        if (edges_after_release >= RESET_RELEASE_EDGES) reset_window_open = 0;
      end
    end else if (rst_n === 1'b1 && clear_edges < ENTRY_COUNT) begin
      clear_edges = clear_edges + 1;
      if (key_tready !== 1'b0) begin
        tb_error($sformatf(
                 "s_key_tready_o is %b %0d edges after reset, inside the counter clear of %0d rows",
                 key_tready,
                 clear_edges,
                 ENTRY_COUNT
                 ));
      end
    end
  end

  always @(negedge clk) begin
    if (reset_window_open) check_reset_outputs("falling");
  end

  // Control outputs known at every edge outside reset
  bit              known_reported[string];
  longint unsigned known_edges = 0;

  function automatic void expect_known(string name, logic value);
    if ($isunknown(value) && !known_reported.exists(name)) begin
      known_reported[name] = 1;
      tb_error($sformatf("%s is unknown after reset", name));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n === 1'b1 && !reset_window_open) begin
      expect_known("s_key_tready_o", key_tready);
      expect_known("m_res_tvalid_o", res_tvalid);
      expect_known("s_axil_awready_o", axil_awready);
      expect_known("s_axil_wready_o", axil_wready);
      expect_known("s_axil_bvalid_o", axil_bvalid);
      expect_known("s_axil_arready_o", axil_arready);
      expect_known("s_axil_rvalid_o", axil_rvalid);
      expect_known("irq_o", irq);
      if (axil_bvalid === 1'b1) expect_known("s_axil_bresp_o", ^axil_bresp);
      if (axil_rvalid === 1'b1) expect_known("s_axil_rresp_o", ^axil_rresp);
      known_edges <= known_edges + 1;
    end
  end

  result_reserved_zero :
  assert property (@(posedge clk) disable iff (!rst_n) res_tvalid |-> res_tdata[46:42] == '0)
  else tb_error($sformatf("result 0x%016h has reserved bits set", res_tdata));

  result_miss_entry_zero :
  assert property (@(posedge clk) disable iff (!rst_n) res_tvalid && !res_tdata[47] |->
                   res_tdata[41:32] == '0)
  else tb_error($sformatf("miss result 0x%016h has a nonzero entry", res_tdata));

  // --------------------------------------------------------------------------
  // Targets and measurements
  // --------------------------------------------------------------------------
  localparam real THROUGHPUT_TARGET = 1.0;
  localparam real THROUGHPUT_COMMANDS_TARGET = 0.99;
  localparam int unsigned LATENCY_TARGET = 16;
  localparam int unsigned COMMAND_LATENCY_TARGET = 64;
  localparam int unsigned FLOW_COUNT = 32;

  localparam logic [31:0] ADDRESS_POOL[4] = '{
      32'h0A01_0000,
      32'h0A01_8000,
      32'hC0A8_1000,
      32'h6440_0000
  };
  localparam logic [15:0] PORT_POOL[4] = '{16'd22, 16'd53, 16'd443, 16'd8080};

  // The control port must take an access held from the first cycle after
  // rst_ni rises no later than two cycles after the internal reset ends
  bit              probe_armed;
  longint unsigned probe_cycle;

  always @(posedge clk) begin
    if (probe_armed && rst_n === 1'b1 &&
        ((axil_arvalid && axil_arready) || (axil_awvalid && axil_awready))) begin
      probe_cycle = cycle;
      probe_armed = 0;
    end
  end

  // Key handshakes counted from the first to the last of the measured keys
  bit              perf_stream_on;
  longint unsigned perf_first_cycle;
  longint unsigned perf_last_cycle;
  longint unsigned perf_keys_seen;

  always @(posedge clk) begin
    if (perf_stream_on && key_tvalid === 1'b1 && key_tready === 1'b1) begin
      if (perf_keys_seen == 0) perf_first_cycle = cycle;
      perf_last_cycle = cycle;
      perf_keys_seen++;
    end
  end

  // Cycles in which a waiting key is refused, with the result stream ready
  bit              stall_count_on;
  longint unsigned stall_cycles_seen;
  longint unsigned first_stall_cycle;

  always @(posedge clk) begin
    if (stall_count_on && key_tvalid === 1'b1 && key_tready !== 1'b1) begin
      if (stall_cycles_seen == 0) first_stall_cycle = cycle;
      stall_cycles_seen++;
    end
  end

  // --------------------------------------------------------------------------
  // Tests
  // --------------------------------------------------------------------------
  // The tests are static methods of a class, so that each call stays a call
  // in the Verilator model instead of a copy of the task at every call site.
  string test_name;

  class aks_acl_tb_tests;
    `include "aks_acl_tb_host.svh"
    `include "aks_acl_test_directed.svh"
    `include "aks_acl_test_counters.svh"
    `include "aks_acl_test_commands.svh"
    `include "aks_acl_test_registers.svh"
    `include "aks_acl_test_random.svh"
    `include "aks_acl_test_reset.svh"
    `include "aks_acl_test_race.svh"
    `include "aks_acl_test_cover.svh"
    `include "aks_acl_test_perf.svh"
    `include "aks_acl_test_gate.svh"
    `include "aks_acl_test_axil.svh"
    `include "aks_acl_test_axil_reset.svh"
  endclass

  // --------------------------------------------------------------------------
  // Watchdog
  // --------------------------------------------------------------------------
  longint unsigned watchdog_cycles = 400_000;
  longint unsigned stall_cycles = 20_000;
  longint unsigned last_progress_cycle = 0;
  longint unsigned last_event_count = 0;
  bit              stall_allowed = 0;

  // Progress is a key taken or a result received while keys are waiting
  always @(posedge clk) begin
    automatic longint unsigned events = scoreboard.keys_taken + scoreboard.results_seen;
    automatic bit waiting = feed.pending() > 0 || scoreboard.outstanding() > 0;
    if (events != last_event_count || !waiting || stall_allowed || rst_n !== 1'b1) begin
      last_event_count <= events;
      last_progress_cycle <= cycle;
    end else if (cycle - last_progress_cycle > stall_cycles) begin
      tb_error($sformatf(
               "watchdog: %0d keys in flight and %0d waiting, no progress for %0d cycles",
               scoreboard.outstanding(),
               feed.pending(),
               stall_cycles
               ));
      aks_acl_tb_tests::finish_test();
    end
    if (cycle > watchdog_cycles) begin
      tb_error($sformatf("watchdog: test still running after %0d cycles", watchdog_cycles));
      aks_acl_tb_tests::finish_test();
    end
  end

  initial begin
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "empty_table";
    void'($value$plusargs("WATCHDOG=%d", watchdog_cycles));
    void'($value$plusargs("ERROR_LIMIT=%d", error_limit));
    scoreboard.configure(ENTRY_COUNT);
    tb_note($sformatf("test %s, ENTRY_COUNT %0d, BANK_COUNT %0d", test_name, ENTRY_COUNT, BANK_COUNT
            ));
    aks_acl_tb_tests::run_test(test_name);
    aks_acl_tb_tests::finish_test();
  end

endmodule
