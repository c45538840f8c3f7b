// ============================================================================
// aks_tb_axi_mem.sv
// Four-port AXI4 memory model with random latency
// ============================================================================

module aks_tb_axi_mem
  import aks_lpm_pkg::*;
  import aks_tb_pkg::*;
#(
    parameter int unsigned PORTS = 4
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // Write address
    input  logic [PORTS-1:0][AXI_ID_W-1:0] awid_i,
    input  logic [PORTS-1:0][  ADDR_W-1:0] awaddr_i,
    input  logic [PORTS-1:0][         7:0] awlen_i,
    input  logic [PORTS-1:0][         2:0] awsize_i,
    input  logic [PORTS-1:0][         1:0] awburst_i,
    input  logic [PORTS-1:0]               awvalid_i,
    output logic [PORTS-1:0]               awready_o,
    // Write data
    input  logic [PORTS-1:0][  DATA_W-1:0] wdata_i,
    input  logic [PORTS-1:0][  STRB_W-1:0] wstrb_i,
    input  logic [PORTS-1:0]               wlast_i,
    input  logic [PORTS-1:0]               wvalid_i,
    output logic [PORTS-1:0]               wready_o,
    // Write response
    output logic [PORTS-1:0][AXI_ID_W-1:0] bid_o,
    output logic [PORTS-1:0][         1:0] bresp_o,
    output logic [PORTS-1:0]               bvalid_o,
    input  logic [PORTS-1:0]               bready_i,
    // Read address
    input  logic [PORTS-1:0][AXI_ID_W-1:0] arid_i,
    input  logic [PORTS-1:0][  ADDR_W-1:0] araddr_i,
    input  logic [PORTS-1:0][         7:0] arlen_i,
    input  logic [PORTS-1:0][         2:0] arsize_i,
    input  logic [PORTS-1:0][         1:0] arburst_i,
    input  logic [PORTS-1:0]               arvalid_i,
    output logic [PORTS-1:0]               arready_o,
    // Read data
    output logic [PORTS-1:0][AXI_ID_W-1:0] rid_o,
    output logic [PORTS-1:0][  DATA_W-1:0] rdata_o,
    output logic [PORTS-1:0][         1:0] rresp_o,
    output logic [PORTS-1:0]               rlast_o,
    output logic [PORTS-1:0]               rvalid_o,
    input  logic [PORTS-1:0]               rready_i
);

  localparam int unsigned ID_COUNT = 1 << AXI_ID_W;

  typedef struct {
    logic [AXI_ID_W-1:0] id;
    longint unsigned     beat;
    longint unsigned     start_cycle;
    longint unsigned     due_cycle;
    logic [1:0]          resp;
    logic [STRB_W-1:0]   strobe;
  } access_t;

  typedef struct {
    beat_data_t        data;
    logic [STRB_W-1:0] strobe;
    longint unsigned   cycle;
  } write_data_t;

  // --------------------------------------------------------------------------
  // Per-port state
  // --------------------------------------------------------------------------
  access_t                      read_wait       [PORTS]            [       $];
  access_t                      read_held       [PORTS]            [       $];
  access_t                      write_wait      [PORTS]            [       $];
  access_t                      write_addr      [PORTS]            [       $];
  write_data_t                  write_data      [PORTS]            [       $];
  access_t                      read_shown      [PORTS];
  access_t                      write_shown     [PORTS];
  longint unsigned              read_last_due   [PORTS]            [ID_COUNT];
  longint unsigned              write_last_due  [PORTS]            [ID_COUNT];
  bit                           read_outstanding[PORTS]            [ID_COUNT];
  logic            [STRB_W-1:0] write_pending   [longint unsigned];
  int unsigned                  descending_step;
  bit                           in_reset;
  bit                           release_held;

  initial begin
    awready_o       = '0;
    wready_o        = '0;
    bvalid_o        = '0;
    bid_o           = '0;
    bresp_o         = '0;
    arready_o       = '0;
    rvalid_o        = '0;
    rid_o           = '0;
    rdata_o         = '0;
    rresp_o         = '0;
    rlast_o         = '0;
    in_reset        = 1'b0;
    descending_step = 0;
    flush();
  end

  function automatic void flush();
    for (int port = 0; port < PORTS; port++) begin
      read_wait[port].delete();
      read_held[port].delete();
      mem_read_held[port] = 0;
      write_wait[port].delete();
      write_addr[port].delete();
      write_data[port].delete();
      for (int id = 0; id < ID_COUNT; id++) begin
        read_last_due[port][id]    = 0;
        write_last_due[port][id]   = 0;
        read_outstanding[port][id] = 0;
      end
    end
    write_pending.delete();
  endfunction

  function automatic int unsigned draw_latency();
    int unsigned span;
    case (mem_latency_mode)
      LATENCY_FIXED: return mem_latency_min;
      LATENCY_DESCENDING: begin
        // Each access answers earlier than the one before, so responses come back reversed
        span = mem_latency_max - mem_latency_min + 1;
        descending_step = (descending_step + 1) % span;
        return mem_latency_max - descending_step;
      end
      default: return $urandom_range(mem_latency_min, mem_latency_max);
    endcase
  endfunction

  function automatic logic [1:0] draw_error(longint unsigned beat, bit is_write);
    // Errors drawn by rate are DECERR one time in four
    if (is_write) begin
      if (mem_write_error_beat.exists(beat)) return mem_write_error_beat[beat];
      if (mem_write_error_ppm > 0 && $urandom_range(999_999) < mem_write_error_ppm) begin
        return $urandom_range(3) == 0 ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      end
    end else begin
      if (mem_read_error_beat.exists(beat)) return mem_read_error_beat[beat];
      if (mem_read_error_ppm > 0 && $urandom_range(999_999) < mem_read_error_ppm) begin
        return $urandom_range(3) == 0 ? AXI_RESP_DECERR : AXI_RESP_SLVERR;
      end
    end
    return AXI_RESP_OKAY;
  endfunction

  // Accesses leave in due order; equal due cycles keep arrival order
  function automatic void insert_by_due(ref access_t waiting[$], input access_t access);
    int index;
    index = waiting.size();
    while (index > 0 && waiting[index-1].due_cycle > access.due_cycle) index--;
    waiting.insert(index, access);
  endfunction

  function automatic void check_region(int port, longint unsigned address, bit is_write);
    longint unsigned table_start;
    longint unsigned table_end;
    longint unsigned group_start;
    longint unsigned group_end;
    if (!mem_region_check) return;
    table_start = longint'(mem_table_base) << 30;
    table_end   = table_start + (longint'(mem_vrf_count) << 26);
    group_start = longint'(mem_group_base) << 26;
    group_end   = group_start + (longint'(mem_group_count) << 10);
    if (!((address >= table_start && address < table_end) || (address >= group_start && address < group_end))) begin
      tb_error($sformatf(
               "port %0d: %s of 0x%09h outside the table and group regions",
               port,
               is_write ? "write" : "read",
               address
               ));
    end
  endfunction

  // --------------------------------------------------------------------------
  // Channels
  // --------------------------------------------------------------------------
  always @(posedge clk_i) begin
    if (!rst_ni) begin
      // Responses already shown stay on the bus through reset when asked to,
      // so the block is seen to refuse them.
      in_reset = 1'b1;
      arready_o <= '0;
      awready_o <= '0;
      wready_o  <= '0;
      if (mem_reset_inject) begin
        for (int port = 0; port < PORTS; port++) begin
          if (!rvalid_o[port]) begin
            rvalid_o[port] <= 1'b1;
            rid_o[port] <= AXI_ID_W'($urandom());
            rdata_o[port] <= {8{$urandom()}};
            rresp_o[port] <= AXI_RESP_OKAY;
            rlast_o[port] <= 1'b1;
          end
          if (!bvalid_o[port]) begin
            bvalid_o[port] <= 1'b1;
            bid_o[port] <= AXI_ID_W'($urandom());
            bresp_o[port] <= AXI_RESP_OKAY;
          end
        end
      end else begin
        rvalid_o <= '0;
        bvalid_o <= '0;
      end
    end else if (in_reset) begin
      // First edge after reset: the memory leaves reset with the block
      in_reset = 1'b0;
      flush();
      rvalid_o  <= '0;
      bvalid_o  <= '0;
      arready_o <= '1;
      awready_o <= '1;
      wready_o  <= '1;
    end else begin
      release_held = 0;
      if (mem_read_release_armed) begin
        for (int port = 0; port < PORTS; port++) begin
          if (arvalid_i[port] && arready_o[port] && (longint'(araddr_i[port]) >> 5) == mem_read_release_beat) begin
            release_held = 1;
          end
        end
        if (release_held) begin
          mem_read_release_armed = 0;
          mem_read_hold.delete();
        end
      end
      for (int port = 0; port < PORTS; port++) begin
        serve_port(port);
      end
    end
  end

  task automatic serve_port(int port);
    access_t     access;
    write_data_t data_beat;
    bit          r_taken;
    bit          b_taken;
    int unsigned latency;

    // An ID is reused only after the R beat of its earlier read was taken
    if (arvalid_i[port] && arready_o[port] && read_outstanding[port][arid_i[port]]) begin
      tb_error(
          $sformatf(
          "port %0d: AR with ID %0d while a read with that ID is outstanding", port, arid_i[port]));
    end

    // Read data
    r_taken = rvalid_o[port] && rready_i[port];
    if (r_taken) read_outstanding[port][read_shown[port].id] = 0;
    if (r_taken || !rvalid_o[port]) begin
      if (!mem_r_hold[port] && read_wait[port].size() > 0 && read_wait[port][0].due_cycle <= cycle) begin
        access = read_wait[port].pop_front();
        read_shown[port] = access;
        rvalid_o[port] <= 1'b1;
        rid_o[port] <= access.id;
        rresp_o[port] <= access.resp;
        rlast_o[port] <= 1'b1;
        // Error data is random so that a block using it is caught
        rdata_o[port] <= access.resp == AXI_RESP_OKAY ? mem_store.read_beat(
            access.beat
        ) : {8{$urandom()}};
        latency = int'(cycle + 1 - access.start_cycle);
        mem_read_latency_sum += latency;
        if (latency > mem_read_latency_max) mem_read_latency_max = latency;
        if (mem_log_reads) begin
          mem_read_log.push_back('{access.beat, port, access.start_cycle, latency, access.resp});
        end
      end else begin
        rvalid_o[port] <= 1'b0;
      end
    end

    // Held reads, due from this edge
    if (release_held || mem_read_release[port] > 0) begin
      while (read_held[port].size() > 0 && (release_held || mem_read_release[port] > 0)) begin
        access = read_held[port].pop_front();
        access.due_cycle = cycle;
        insert_by_due(read_wait[port], access);
        if (!release_held) mem_read_release[port]--;
      end
      mem_read_release[port] = 0;
      mem_read_held[port] = read_held[port].size();
    end

    // Write response
    b_taken = bvalid_o[port] && bready_i[port];
    if (b_taken && write_pending.exists(write_shown[port].beat)) begin
      write_pending[write_shown[port].beat] &= ~write_shown[port].strobe;
      if (write_pending[write_shown[port].beat] == 0) write_pending.delete(write_shown[port].beat);
    end
    if (b_taken || !bvalid_o[port]) begin
      if (write_wait[port].size() > 0 && write_wait[port][0].due_cycle <= cycle) begin
        access = write_wait[port].pop_front();
        write_shown[port] = access;
        bvalid_o[port] <= 1'b1;
        bid_o[port] <= access.id;
        bresp_o[port] <= access.resp;
        latency = int'(cycle + 1 - access.start_cycle);
        if (latency > mem_write_latency_max) mem_write_latency_max = latency;
        if (mem_log_writes) begin
          mem_write_log.push_back('{access.beat, port, access.start_cycle, latency, access.resp});
        end
      end else begin
        bvalid_o[port] <= 1'b0;
      end
    end

    // Read address
    if (arvalid_i[port] && arready_o[port]) begin
      access.id = arid_i[port];
      access.beat = longint'(araddr_i[port]) >> 5;
      access.start_cycle = cycle;
      access.due_cycle = cycle + draw_latency() - 1;
      if (mem_read_delay_once.exists(access.beat)) begin
        access.due_cycle = cycle + mem_read_delay_once[access.beat] - 1;
        mem_read_delay_once.delete(access.beat);
      end
      if (mem_read_due_once.exists(access.beat)) begin
        if (mem_read_due_once[access.beat] > cycle)
          access.due_cycle = mem_read_due_once[access.beat];
        mem_read_due_once.delete(access.beat);
      end
      if (access.due_cycle <= read_last_due[port][access.id]) begin
        access.due_cycle = read_last_due[port][access.id] + 1;
      end
      read_last_due[port][access.id] = access.due_cycle;
      read_outstanding[port][access.id] = 1;
      access.resp = draw_error(access.beat, 0);
      if (access.resp != AXI_RESP_OKAY) mem_read_errors++;
      mem_reads++;
      check_region(port, araddr_i[port], 0);
      if (mem_read_hold.exists(access.beat)) begin
        read_held[port].push_back(access);
        mem_read_held[port] = read_held[port].size();
      end else begin
        insert_by_due(read_wait[port], access);
      end
    end

    // Write address and data, paired in order
    if (awvalid_i[port] && awready_o[port]) begin
      access.id = awid_i[port];
      access.beat = longint'(awaddr_i[port]) >> 5;
      access.start_cycle = cycle;
      access.due_cycle = cycle + draw_latency() - 1;
      if (mem_write_delay_once.exists(access.beat)) begin
        access.due_cycle = cycle + mem_write_delay_once[access.beat] - 1;
        mem_write_delay_once.delete(access.beat);
      end
      access.resp = AXI_RESP_OKAY;
      check_region(port, awaddr_i[port], 1);
      write_addr[port].push_back(access);
    end
    if (wvalid_i[port] && wready_o[port]) begin
      data_beat.data   = wdata_i[port];
      data_beat.strobe = wstrb_i[port];
      data_beat.cycle  = cycle;
      write_data[port].push_back(data_beat);
    end
    while (write_addr[port].size() > 0 && write_data[port].size() > 0) begin
      access = write_addr[port].pop_front();
      data_beat = write_data[port].pop_front();
      access.strobe = data_beat.strobe;

      // Two writes outstanding on one beat never share a strobe
      if (write_pending.exists(
              access.beat
          ) && (write_pending[access.beat] & access.strobe) != 0) begin
        tb_error($sformatf(
                 "port %0d: write of beat 0x%0h overlaps the strobes 0x%08h of a write still outstanding",
                 port,
                 access.beat,
                 write_pending[access.beat]
                 ));
      end
      if (write_pending.exists(access.beat)) write_pending[access.beat] |= access.strobe;
      else write_pending[access.beat] = access.strobe;

      access.resp = draw_error(access.beat, 1);
      if (access.resp == AXI_RESP_OKAY || mem_write_error_applies) begin
        mem_store.write_beat(access.beat, data_beat.data, data_beat.strobe);
      end
      if (access.resp != AXI_RESP_OKAY) mem_write_errors++;
      mem_writes++;
      if (access.due_cycle < cycle) access.due_cycle = cycle;
      if (access.due_cycle <= write_last_due[port][access.id]) begin
        access.due_cycle = write_last_due[port][access.id] + 1;
      end
      write_last_due[port][access.id] = access.due_cycle;
      insert_by_due(write_wait[port], access);
    end

    // Ready for the next cycle
    arready_o[port] <= mem_ar_ready_percent >= 100 || $urandom_range(99) < mem_ar_ready_percent;
    awready_o[port] <= mem_aw_ready_percent >= 100 || $urandom_range(99) < mem_aw_ready_percent;
    wready_o[port]  <= mem_w_ready_percent >= 100 || $urandom_range(99) < mem_w_ready_percent;
  endtask

  // verilog_format: off
  // --------------------------------------------------------------------------
  // AXI rules and port interleave
  // --------------------------------------------------------------------------
  property held_until_taken(valid, ready, payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(payload);
  endproperty

  for (genvar port = 0; port < PORTS; port++) begin : gen_check
    ar_format :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     arvalid_i[port] |-> arlen_i[port] == 8'd0 && arsize_i[port] == 3'd5 && arburst_i[port] == 2'b01 &&
                     araddr_i[port][4:0] == 5'd0 && port_of_address(araddr_i[port]) == 2'(port))
    else tb_error($sformatf("port %0d: AR of 0x%09h breaks LEN 0, SIZE 5, INCR, alignment or interleave", port,
                            araddr_i[port]));

    aw_format :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     awvalid_i[port] |-> awlen_i[port] == 8'd0 && awsize_i[port] == 3'd5 && awburst_i[port] == 2'b01 &&
                     awaddr_i[port][4:0] == 5'd0 && port_of_address(awaddr_i[port]) == 2'(port))
    else tb_error($sformatf("port %0d: AW of 0x%09h breaks LEN 0, SIZE 5, INCR, alignment or interleave", port,
                            awaddr_i[port]));

    w_last :
    assert property (@(posedge clk_i) disable iff (!rst_ni) wvalid_i[port] |-> wlast_i[port])
    else tb_error($sformatf("port %0d: W beat without WLAST", port));

    ar_stable :
    assert property (held_until_taken(arvalid_i[port], arready_o[port],
                                      {arid_i[port], araddr_i[port], arlen_i[port], arsize_i[port], arburst_i[port]}))
    else tb_error($sformatf("port %0d: AR dropped or changed before ARREADY", port));

    aw_stable :
    assert property (held_until_taken(awvalid_i[port], awready_o[port],
                                      {awid_i[port], awaddr_i[port], awlen_i[port], awsize_i[port], awburst_i[port]}))
    else tb_error($sformatf("port %0d: AW dropped or changed before AWREADY", port));

    w_stable :
    assert property (held_until_taken(wvalid_i[port], wready_o[port], {wdata_i[port], wstrb_i[port], wlast_i[port]}))
    else tb_error($sformatf("port %0d: W dropped or changed before WREADY", port));

    valid_known :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !$isunknown({arvalid_i[port], awvalid_i[port], wvalid_i[port], rready_i[port], bready_i[port]}))
    else tb_error($sformatf("port %0d: a valid or ready of the block is X", port));
  end

  // verilog_format: on

endmodule
