// ============================================================================
// aks_fv_rr_arb.sv
// Bounded-wait proof of the round-robin arbiter
// ============================================================================

module aks_fv_rr_arb #(
    parameter  int unsigned N           = 4,
    // The grant is taken in every cycle that has one
    parameter  bit          TAKE_ALWAYS = 1'b0,
    localparam int unsigned IDX_W       = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic [    N-1:0] req_i,
    input  logic             advance_i,
    output logic             valid_o,
    output logic [    N-1:0] gnt_o,
    output logic [IDX_W-1:0] gnt_idx_o
);

  localparam int unsigned WAIT_W = $clog2(N + 1);

  typedef logic [WAIT_W-1:0] wait_t;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  logic advance;

  assign advance = TAKE_ALWAYS ? 1'b1 : advance_i;

  aks_rr_arb #(
      .N(N)
  ) u_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_i),
      .advance_i(advance),
      .valid_o  (valid_o),
      .gnt_o    (gnt_o),
      .gnt_idx_o(gnt_idx_o)
  );

  // --------------------------------------------------------------------------
  // Waiting counts
  // --------------------------------------------------------------------------
  // passed_q counts grants taken by others while a requester waits, and
  // waited_q the cycles it waits. A dropped request starts both again.
  wait_t [N-1:0] passed_q;
  wait_t [N-1:0] waited_q;
  logic  [N-1:0] bounded;

  for (genvar i = 0; i < N; i++) begin : gen_requester
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_q[i] <= '0;
        waited_q[i] <= '0;
      end else if (!req_i[i] || (gnt_o[i] && advance)) begin
        passed_q[i] <= '0;
        waited_q[i] <= '0;
      end else begin
        if (advance && valid_o && (passed_q[i] != wait_t'(N))) begin
          passed_q[i] <= passed_q[i] + wait_t'(1);
        end
        if (waited_q[i] != wait_t'(N)) begin
          waited_q[i] <= waited_q[i] + wait_t'(1);
        end
      end
    end

    assign bounded[i] = (passed_q[i] < wait_t'(N)) && (!TAKE_ALWAYS || (waited_q[i] < wait_t'(N)));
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

  // At most N - 1 other grants are taken before a waiting requester's own
  bounded_f :
  assert property (@(posedge clk_i) !rst_ni || (bounded == '1));
  onehot_f :
  assert property (@(posedge clk_i)
      !rst_ni || (((gnt_o & (gnt_o - 1'b1)) == '0) && ((gnt_o & ~req_i) == '0)));

  longest_c :
  cover property (@(posedge clk_i) rst_ni && (passed_q[0] == wait_t'(N - 1)) && gnt_o[0]);
`else
  for (genvar i = 0; i < N; i++) begin : gen_property
    bounded_a :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     req_i[i] && passed_q[i] == wait_t'(N - 1) && advance |-> gnt_o[i])
    else $error("%m: requester %0d passed over %0d times", i, N);

    if (TAKE_ALWAYS) begin : gen_cycles
      waited_a :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       req_i[i] && waited_q[i] == wait_t'(N - 1) |-> gnt_o[i])
      else $error("%m: requester %0d waited %0d cycles", i, N);
    end
  end

  onehot_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(gnt_o) && (gnt_o & ~req_i) == '0)
  else $error("%m: grant is not one-hot among the requests");

  longest_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) passed_q[0] == wait_t'(N - 1) && gnt_o[0]);
`endif

endmodule
