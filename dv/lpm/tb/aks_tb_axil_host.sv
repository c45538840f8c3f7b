// ============================================================================
// aks_tb_axil_host.sv
// Control-port host with register and command tasks
// ============================================================================

module aks_tb_axil_host
  import aks_lpm_pkg::*;
  import aks_tb_pkg::*;
(
    input  logic                  clk_i,
    input  logic                  rst_ni,
    output logic [REG_ADDR_W-1:0] awaddr_o,
    output logic [           2:0] awprot_o,
    output logic                  awvalid_o,
    input  logic                  awready_i,
    output logic [          31:0] wdata_o,
    output logic [           3:0] wstrb_o,
    output logic                  wvalid_o,
    input  logic                  wready_i,
    input  logic [           1:0] bresp_i,
    input  logic                  bvalid_i,
    output logic                  bready_o,
    output logic [REG_ADDR_W-1:0] araddr_o,
    output logic [           2:0] arprot_o,
    output logic                  arvalid_o,
    input  logic                  arready_i,
    input  logic [          31:0] rdata_i,
    input  logic [           1:0] rresp_i,
    input  logic                  rvalid_i,
    output logic                  rready_o
);

  aks_bfm_axil_host #(
      .ADDR_W(REG_ADDR_W)
  ) u_bfm (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .awaddr_o (awaddr_o),
      .awprot_o (awprot_o),
      .awvalid_o(awvalid_o),
      .awready_i(awready_i),
      .wdata_o  (wdata_o),
      .wstrb_o  (wstrb_o),
      .wvalid_o (wvalid_o),
      .wready_i (wready_i),
      .bresp_i  (bresp_i),
      .bvalid_i (bvalid_i),
      .bready_o (bready_o),
      .araddr_o (araddr_o),
      .arprot_o (arprot_o),
      .arvalid_o(arvalid_o),
      .arready_i(arready_i),
      .rdata_i  (rdata_i),
      .rresp_i  (rresp_i),
      .rvalid_i (rvalid_i),
      .rready_o (rready_o)
  );

  // A request of the channel is waiting or in progress
  bit          write_busy;
  bit          read_busy;
  bit          poll_enable;
  int unsigned write_served;
  int unsigned read_served;

  initial begin
    write_busy   = 0;
    read_busy    = 0;
    poll_enable  = 0;
    write_served = 0;
    read_served  = 0;
    u_bfm.errors_forwarded = 1;
  end

  always @(u_bfm.error_raised) begin
    while (u_bfm.error_messages.size() > 0) begin
      tb_error($sformatf("control port: %s", u_bfm.error_messages.pop_front()));
    end
  end

  // --------------------------------------------------------------------------
  // Channel forwarders
  // --------------------------------------------------------------------------
  // The requests of the register and command tasks wait in the queues of
  // aks_tb_host_api, and each channel takes them to the shared host in order,
  // one at a time. A request is handed on in the time step that it arrives,
  // so its access is presented at the next clock edge.
  initial begin : write_forwarder
    host_request_t request;
    host_answer_t  answer;
    forever begin
      while (aks_tb_host_api::write_requests.size() == 0) @(host_write_requested);
      request = aks_tb_host_api::write_requests[0];
      write_busy = 1;
      answer.data = '0;
      u_bfm.write(request.address, request.data, answer.resp, request.strobe);
      void'(aks_tb_host_api::write_requests.pop_front());
      aks_tb_host_api::write_answers[write_served++] = answer;
      write_busy = aks_tb_host_api::write_requests.size() > 0;
      ->host_write_answered;
    end
  end

  initial begin : read_forwarder
    host_request_t request;
    host_answer_t  answer;
    forever begin
      while (aks_tb_host_api::read_requests.size() == 0) @(host_read_requested);
      request   = aks_tb_host_api::read_requests[0];
      read_busy = 1;
      u_bfm.read(request.address, answer.data, answer.resp);
      void'(aks_tb_host_api::read_requests.pop_front());
      aks_tb_host_api::read_answers[read_served++] = answer;
      read_busy = aks_tb_host_api::read_requests.size() > 0;
      ->host_read_answered;
    end
  end

  // --------------------------------------------------------------------------
  // Tasks, kept here for callers that name the host
  // --------------------------------------------------------------------------
  task automatic write(input logic [11:0] address, input logic [31:0] data, output logic [1:0] resp,
                       input logic [3:0] strobe = 4'hF);
    aks_tb_host_api::write(address, data, resp, strobe);
  endtask

  task automatic read(input logic [11:0] address, output logic [31:0] data,
                      output logic [1:0] resp);
    aks_tb_host_api::read(address, data, resp);
  endtask

  task automatic write_ok(input logic [11:0] address, input logic [31:0] data);
    aks_tb_host_api::write_ok(address, data);
  endtask

  task automatic read_ok(input logic [11:0] address, output logic [31:0] data);
    aks_tb_host_api::read_ok(address, data);
  endtask

  task automatic expect_register(input logic [11:0] address, input logic [31:0] expected,
                                 input string name);
    aks_tb_host_api::expect_register(address, expected, name);
  endtask

  task automatic wait_alloc_ready(input int unsigned limit = 5_000);
    aks_tb_host_api::wait_alloc_ready(limit);
  endtask

  task automatic read_group_snapshot(output logic [31:0] free, output logic [31:0] allocated,
                                     output logic [31:0] quarantined);
    aks_tb_host_api::read_group_snapshot(free, allocated, quarantined);
  endtask

  task automatic push_command(input command_t command);
    aks_tb_host_api::push_command(command);
  endtask

  task automatic add_route(input route_t route);
    aks_tb_host_api::add_route(route);
  endtask

  task automatic delete_route(input logic [3:0] vrf, input logic [31:0] prefix,
                              input int unsigned length);
    aks_tb_host_api::delete_route(vrf, prefix, length);
  endtask

  task automatic wait_commands(input int unsigned limit = 200_000);
    aks_tb_host_api::wait_commands(limit);
  endtask

  // Status pops run beside the test while commands are outstanding
  task automatic poll_statuses();
    logic [31:0] data;
    forever begin
      if (poll_enable && model.outstanding() > 0 && rst_ni) begin
        read_ok(REG_STATUS_POP, data);
        if (data[31]) model.complete(data[15:0], cmd_status_e'(data[26:24]));
        else repeat (8) @(posedge clk_i);
      end else begin
        repeat (4) @(posedge clk_i);
      end
    end
  endtask

endmodule
