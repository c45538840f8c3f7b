// ============================================================================
// aks_fv_reg_slice.sv
// Transfer proof of the register slice
// ============================================================================

module aks_fv_reg_slice (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic accept_i,
    input  logic in_valid_i,
    input  logic out_ready_i,
    output logic in_ready_o,
    output logic out_valid_o
);

  localparam int unsigned SERIAL_W = 4;
  localparam int unsigned CAPACITY = 2;

  typedef logic [SERIAL_W-1:0] serial_t;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  // Each transfer carries its input number; the slice never looks at the data
  serial_t in_serial_q;
  serial_t out_serial_q;
  serial_t out_data;
  serial_t held;
  logic    in_fire;
  logic    out_fire;
  logic    accept_q;

  aks_reg_slice #(
      .WIDTH(SERIAL_W)
  ) u_slice (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .accept_i   (accept_i),
      .in_valid_i (in_valid_i),
      .in_ready_o (in_ready_o),
      .in_data_i  (in_serial_q),
      .out_valid_o(out_valid_o),
      .out_ready_i(out_ready_i),
      .out_data_o (out_data)
  );

  assign in_fire  = in_valid_i && in_ready_o;
  assign out_fire = out_valid_o && out_ready_i;
  assign held     = serial_t'(in_serial_q - out_serial_q);

  // --------------------------------------------------------------------------
  // Transfer numbers
  // --------------------------------------------------------------------------
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_serial_q  <= '0;
      out_serial_q <= '0;
      accept_q     <= 1'b0;
    end else begin
      if (in_fire) begin
        in_serial_q <= in_serial_q + serial_t'(1);
      end
      if (out_fire) begin
        out_serial_q <= out_serial_q + serial_t'(1);
      end
      accept_q <= accept_i;
    end
  end

  // --------------------------------------------------------------------------
  // Properties
  // --------------------------------------------------------------------------
`ifdef FORMAL
  logic initial_q = 1'b1;

  always_ff @(posedge clk_i) begin
    initial_q <= 1'b0;
  end

  reset_first_m :
  assume property (@(posedge clk_i) !initial_q || !rst_ni);

  order_f :
  assert property (@(posedge clk_i) !rst_ni || !out_valid_o || (out_data == out_serial_q));
  valid_f :
  assert property (@(posedge clk_i) !rst_ni || (out_valid_o == (held != '0)));
  capacity_f :
  assert property (@(posedge clk_i) !rst_ni || (held <= serial_t'(CAPACITY)));
  closed_f :
  assert property (@(posedge clk_i) !rst_ni || accept_q || !in_ready_o);

  skid_c :
  cover property (@(posedge clk_i) rst_ni && (held == serial_t'(CAPACITY)) && out_fire);
`else
  // Oldest transfer is at the output: order, nothing lost, nothing duplicated
  order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o |-> out_data == out_serial_q)
  else $error("%m: slice output is not the oldest transfer");

  // A transfer held is always offered
  valid_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) out_valid_o == (held != '0))
  else $error("%m: slice output valid differs from the transfers held");

  // Main and skid registers hold two transfers at most
  capacity_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) held <= serial_t'(CAPACITY))
  else $error("%m: slice holds more than two transfers");

  // A low accept closes the input from the next cycle on
  closed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !accept_i |=> !in_ready_o)
  else $error("%m: slice input ready while closed");

  skid_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) held == serial_t'(CAPACITY) && out_fire);
`endif

endmodule
