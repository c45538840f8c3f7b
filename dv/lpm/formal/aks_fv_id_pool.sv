// ============================================================================
// aks_fv_id_pool.sv
// Exclusive ownership proof of the read ID pool
// ============================================================================

module aks_fv_id_pool #(
    parameter  int unsigned ID_COUNT = 8,
    localparam int unsigned ID_W     = $clog2(ID_COUNT)
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            take_i,
    input  logic            free_i,
    input  logic [ID_W-1:0] free_id_i,
    output logic            avail_o,
    output logic [ID_W-1:0] id_o
);

  localparam int unsigned COUNT_W = $clog2(ID_COUNT + 1);

  typedef logic [COUNT_W-1:0] count_t;

  // --------------------------------------------------------------------------
  // Unit under proof
  // --------------------------------------------------------------------------
  aks_rs_id_pool #(
      .ID_COUNT(ID_COUNT)
  ) u_pool (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .avail_o  (avail_o),
      .id_o     (id_o),
      .take_i   (take_i),
      .free_i   (free_i),
      .free_id_i(free_id_i)
  );

  // --------------------------------------------------------------------------
  // Outstanding IDs
  // --------------------------------------------------------------------------
  logic   [ID_COUNT-1:0] owned_q;
  logic   [ID_COUNT-1:0] owned_d;
  count_t                owned_count;
  logic                  progress_armed_q;
  logic   [ID_COUNT-1:0] kept;

  always_comb begin
    owned_d = owned_q;
    if (free_i) begin
      owned_d[free_id_i] = 1'b0;
    end
    if (take_i) begin
      owned_d[id_o] = 1'b1;
    end
  end

  always_comb begin
    owned_count = '0;
    for (int unsigned id = 0; id < ID_COUNT; id++) begin
      owned_count = owned_count + count_t'(owned_q[id]);
    end
  end

  // Every ID is exactly one of free, prefetched or outstanding
  always_comb begin
    for (int unsigned id = 0; id < ID_COUNT; id++) begin
      kept[id] = (32'(u_pool.free_q[id]) + 32'(u_pool.next_valid_q && (u_pool.next_id_q == ID_W'(id)))
                  + 32'(owned_q[id])) == 32'd1;
    end
  end

  // Armed after a cycle out of reset without a take and with an ID not out
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_q          <= '0;
      progress_armed_q <= 1'b0;
    end else begin
      owned_q          <= owned_d;
      progress_armed_q <= !take_i && (owned_count != count_t'(ID_COUNT));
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
  take_avail_m :
  assume property (@(posedge clk_i) !rst_ni || !take_i || avail_o);
  free_owned_m :
  assume property (@(posedge clk_i) !rst_ni || !free_i || owned_q[free_id_i]);

  exclusive_f :
  assert property (@(posedge clk_i) !rst_ni || !avail_o || !owned_q[id_o]);
  kept_f :
  assert property (@(posedge clk_i) !rst_ni || (kept == '1));
  progress_f :
  assert property (@(posedge clk_i)
      !rst_ni || !progress_armed_q || (owned_count == count_t'(ID_COUNT)) || avail_o);

  exhausted_c :
  cover property (@(posedge clk_i) rst_ni && (owned_count == count_t'(ID_COUNT)) && free_i);
`else
  // Environment: take only an offered ID, free only an outstanding one
  take_avail_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) take_i |-> avail_o)
  else $error("%m: take without an offered ID");

  free_owned_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) free_i |-> owned_q[free_id_i])
  else $error("%m: free of an ID that is not outstanding");

  // The offered ID is never one that is outstanding
  exclusive_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) avail_o |-> !owned_q[id_o])
  else $error("%m: ID %0d offered while outstanding", id_o);

  // No ID is lost or held twice
  kept_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) kept == '1)
  else $error("%m: ID bookkeeping lost or doubled an ID (%b)", kept);

  // An ID not outstanding is offered one cycle later
  progress_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   progress_armed_q && owned_count != count_t'(ID_COUNT) |-> avail_o)
  else $error("%m: an ID is free but none is offered");

  exhausted_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) owned_count == count_t'(ID_COUNT) && free_i);
`endif

endmodule
