// ============================================================================
// aks_tb_host_api.svh
// Control-port requests, register checks and commands
// ============================================================================

// The tasks are class methods, so each call stays a call instead of a copy
// of the task in the caller. The channel forwarders of aks_tb_axil_host take
// the requests to the shared AXI4-Lite host, which does the bus work.
class aks_tb_host_api;

  static host_request_t write_requests              [$];
  static host_request_t read_requests               [$];
  static host_answer_t  write_answers[int unsigned];
  static host_answer_t  read_answers[int unsigned];
  static int unsigned   write_tickets;
  static int unsigned   read_tickets;
  static bit            push_busy;
  static bit            snapshot_busy;

  // --------------------------------------------------------------------------
  // Bus accesses
  // --------------------------------------------------------------------------
  static task write(input logic [11:0] address, input logic [31:0] data, output logic [1:0] resp,
                    input logic [3:0] strobe = 4'hF);
    int unsigned ticket;
    ticket = write_tickets++;
    write_requests.push_back('{address, data, strobe});
    ->host_write_requested;
    while (!write_answers.exists(ticket)) @(host_write_answered);
    resp = write_answers[ticket].resp;
    write_answers.delete(ticket);
  endtask

  static task read(input logic [11:0] address, output logic [31:0] data, output logic [1:0] resp);
    int unsigned ticket;
    ticket = read_tickets++;
    read_requests.push_back('{address, 32'h0, 4'h0});
    ->host_read_requested;
    while (!read_answers.exists(ticket)) @(host_read_answered);
    data = read_answers[ticket].data;
    resp = read_answers[ticket].resp;
    read_answers.delete(ticket);
  endtask

  // --------------------------------------------------------------------------
  // Register checks
  // --------------------------------------------------------------------------
  static task write_ok(input logic [11:0] address, input logic [31:0] data);
    logic [1:0] resp;
    write(address, data, resp);
    if (resp !== AXI_RESP_OKAY) begin
      tb_error($sformatf("write of 0x%08h to 0x%03h got response %b", data, address, resp));
    end
  endtask

  static task read_ok(input logic [11:0] address, output logic [31:0] data);
    logic [1:0] resp;
    read(address, data, resp);
    if (resp !== AXI_RESP_OKAY) tb_error($sformatf("read of 0x%03h got response %b", address, resp));
  endtask

  static task expect_register(input logic [11:0] address, input logic [31:0] expected, input string name);
    logic [31:0] data;
    read_ok(address, data);
    if (data !== expected) begin
      tb_error($sformatf("%s (0x%03h) reads 0x%08h, expected 0x%08h", name, address, data, expected));
    end
  endtask

  static task wait_alloc_ready(input int unsigned limit = 5_000);
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    do begin
      read_ok(REG_STATUS, data);
      polls++;
    end while (!data[1] && polls < limit);
    if (!data[1]) tb_error("STATUS.ALLOC_READY never rose");
  endtask

  // A read of GROUPS_FREE captures the other two counts, so no other
  // snapshot may start until both captured values have been read
  static task read_group_snapshot(output logic [31:0] free, output logic [31:0] allocated,
                                  output logic [31:0] quarantined);
    while (snapshot_busy) @(clock_tick);
    snapshot_busy = 1;
    read_ok(REG_GROUPS_FREE, free);
    read_ok(REG_GROUPS_ALLOCATED, allocated);
    read_ok(REG_GROUPS_QUARANTINED, quarantined);
    snapshot_busy = 0;
  endtask

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // The model takes the command before the push is accepted, so the push
  // can never be seen before its version exists.
  static task push_command(input command_t command);
    logic [31:0] level;
    logic [ 1:0] resp;
    while (push_busy) @(clock_tick);
    push_busy = 1;
    do read_ok(REG_CMD_LEVEL, level); while (level[4:0] >= 5'(CMD_FIFO_DEPTH));
    if (level[31:16] != 16'(model.version_count)) begin
      tb_error($sformatf("CMD_LEVEL gives next sequence %0d, expected %0d", level[31:16], 16'(model.version_count)));
    end
    write_ok(REG_CMD_CTRL, {2'b0, command.cover_length, 2'b0, command.length, 4'b0, command.vrf, 7'b0, command.op});
    write_ok(REG_CMD_PREFIX, command.prefix);
    write_ok(REG_CMD_NEXT_HOP, {8'h0, command.next_hop});
    write_ok(REG_CMD_COVER_NEXT_HOP, {8'h0, command.cover_next_hop});
    void'(model.apply(command));
    write(REG_CMD_PUSH, $urandom(), resp);
    if (resp !== AXI_RESP_OKAY) begin
      tb_error($sformatf("CMD_PUSH refused with response %b at a level below %0d", resp, CMD_FIFO_DEPTH));
    end
    push_busy = 0;
  endtask

  static task add_route(input route_t route);
    command_t command;
    command.op = CMD_ADD;
    command.vrf = route.vrf;
    command.prefix = route.prefix;
    command.length = route.length;
    command.next_hop = route.next_hop;
    command.cover_length = 6'($urandom());
    command.cover_next_hop = 24'($urandom());
    push_command(command);
  endtask

  // The cover comes from the model's current set, as host software keeps it
  static task delete_route(input logic [3:0] vrf, input logic [31:0] prefix, input int unsigned length);
    command_t command;
    command.op = CMD_DELETE;
    command.vrf = vrf;
    command.prefix = prefix;
    command.length = 6'(length);
    command.next_hop = 24'($urandom());
    model.cover_of(vrf, prefix, length, command.cover_length, command.cover_next_hop);
    if (length == 0) begin
      command.cover_length   = 6'($urandom());
      command.cover_next_hop = 24'($urandom());
    end
    push_command(command);
  endtask

  static task wait_commands(input int unsigned limit = 200_000);
    int unsigned waited;
    waited = 0;
    while (model.outstanding() > 0 && waited < limit) begin
      @(clock_tick);
      waited++;
    end
    if (model.outstanding() > 0) begin
      tb_error($sformatf("%0d commands still without status after %0d cycles", model.outstanding(), limit));
    end
  endtask

endclass
