// ============================================================================
// aks_tb_mem_store.svh
// Sparse beat storage of the memory model
// ============================================================================

class aks_tb_mem_store;

  // Beats never written read as zero
  beat_data_t beats[longint unsigned];

  function void clear();
    beats.delete();
  endfunction

  function beat_data_t read_beat(longint unsigned beat);
    if (beats.exists(beat)) return beats[beat];
    return '0;
  endfunction

  function void write_beat(longint unsigned beat, beat_data_t data, logic [31:0] strobe);
    beat_data_t value;
    value = read_beat(beat);
    for (int byte_index = 0; byte_index < 32; byte_index++) begin
      if (strobe[byte_index]) value[byte_index*8+:8] = data[byte_index*8+:8];
    end
    beats[beat] = value;
  endfunction

  function void write_entry(longint unsigned address, entry_word_t value);
    beat_data_t data;
    data = '0;
    data[address[4:2]*32+:32] = value;
    write_beat(address >> 5, data, 32'hF << (address[4:2] * 4));
  endfunction

  function entry_word_t read_entry(longint unsigned address);
    beat_data_t data;
    data = read_beat(address >> 5);
    return data[address[4:2]*32+:32];
  endfunction

endclass
