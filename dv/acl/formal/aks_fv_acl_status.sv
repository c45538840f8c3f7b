// ============================================================================
// aks_fv_acl_status.sv
// Command to status flow proof of the ACL
// ============================================================================

module aks_fv_acl_status
  import aks_acl_pkg::*;
#(
    parameter int unsigned ENTRY_COUNT = 8,
    parameter int unsigned BANK_COUNT  = 2
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    // Commands
    input  logic              cmd_valid_i,
    input  logic [       3:0] cmd_opcode_i,
    input  logic [       5:0] cmd_index_i,
    input  logic              cmd_clear_i,
    input  logic [WAIT_W-1:0] update_wait_i,
    output logic              cmd_ready_o,
    // Keys and results
    input  logic              key_valid_i,
    input  logic              res_ready_i,
    output logic              key_ready_o,
    output logic              res_valid_o,
    // Status pop
    input  logic              status_ready_i,
    output logic              status_valid_o,
    // Command whose status fields are checked
    input  logic [       4:0] watch_i
);

  localparam int unsigned SERIAL_W = 5;
  localparam int unsigned STATUS_LEVEL_W = $clog2(STATUS_FIFO_DEPTH + 1);
  localparam int unsigned CMD_LEVEL_W = $clog2(CMD_FIFO_DEPTH + 1);

  typedef logic [SERIAL_W-1:0] serial_t;

  // --------------------------------------------------------------------------
  // Command as the control port pushes it
  // --------------------------------------------------------------------------
  // The sequence number is the push count. Index bit 5 lands in bit 15, so
  // the full 16-bit index check is exercised. Rule data is zero, because no
  // status field depends on it.
  serial_t  push_serial_q;
  logic     cmd_push;
  logic     cmd_push_ready;
  command_t cmd;

  always_comb begin
    cmd        = '0;
    cmd.seq    = SEQ_W'(push_serial_q);
    cmd.opcode = cmd_opcode_i;
    cmd.clear  = cmd_clear_i;
    cmd.index  = {cmd_index_i[5], 10'b0, cmd_index_i[4:0]};
  end

  assign cmd_push    = cmd_valid_i && cmd_push_ready;
  assign cmd_ready_o = cmd_push_ready;

  // --------------------------------------------------------------------------
  // Units, connected as in aks_acl
  // --------------------------------------------------------------------------
  slot_t                                       k_slot;
  logic      [    BANK_COUNT-1:0][MATCH_W-1:0] k_key;
  logic      [    BANK_COUNT-1:0][MATCH_W-1:0] k_mask;
  slot_t                                       m_slot;
  logic      [   ENTRY_COUNT-1:0]              m_hit;
  slot_t                                       t_slot;
  winner_t                                     t_winner;
  logic      [      RESULT_W-1:0]              res_data;
  logic                                        credit_return;
  logic                                        counters_ready;
  logic                                        done_valid;
  counters_t                                   done_payload;
  logic                                        key_taken;
  logic                                        keys_idle;
  logic      [   CMD_LEVEL_W-1:0]              cmd_level;
  logic                                        issue_valid;
  logic                                        issue_force;
  bubble_t                                     issue_bubble;
  logic                                        issue_ready;
  logic                                        status_push;
  status_t                                     status;
  logic      [STATUS_LEVEL_W-1:0]              status_free;
  logic                                        update_idle;

  aks_acl_intake #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_intake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .s_key_tdata_i   ('0),
      .s_key_tuser_i   ('0),
      .s_key_tvalid_i  (key_valid_i),
      .s_key_tready_o  (key_ready_o),
      .enable_i        (1'b1),
      .counters_ready_i(counters_ready),
      .issue_valid_i   (issue_valid),
      .issue_force_i   (issue_force),
      .issue_bubble_i  (issue_bubble),
      .issue_ready_o   (issue_ready),
      .credit_return_i (credit_return),
      .k_slot_o        (k_slot),
      .k_key_o         (k_key),
      .k_mask_o        (k_mask),
      .key_taken_o     (key_taken),
      .keys_idle_o     (keys_idle)
  );

  aks_acl_match #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_match (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .k_slot_i(k_slot),
      .k_key_i (k_key),
      .k_mask_i(k_mask),
      .m_slot_o(m_slot),
      .m_hit_o (m_hit)
  );

  aks_acl_resolve #(
      .ENTRY_COUNT(ENTRY_COUNT),
      .BANK_COUNT (BANK_COUNT)
  ) u_resolve (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .m_slot_i  (m_slot),
      .m_hit_i   (m_hit),
      .t_slot_o  (t_slot),
      .t_winner_o(t_winner)
  );

  aks_acl_result #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_result (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .t_slot_i       (t_slot),
      .t_winner_i     (t_winner),
      .m_res_tdata_o  (res_data),
      .m_res_tvalid_o (res_valid_o),
      .m_res_tready_i (res_ready_i),
      .credit_return_o(credit_return)
  );

  aks_acl_count #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_count (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .t_slot_i      (t_slot),
      .t_winner_i    (t_winner),
      .ready_o       (counters_ready),
      .done_valid_o  (done_valid),
      .done_payload_o(done_payload)
  );

  aks_acl_update #(
      .ENTRY_COUNT(ENTRY_COUNT)
  ) u_update (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .cmd_push_valid_i(cmd_push),
      .cmd_push_i      (cmd),
      .cmd_push_ready_o(cmd_push_ready),
      .cmd_level_o     (cmd_level),
      .update_wait_i   (update_wait_i),
      .counters_ready_i(counters_ready),
      .issue_valid_o   (issue_valid),
      .issue_force_o   (issue_force),
      .issue_bubble_o  (issue_bubble),
      .issue_ready_i   (issue_ready),
      .done_valid_i    (done_valid),
      .done_payload_i  (done_payload),
      .status_free_i   (status_free),
      .status_valid_o  (status_push),
      .status_o        (status),
      .idle_o          (update_idle)
  );

  // --------------------------------------------------------------------------
  // Status FIFO, as in the control port
  // --------------------------------------------------------------------------
  logic                         status_push_ready;
  logic                         status_pop;
  status_t                      status_head;
  logic    [STATUS_LEVEL_W-1:0] status_level;

  aks_status_fifo #(
      .WIDTH($bits(status_t)),
      .DEPTH(STATUS_FIFO_DEPTH)
  ) u_status_fifo (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .push_valid_i(status_push),
      .push_data_i (status),
      .pop_i       (status_pop),
      .head_valid_o(status_valid_o),
      .head_o      (status_head),
      .level_o     (status_level),
      .free_o      (status_free)
  );

  assign status_push_ready = (status_free != '0);
  assign status_pop = status_valid_o && status_ready_i;

  // --------------------------------------------------------------------------
  // Reference status of the watched command
  // --------------------------------------------------------------------------
  // Checked in the order of the specification: opcode, then index
  function automatic status_code_e expected_code(logic [OPCODE_W-1:0] opcode,
                                                 logic [CMD_INDEX_W-1:0] index);
    if (opcode < OPC_WRITE_ENTRY || opcode > OPC_SET_DEFAULT) begin
      return ST_BAD_OPCODE;
    end
    if (opcode == OPC_WRITE_RANGE) begin
      return (index >= CMD_INDEX_W'(RANGE_COUNT)) ? ST_BAD_INDEX : ST_OK;
    end
    if (opcode == OPC_SET_DEFAULT) begin
      return ST_OK;
    end
    return (index >= CMD_INDEX_W'(ENTRY_COUNT)) ? ST_BAD_INDEX : ST_OK;
  endfunction

  serial_t                   done_serial_q;
  serial_t                   pop_serial_q;
  logic                      watch_seen_q;
  logic    [   OPCODE_W-1:0] watch_opcode_q;
  logic    [CMD_INDEX_W-1:0] watch_index_q;
  serial_t                   pending;
  serial_t                   unpopped;
  logic                      watch_head;

  assign pending    = push_serial_q - done_serial_q;
  assign unpopped   = push_serial_q - pop_serial_q;
  assign watch_head = status_valid_o && watch_seen_q && pop_serial_q == watch_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      push_serial_q <= '0;
      done_serial_q <= '0;
      pop_serial_q  <= '0;
      watch_seen_q  <= 1'b0;
    end else begin
      if (cmd_push) begin
        push_serial_q <= push_serial_q + serial_t'(1);
      end
      if (status_push) begin
        done_serial_q <= done_serial_q + serial_t'(1);
      end
      if (status_pop) begin
        pop_serial_q <= pop_serial_q + serial_t'(1);
      end
      if (cmd_push && push_serial_q == watch_i) begin
        watch_seen_q <= 1'b1;
      end else if (status_pop && pop_serial_q == watch_i) begin
        watch_seen_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (cmd_push && push_serial_q == watch_i) begin
      watch_opcode_q <= cmd.opcode;
      watch_index_q  <= cmd.index;
    end
  end

  // The watched command number holds between resets
  logic [4:0] watch_q;

  always_ff @(posedge clk_i) begin
    watch_q <= watch_i;
  end

  // --------------------------------------------------------------------------
  // Issue and completion timing
  // --------------------------------------------------------------------------
  // A bubble issued in cycle t pushes its status in cycle t + STATUS_DELAY,
  // after stage I, the tree and the four counter stages. An offered bubble
  // waits at most UPDATE_WAIT_MAX cycles, because the oldest command is then
  // forced.
  localparam int unsigned STATUS_DELAY = tree_stages(ENTRY_COUNT) + 7;
  localparam int unsigned WAIT_LIMIT = UPDATE_WAIT_MAX;

  serial_t                    issue_serial_q;
  logic    [STATUS_DELAY-1:0] issue_line_q;
  logic    [      WAIT_W-1:0] offer_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_serial_q <= '0;
      issue_line_q   <= '0;
      offer_wait_q   <= '0;
    end else begin
      if (issue_ready) begin
        issue_serial_q <= issue_serial_q + serial_t'(1);
      end
      issue_line_q <= {issue_line_q[STATUS_DELAY-2:0], issue_ready};
      if (issue_valid && !issue_ready) begin
        offer_wait_q <= (offer_wait_q == '1) ? offer_wait_q : offer_wait_q + 1'b1;
      end else begin
        offer_wait_q <= '0;
      end
    end
  end

  // --------------------------------------------------------------------------
  // Invariants
  // --------------------------------------------------------------------------
  // Commands are held in push order by the command FIFO, then by the issued
  // list of the command engine, then by the status FIFO. Each holds its
  // serial numbers from its read pointer on, and the watched command keeps
  // its fields wherever it is.
  localparam int unsigned TRACK_W = $bits(status_t) - PAYLOAD_W;

  typedef struct packed {
    logic [SEQ_W-1:0]       seq;
    logic [OPCODE_W-1:0]    opcode;
    status_code_e           code;
    logic [CMD_INDEX_W-1:0] index;
  } track_t;

  serial_t queued;
  serial_t in_flight;
  serial_t in_status;
  serial_t in_line;
  logic    counts_hold;
  logic    commands_hold;
  logic    tracks_hold;
  logic    statuses_hold;
  logic    wait_holds;

  assign queued    = push_serial_q - issue_serial_q;
  assign in_flight = issue_serial_q - done_serial_q;
  assign in_status = done_serial_q - pop_serial_q;

  always_comb begin
    in_line = '0;
    for (int unsigned stage = 0; stage < STATUS_DELAY; stage++) begin
      in_line += serial_t'(issue_line_q[stage]);
    end
  end

  function automatic logic watched_fields(serial_t serial, logic [OPCODE_W-1:0] opcode,
                                          logic [CMD_INDEX_W-1:0] index);
    return serial != watch_i || (watch_seen_q && opcode == watch_opcode_q &&
                                 index == watch_index_q);
  endfunction

  always_comb begin
    command_t command;
    track_t   track;
    status_t  entry;
    serial_t  serial;

    counts_hold = 32'(queued) <= CMD_FIFO_DEPTH && 32'(in_flight) + 32'(in_status) <= STATUS_FIFO_DEPTH &&
        32'(u_update.u_queue.u_cmd_fifo.level_q) == 32'(queued) &&
        32'(u_update.u_queue.u_track_fifo.level_q) == 32'(in_flight) &&
        32'(status_level) == 32'(in_status) && in_flight == in_line &&
        u_update.u_queue.u_cmd_fifo.rd_ptr_q == issue_serial_q[1:0] &&
        u_update.u_queue.u_cmd_fifo.wr_ptr_q == push_serial_q[1:0] &&
        u_update.u_queue.u_track_fifo.rd_ptr_q == done_serial_q[3:0] &&
        u_update.u_queue.u_track_fifo.wr_ptr_q == issue_serial_q[3:0] &&
        u_status_fifo.u_fifo.rd_ptr_q == pop_serial_q[3:0] &&
        u_status_fifo.u_fifo.wr_ptr_q == done_serial_q[3:0] &&
        watch_seen_q == (serial_t'(watch_i - pop_serial_q) < serial_t'(push_serial_q - pop_serial_q));

    commands_hold = 1'b1;
    for (int unsigned ahead = 0; ahead < CMD_FIFO_DEPTH; ahead++) begin
      serial  = issue_serial_q + serial_t'(ahead);
      command = u_update.u_queue.u_cmd_fifo.storage_q[serial[1:0]];
      if (serial_t'(ahead) < queued) begin
        commands_hold &= command.seq == SEQ_W'(serial) &&
            watched_fields(serial, command.opcode, command.index);
      end
    end

    tracks_hold = 1'b1;
    for (int unsigned ahead = 0; ahead < STATUS_FIFO_DEPTH; ahead++) begin
      serial = done_serial_q + serial_t'(ahead);
      track  = u_update.u_queue.u_track_fifo.storage_q[serial[3:0]];
      if (serial_t'(ahead) < in_flight) begin
        tracks_hold &= track.seq == SEQ_W'(serial) &&
            watched_fields(serial, track.opcode, track.index) &&
            (serial != watch_i || track.code == expected_code(track.opcode, track.index));
      end
    end

    statuses_hold = 1'b1;
    for (int unsigned ahead = 0; ahead < STATUS_FIFO_DEPTH; ahead++) begin
      serial = pop_serial_q + serial_t'(ahead);
      entry  = u_status_fifo.u_fifo.storage_q[serial[3:0]];
      if (serial_t'(ahead) < in_status) begin
        statuses_hold &= entry.seq == SEQ_W'(serial) &&
            watched_fields(serial, entry.opcode, entry.index) &&
            (serial != watch_i || entry.code == expected_code(entry.opcode, entry.index));
      end
    end

    // The head has waited at least as long as it has been offered
    wait_holds = queued == '0 || u_update.u_queue.age_q[0] >= offer_wait_q;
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
  watch_stable_m :
  assume property (@(posedge clk_i) initial_q || !rst_ni || watch_i == watch_q);
  wait_range_m :
  assume property (@(posedge clk_i) update_wait_i >= WAIT_W'(UPDATE_WAIT_MIN) &&
                   update_wait_i <= WAIT_W'(UPDATE_WAIT_MAX));

  // One status per command, in push order, never into a full FIFO
  status_order_f :
  assert property (@(posedge clk_i) !rst_ni || !status_valid_o ||
                   (unpopped != '0 && status_head.seq == SEQ_W'(pop_serial_q)));
  status_owed_f :
  assert property (@(posedge clk_i) !rst_ni || !status_push || pending != '0);
  status_room_f :
  assert property (@(posedge clk_i) !rst_ni || !status_push || status_push_ready);
  status_fields_f :
  assert property (@(posedge clk_i) !rst_ni || !watch_head ||
                   (status_head.opcode == watch_opcode_q && status_head.index == watch_index_q &&
                    status_head.code == expected_code(
      watch_opcode_q, watch_index_q
  )));
  status_delay_f :
  assert property (@(posedge clk_i) !rst_ni || status_push == issue_line_q[STATUS_DELAY-1]);
  issue_wait_f :
  assert property (@(posedge clk_i) !rst_ni || offer_wait_q <= WAIT_W'(WAIT_LIMIT));

  // Strengthening invariants of the induction
  counts_hold_f :
  assert property (@(posedge clk_i) !rst_ni || counts_hold);
  commands_hold_f :
  assert property (@(posedge clk_i) !rst_ni || commands_hold);
  tracks_hold_f :
  assert property (@(posedge clk_i) !rst_ni || tracks_hold);
  statuses_hold_f :
  assert property (@(posedge clk_i) !rst_ni || statuses_hold);
  wait_holds_f :
  assert property (@(posedge clk_i) !rst_ni || wait_holds);

  // Reachability
  status_full_c :
  cover property (@(posedge clk_i) rst_ni && status_level == STATUS_LEVEL_W'(STATUS_FIFO_DEPTH) &&
                  cmd_level == CMD_LEVEL_W'(CMD_FIFO_DEPTH));
  rejected_c :
  cover property (@(posedge clk_i) rst_ni && watch_head && status_head.code != ST_OK);
  forced_c :
  cover property (@(posedge clk_i) rst_ni && issue_force && key_valid_i);
`else
  watch_stable_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni) watch_i == watch_q);
  wait_range_m :
  assume property (@(posedge clk_i) disable iff (!rst_ni)
      update_wait_i >= WAIT_W'(UPDATE_WAIT_MIN) && update_wait_i <= WAIT_W'(UPDATE_WAIT_MAX));

  status_order_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_valid_o |-> unpopped != '0 && status_head.seq == SEQ_W'(pop_serial_q))
  else $error("%m: status out of command order");

  status_owed_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_push |-> pending != '0)
  else $error("%m: status pushed for no command");

  status_room_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) status_push |-> status_push_ready)
  else $error("%m: status pushed into a full FIFO");

  status_fields_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      watch_head |-> status_head.opcode == watch_opcode_q && status_head.index == watch_index_q
      && status_head.code == expected_code(
      watch_opcode_q, watch_index_q
  ))
  else $error("%m: status fields differ from the command");

  status_delay_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      status_push == issue_line_q[STATUS_DELAY-1])
  else $error("%m: status not pushed %0d cycles after its bubble", STATUS_DELAY);

  issue_wait_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) offer_wait_q <= WAIT_W'(WAIT_LIMIT))
  else $error("%m: bubble offered for %0d cycles", offer_wait_q);

  counts_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) counts_hold)
  else $error("%m: FIFO levels or pointers differ from the command counts");

  commands_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) commands_hold)
  else $error("%m: command FIFO differs from the commands pushed");

  tracks_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tracks_hold)
  else $error("%m: issued list differs from the commands issued");

  statuses_hold_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) statuses_hold)
  else $error("%m: status FIFO differs from the commands done");

  wait_holds_a :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wait_holds)
  else $error("%m: head age below its offer time");

  status_full_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
      status_level == STATUS_LEVEL_W'(STATUS_FIFO_DEPTH) && cmd_level == CMD_LEVEL_W'(CMD_FIFO_DEPTH));
  rejected_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) watch_head && status_head.code != ST_OK);
  forced_c :
  cover property (@(posedge clk_i) disable iff (!rst_ni) issue_force && key_valid_i);
`endif

endmodule
