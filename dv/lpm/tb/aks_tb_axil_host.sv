// ============================================================================
// aks_tb_axil_host.sv
// AXI4-Lite host with register and command tasks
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

  localparam logic [1:0] RESP_ABORTED = 2'bxx;

  // A request of the channel is waiting or in progress
  bit          write_busy;
  bit          read_busy;
  bit          poll_enable;
  int unsigned response_delay_max;
  int unsigned access_timeout = 10_000;
  int unsigned write_served;
  int unsigned read_served;

  initial begin
    awaddr_o           = '0;
    awprot_o           = '0;
    awvalid_o          = 1'b0;
    wdata_o            = '0;
    wstrb_o            = '0;
    wvalid_o           = 1'b0;
    bready_o           = 1'b0;
    araddr_o           = '0;
    arprot_o           = '0;
    arvalid_o          = 1'b0;
    rready_o           = 1'b0;
    write_busy         = 0;
    read_busy          = 0;
    poll_enable        = 0;
    response_delay_max = 3;
    write_served       = 0;
    read_served        = 0;
  end

  // --------------------------------------------------------------------------
  // Channel servers
  // --------------------------------------------------------------------------
  // A request wakes its server at once, so a call made between clock edges
  // presents its access at the next edge. A reset abandons the access in
  // progress. Each output is assigned at most once in a time step, because
  // one of the simulators commits nonblocking assignments to a variable in
  // source order rather than in the order they ran.
  initial begin : write_server
    host_request_t request;
    host_answer_t  answer;
    bit            address_done;
    bit            data_done;
    int unsigned   waited;
    forever begin
      while (aks_tb_host_api::write_requests.size() == 0) @(host_write_requested);
      request = aks_tb_host_api::write_requests[0];
      write_busy = 1;
      awaddr_o  <= request.address;
      awprot_o  <= 3'($urandom());
      wdata_o   <= request.data;
      wstrb_o   <= request.strobe;
      awvalid_o <= 1'b1;
      wvalid_o  <= 1'b1;
      address_done = 0;
      data_done = 0;
      waited = 0;
      answer.resp = RESP_ABORTED;
      answer.data = '0;
      while (!(address_done && data_done)) begin
        @(posedge clk_i);
        if (!rst_ni) break;
        if (awvalid_o && awready_i) begin
          address_done = 1;
          awvalid_o <= 1'b0;
        end
        if (wvalid_o && wready_i) begin
          data_done = 1;
          wvalid_o <= 1'b0;
        end
        if (++waited > access_timeout) break;
      end
      if (address_done && data_done) begin
        repeat ($urandom_range(response_delay_max)) @(posedge clk_i);
        bready_o <= 1'b1;
        do begin
          @(posedge clk_i);
          waited++;
        end while (!(bvalid_i && bready_o) && rst_ni && waited <= access_timeout);
        if (bvalid_i && bready_o && rst_ni) answer.resp = bresp_i;
      end
      if (!address_done) awvalid_o <= 1'b0;
      if (!data_done) wvalid_o <= 1'b0;
      bready_o <= 1'b0;
      if (waited > access_timeout) begin
        tb_error($sformatf("control write of 0x%03h got no response", request.address));
      end
      void'(aks_tb_host_api::write_requests.pop_front());
      aks_tb_host_api::write_answers[write_served++] = answer;
      write_busy = aks_tb_host_api::write_requests.size() > 0;
      ->host_write_answered;
    end
  end

  initial begin : read_server
    host_request_t request;
    host_answer_t  answer;
    bit            address_done;
    int unsigned   waited;
    forever begin
      while (aks_tb_host_api::read_requests.size() == 0) @(host_read_requested);
      request   = aks_tb_host_api::read_requests[0];
      read_busy = 1;
      araddr_o  <= request.address;
      arprot_o  <= 3'($urandom());
      arvalid_o <= 1'b1;
      address_done = 0;
      waited = 0;
      answer.resp = RESP_ABORTED;
      answer.data = 'x;
      while (!address_done) begin
        @(posedge clk_i);
        if (!rst_ni) break;
        if (arvalid_o && arready_i) begin
          address_done = 1;
          arvalid_o <= 1'b0;
        end
        if (++waited > access_timeout) break;
      end
      if (address_done) begin
        repeat ($urandom_range(response_delay_max)) @(posedge clk_i);
        rready_o <= 1'b1;
        do begin
          @(posedge clk_i);
          waited++;
        end while (!(rvalid_i && rready_o) && rst_ni && waited <= access_timeout);
        if (rvalid_i && rready_o && rst_ni) begin
          answer.resp = rresp_i;
          answer.data = rdata_i;
        end
      end
      if (!address_done) arvalid_o <= 1'b0;
      rready_o <= 1'b0;
      if (waited > access_timeout) begin
        tb_error($sformatf("control read of 0x%03h got no response", request.address));
      end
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

  // verilog_format: off
  // --------------------------------------------------------------------------
  // Control-port rules on the block's side
  // --------------------------------------------------------------------------
  property held_until_taken(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  b_stable :
  assert property (held_until_taken(bvalid_i, bready_o, bresp_i))
  else tb_error("control B dropped or changed before BREADY");

  r_stable :
  assert property (held_until_taken(rvalid_i, rready_o, {rdata_i, rresp_i}))
  else tb_error("control R dropped or changed before RREADY");

  b_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> write_busy)
  else tb_error("control B without a write");

  r_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> read_busy)
  else tb_error("control R without a read");

  // verilog_format: on

endmodule
