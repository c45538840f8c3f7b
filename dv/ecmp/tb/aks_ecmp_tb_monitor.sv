// ============================================================================
// aks_ecmp_tb_monitor.sv
// Port monitor feeding the ECMP scoreboard
// ============================================================================

module aks_ecmp_tb_monitor
  import aks_ecmp_tb_pkg::*;
#(
    parameter int unsigned GROUP_COUNT  = 1024,
    parameter int unsigned BUCKET_COUNT = 8192
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input logic [TB_REQ_DATA_W-1:0] req_tdata_i,
    input logic [TB_REQ_USER_W-1:0] req_tuser_i,
    input logic                     req_tvalid_i,
    input logic                     req_tready_i,
    input logic [  TB_RESULT_W-1:0] res_tdata_i,
    input logic                     res_tvalid_i,
    input logic                     res_tready_i,
    input logic [    TB_ADDR_W-1:0] awaddr_i,
    input logic                     awvalid_i,
    input logic                     awready_i,
    input logic [             31:0] wdata_i,
    input logic [              3:0] wstrb_i,
    input logic                     wvalid_i,
    input logic                     wready_i,
    input logic [              1:0] bresp_i,
    input logic                     bvalid_i,
    input logic                     bready_i,
    input logic [    TB_ADDR_W-1:0] araddr_i,
    input logic                     arvalid_i,
    input logic                     arready_i,
    input logic [             31:0] rdata_i,
    input logic [              1:0] rresp_i,
    input logic                     rvalid_i,
    input logic                     rready_i
);

  typedef struct {
    address_t        address;
    logic [31:0]     data;
    logic [3:0]      strobe;
    longint unsigned cycle;
  } write_t;

  typedef struct {
    address_t        address;
    longint unsigned cycle;
    int unsigned     accepted;
    logic [31:0]     expected;
  } read_t;

  // --------------------------------------------------------------------------
  // Register shadow, updated by answered writes
  // --------------------------------------------------------------------------
  staging_t               staged;
  logic            [31:0] control;
  logic            [31:0] update_wait;
  logic            [31:0] int_enable;

  // --------------------------------------------------------------------------
  // Channel state
  // --------------------------------------------------------------------------
  address_t               aw_queue         [$];
  longint unsigned        aw_cycles        [$];
  logic            [31:0] w_data_queue     [$];
  logic            [ 3:0] w_strobe_queue   [$];
  longint unsigned        w_cycles         [$];
  write_t                 writes_taken     [$];
  read_t                  reads_taken      [$];

  bit                     in_reset;
  bit                     requests_allowed;
  bit                     beat_pending;
  longint unsigned        presented_cycle;
  longint unsigned        last_b_cycle;
  longint unsigned        write_count;
  longint unsigned        read_count;
  longint unsigned        level_reads;

  // Halves of writes that a reset abandoned, still held by the host
  int unsigned            held_addresses;
  int unsigned            held_data;
  write_t                 writes_abandoned [$];

  // --------------------------------------------------------------------------
  // Register map, as seen from the port
  // --------------------------------------------------------------------------
  function automatic bit is_staging(address_t address);
    return address inside {REG_CMD_GROUP_BASE, REG_CMD_GROUP_SIZE, REG_CMD_BUCKET,
        REG_CMD_CLEAR_MASK0, REG_CMD_CLEAR_MASK1, REG_CMD_HASH_SEED, REG_CMD_HASH_FIELDS};
  endfunction

  function automatic bit is_writable(address_t address);
    return is_staging(address) ||
        address inside {REG_CTRL, REG_UPDATE_WAIT, REG_COMMAND, REG_INT_STATUS, REG_INT_ENABLE};
  endfunction

  function automatic bit is_readable(address_t address);
    if (is_writable(address)) return 1;
    if (address >= REG_REQUESTS && address <= REG_CMD_REFUSED && address[1:0] == 0) return 1;
    if (address >= REG_STATUS_CODES && address < REG_STATUS_CODES + 4 * CODE_COUNT &&
        address[1:0] == 0) begin
      return 1;
    end
    return address inside {REG_ID, REG_BUILD, REG_SIZE, REG_STATUS, REG_CMD_LEVEL, REG_STATUS_POP,
        REG_STATUS_INDEX, REG_STATUS_PAYLOAD0, REG_STATUS_PAYLOAD1};
  endfunction

  // COMMAND may be refused when the command FIFO is full, which the port
  // cannot tell, so either answer passes here. Tests that know check it.
  function automatic bit write_answer_ok(write_t write, logic [1:0] resp);
    if (write.strobe != 4'hF || !is_writable(write.address)) return resp == AXI_SLVERR;
    if (write.address == REG_UPDATE_WAIT) begin
      return resp == (write.data >= UPDATE_WAIT_MIN && write.data <= UPDATE_WAIT_MAX ?
          AXI_OKAY : AXI_SLVERR);
    end
    if (write.address == REG_COMMAND) return resp == AXI_OKAY || resp == AXI_SLVERR;
    return resp == AXI_OKAY;
  endfunction

  function automatic logic [31:0] defined_bits(address_t address);
    case (address)
      REG_CTRL: return 32'h0000_0001;
      REG_STATUS: return 32'h0000_0003;
      REG_UPDATE_WAIT: return 32'h0000_003F;
      REG_CMD_GROUP_BASE: return 32'h8000_FFFF;
      REG_CMD_GROUP_SIZE: return 32'h0000_FFFF;
      REG_CMD_BUCKET: return 32'h80FF_FFFF;
      REG_CMD_HASH_FIELDS: return 32'h0000_001F;
      REG_STATUS_POP: return 32'h870F_FFFF;
      REG_STATUS_INDEX: return 32'h0000_FFFF;
      REG_INT_STATUS: return 32'h0000_0007;
      REG_INT_ENABLE: return 32'h0000_0007;
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // Read-back value of a register that the port alone fixes, if it is one
  function automatic bit shadow_value(address_t address, output logic [31:0] value,
                                      output logic [31:0] compare);
    value   = '0;
    compare = '1;
    case (address)
      REG_ID: value = SPEC_ID;
      REG_BUILD: value = {SPEC_VERSION, 16'h0};
      REG_SIZE: value = {16'(BUCKET_COUNT), 16'(GROUP_COUNT)};
      REG_CTRL: value = control;
      REG_UPDATE_WAIT: value = update_wait;
      REG_CMD_GROUP_BASE: value = staged.group_base;
      REG_CMD_GROUP_SIZE: value = staged.group_size;
      REG_CMD_BUCKET: value = staged.bucket;
      REG_CMD_CLEAR_MASK0: value = staged.clear_mask[31:0];
      REG_CMD_CLEAR_MASK1: value = staged.clear_mask[63:32];
      REG_CMD_HASH_SEED: value = staged.seed;
      REG_CMD_HASH_FIELDS: value = staged.fields;
      REG_COMMAND: value = '0;
      REG_INT_ENABLE: value = int_enable;
      default: return 0;
    endcase
    value = value & defined_bits(address);
    return 1;
  endfunction

  // --------------------------------------------------------------------------
  // Effects of answered writes and of reads
  // --------------------------------------------------------------------------
  function automatic void reset_shadow();
    staged = '0;
    staged.fields = 32'(FIELDS_RESET);
    control = '0;
    update_wait = 32'(UPDATE_WAIT_RESET);
    int_enable = '0;
    aw_queue.delete();
    aw_cycles.delete();
    w_data_queue.delete();
    w_strobe_queue.delete();
    w_cycles.delete();
    writes_taken.delete();
    reads_taken.delete();
    requests_allowed = 0;
    beat_pending = 0;
    last_b_cycle = 0;
    held_addresses = 0;
    held_data = 0;
    writes_abandoned.delete();
  endfunction

  // A host that is not reset with the block still offers the second half of
  // a write whose first half was taken before the reset. That half pairs
  // with no write, and the register may read its reset value or the
  // abandoned value until it is written again. Called after rst_ni rises.
  function automatic void abandon_write(bit address_held, address_t address, logic [31:0] data);
    write_t write;
    if (address_held) held_addresses++;
    else held_data++;
    write.address = address;
    write.data = data;
    write.strobe = 4'hF;
    write.cycle = cycle;
    writes_abandoned.push_back(write);
  endfunction

  // True when the register would read data after an abandoned write to it
  function automatic bit abandoned_value(address_t address, logic [31:0] data);
    staging_t        staged_kept;
    logic     [31:0] kept        [3];
    logic     [31:0] value;
    logic     [31:0] compare;
    bit              found;
    found = 0;
    foreach (writes_abandoned[index]) begin
      if (writes_abandoned[index].address != address) continue;
      staged_kept = staged;
      kept = '{control, update_wait, int_enable};
      apply_write(writes_abandoned[index]);
      if (shadow_value(address, value, compare) && (data & compare) === (value & compare)) begin
        found = 1;
      end
      staged = staged_kept;
      {control, update_wait, int_enable} = {kept[0], kept[1], kept[2]};
    end
    return found;
  endfunction

  function automatic void apply_write(write_t write);
    case (write.address)
      REG_CMD_GROUP_BASE: staged.group_base = write.data;
      REG_CMD_GROUP_SIZE: staged.group_size = write.data;
      REG_CMD_BUCKET: staged.bucket = write.data;
      REG_CMD_CLEAR_MASK0: staged.clear_mask[31:0] = write.data;
      REG_CMD_CLEAR_MASK1: staged.clear_mask[63:32] = write.data;
      REG_CMD_HASH_SEED: staged.seed = write.data;
      REG_CMD_HASH_FIELDS: staged.fields = write.data;
      REG_CTRL: control = write.data;
      REG_UPDATE_WAIT: update_wait = write.data;
      REG_INT_ENABLE: int_enable = write.data;
      default: ;
    endcase
  endfunction

  // The staging registers as a command copies them, at their defined widths
  function automatic staging_t staging_copy();
    staging_t copy;
    copy.group_base = staged.group_base & defined_bits(REG_CMD_GROUP_BASE);
    copy.group_size = staged.group_size & defined_bits(REG_CMD_GROUP_SIZE);
    copy.bucket = staged.bucket & defined_bits(REG_CMD_BUCKET);
    copy.clear_mask = staged.clear_mask;
    copy.seed = staged.seed;
    copy.fields = staged.fields & defined_bits(REG_CMD_HASH_FIELDS);
    return copy;
  endfunction

  function automatic void read_answered(read_t read, logic [31:0] data, logic [1:0] resp,
                                        longint unsigned now);
    logic  [31:0] expected;
    logic  [31:0] compare;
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
    // A write answered between the read's AR and R handshakes may or may not
    // be seen
    if (shadow_value(
            read.address, expected, compare
        ) && (data & compare) !== (expected & compare) &&
            (data & compare) !== (read.expected & compare)) begin
      if (!abandoned_value(read.address, data)) begin
        tb_error($sformatf(
                 "%s returned 0x%08h, expected 0x%08h", name, data & compare, expected & compare));
      end
    end

    // Statuses and levels
    case (read.address)
      REG_CMD_LEVEL: begin
        level_reads++;
        scoreboard.level_seen(data[7:0], data[15:8], data[31:16], read.accepted, now);
      end
      REG_STATUS_POP: begin
        if (data[31]) begin
          scoreboard.status_popped(data[15:0], data[19:16], data[26:24], now);
        end else if (data !== '0) begin
          tb_error($sformatf("STATUS_POP of an empty FIFO returned 0x%08h", data));
        end
      end
      REG_STATUS_INDEX: scoreboard.status_index_seen(data[15:0]);
      REG_STATUS_PAYLOAD0: scoreboard.status_payload_seen(0, data);
      REG_STATUS_PAYLOAD1: scoreboard.status_payload_seen(1, data);
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Sampling, in one process so that events of one edge keep their order:
  // writes, requests, results, reads, then the scoreboard's progress
  // --------------------------------------------------------------------------
  initial begin
    in_reset = 1;
    write_count = 0;
    read_count = 0;
    level_reads = 0;
    presented_cycle = 0;
    reset_shadow();
  end

  always @(posedge clk_i) begin
    automatic longint unsigned now = cycle;
    if (rst_ni !== 1'b1) begin
      if (!in_reset) scoreboard.reset_epoch();
      in_reset = 1;
      reset_shadow();
    end else begin
      if (in_reset) scoreboard.reset_released(now);
      in_reset = 0;

      // Write address and data, paired in order
      if (awvalid_i && awready_i) begin
        if (held_addresses > 0) begin
          held_addresses--;
        end else begin
          aw_queue.push_back(awaddr_i);
          aw_cycles.push_back(now);
        end
      end
      if (wvalid_i && wready_i) begin
        if (held_data > 0) begin
          held_data--;
        end else begin
          w_data_queue.push_back(wdata_i);
          w_strobe_queue.push_back(wstrb_i);
          w_cycles.push_back(now);
        end
      end
      while (aw_queue.size() > 0 && w_data_queue.size() > 0) begin
        write_t write;
        write.address = aw_queue.pop_front();
        write.data = w_data_queue.pop_front();
        write.strobe = w_strobe_queue.pop_front();
        write.cycle = max2(aw_cycles.pop_front(), w_cycles.pop_front());
        writes_taken.push_back(write);
        write_count++;
        if (write.address == REG_COMMAND && write.strobe == 4'hF) begin
          scoreboard.command_written(write.data[3:0], write.data[8], write.data[31:16],
                                     staging_copy(), write.cycle);
        end
        if (write.address == REG_CTRL && write.strobe == 4'hF && write.data[0]) begin
          requests_allowed = 1;
        end
      end

      // Write response. A COMMAND copies the staging registers as every
      // earlier write left them.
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
          if (write.address == REG_COMMAND && write.strobe == 4'hF) begin
            scoreboard.command_answered(bresp_i, last_b_cycle, staging_copy());
          end
          if (bresp_i == AXI_OKAY && write.strobe == 4'hF) begin
            apply_write(write);
            for (int index = writes_abandoned.size() - 1; index >= 0; index--) begin
              if (writes_abandoned[index].address == write.address) writes_abandoned.delete(index);
            end
          end
          if (write.address == REG_CTRL && write.strobe == 4'hF && !write.data[0]) begin
            requests_allowed = 0;
          end
          last_b_cycle = now;
        end
      end

      // Requests and results
      if (req_tvalid_i && req_tready_i) begin
        if (!requests_allowed) tb_error("request taken while CTRL.ENABLE was clear");
        scoreboard.request_taken(req_tdata_i, req_tuser_i, now);
      end
      if (res_tvalid_i) begin
        if (!beat_pending) presented_cycle = now;
        if (res_tready_i) begin
          scoreboard.result_seen(res_tdata_i, now, presented_cycle);
          beat_pending = 0;
        end else begin
          beat_pending = 1;
        end
      end
      if (scoreboard.requests_taken - scoreboard.results_seen > CREDIT_COUNT) begin
        tb_error($sformatf(
                 "%0d requests accepted ahead of their results, more than the %0d credits",
                 scoreboard.requests_taken - scoreboard.results_seen,
                 CREDIT_COUNT
                 ));
      end

      // Reads
      if (arvalid_i && arready_i) begin
        automatic logic [31:0] expected;
        automatic logic [31:0] compare;
        void'(shadow_value(araddr_i, expected, compare));
        reads_taken.push_back('{araddr_i, now, scoreboard.accepted(), expected});
      end
      if (rvalid_i && rready_i) begin
        if (reads_taken.size() == 0) begin
          tb_error("read data with no read taken");
        end else begin
          read_count++;
          read_answered(reads_taken.pop_front(), rdata_i, rresp_i, now);
        end
      end

      scoreboard.pump(now);
    end
  end

endmodule
