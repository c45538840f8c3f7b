// ============================================================================
// aks_acl_tb_monitor.sv
// Port monitor feeding the ACL scoreboard
// ============================================================================

module aks_acl_tb_monitor
  import aks_acl_pkg::*;
  import aks_acl_tb_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 512,
    parameter int unsigned BANK_COUNT  = 4
) (
    input logic                  clk_i,
    input logic                  rst_ni,
    input logic [KEY_DATA_W-1:0] key_tdata_i,
    input logic [KEY_USER_W-1:0] key_tuser_i,
    input logic                  key_tvalid_i,
    input logic                  key_tready_i,
    input logic [  RESULT_W-1:0] res_tdata_i,
    input logic                  res_tvalid_i,
    input logic                  res_tready_i,
    input logic [REG_ADDR_W-1:0] awaddr_i,
    input logic                  awvalid_i,
    input logic                  awready_i,
    input logic [          31:0] wdata_i,
    input logic [           3:0] wstrb_i,
    input logic                  wvalid_i,
    input logic                  wready_i,
    input logic [           1:0] bresp_i,
    input logic                  bvalid_i,
    input logic                  bready_i,
    input logic [REG_ADDR_W-1:0] araddr_i,
    input logic                  arvalid_i,
    input logic                  arready_i,
    input logic [          31:0] rdata_i,
    input logic [           1:0] rresp_i,
    input logic                  rvalid_i,
    input logic                  rready_i
);

  typedef struct {
    logic [REG_ADDR_W-1:0] address;
    logic [31:0]           data;
    logic [3:0]            strobe;
    longint unsigned       cycle;
    longint unsigned       number;
  } write_t;

  typedef struct {
    logic [REG_ADDR_W-1:0] address;
    longint unsigned       cycle;
    int unsigned           accepted;
    longint unsigned       commands_answered;
    longint unsigned       writes_answered;
    bit                    shadowed;
    logic [31:0]           shadow;
  } read_t;

  // --------------------------------------------------------------------------
  // Register shadow, updated by answered writes
  // --------------------------------------------------------------------------
  logic            [          31:0] staged_value            [  MATCH_WORDS];
  logic            [          31:0] staged_mask             [  MATCH_WORDS];
  logic            [          31:0] staged_priority;
  logic            [          31:0] staged_action;
  logic            [          31:0] staged_range;
  logic            [          31:0] control;
  logic            [          31:0] update_wait;
  logic            [          31:0] int_enable;

  // --------------------------------------------------------------------------
  // Channel state
  // --------------------------------------------------------------------------
  logic            [REG_ADDR_W-1:0] addresses_open          [            $];
  write_t                           data_open               [            $];
  write_t                           writes_taken            [            $];
  write_t                           write_log               [            $];
  read_t                            reads_taken             [            $];
  longint unsigned                  writes_answered;

  bit                               body_open;
  bit                               body_index_read;
  bit              [           3:0] body_words_read;
  logic            [          15:0] body_index;
  logic            [          31:0] body_words              [PAYLOAD_WORDS];

  bit                               in_reset;
  bit                               keys_allowed;
  int unsigned                      credit_limit;
  int                               command_room;
  longint unsigned                  commands_taken;
  longint unsigned                  commands_answered;
  longint unsigned                  write_count;
  longint unsigned                  read_count;
  longint unsigned                  level_reads;
  longint unsigned                  last_level_request;

  // Overlaps that the port went through, for the tests that need them
  longint unsigned                  commands_behind_command;
  longint unsigned                  commands_behind_staging;
  longint unsigned                  staging_behind_command;
  longint unsigned                  reads_beside_writes;
  longint unsigned                  reads_of_open_writes;

  // Halves of writes that a reset abandoned, still held by the host
  int unsigned                      held_addresses;
  int unsigned                      held_data;
  write_t                           writes_abandoned        [            $];

  // --------------------------------------------------------------------------
  // Register map, as seen from the port
  // --------------------------------------------------------------------------
  function automatic bit is_staging(logic [REG_ADDR_W-1:0] address);
    if (address >= REG_CMD_VALUE && address < REG_CMD_VALUE + 4 * MATCH_WORDS && address[1:0] == 0)
      return 1;
    if (address >= REG_CMD_MASK && address < REG_CMD_MASK + 4 * MATCH_WORDS && address[1:0] == 0)
      return 1;
    return address == REG_CMD_PRIORITY || address == REG_CMD_ACTION || address == REG_CMD_RANGE;
  endfunction

  function automatic bit is_writable(logic [REG_ADDR_W-1:0] address);
    return is_staging(address) || address == REG_CTRL || address == REG_UPDATE_WAIT ||
        address == REG_COMMAND || address == REG_INT_STATUS || address == REG_INT_ENABLE;
  endfunction

  function automatic bit is_readable(logic [REG_ADDR_W-1:0] address);
    if (address[1:0] != 0) return 0;
    if (is_writable(address)) return 1;
    if (address >= REG_STATUS_PAYLOAD && address < REG_STATUS_PAYLOAD + 4 * PAYLOAD_WORDS) return 1;
    if (address >= REG_KEYS_IN && address <= REG_CMD_REFUSED) return 1;
    if (address >= REG_STATUS_CODES && address < REG_STATUS_CODES + 4 * STATUS_CODE_COUNT) return 1;
    return address == REG_ID || address == REG_BUILD || address == REG_SIZE ||
        address == REG_STATUS || address == REG_CMD_LEVEL || address == REG_STATUS_POP ||
        address == REG_STATUS_INDEX;
  endfunction

  // COMMAND may be refused when the command FIFO is full, which the port
  // cannot tell, so either answer passes here; tests that know check it
  function automatic bit write_answer_ok(write_t write, logic [1:0] resp);
    if (write.strobe != 4'hF || !is_writable(write.address)) return resp == AXI_SLVERR;
    if (write.address == REG_UPDATE_WAIT) begin
      return resp == (write.data >= UPDATE_WAIT_MIN && write.data <= UPDATE_WAIT_MAX ?
          AXI_OKAY : AXI_SLVERR);
    end
    if (write.address == REG_COMMAND) return resp == AXI_OKAY || resp == AXI_SLVERR;
    return resp == AXI_OKAY;
  endfunction

  function automatic logic [31:0] size_value();
    logic [31:0] value;
    value = '0;
    value[10:0] = 11'(ENTRY_COUNT);
    value[19:16] = 4'(BANK_COUNT);
    value[28:24] = 5'(RANGE_COUNT);
    return value;
  endfunction

  // Read-back value of a register that the port alone fixes, if it is one
  function automatic bit shadow_value(logic [REG_ADDR_W-1:0] address, output logic [31:0] value);
    int unsigned word;
    value = '0;
    if (address >= REG_CMD_VALUE && address < REG_CMD_VALUE + 4 * MATCH_WORDS) begin
      word  = (address - REG_CMD_VALUE) / 4;
      value = word == MATCH_WORDS - 1 ? {16'h0, staged_value[word][15:0]} : staged_value[word];
      return 1;
    end
    if (address >= REG_CMD_MASK && address < REG_CMD_MASK + 4 * MATCH_WORDS) begin
      word  = (address - REG_CMD_MASK) / 4;
      value = word == MATCH_WORDS - 1 ? {16'h0, staged_mask[word][15:0]} : staged_mask[word];
      return 1;
    end
    case (address)
      REG_ID: value = SPEC_ID;
      REG_BUILD: value = {SPEC_VERSION, 16'h0};
      REG_SIZE: value = size_value();
      REG_CTRL: value = {31'h0, control[0]};
      REG_UPDATE_WAIT: value = {26'h0, update_wait[WAIT_W-1:0]};
      REG_CMD_PRIORITY: value = {16'h0, staged_priority[15:0]};
      REG_CMD_ACTION: value = staged_action;
      REG_CMD_RANGE: value = staged_range;
      REG_COMMAND: value = '0;
      REG_INT_ENABLE: value = {29'h0, int_enable[INT_COUNT-1:0]};
      default: return 0;
    endcase
    return 1;
  endfunction

  // Bits that the register map leaves undefined read as zero
  function automatic logic [31:0] defined_bits(logic [REG_ADDR_W-1:0] address);
    case (address)
      REG_STATUS: return 32'h0000_0003;
      REG_CMD_LEVEL: return 32'hFFFF_1F07;
      REG_STATUS_POP: return 32'h830F_FFFF;
      REG_STATUS_INDEX: return 32'h0000_FFFF;
      REG_INT_STATUS: return 32'h0000_0007;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Effects of answered writes and of reads
  // --------------------------------------------------------------------------
  function automatic void reset_shadow();
    foreach (staged_value[word]) begin
      staged_value[word] = '0;
      staged_mask[word]  = '0;
    end
    staged_priority = '0;
    staged_action = '0;
    staged_range = '0;
    control = '0;
    update_wait = 32'(UPDATE_WAIT_RESET);
    int_enable = '0;
    addresses_open.delete();
    data_open.delete();
    writes_taken.delete();
    write_log.delete();
    reads_taken.delete();
    writes_answered = 0;
    body_open = 0;
    keys_allowed = 0;
    command_room = 0;
    commands_taken = 0;
    commands_answered = 0;
    held_addresses = 0;
    held_data = 0;
    writes_abandoned.delete();
  endfunction

  // A host that is not reset with the block still offers the second half of
  // a write whose first half was taken before the reset. That half pairs
  // with no write, and the register may read its reset value or the
  // abandoned value until it is written again. Called after rst_ni rises.
  function automatic void abandon_write(bit address_held, logic [REG_ADDR_W-1:0] address,
                                        logic [31:0] data);
    write_t write;
    if (address_held) held_addresses++;
    else held_data++;
    write.address = address;
    write.data = data;
    write.strobe = 4'hF;
    write.cycle = cycle;
    write.number = 0;
    writes_abandoned.push_back(write);
  endfunction

  function automatic void apply_write(write_t write);
    if (write.address >= REG_CMD_VALUE && write.address < REG_CMD_VALUE + 4 * MATCH_WORDS) begin
      staged_value[(write.address-REG_CMD_VALUE)/4] = write.data;
    end else if (write.address >= REG_CMD_MASK && write.address < REG_CMD_MASK + 4 * MATCH_WORDS) begin
      staged_mask[(write.address-REG_CMD_MASK)/4] = write.data;
    end else begin
      case (write.address)
        REG_CMD_PRIORITY: staged_priority = write.data;
        REG_CMD_ACTION: staged_action = write.data;
        REG_CMD_RANGE: staged_range = write.data;
        REG_CTRL: control = write.data;
        REG_UPDATE_WAIT: update_wait = write.data;
        REG_INT_ENABLE: int_enable = write.data;
        default: ;
      endcase
    end
  endfunction

  function automatic command_record_t command_of(write_t write);
    command_record_t command;
    match_bits_t     value;
    match_bits_t     mask;
    for (int word = 0; word < MATCH_WORDS; word++) begin
      for (int bit_index = 0; bit_index < 32; bit_index++) begin
        if (word * 32 + bit_index < MATCH_W) begin
          value[word*32+bit_index] = staged_value[word][bit_index];
          mask[word*32+bit_index]  = staged_mask[word][bit_index];
        end
      end
    end
    command.opcode = write.data[OPCODE_W-1:0];
    command.clear = write.data[COMMAND_CLEAR_BIT];
    command.index = write.data[COMMAND_INDEX_LSB+:CMD_INDEX_W];
    command.value = value;
    command.mask = mask;
    command.rule_priority = staged_priority[PRIORITY_W-1:0];
    command.action = staged_action;
    command.range.enable = write.data[COMMAND_RANGE_ENABLE_BIT];
    command.range.field = range_field_e'(write.data[COMMAND_RANGE_FIELD_BIT]);
    command.range.low = staged_range[15:0];
    command.range.high = staged_range[31:16];
    return command;
  endfunction

  function automatic bit is_command(write_t write);
    return write.address == REG_COMMAND && write.strobe == 4'hF;
  endfunction

  function automatic bit stages(write_t write);
    return is_staging(write.address) && write.strobe == 4'hF;
  endfunction

  // Writes take effect in the order of their B responses, so a COMMAND
  // write copies the staging registers with every staging write taken ahead
  // of it applied, answered or not
  function automatic command_record_t command_at_take(write_t write);
    logic            [31:0] value_kept    [MATCH_WORDS];
    logic            [31:0] mask_kept     [MATCH_WORDS];
    logic            [31:0] priority_kept;
    logic            [31:0] action_kept;
    logic            [31:0] range_kept;
    command_record_t        command;
    value_kept = staged_value;
    mask_kept = staged_mask;
    priority_kept = staged_priority;
    action_kept = staged_action;
    range_kept = staged_range;
    foreach (writes_taken[index]) begin
      if (stages(writes_taken[index])) apply_write(writes_taken[index]);
    end
    command = command_of(write);
    staged_value = value_kept;
    staged_mask = mask_kept;
    staged_priority = priority_kept;
    staged_action = action_kept;
    staged_range = range_kept;
    return command;
  endfunction

  // Read-back value of a register after a write that is answered OKAY
  function automatic bit value_after(write_t write, logic [REG_ADDR_W-1:0] address,
                                     output logic [31:0] value);
    logic [31:0] value_kept[MATCH_WORDS];
    logic [31:0] mask_kept [MATCH_WORDS];
    logic [31:0] kept      [          6];
    bit          known;
    value_kept = staged_value;
    mask_kept = staged_mask;
    kept = '{staged_priority, staged_action, staged_range, control, update_wait, int_enable};
    apply_write(write);
    known = shadow_value(address, value);
    staged_value = value_kept;
    staged_mask = mask_kept;
    {staged_priority, staged_action, staged_range, control, update_wait, int_enable} = {
      kept[0], kept[1], kept[2], kept[3], kept[4], kept[5]
    };
    return known;
  endfunction

  // A read of a register that the port alone fixes returns its value at the
  // AR handshake or after one of the writes to it that were not yet answered
  // then and were taken before the R handshake
  function automatic bit read_value_ok(read_t read, logic [31:0] data);
    logic [31:0] value;
    if (data === read.shadow) return 1;
    foreach (writes_abandoned[index]) begin
      if (writes_abandoned[index].address != read.address) continue;
      if (value_after(writes_abandoned[index], read.address, value) && data === value) return 1;
    end
    foreach (write_log[index]) begin
      if (write_log[index].number < read.writes_answered) continue;
      if (write_log[index].address != read.address) continue;
      if (!write_answer_ok(write_log[index], AXI_OKAY)) continue;
      if (value_after(write_log[index], read.address, value) && data === value) return 1;
    end
    return 0;
  endfunction

  function automatic void trim_write_log();
    longint unsigned oldest;
    oldest = writes_answered;
    foreach (reads_taken[index]) begin
      if (reads_taken[index].writes_answered < oldest) oldest = reads_taken[index].writes_answered;
    end
    while (write_log.size() > 0 && write_log[0].number < oldest) void'(write_log.pop_front());
  endfunction

  function automatic bit write_open_to(logic [REG_ADDR_W-1:0] address);
    foreach (writes_taken[index]) if (writes_taken[index].address == address) return 1;
    foreach (addresses_open[index]) if (addresses_open[index] == address) return 1;
    return 0;
  endfunction

  function automatic void read_answered(read_t read, logic [31:0] data, logic [1:0] resp,
                                        longint unsigned now);
    string name;
    name = $sformatf("read of 0x%03h", read.address);
    if (!is_readable(read.address)) begin
      if (resp !== AXI_SLVERR || data !== '0) begin
        tb_error(
            $sformatf(
            "%s (undefined) answered %b with 0x%08h, expected SLVERR with zero", name, resp, data));
      end
      return;
    end
    if (resp !== AXI_OKAY) begin
      tb_error($sformatf("%s answered %b", name, resp));
      return;
    end
    if ($isunknown(data)) begin
      tb_error($sformatf("%s returned unknown data 0x%08h", name, data));
      return;
    end
    if ((data & ~defined_bits(read.address)) != 0) begin
      tb_error($sformatf(
               "%s returned 0x%08h with undefined bits set (defined 0x%08h)",
               name,
               data,
               defined_bits(
                   read.address
               )
               ));
    end
    if (read.shadowed && !read_value_ok(read, data)) begin
      tb_error($sformatf(
               "%s returned 0x%08h, expected 0x%08h or the value of a write open at its AR",
               name,
               data,
               read.shadow
               ));
    end

    // Statuses and levels
    // A level below four leaves room for the pushes that the read cannot
    // have seen to be refused by
    if (read.address == REG_CMD_LEVEL) begin
      level_reads++;
      last_level_request = read.cycle;
      scoreboard.level_seen(data[2:0], data[12:8], data[31:16], read.accepted, now);
      command_room = int'(CMD_FIFO_DEPTH) - int'(data[2:0]) -
          int'(commands_taken - read.commands_answered);
    end
    if (read.address == REG_STATUS_POP) begin
      if (data[31]) begin
        scoreboard.status_header(data[15:0], data[19:16], data[25:24], now);
        body_open = 1;
        body_index_read = 0;
        body_words_read = '0;
      end else if (data !== '0) begin
        tb_error($sformatf("STATUS_POP of an empty FIFO returned 0x%08h", data));
      end
    end
    if (body_open && read.address == REG_STATUS_INDEX) begin
      body_index = data[15:0];
      body_index_read = 1;
    end
    if (body_open && read.address >= REG_STATUS_PAYLOAD &&
        read.address < REG_STATUS_PAYLOAD + 4 * PAYLOAD_WORDS) begin
      body_words[(read.address-REG_STATUS_PAYLOAD)/4] = data;
      body_words_read[(read.address-REG_STATUS_PAYLOAD)/4] = 1'b1;
    end
    if (body_open && body_index_read && &body_words_read) begin
      scoreboard.status_body(body_index, {body_words[3], body_words[2], body_words[1], body_words[0]
                             });
      body_open = 0;
    end
  endfunction

  // --------------------------------------------------------------------------
  // Sampling, in one process so that events of one edge keep their order:
  // write handshakes, keys, results, then reads. A key taken at an edge
  // uses completions seen before it; a result uses every COMMAND write taken
  // up to its own edge.
  // --------------------------------------------------------------------------
  initial begin
    credit_limit = credit_count(ENTRY_COUNT);
    in_reset = 1;
    write_count = 0;
    read_count = 0;
    level_reads = 0;
    commands_behind_command = 0;
    commands_behind_staging = 0;
    staging_behind_command = 0;
    reads_beside_writes = 0;
    reads_of_open_writes = 0;
    reset_shadow();
  end

  always @(posedge clk_i) begin
    automatic longint unsigned now = cycle;
    if (rst_ni !== 1'b1) begin
      if (!in_reset) scoreboard.reset_epoch();
      in_reset = 1;
      reset_shadow();
    end else begin
      automatic int unsigned writes_before = scoreboard.writes_seen;
      automatic bit          enabled_before = keys_allowed;
      in_reset = 0;

      // Write address and data, paired in the order they were taken
      if (awvalid_i && awready_i) begin
        if (held_addresses > 0) held_addresses--;
        else addresses_open.push_back(awaddr_i);
      end
      if (wvalid_i && wready_i) begin
        if (held_data > 0) held_data--;
        else data_open.push_back('{'0, wdata_i, wstrb_i, 0, 0});
      end
      while (addresses_open.size() > 0 && data_open.size() > 0) begin
        automatic write_t write = data_open.pop_front();
        write.address = addresses_open.pop_front();
        write.cycle   = now;
        write.number  = write_count;
        foreach (writes_taken[index]) begin
          if (is_command(write) && is_command(writes_taken[index])) commands_behind_command++;
          if (is_command(write) && stages(writes_taken[index])) commands_behind_staging++;
          if (stages(write) && is_command(writes_taken[index])) staging_behind_command++;
        end
        if (is_command(write)) begin
          scoreboard.command_written(command_at_take(write), now);
          commands_taken++;
        end
        writes_taken.push_back(write);
        write_log.push_back(write);
        write_count++;
        if (write.address == REG_CTRL && write.strobe == 4'hF && write.data[0]) begin
          keys_allowed = 1;
        end
      end

      // Write response
      if (bvalid_i && bready_i) begin
        if (writes_taken.size() == 0) begin
          tb_error("write response with no write taken");
        end else begin
          automatic write_t write = writes_taken.pop_front();
          writes_answered++;
          if (!write_answer_ok(write, bresp_i)) begin
            tb_error($sformatf(
                     "write of 0x%08h to 0x%03h with strobe %b answered %b",
                     write.data,
                     write.address,
                     write.strobe,
                     bresp_i
                     ));
          end
          if (bresp_i == AXI_OKAY) begin
            apply_write(write);
            for (int index = writes_abandoned.size() - 1; index >= 0; index--) begin
              if (writes_abandoned[index].address == write.address) writes_abandoned.delete(index);
            end
          end
          if (write.address == REG_COMMAND && write.strobe == 4'hF) begin
            if (bresp_i == AXI_SLVERR && command_room > 0) begin
              tb_error(
                  $sformatf(
                  "COMMAND write refused although CMD_LEVEL left room for %0d more", command_room));
            end
            command_room--;
            commands_answered++;
            scoreboard.command_answered(bresp_i);
          end
          if (write.address == REG_CTRL && write.strobe == 4'hF && !write.data[0]) begin
            keys_allowed = 0;
          end
        end
      end

      // Keys and results
      if (key_tvalid_i && key_tready_i) begin
        if (!enabled_before) begin
          tb_error("key taken while CTRL.ENABLE was clear");
        end
        scoreboard.key_taken(key_tdata_i, key_tuser_i, now, writes_before);
      end
      if (res_tvalid_i && res_tready_i) scoreboard.result_seen(res_tdata_i, now);
      if (scoreboard.keys_taken - scoreboard.results_seen > credit_limit) begin
        tb_error($sformatf(
                 "%0d keys accepted ahead of their results, more than the %0d credits",
                 scoreboard.keys_taken - scoreboard.results_seen,
                 credit_limit
                 ));
      end

      // Reads
      if (arvalid_i && arready_i) begin
        automatic read_t read;
        read.address = araddr_i;
        read.cycle = now;
        read.accepted = scoreboard.accepted();
        read.commands_answered = commands_answered;
        read.writes_answered = writes_answered;
        read.shadowed = shadow_value(araddr_i, read.shadow);
        if (writes_taken.size() > 0 || addresses_open.size() > 0 || data_open.size() > 0) begin
          reads_beside_writes++;
        end
        if (write_open_to(araddr_i)) reads_of_open_writes++;
        reads_taken.push_back(read);
      end
      if (rvalid_i && rready_i) begin
        if (reads_taken.size() == 0) begin
          tb_error("read data with no read taken");
        end else begin
          read_count++;
          read_answered(reads_taken.pop_front(), rdata_i, rresp_i, now);
        end
      end
      trim_write_log();
    end
  end

endmodule
