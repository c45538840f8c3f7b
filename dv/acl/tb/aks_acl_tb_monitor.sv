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
  } write_t;

  typedef struct {
    logic [REG_ADDR_W-1:0] address;
    longint unsigned       cycle;
    int unsigned           accepted;
    longint unsigned       commands_answered;
  } read_t;

  // --------------------------------------------------------------------------
  // Register shadow, updated by answered writes
  // --------------------------------------------------------------------------
  logic            [31:0] staged_value       [  MATCH_WORDS];
  logic            [31:0] staged_mask        [  MATCH_WORDS];
  logic            [31:0] staged_priority;
  logic            [31:0] staged_action;
  logic            [31:0] staged_range;
  logic            [31:0] control;
  logic            [31:0] update_wait;
  logic            [31:0] int_enable;

  // --------------------------------------------------------------------------
  // Channel state
  // --------------------------------------------------------------------------
  bit                     address_taken;
  bit                     data_taken;
  write_t                 write_open;
  write_t                 writes_taken       [            $];
  read_t                  reads_taken        [            $];

  bit                     body_open;
  bit                     body_index_read;
  bit              [ 3:0] body_words_read;
  logic            [15:0] body_index;
  logic            [31:0] body_words         [PAYLOAD_WORDS];

  bit                     in_reset;
  bit                     keys_allowed;
  int unsigned            credit_limit;
  int                     command_room;
  longint unsigned        commands_taken;
  longint unsigned        commands_answered;
  longint unsigned        write_count;
  longint unsigned        read_count;
  longint unsigned        level_reads;
  longint unsigned        last_level_request;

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
    address_taken = 0;
    data_taken = 0;
    writes_taken.delete();
    reads_taken.delete();
    body_open = 0;
    keys_allowed = 0;
    command_room = 0;
    commands_taken = 0;
    commands_answered = 0;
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

  function automatic void read_answered(read_t read, logic [31:0] data, logic [1:0] resp,
                                        longint unsigned now);
    logic  [31:0] expected;
    string        name;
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
    if (shadow_value(read.address, expected) && data !== expected) begin
      tb_error($sformatf("%s returned 0x%08h, expected 0x%08h", name, data, expected));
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

      // Write address and data
      if (awvalid_i && awready_i) begin
        write_open.address = awaddr_i;
        address_taken = 1;
      end
      if (wvalid_i && wready_i) begin
        write_open.data = wdata_i;
        write_open.strobe = wstrb_i;
        data_taken = 1;
      end
      if (address_taken && data_taken) begin
        write_open.cycle = now;
        writes_taken.push_back(write_open);
        address_taken = 0;
        data_taken = 0;
        write_count++;
        if (write_open.address == REG_COMMAND && write_open.strobe == 4'hF) begin
          scoreboard.command_written(command_of(write_open), now);
          commands_taken++;
        end
        if (write_open.address == REG_CTRL && write_open.strobe == 4'hF && write_open.data[0]) begin
          keys_allowed = 1;
        end
      end

      // Write response
      if (bvalid_i && bready_i) begin
        if (writes_taken.size() == 0) begin
          tb_error("write response with no write taken");
        end else begin
          automatic write_t write = writes_taken.pop_front();
          if (!write_answer_ok(write, bresp_i)) begin
            tb_error($sformatf(
                     "write of 0x%08h to 0x%03h with strobe %b answered %b",
                     write.data,
                     write.address,
                     write.strobe,
                     bresp_i
                     ));
          end
          if (bresp_i == AXI_OKAY) apply_write(write);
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
        reads_taken.push_back('{araddr_i, now, scoreboard.accepted(), commands_answered});
      end
      if (rvalid_i && rready_i) begin
        if (reads_taken.size() == 0) begin
          tb_error("read data with no read taken");
        end else begin
          read_count++;
          read_answered(reads_taken.pop_front(), rdata_i, rresp_i, now);
        end
      end
    end
  end

endmodule
