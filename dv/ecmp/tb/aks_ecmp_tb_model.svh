// ============================================================================
// aks_ecmp_tb_model.svh
// Reference model: tables by version, hash and resolution
// ============================================================================

// Version v is the table state after the first v accepted commands since
// reset. Each table entry keeps the list of its changes, so any version that
// a request may have seen can be resolved without copying the tables.
class aks_ecmp_tb_model;

  typedef struct packed {
    logic        valid;
    logic [13:0] base;
    logic [12:0] size;
  } descriptor_t;

  typedef struct packed {
    logic        valid;
    logic [23:0] next_hop;
  } bucket_t;

  typedef struct packed {
    logic [4:0]  fields;
    logic [31:0] seed;
  } hash_setting_t;

  typedef struct {
    int unsigned version;
    descriptor_t value;
  } descriptor_change_t;

  typedef struct {
    int unsigned version;
    bucket_t     value;
  } bucket_change_t;

  typedef struct {
    int unsigned   version;
    hash_setting_t value;
  } hash_change_t;

  int unsigned        group_count;
  int unsigned        bucket_count;
  descriptor_change_t group_changes[int unsigned]     [$];
  bucket_change_t     bucket_changes[int unsigned]    [$];
  hash_change_t       hash_changes                [$];

  function new(int unsigned group_count, int unsigned bucket_count);
    this.group_count  = group_count;
    this.bucket_count = bucket_count;
    clear();
  endfunction

  // The state left by the sweep after reset
  function void clear();
    group_changes.delete();
    bucket_changes.delete();
    hash_changes.delete();
    hash_changes.push_back('{0, '{FIELDS_RESET, 32'h0}});
  endfunction

  // --------------------------------------------------------------------------
  // State at a version
  // --------------------------------------------------------------------------
  function descriptor_t group_at(int unsigned group, int unsigned version);
    if (!group_changes.exists(group)) return '0;
    for (int position = group_changes[group].size() - 1; position >= 0; position--) begin
      if (group_changes[group][position].version <= version)
        return group_changes[group][position].value;
    end
    return '0;
  endfunction

  function bucket_t bucket_at(int unsigned bucket, int unsigned version);
    if (!bucket_changes.exists(bucket)) return '0;
    for (int position = bucket_changes[bucket].size() - 1; position >= 0; position--) begin
      if (bucket_changes[bucket][position].version <= version) begin
        return bucket_changes[bucket][position].value;
      end
    end
    return '0;
  endfunction

  function hash_setting_t hash_at(int unsigned version);
    for (int position = hash_changes.size() - 1; position >= 0; position--) begin
      if (hash_changes[position].version <= version) return hash_changes[position].value;
    end
    return hash_changes[0].value;
  endfunction

  // A change made by a version after first and up to last
  function bit group_changed(int unsigned group, int unsigned first, int unsigned last);
    if (!group_changes.exists(group)) return 0;
    for (int position = 0; position < group_changes[group].size(); position++) begin
      if (group_changes[group][position].version > first &&
          group_changes[group][position].version <= last) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function bit bucket_changed(int unsigned bucket, int unsigned first, int unsigned last);
    if (!bucket_changes.exists(bucket)) return 0;
    for (int position = 0; position < bucket_changes[bucket].size(); position++) begin
      if (bucket_changes[bucket][position].version > first &&
          bucket_changes[bucket][position].version <= last) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function bit hash_changed(int unsigned first, int unsigned last);
    foreach (hash_changes[position]) begin
      if (hash_changes[position].version > first && hash_changes[position].version <= last)
        return 1;
    end
    return 0;
  endfunction

  // --------------------------------------------------------------------------
  // Commands
  // --------------------------------------------------------------------------
  // Rules are checked in the order opcode, index, range
  function int unsigned expected_code(logic [3:0] opcode, logic [15:0] index, staging_t staging);
    int unsigned base;
    int unsigned size;
    case (opcode)
      OPC_WRITE_GROUP: begin
        if (index >= group_count) return CODE_BAD_INDEX;
        if (staging.group_base[31]) begin
          base = staging.group_base[15:0];
          size = staging.group_size[15:0];
          if (size == 0 || size > REGION_MAX || base + size > bucket_count) return CODE_BAD_RANGE;
        end
        return CODE_OK;
      end
      OPC_WRITE_BUCKET, OPC_WRITE_BUCKET_IF_IDLE: begin
        return index < bucket_count ? CODE_OK : CODE_BAD_INDEX;
      end
      OPC_READ_ACTIVITY: return index < bucket_count / ROW_BUCKETS ? CODE_OK : CODE_BAD_INDEX;
      OPC_SET_HASH: return CODE_OK;
      default: return CODE_BAD_OPCODE;
    endcase
  endfunction

  // Records the effect of the command that makes the given version. A
  // conditional write takes effect only with the outcome OK.
  function void apply(command_record_t command, int unsigned version, bit written);
    descriptor_t descriptor;
    bucket_t     bucket;
    if (command.code != CODE_OK) return;
    case (command.opcode)
      OPC_WRITE_GROUP: begin
        descriptor = '0;
        if (command.staging.group_base[31]) begin
          descriptor.valid = 1'b1;
          descriptor.base  = command.staging.group_base[13:0];
          descriptor.size  = command.staging.group_size[12:0];
        end
        group_changes[command.index].push_back('{version, descriptor});
      end
      OPC_WRITE_BUCKET, OPC_WRITE_BUCKET_IF_IDLE: begin
        if (command.opcode == OPC_WRITE_BUCKET || written) begin
          bucket.valid = command.staging.bucket[31];
          bucket.next_hop = command.staging.bucket[23:0];
          bucket_changes[command.index].push_back('{version, bucket});
        end
      end
      OPC_SET_HASH: begin
        hash_changes.push_back('{version, '{command.staging.fields[4:0], command.staging.seed}});
      end
      default: ;
    endcase
  endfunction

  // --------------------------------------------------------------------------
  // Hash
  // --------------------------------------------------------------------------
  // CRC-32C, reflected: each byte enters least significant bit first into a
  // register that starts at all ones and shifts right, and the result is
  // inverted. The first byte sits in the top bits of the input.
  static function logic [31:0] crc32c(logic [103:0] message, int unsigned byte_count = 13);
    logic [31:0] crc;
    logic [ 7:0] data;
    crc = 32'hFFFF_FFFF;
    for (int byte_index = 0; byte_index < byte_count; byte_index++) begin
      data = message[8*(byte_count-1-byte_index)+:8];
      for (int bit_index = 0; bit_index < 8; bit_index++) begin
        if (crc[0] ^ data[bit_index]) crc = (crc >> 1) ^ 32'h82F6_3B78;
        else crc = crc >> 1;
      end
    end
    return ~crc;
  endfunction

  static function logic [103:0] hash_input(flow_t flow, logic [4:0] fields);
    logic [31:0] src_addr;
    logic [31:0] dst_addr;
    logic [15:0] src_port;
    logic [15:0] dst_port;
    logic [ 7:0] protocol;
    src_addr = fields[0] ? flow.src_addr : '0;
    dst_addr = fields[1] ? flow.dst_addr : '0;
    src_port = fields[2] && !flow.fragment ? flow.src_port : '0;
    dst_port = fields[3] && !flow.fragment ? flow.dst_port : '0;
    protocol = fields[4] ? flow.protocol : '0;
    return {src_addr, dst_addr, src_port, dst_port, protocol};
  endfunction

  static function logic [15:0] flow_hash(flow_t flow, hash_setting_t setting);
    logic [31:0] crc;
    logic [63:0] product;
    crc = crc32c(hash_input(flow, setting.fields));
    product = 64'(crc ^ setting.seed) * 64'h9E37_79B1;
    return product[31:16];
  endfunction

  // The published check value and the worked example of the interface
  // specification, section 3.2, with a group at base 100 of 1,000 buckets
  static function void check_examples();
    req_bits_t            data;
    hash_setting_t        setting;
    logic          [31:0] seeds   [4];
    logic          [ 4:0] fields  [4];
    logic          [15:0] hashes  [4];
    int unsigned          buckets [4];
    logic          [15:0] hash;
    int unsigned          bucket;
    seeds   = '{32'h0, 32'h1234_ABCD, 32'h0, 32'h0};
    fields  = '{5'h1F, 5'h1F, 5'h1F, 5'h03};
    hashes  = '{16'h25F4, 16'h6FEB, 16'h8930, 16'h4E4A};
    buckets = '{248, 537, 635, 405};
    if (crc32c({32'h0, "123456789"}, 9) !== 32'hE306_9283) begin
      tb_error("the model's CRC-32C misses the published check value");
    end
    foreach (seeds[example]) begin
      data = 128'h0000_0006_0050_3039_C0A8_0102_0A00_0001;
      data[118] = example == 2;
      setting.seed = seeds[example];
      setting.fields = fields[example];
      hash = flow_hash(request_flow(data), setting);
      bucket = 100 + ((32'(hash) * 1_000) >> 16);
      if (hash !== hashes[example] || bucket != buckets[example]) begin
        tb_error($sformatf(
                 "the model gives hash 0x%04h and bucket %0d for worked example %0d, not 0x%04h and %0d",
                 hash,
                 bucket,
                 example,
                 hashes[example],
                 buckets[example]
                 ));
      end
    end
  endfunction

  // --------------------------------------------------------------------------
  // Resolution
  // --------------------------------------------------------------------------
  function result_bits_t resolve_hashed(logic [15:0] hash, user_bits_t user, int unsigned version);
    descriptor_t descriptor;
    bucket_t     bucket;
    int unsigned group;
    int unsigned index;
    group = user[31:16];
    if (group >= group_count) return make_result(user[15:0], STATUS_NO_GROUP, 0, '0);
    descriptor = group_at(group, version);
    if (!descriptor.valid) return make_result(user[15:0], STATUS_NO_GROUP, 0, '0);
    index  = descriptor.base + ((32'(hash) * descriptor.size) >> 16);
    bucket = bucket_at(index, version);
    if (!bucket.valid) return make_result(user[15:0], STATUS_NO_BUCKET, index, '0);
    return make_result(user[15:0], STATUS_OK, index, bucket.next_hop);
  endfunction

  function result_bits_t resolve(req_bits_t data, user_bits_t user, int unsigned version);
    return resolve_hashed(flow_hash(request_flow(data), hash_at(version)), user, version);
  endfunction

endclass
