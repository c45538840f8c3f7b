// ============================================================================
// aks_bfm_axil_host.sv
// AXI4-Lite host with read and write tasks
// ============================================================================

module aks_bfm_axil_host #(
    parameter int unsigned ADDR_W = 12
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    output logic [ADDR_W-1:0] awaddr_o,
    output logic [       2:0] awprot_o,
    output logic              awvalid_o,
    input  logic              awready_i,
    output logic [      31:0] wdata_o,
    output logic [       3:0] wstrb_o,
    output logic              wvalid_o,
    input  logic              wready_i,
    input  logic [       1:0] bresp_i,
    input  logic              bvalid_i,
    output logic              bready_o,
    output logic [ADDR_W-1:0] araddr_o,
    output logic [       2:0] arprot_o,
    output logic              arvalid_o,
    input  logic              arready_i,
    input  logic [      31:0] rdata_i,
    input  logic [       1:0] rresp_i,
    input  logic              rvalid_i,
    output logic              rready_o
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_ABORTED = 2'bxx;

  typedef struct {
    logic [ADDR_W-1:0] address;
    logic [31:0]       data;
    logic [3:0]        strobe;
  } request_t;

  typedef struct {
    logic [31:0] data;
    logic [1:0]  resp;
  } answer_t;

  // --------------------------------------------------------------------------
  // Settings and state
  // --------------------------------------------------------------------------
  int unsigned response_delay_max = 3;
  int unsigned access_timeout = 10_000;
  bit          errors_forwarded = 0;

  // A request of the channel is waiting or in progress
  bit          write_busy = 0;
  bit          read_busy = 0;

  int unsigned write_served = 0;
  int unsigned read_served = 0;
  int unsigned write_abandoned = 0;
  int unsigned read_abandoned = 0;
  int unsigned error_count = 0;
  string       error_messages          [$];
  event        error_raised;

  request_t    write_requests          [$];
  request_t    read_requests           [$];
  answer_t     write_answers           [int unsigned];
  answer_t     read_answers            [int unsigned];
  int unsigned write_tickets = 0;
  int unsigned read_tickets = 0;
  event        write_requested;
  event        write_answered;
  event        read_requested;
  event        read_answered;

  function automatic void report(input string message);
    error_count++;
    if (errors_forwarded) begin
      error_messages.push_back(message);
      ->error_raised;
    end else begin
      $error("%m: %s", message);
    end
  endfunction

  initial begin
    awaddr_o  = '0;
    awprot_o  = '0;
    awvalid_o = 1'b0;
    wdata_o   = '0;
    wstrb_o   = '0;
    wvalid_o  = 1'b0;
    bready_o  = 1'b0;
    araddr_o  = '0;
    arprot_o  = '0;
    arvalid_o = 1'b0;
    rready_o  = 1'b0;
  end

  // --------------------------------------------------------------------------
  // Accesses
  // --------------------------------------------------------------------------
  // Accesses of one channel are served in call order, one at a time. An
  // access abandoned by a reset or the time-out returns response 2'bxx, which
  // a two-state simulator reads as OKAY, so it is also counted.
  task automatic write(input logic [ADDR_W-1:0] address, input logic [31:0] data,
                       output logic [1:0] resp, input logic [3:0] strobe = 4'hF);
    int unsigned ticket;
    ticket = write_tickets++;
    write_requests.push_back('{address, data, strobe});
    ->write_requested;
    while (!write_answers.exists(ticket)) @(write_answered);
    resp = write_answers[ticket].resp;
    write_answers.delete(ticket);
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, output logic [31:0] data,
                      output logic [1:0] resp);
    int unsigned ticket;
    ticket = read_tickets++;
    read_requests.push_back('{address, 32'h0, 4'h0});
    ->read_requested;
    while (!read_answers.exists(ticket)) @(read_answered);
    data = read_answers[ticket].data;
    resp = read_answers[ticket].resp;
    read_answers.delete(ticket);
  endtask

  task automatic write_ok(input logic [ADDR_W-1:0] address, input logic [31:0] data);
    logic [1:0] resp;
    write(address, data, resp);
    if (resp !== RESP_OKAY) begin
      report($sformatf("write of 0x%08h to 0x%0h got response %b", data, address, resp));
    end
  endtask

  task automatic read_ok(input logic [ADDR_W-1:0] address, output logic [31:0] data);
    logic [1:0] resp;
    read(address, data, resp);
    if (resp !== RESP_OKAY) report($sformatf("read of 0x%0h got response %b", address, resp));
  endtask

  // --------------------------------------------------------------------------
  // Channel servers
  // --------------------------------------------------------------------------
  // A request wakes its server at once, so a call made between clock edges
  // presents its access at the next edge. Each output is assigned at most
  // once in a time step, because one of the simulators commits nonblocking
  // assignments to a variable in source order rather than in the order they
  // ran.
  initial begin : write_server
    request_t    request;
    answer_t     answer;
    bit          address_done;
    bit          data_done;
    int unsigned waited;
    int unsigned delay;
    bit          completed;
    forever begin
      while (write_requests.size() == 0) @(write_requested);
      request = write_requests[0];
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
      completed = 0;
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
        delay = $urandom_range(response_delay_max);
        repeat (delay) begin
          @(posedge clk_i);
          if (!rst_ni) break;
        end
      end
      if (address_done && data_done && rst_ni) begin
        bready_o <= 1'b1;
        do begin
          @(posedge clk_i);
          waited++;
        end while (!(bvalid_i && bready_o) && rst_ni && waited <= access_timeout);
        if (bvalid_i && bready_o && rst_ni) begin
          answer.resp = bresp_i;
          completed   = 1;
        end
      end
      if (!address_done) awvalid_o <= 1'b0;
      if (!data_done) wvalid_o <= 1'b0;
      bready_o <= 1'b0;
      if (waited > access_timeout) begin
        report($sformatf("write of 0x%0h got no response", request.address));
      end
      if (!completed) write_abandoned++;
      void'(write_requests.pop_front());
      write_answers[write_served++] = answer;
      write_busy = write_requests.size() > 0;
      ->write_answered;
    end
  end

  initial begin : read_server
    request_t    request;
    answer_t     answer;
    bit          address_done;
    int unsigned waited;
    int unsigned delay;
    bit          completed;
    forever begin
      while (read_requests.size() == 0) @(read_requested);
      request   = read_requests[0];
      read_busy = 1;
      araddr_o  <= request.address;
      arprot_o  <= 3'($urandom());
      arvalid_o <= 1'b1;
      address_done = 0;
      waited = 0;
      completed = 0;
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
        delay = $urandom_range(response_delay_max);
        repeat (delay) begin
          @(posedge clk_i);
          if (!rst_ni) break;
        end
      end
      if (address_done && rst_ni) begin
        rready_o <= 1'b1;
        do begin
          @(posedge clk_i);
          waited++;
        end while (!(rvalid_i && rready_o) && rst_ni && waited <= access_timeout);
        if (rvalid_i && rready_o && rst_ni) begin
          completed   = 1;
          answer.resp = rresp_i;
          answer.data = rdata_i;
        end
      end
      if (!address_done) arvalid_o <= 1'b0;
      rready_o <= 1'b0;
      if (waited > access_timeout) begin
        report($sformatf("read of 0x%0h got no response", request.address));
      end
      if (!completed) read_abandoned++;
      void'(read_requests.pop_front());
      read_answers[read_served++] = answer;
      read_busy = read_requests.size() > 0;
      ->read_answered;
    end
  end

  // verilog_format: off
  // --------------------------------------------------------------------------
  // Checks on the block's side
  // --------------------------------------------------------------------------
  property held_until_taken(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  b_stable :
  assert property (held_until_taken(bvalid_i, bready_o, bresp_i))
  else report("B dropped or changed before BREADY");

  r_stable :
  assert property (held_until_taken(rvalid_i, rready_o, {rdata_i, rresp_i}))
  else report("R dropped or changed before RREADY");

  b_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) bvalid_i |-> write_busy)
  else report("B without a write");

  r_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rvalid_i |-> read_busy)
  else report("R without a read");

  // verilog_format: on

endmodule
