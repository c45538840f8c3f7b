// ============================================================================
// aks_axil_slave.sv
// AXI4-Lite slave channels with register strobes
// ============================================================================

`include "aks_assert.svh"

module aks_axil_slave #(
    parameter  int unsigned ADDR_W = 12,
    parameter  int unsigned DATA_W = 32,
    localparam int unsigned STRB_W = DATA_W / 8
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // AXI4-Lite slave
    input  logic [ADDR_W-1:0] s_axil_awaddr_i,
    input  logic              s_axil_awvalid_i,
    output logic              s_axil_awready_o,
    input  logic [DATA_W-1:0] s_axil_wdata_i,
    input  logic [STRB_W-1:0] s_axil_wstrb_i,
    input  logic              s_axil_wvalid_i,
    output logic              s_axil_wready_o,
    output logic [       1:0] s_axil_bresp_o,
    output logic              s_axil_bvalid_o,
    input  logic              s_axil_bready_i,
    input  logic [ADDR_W-1:0] s_axil_araddr_i,
    input  logic              s_axil_arvalid_i,
    output logic              s_axil_arready_o,
    output logic [DATA_W-1:0] s_axil_rdata_o,
    output logic [       1:0] s_axil_rresp_o,
    output logic              s_axil_rvalid_o,
    input  logic              s_axil_rready_i,
    // Write strobe
    output logic              write_valid_o,
    output logic [ADDR_W-1:0] write_addr_o,
    output logic [DATA_W-1:0] write_data_o,
    output logic [STRB_W-1:0] write_strb_o,
    input  logic              write_error_i,
    // Read strobe
    output logic              read_valid_o,
    output logic [ADDR_W-1:0] read_addr_o,
    input  logic [DATA_W-1:0] read_data_i,
    input  logic              read_error_i
);

  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // ==========================================================================
  // Write channel
  // ==========================================================================
  logic              write_ready_q;
  logic              write_ready_d;
  logic              write_held_q;
  logic              write_held_d;
  logic [ADDR_W-1:0] aw_addr_q;
  logic [DATA_W-1:0] w_data_q;
  logic [STRB_W-1:0] w_strb_q;
  logic              b_valid_q;
  logic              b_valid_d;
  logic [       1:0] b_resp_q;
  logic              write_fire;
  logic              b_fire;
  logic              write_go;

  // AWREADY and WREADY are one register, raised only after both valids have
  // been seen with the slot free. A write is thus never half taken, because a
  // reset would leave that half to be paired with half of a later write.
  assign write_fire    = s_axil_awvalid_i && s_axil_wvalid_i && write_ready_q;
  assign b_fire        = b_valid_q && s_axil_bready_i;

  // The next write is taken while the previous response waits, and the write
  // itself waits for the response register to be free
  assign write_go      = write_held_q && !b_valid_q;

  assign write_held_d  = (write_held_q && !write_go) || write_fire;
  assign write_ready_d = s_axil_awvalid_i && s_axil_wvalid_i && !write_held_d;
  assign b_valid_d     = (b_valid_q && !b_fire) || write_go;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_ready_q <= 1'b0;
      write_held_q  <= 1'b0;
      b_valid_q     <= 1'b0;
      b_resp_q      <= RESP_OKAY;
    end else begin
      write_ready_q <= write_ready_d;
      write_held_q  <= write_held_d;
      b_valid_q     <= b_valid_d;
      if (write_go) begin
        b_resp_q <= write_error_i ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_fire) begin
      aw_addr_q <= s_axil_awaddr_i;
      w_data_q  <= s_axil_wdata_i;
      w_strb_q  <= s_axil_wstrb_i;
    end
  end

  assign s_axil_awready_o = write_ready_q;
  assign s_axil_wready_o  = write_ready_q;
  assign s_axil_bvalid_o  = b_valid_q;
  assign s_axil_bresp_o   = b_resp_q;

  assign write_valid_o    = write_go;
  assign write_addr_o     = aw_addr_q;
  assign write_data_o     = w_data_q;
  assign write_strb_o     = w_strb_q;

  // ==========================================================================
  // Read channel
  // ==========================================================================
  logic              ar_ready_q;
  logic              ar_held_q;
  logic              ar_held_d;
  logic [ADDR_W-1:0] ar_addr_q;
  logic              r_valid_q;
  logic              r_valid_d;
  logic [DATA_W-1:0] r_data_q;
  logic [       1:0] r_resp_q;
  logic              ar_fire;
  logic              r_fire;
  logic              read_go;

  assign ar_fire   = s_axil_arvalid_i && ar_ready_q;
  assign r_fire    = r_valid_q && s_axil_rready_i;

  // The address is taken while the previous data waits, and the read itself
  // waits for the data register to be free
  assign read_go   = ar_held_q && !r_valid_q;

  assign ar_held_d = (ar_held_q && !read_go) || ar_fire;
  assign r_valid_d = (r_valid_q && !r_fire) || read_go;

  // A refused read returns zero data
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_ready_q <= 1'b0;
      ar_held_q  <= 1'b0;
      r_valid_q  <= 1'b0;
      r_data_q   <= '0;
      r_resp_q   <= RESP_OKAY;
    end else begin
      ar_ready_q <= !ar_held_d;
      ar_held_q  <= ar_held_d;
      r_valid_q  <= r_valid_d;
      if (read_go) begin
        r_data_q <= read_error_i ? '0 : read_data_i;
        r_resp_q <= read_error_i ? RESP_SLVERR : RESP_OKAY;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_fire) begin
      ar_addr_q <= s_axil_araddr_i;
    end
  end

  assign s_axil_arready_o = ar_ready_q;
  assign s_axil_rvalid_o  = r_valid_q;
  assign s_axil_rdata_o   = r_data_q;
  assign s_axil_rresp_o   = r_resp_q;

  assign read_valid_o     = read_go;
  assign read_addr_o      = ar_addr_q;

  // ==========================================================================
  // Assertions
  // ==========================================================================
  `AKS_ASSERT_STATIC(data_width_a, DATA_W == 32 || DATA_W == 64)

  // Host side
  `AKS_ASSERT_HANDSHAKE(aw_hold_a, s_axil_awvalid_i, s_axil_awready_o, s_axil_awaddr_i)
  `AKS_ASSERT_HANDSHAKE(w_hold_a, s_axil_wvalid_i, s_axil_wready_o, {s_axil_wdata_i, s_axil_wstrb_i
                        })
  `AKS_ASSERT_HANDSHAKE(ar_hold_a, s_axil_arvalid_i, s_axil_arready_o, s_axil_araddr_i)

  // Slave side
  `AKS_ASSERT_HANDSHAKE(b_hold_a, s_axil_bvalid_o, s_axil_bready_i, s_axil_bresp_o)
  `AKS_ASSERT_HANDSHAKE(r_hold_a, s_axil_rvalid_o, s_axil_rready_i, {s_axil_rdata_o, s_axil_rresp_o
                        })
  `AKS_ASSERT_NEVER(write_while_response_a, write_go && b_valid_q)
  `AKS_ASSERT_NEVER(read_while_data_a, read_go && r_valid_q)
  `AKS_ASSERT_NEVER(ready_while_held_a,
                    (write_ready_q && write_held_q) || (ar_ready_q && ar_held_q))
  `AKS_ASSERT(aw_with_w_a,
              (s_axil_awvalid_i && s_axil_awready_o) == (s_axil_wvalid_i && s_axil_wready_o))
  `AKS_ASSERT(error_data_zero_a,
              s_axil_rvalid_o && s_axil_rresp_o != RESP_OKAY |-> s_axil_rdata_o == '0)
  `AKS_ASSERT_KNOWN(valid_known_a, {s_axil_bvalid_o, s_axil_rvalid_o, write_valid_o, read_valid_o})
  `AKS_ASSERT_KNOWN(ready_known_a, {s_axil_awready_o, s_axil_wready_o, s_axil_arready_o})

`ifndef AKS_ASSERT_OFF
  // Writes taken on AW and W and not yet answered on B
  logic [1:0] writes_open_q;
  logic       write_taken;
  logic       b_taken;

  assign write_taken = s_axil_awvalid_i && s_axil_awready_o && s_axil_wvalid_i && s_axil_wready_o;
  assign b_taken     = s_axil_bvalid_o && s_axil_bready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_open_q <= '0;
    end else if (write_taken != b_taken) begin
      writes_open_q <= write_taken ? writes_open_q + 1'b1 : writes_open_q - 1'b1;
    end
  end

  `AKS_ASSERT(b_after_write_a, s_axil_bvalid_o |-> writes_open_q != '0)
  `AKS_ASSERT(writes_open_max_a, writes_open_q <= 2'd2)
`endif

  // Block side
  `AKS_ASSERT(write_known_a, write_valid_o |-> !$isunknown({write_addr_o, write_strb_o,
                                                            write_error_i}))
  `AKS_ASSERT(read_known_a, read_valid_o |-> !$isunknown({read_addr_o, read_error_i}))
  `AKS_ASSERT(read_data_known_a, read_valid_o && !read_error_i |-> !$isunknown(read_data_i))

endmodule
