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
  localparam logic [1:0] RESP_SLVERR = 2'b10;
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

  typedef struct {
    request_t    request;
    logic [2:0]  prot;
    int unsigned address_wait;
    int unsigned data_wait;
    int unsigned response_wait;
    bit          address_done;
    bit          data_done;
  } flight_t;

  // --------------------------------------------------------------------------
  // Settings and state
  // --------------------------------------------------------------------------
  int unsigned response_delay_min = 0;
  int unsigned response_delay_max = 3;
  int unsigned access_timeout = 10_000;
  bit          errors_forwarded = 0;

  // Random timing per transfer, off by default. Change random_timing only
  // while both channels are idle.
  bit          random_timing = 0;
  int unsigned skew_max = 6;
  int unsigned ready_delay_min = 0;
  int unsigned ready_delay_max = 12;
  int unsigned writes_in_flight_max = 2;
  int unsigned reads_in_flight_max = 2;

  // Pipelined transfers with the fixed timing, off by default. The next AW
  // and W go out as soon as the previous ones are taken, ahead of the
  // previous B, and reads run beside them, up to the in-flight limits above.
  // BREADY and RREADY rise response_delay_min to response_delay_max cycles
  // after the handshakes they wait for. Change overlap only while both
  // channels are idle.
  bit          overlap = 0;

  // A request of the channel is waiting or in progress
  bit          write_busy = 0;
  bit          read_busy = 0;

  int unsigned write_served = 0;
  int unsigned read_served = 0;
  int unsigned write_abandoned = 0;
  int unsigned read_abandoned = 0;
  int unsigned error_count = 0;
  string       error_messages           [$];
  event        error_raised;

  request_t    write_requests           [$];
  request_t    read_requests            [$];
  answer_t     write_answers            [int unsigned];
  answer_t     read_answers             [int unsigned];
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
  // Accesses of one channel are served in call order, and their responses
  // are matched to them in that order. A posted access returns a ticket at
  // once, and its response is collected with the ticket later, so that one
  // caller can keep several accesses open. An access abandoned by a reset or
  // the time-out returns response 2'bxx, which a two-state simulator reads
  // as OKAY, so it is also counted.
  task automatic write_post(input logic [ADDR_W-1:0] address, input logic [31:0] data,
                            output int unsigned ticket, input logic [3:0] strobe = 4'hF);
    ticket = write_tickets++;
    write_requests.push_back('{address, data, strobe});
    ->write_requested;
  endtask

  task automatic write_collect(input int unsigned ticket, output logic [1:0] resp);
    while (!write_answers.exists(ticket)) @(write_answered);
    resp = write_answers[ticket].resp;
    write_answers.delete(ticket);
  endtask

  task automatic read_post(input logic [ADDR_W-1:0] address, output int unsigned ticket);
    ticket = read_tickets++;
    read_requests.push_back('{address, 32'h0, 4'h0});
    ->read_requested;
  endtask

  task automatic read_collect(input int unsigned ticket, output logic [31:0] data,
                              output logic [1:0] resp);
    while (!read_answers.exists(ticket)) @(read_answered);
    data = read_answers[ticket].data;
    resp = read_answers[ticket].resp;
    read_answers.delete(ticket);
  endtask

  task automatic write(input logic [ADDR_W-1:0] address, input logic [31:0] data,
                       output logic [1:0] resp, input logic [3:0] strobe = 4'hF);
    int unsigned ticket;
    write_post(address, data, ticket, strobe);
    write_collect(ticket, resp);
  endtask

  task automatic read(input logic [ADDR_W-1:0] address, output logic [31:0] data,
                      output logic [1:0] resp);
    int unsigned ticket;
    read_post(address, ticket);
    read_collect(ticket, data, resp);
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
      while (write_requests.size() == 0 || random_timing || overlap) begin
        if (random_timing || overlap) start_engines();
        @(write_requested);
      end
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
        delay = response_delay_min + $urandom_range(response_delay_max - response_delay_min);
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
      while (read_requests.size() == 0 || random_timing || overlap) begin
        if (random_timing || overlap) start_engines();
        @(read_requested);
      end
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
        delay = response_delay_min + $urandom_range(response_delay_max - response_delay_min);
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

  // --------------------------------------------------------------------------
  // Channel engines for random timing and overlap
  // --------------------------------------------------------------------------
  // Each engine runs the whole of its direction one edge at a time, so that
  // every output is assigned once per edge. Up to writes_in_flight_max
  // writes and reads_in_flight_max reads are on the bus at once, so a second
  // AW and W can meet a held B. With random timing a write's AW and W rise
  // apart by up to skew_max cycles in either order, and each ready rises a
  // random delay after the handshakes it waits for. With overlap alone they
  // rise together. Requests made in reset wait until rst_ni is high, and a
  // reset abandons every transfer on the bus.
  function automatic int unsigned ready_delay();
    if (!random_timing)
      return response_delay_min + $urandom_range(response_delay_max - response_delay_min);
    return $urandom_range(ready_delay_max, ready_delay_min);
  endfunction

  function automatic int unsigned address_skew();
    return random_timing ? $urandom_range(skew_max) : 0;
  endfunction

  function automatic int signed write_skew();
    if (!random_timing) return 0;
    return int'($urandom_range(2 * skew_max)) - int'(skew_max);
  endfunction

  function automatic void answer_write(logic [1:0] resp, bit completed);
    answer_t answer;
    answer.resp = resp;
    answer.data = '0;
    if (!completed) write_abandoned++;
    write_answers[write_served++] = answer;
    ->write_answered;
  endfunction

  function automatic void answer_read(logic [31:0] data, logic [1:0] resp, bit completed);
    answer_t answer;
    answer.resp = resp;
    answer.data = data;
    if (!completed) read_abandoned++;
    read_answers[read_served++] = answer;
    ->read_answered;
  endfunction

  function automatic int first_open(flight_t flights[$], bit data_channel);
    foreach (flights[slot]) begin
      if (!(data_channel ? flights[slot].data_done : flights[slot].address_done)) return slot;
    end
    return -1;
  endfunction

  task automatic run_write_engine();
    flight_t     flights      [$];
    flight_t     flight;
    int          address_slot;
    int          data_slot;
    int          skew;
    int unsigned quiet_edges;
    quiet_edges = 0;
    forever begin
      @(posedge clk_i);
      if (!random_timing && !overlap && flights.size() == 0) continue;

      // Reset
      if (!rst_ni) begin
        while (flights.size() > 0) begin
          void'(flights.pop_front());
          answer_write(RESP_ABORTED, 0);
        end
        awvalid_o <= 1'b0;
        wvalid_o  <= 1'b0;
        bready_o  <= 1'b0;
        quiet_edges = 0;
        write_busy  = write_requests.size() > 0;
        continue;
      end

      // Handshakes at this edge
      quiet_edges++;
      address_slot = first_open(flights, 0);
      data_slot = first_open(flights, 1);
      if (address_slot >= 0 && awvalid_o && awready_i) begin
        flights[address_slot].address_done = 1;
        quiet_edges = 0;
      end
      if (data_slot >= 0 && wvalid_o && wready_i) begin
        flights[data_slot].data_done = 1;
        quiet_edges = 0;
      end
      if (flights.size() > 0 && bready_o && bvalid_i) begin
        void'(flights.pop_front());
        answer_write(bresp_i, 1);
        quiet_edges = 0;
      end
      if (flights.size() > 0 && quiet_edges > access_timeout) begin
        report($sformatf("write of 0x%0h got no response", flights[0].request.address));
        while (flights.size() > 0) begin
          void'(flights.pop_front());
          answer_write(RESP_ABORTED, 0);
        end
        quiet_edges = 0;
      end

      // New writes
      while ((random_timing || overlap) && write_requests.size() > 0 &&
             flights.size() < writes_in_flight_max) begin
        flight.request = write_requests.pop_front();
        flight.prot = 3'($urandom());
        skew = write_skew();
        flight.address_wait = skew > 0 ? skew : 0;
        flight.data_wait = skew < 0 ? -skew : 0;
        flight.response_wait = ready_delay();
        flight.address_done = 0;
        flight.data_done = 0;
        flights.push_back(flight);
      end

      // Outputs for the next cycle
      address_slot = first_open(flights, 0);
      data_slot = first_open(flights, 1);
      if (address_slot >= 0 && flights[address_slot].address_wait == 0) begin
        awaddr_o  <= flights[address_slot].request.address;
        awprot_o  <= flights[address_slot].prot;
        awvalid_o <= 1'b1;
      end else begin
        if (address_slot >= 0) flights[address_slot].address_wait--;
        awvalid_o <= 1'b0;
      end
      if (data_slot >= 0 && flights[data_slot].data_wait == 0) begin
        wdata_o  <= flights[data_slot].request.data;
        wstrb_o  <= flights[data_slot].request.strobe;
        wvalid_o <= 1'b1;
      end else begin
        if (data_slot >= 0) flights[data_slot].data_wait--;
        wvalid_o <= 1'b0;
      end
      if (flights.size() > 0 && flights[0].address_done && flights[0].data_done) begin
        if (flights[0].response_wait == 0) begin
          bready_o <= 1'b1;
        end else begin
          flights[0].response_wait--;
          bready_o <= 1'b0;
        end
      end else begin
        bready_o <= 1'b0;
      end
      write_busy = write_requests.size() > 0 || flights.size() > 0;
    end
  endtask

  task automatic run_read_engine();
    flight_t     flights      [$];
    flight_t     flight;
    int          address_slot;
    int unsigned quiet_edges;
    quiet_edges = 0;
    forever begin
      @(posedge clk_i);
      if (!random_timing && !overlap && flights.size() == 0) continue;

      // Reset
      if (!rst_ni) begin
        while (flights.size() > 0) begin
          void'(flights.pop_front());
          answer_read('x, RESP_ABORTED, 0);
        end
        arvalid_o <= 1'b0;
        rready_o  <= 1'b0;
        quiet_edges = 0;
        read_busy   = read_requests.size() > 0;
        continue;
      end

      // Handshakes at this edge
      quiet_edges++;
      address_slot = first_open(flights, 0);
      if (address_slot >= 0 && arvalid_o && arready_i) begin
        flights[address_slot].address_done = 1;
        quiet_edges = 0;
      end
      if (flights.size() > 0 && rready_o && rvalid_i) begin
        void'(flights.pop_front());
        answer_read(rdata_i, rresp_i, 1);
        quiet_edges = 0;
      end
      if (flights.size() > 0 && quiet_edges > access_timeout) begin
        report($sformatf("read of 0x%0h got no response", flights[0].request.address));
        while (flights.size() > 0) begin
          void'(flights.pop_front());
          answer_read('x, RESP_ABORTED, 0);
        end
        quiet_edges = 0;
      end

      // New reads
      while ((random_timing || overlap) && read_requests.size() > 0 &&
             flights.size() < reads_in_flight_max) begin
        flight.request = read_requests.pop_front();
        flight.prot = 3'($urandom());
        flight.address_wait = address_skew();
        flight.data_wait = 0;
        flight.response_wait = ready_delay();
        flight.address_done = 0;
        flight.data_done = 1;
        flights.push_back(flight);
      end

      // Outputs for the next cycle
      address_slot = first_open(flights, 0);
      if (address_slot >= 0 && flights[address_slot].address_wait == 0) begin
        araddr_o  <= flights[address_slot].request.address;
        arprot_o  <= flights[address_slot].prot;
        arvalid_o <= 1'b1;
      end else begin
        if (address_slot >= 0) flights[address_slot].address_wait--;
        arvalid_o <= 1'b0;
      end
      if (flights.size() > 0 && flights[0].address_done) begin
        if (flights[0].response_wait == 0) begin
          rready_o <= 1'b1;
        end else begin
          flights[0].response_wait--;
          rready_o <= 1'b0;
        end
      end else begin
        rready_o <= 1'b0;
      end
      read_busy = read_requests.size() > 0 || flights.size() > 0;
    end
  endtask

  // The engines are forked on first use rather than started as initial
  // blocks. Extra processes change Verilator's random sequences, and a
  // testbench that never sets random_timing or overlap must run exactly as
  // before.
  bit engines_started = 0;

  task automatic start_engines();
    if (engines_started) return;
    engines_started = 1;
    fork
      run_write_engine();
      run_read_engine();
    join_none
  endtask

  // --------------------------------------------------------------------------
  // Writes with the address and data apart
  // --------------------------------------------------------------------------
  // The host of write_apart is not reset with the block. It raises one valid,
  // the other second_delay edges later, and holds each until its own
  // handshake whatever rst_ni does. A write with one handshake before a reset
  // (rst_ni low at an edge) and the other after it, or with both before a
  // reset and no B yet, is abandoned. BREADY stays low for it, the caller
  // gets response 2'bxx, and the block must never answer it. Call only while
  // the write channel is idle, with random_timing and overlap clear.
  bit apart_active = 0;
  bit apart_address_taken = 0;
  bit apart_data_taken = 0;

  task automatic write_apart(input logic [ADDR_W-1:0] address, input logic [31:0] data,
                             input bit data_first, input int unsigned second_delay,
                             output logic [1:0] resp, output bit abandoned,
                             input logic [3:0] strobe = 4'hF);
    int unsigned edges;
    bit          address_raised;
    bit          data_raised;
    resp = RESP_ABORTED;
    abandoned = 0;
    if (write_busy || random_timing || overlap) begin
      report("write_apart called while the write channel is in use");
      return;
    end
    start_response_check();
    write_busy = 1;
    apart_active = 1;
    apart_address_taken = 0;
    apart_data_taken = 0;
    address_raised = 0;
    data_raised = 0;
    edges = 0;

    // Address and data, each held until its handshake
    while (!(apart_address_taken && apart_data_taken)) begin
      if (edges > 0) @(posedge clk_i);
      if (edges > 0 && awvalid_o && awready_i) begin
        apart_address_taken = 1;
        awvalid_o <= 1'b0;
      end
      if (edges > 0 && wvalid_o && wready_i) begin
        apart_data_taken = 1;
        wvalid_o <= 1'b0;
      end
      if (edges > 0 && rst_ni !== 1'b1 && apart_address_taken != apart_data_taken) abandoned = 1;
      if (!address_raised && (!data_first || edges >= second_delay)) begin
        awaddr_o  <= address;
        awprot_o  <= 3'b000;
        awvalid_o <= 1'b1;
        address_raised = 1;
      end
      if (!data_raised && (data_first || edges >= second_delay)) begin
        wdata_o  <= data;
        wstrb_o  <= strobe;
        wvalid_o <= 1'b1;
        data_raised = 1;
      end
      if (edges++ > access_timeout) begin
        report($sformatf(
               "write of 0x%08h to 0x%0h apart: address %s, data %s after %0d cycles",
               data,
               address,
               apart_address_taken ? "taken" : "never taken",
               apart_data_taken ? "taken" : "never taken",
               access_timeout
               ));
        awvalid_o <= 1'b0;
        wvalid_o  <= 1'b0;
        abandoned = 1;
        break;
      end
    end

    // Response, unless a reset came first
    if (!abandoned) begin
      bready_o <= 1'b1;
      edges = 0;
      do begin
        @(posedge clk_i);
        edges++;
        if (rst_ni !== 1'b1) abandoned = 1;
      end while (!(bvalid_i && bready_o) && !abandoned && edges <= access_timeout);
      if (bvalid_i && bready_o && !abandoned) resp = bresp_i;
      else if (!abandoned) report($sformatf("write of 0x%0h apart got no response", address));
      bready_o <= 1'b0;
    end
    if (abandoned) write_abandoned++;
    apart_active = 0;
    write_busy   = write_requests.size() > 0;
  endtask

  // Every B must follow both the AW and the W handshake of a write not yet
  // answered, counted since the last reset. The half that a host holds across
  // a reset, of a write whose other half was taken before it, belongs to no
  // write that the block may answer, so it is left out of the counts. The
  // check starts with the first write_apart and runs from then on.
  bit              response_check_started = 0;
  longint unsigned responses_checked = 0;

  task automatic start_response_check();
    if (response_check_started) return;
    response_check_started = 1;
    fork
      check_responses();
    join_none
  endtask

  task automatic check_responses();
    longint unsigned addresses;
    longint unsigned data_beats;
    longint unsigned answers;
    bit              address_skip;
    bit              data_skip;
    bit              in_reset;
    bit              reported;
    addresses = 0;
    data_beats = 0;
    answers = 0;
    address_skip = 0;
    data_skip = 0;
    in_reset = 0;
    reported = 0;
    forever begin
      @(posedge clk_i);
      if (rst_ni !== 1'b1) begin
        if (!in_reset && apart_active) begin
          if (addresses > data_beats) data_skip = 1;
          if (data_beats > addresses) address_skip = 1;
        end
        addresses = 0;
        data_beats = 0;
        answers = 0;
        in_reset = 1;
        reported = 0;
        continue;
      end
      in_reset = 0;
      if (bvalid_i === 1'b1 && !reported) begin
        if (!(addresses > answers && data_beats > answers)) begin
          report($sformatf(
                 "B without a write awaiting it: %0d AW, %0d W and %0d B handshakes since the reset",
                 addresses,
                 data_beats,
                 answers
                 ));
          reported = 1;
        end
      end
      if (awvalid_o && awready_i) begin
        if (address_skip) address_skip = 0;
        else addresses++;
      end
      if (wvalid_o && wready_i) begin
        if (data_skip) data_skip = 0;
        else data_beats++;
      end
      if (bvalid_i && bready_o) begin
        answers++;
        responses_checked++;
        reported = 0;
      end
    end
  endtask

  // --------------------------------------------------------------------------
  // Handshake counts since reset
  // --------------------------------------------------------------------------
  longint unsigned aw_handshakes;
  longint unsigned w_handshakes;
  longint unsigned b_handshakes;
  longint unsigned ar_handshakes;
  longint unsigned r_handshakes;
  int unsigned     writes_open_max = 0;
  int unsigned     reads_open_max = 0;

  always @(posedge clk_i) begin
    if (!rst_ni) begin
      aw_handshakes <= 0;
      w_handshakes  <= 0;
      b_handshakes  <= 0;
      ar_handshakes <= 0;
      r_handshakes  <= 0;
    end else begin
      if (awvalid_o && awready_i) aw_handshakes <= aw_handshakes + 1;
      if (wvalid_o && wready_i) w_handshakes <= w_handshakes + 1;
      if (bvalid_i && bready_o) b_handshakes <= b_handshakes + 1;
      if (arvalid_o && arready_i) ar_handshakes <= ar_handshakes + 1;
      if (rvalid_i && rready_o) r_handshakes <= r_handshakes + 1;
    end
  end

  // Orders and overlaps that the port went through, for the test logs
  longint unsigned data_led_cycles = 0;
  longint unsigned address_led_cycles = 0;
  longint unsigned b_held_cycles = 0;
  longint unsigned r_held_cycles = 0;
  longint unsigned overlap_cycles = 0;

  always @(posedge clk_i) begin
    if (rst_ni === 1'b1) begin
      if (w_handshakes > aw_handshakes) data_led_cycles++;
      if (aw_handshakes > w_handshakes) address_led_cycles++;
      if (bvalid_i && !bready_o) b_held_cycles++;
      if (rvalid_i && !rready_o) r_held_cycles++;
      if ((aw_handshakes > b_handshakes || w_handshakes > b_handshakes) &&
          ar_handshakes > r_handshakes) begin
        overlap_cycles++;
      end
      if (aw_handshakes > b_handshakes && w_handshakes > b_handshakes) begin
        automatic
        longint unsigned
        taken = aw_handshakes < w_handshakes ? aw_handshakes : w_handshakes;
        if (taken - b_handshakes > writes_open_max) writes_open_max = int'(taken - b_handshakes);
      end
      if (ar_handshakes - r_handshakes > reads_open_max) begin
        reads_open_max = int'(ar_handshakes - r_handshakes);
      end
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

  // The block may take any number of accesses at once, but never answers
  // more than it has taken
  b_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bvalid_i |-> aw_handshakes > b_handshakes && w_handshakes > b_handshakes)
  else report("B without an AW and W handshake awaiting it");

  r_unasked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rvalid_i |-> ar_handshakes > r_handshakes)
  else report("R without an AR handshake awaiting it");

  b_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   bvalid_i |-> bresp_i == RESP_OKAY || bresp_i == RESP_SLVERR)
  else report($sformatf("B with response %b", bresp_i));

  r_code :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rvalid_i |-> rresp_i == RESP_OKAY || rresp_i == RESP_SLVERR)
  else report($sformatf("R with response %b", rresp_i));

  // verilog_format: on

endmodule
