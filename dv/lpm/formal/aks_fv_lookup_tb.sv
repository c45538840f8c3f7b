// ============================================================================
// aks_fv_lookup_tb.sv
// Random-stimulus run of the lookup-side proof wrappers
// ============================================================================

module aks_fv_lookup_tb;

  import aks_lpm_pkg::*;

  localparam int unsigned CYCLES = 40_000;
  localparam int unsigned RESET_PER_MILLION = 300;
  localparam int unsigned PHASE_CYCLES = 300;
  localparam int unsigned CPL_COUNT = 3;
  localparam int unsigned READ_COUNT = 2;

  // --------------------------------------------------------------------------
  // Clock, reset and stimulus phase
  // --------------------------------------------------------------------------
  logic        clk;
  logic        rst_n;
  int unsigned cycle;
  bit          fill_phase;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  function automatic bit chance(int unsigned percent);
    return ($urandom_range(99) < percent);
  endfunction

  // --------------------------------------------------------------------------
  // Completion buffer: one stream and two at the proof size, two at 32 slots
  // --------------------------------------------------------------------------
  localparam int unsigned CPL_SLOTS_MAX = 32;

  logic [CPL_COUNT-1:0]                         cpl_alloc_valid;
  logic [CPL_COUNT-1:0]                         cpl_alloc_stream;
  logic [CPL_COUNT-1:0][   PORT_COUNT-1:0]      cpl_rsp_valid;
  logic [CPL_COUNT-1:0][   PORT_COUNT-1:0][4:0] cpl_rsp_slot;
  logic [CPL_COUNT-1:0][   PORT_COUNT-1:0]      cpl_rsp_entry_valid;
  logic [CPL_COUNT-1:0][   PORT_COUNT-1:0]      cpl_rsp_extended;
  logic [CPL_COUNT-1:0][   PORT_COUNT-1:0]      cpl_rsp_error;
  logic [CPL_COUNT-1:0][   PORT_COUNT-1:0]      cpl_grp_ready;
  logic [CPL_COUNT-1:0]                         cpl_default_valid;
  logic [CPL_COUNT-1:0][              1:0]      cpl_res_ready;
  logic [CPL_COUNT-1:0]                         cpl_track_stream;
  logic [CPL_COUNT-1:0][              5:0]      cpl_track_serial;
  logic [CPL_COUNT-1:0][              1:0]      cpl_alloc_room;
  logic [CPL_COUNT-1:0][CPL_SLOTS_MAX-1:0]      cpl_rsp_allowed;
  logic [CPL_COUNT-1:0][   PORT_COUNT-1:0]      cpl_rsp_ready;
  logic [CPL_COUNT-1:0][   PORT_COUNT-1:0]      cpl_rsp_wait_q;
  logic [CPL_COUNT-1:0][              1:0]      cpl_res_valid;
  localparam int unsigned CPL_STREAMS[CPL_COUNT] = '{1, 2, 2};
  localparam int unsigned CPL_SLOTS[CPL_COUNT] = '{8, 8, 32};

  aks_fv_cpl_order #(
      .STREAM_COUNT(1),
      .SLOT_COUNT  (8)
  ) u_cpl_s1 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .alloc_valid_i(cpl_alloc_valid[0]),
      .alloc_stream_i(cpl_alloc_stream[0]),
      .rsp_valid_i(cpl_rsp_valid[0]),
      .rsp_slot_i({
        cpl_rsp_slot[0][3][2:0],
        cpl_rsp_slot[0][2][2:0],
        cpl_rsp_slot[0][1][2:0],
        cpl_rsp_slot[0][0][2:0]
      }),
      .rsp_entry_valid_i(cpl_rsp_entry_valid[0]),
      .rsp_extended_i(cpl_rsp_extended[0]),
      .rsp_error_i(cpl_rsp_error[0]),
      .grp_ready_i(cpl_grp_ready[0]),
      .default_valid_i(cpl_default_valid[0]),
      .res_ready_i(cpl_res_ready[0][0]),
      .track_stream_i(cpl_track_stream[0]),
      .track_serial_i(cpl_track_serial[0][4:0]),
      .alloc_room_o(cpl_alloc_room[0][0]),
      .rsp_allowed_o(cpl_rsp_allowed[0][7:0]),
      .rsp_ready_o(cpl_rsp_ready[0]),
      .res_valid_o(cpl_res_valid[0][0])
  );

  aks_fv_cpl_order #(
      .STREAM_COUNT(2),
      .SLOT_COUNT  (8)
  ) u_cpl_s2 (
      .clk_i(clk),
      .rst_ni(rst_n),
      .alloc_valid_i(cpl_alloc_valid[1]),
      .alloc_stream_i(cpl_alloc_stream[1]),
      .rsp_valid_i(cpl_rsp_valid[1]),
      .rsp_slot_i({
        cpl_rsp_slot[1][3][2:0],
        cpl_rsp_slot[1][2][2:0],
        cpl_rsp_slot[1][1][2:0],
        cpl_rsp_slot[1][0][2:0]
      }),
      .rsp_entry_valid_i(cpl_rsp_entry_valid[1]),
      .rsp_extended_i(cpl_rsp_extended[1]),
      .rsp_error_i(cpl_rsp_error[1]),
      .grp_ready_i(cpl_grp_ready[1]),
      .default_valid_i(cpl_default_valid[1]),
      .res_ready_i(cpl_res_ready[1]),
      .track_stream_i(cpl_track_stream[1]),
      .track_serial_i(cpl_track_serial[1][3:0]),
      .alloc_room_o(cpl_alloc_room[1]),
      .rsp_allowed_o(cpl_rsp_allowed[1][7:0]),
      .rsp_ready_o(cpl_rsp_ready[1]),
      .res_valid_o(cpl_res_valid[1])
  );

  aks_fv_cpl_order #(
      .STREAM_COUNT(2),
      .SLOT_COUNT  (32)
  ) u_cpl_s2_wide (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .alloc_valid_i    (cpl_alloc_valid[2]),
      .alloc_stream_i   (cpl_alloc_stream[2]),
      .rsp_valid_i      (cpl_rsp_valid[2]),
      .rsp_slot_i       (cpl_rsp_slot[2]),
      .rsp_entry_valid_i(cpl_rsp_entry_valid[2]),
      .rsp_extended_i   (cpl_rsp_extended[2]),
      .rsp_error_i      (cpl_rsp_error[2]),
      .grp_ready_i      (cpl_grp_ready[2]),
      .default_valid_i  (cpl_default_valid[2]),
      .res_ready_i      (cpl_res_ready[2]),
      .track_stream_i   (cpl_track_stream[2]),
      .track_serial_i   (cpl_track_serial[2]),
      .alloc_room_o     (cpl_alloc_room[2]),
      .rsp_allowed_o    (cpl_rsp_allowed[2]),
      .rsp_ready_o      (cpl_rsp_ready[2]),
      .res_valid_o      (cpl_res_valid[2])
  );

  // --------------------------------------------------------------------------
  // Read scheduler port: 4 IDs at the proof size and 16 IDs
  // --------------------------------------------------------------------------
  localparam int unsigned READ_IDS_MAX = 16;

  logic [READ_COUNT-1:0]                   rd_fl_push;
  logic [READ_COUNT-1:0][      LANE_W-1:0] rd_fl_lane;
  logic [READ_COUNT-1:0][             1:0] rd_fl_name;
  logic [READ_COUNT-1:0]                   rd_grp_valid;
  logic [READ_COUNT-1:0][      LANE_W-1:0] rd_grp_lane;
  logic [READ_COUNT-1:0][             1:0] rd_grp_name;
  logic [READ_COUNT-1:0]                   rd_upd_valid;
  logic [READ_COUNT-1:0][             1:0] rd_upd_name;
  logic [READ_COUNT-1:0]                   rd_ar_ready;
  logic [READ_COUNT-1:0]                   rd_r_valid;
  logic [READ_COUNT-1:0][             3:0] rd_r_id;
  logic [READ_COUNT-1:0]                   rd_r_error;
  logic [READ_COUNT-1:0]                   rd_lk_ready;
  logic [READ_COUNT-1:0]                   rd_up_ready;
  logic [READ_COUNT-1:0]                   rd_fl_ready;
  logic [READ_COUNT-1:0]                   rd_upd_room;
  logic [READ_COUNT-1:0]                   rd_r_ready;
  logic [READ_COUNT-1:0]                   rd_r_wait_q;
  logic [READ_COUNT-1:0][READ_IDS_MAX-1:0] rd_pending;
  localparam int unsigned READ_IDS[READ_COUNT] = '{4, 16};

  aks_fv_read_id #(
      .ID_COUNT    (4),
      .UPDATE_BEATS(2)
  ) u_read_id (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fl_push_i     (rd_fl_push[0]),
      .fl_lane_i     (rd_fl_lane[0]),
      .fl_name_i     (rd_fl_name[0]),
      .grp_valid_i   (rd_grp_valid[0]),
      .grp_lane_i    (rd_grp_lane[0]),
      .grp_name_i    (rd_grp_name[0]),
      .upd_valid_i   (rd_upd_valid[0]),
      .upd_name_i    (rd_upd_name[0]),
      .ar_ready_i    (rd_ar_ready[0]),
      .r_valid_i     (rd_r_valid[0]),
      .r_id_i        (rd_r_id[0][1:0]),
      .r_error_i     (rd_r_error[0]),
      .lk_rsp_ready_i(rd_lk_ready[0]),
      .up_rsp_ready_i(rd_up_ready[0]),
      .fl_ready_o    (rd_fl_ready[0]),
      .upd_room_o    (rd_upd_room[0]),
      .r_ready_o     (rd_r_ready[0]),
      .ar_pending_o  (rd_pending[0][3:0])
  );

  aks_fv_read_id #(
      .ID_COUNT    (16),
      .QUEUE_DEPTH (4),
      .UPDATE_BEATS(4)
  ) u_read_id_wide (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .fl_push_i     (rd_fl_push[1]),
      .fl_lane_i     (rd_fl_lane[1]),
      .fl_name_i     (rd_fl_name[1]),
      .grp_valid_i   (rd_grp_valid[1]),
      .grp_lane_i    (rd_grp_lane[1]),
      .grp_name_i    (rd_grp_name[1]),
      .upd_valid_i   (rd_upd_valid[1]),
      .upd_name_i    (rd_upd_name[1]),
      .ar_ready_i    (rd_ar_ready[1]),
      .r_valid_i     (rd_r_valid[1]),
      .r_id_i        (rd_r_id[1]),
      .r_error_i     (rd_r_error[1]),
      .lk_rsp_ready_i(rd_lk_ready[1]),
      .up_rsp_ready_i(rd_up_ready[1]),
      .fl_ready_o    (rd_fl_ready[1]),
      .upd_room_o    (rd_upd_room[1]),
      .r_ready_o     (rd_r_ready[1]),
      .ar_pending_o  (rd_pending[1])
  );

  assign rd_pending[0][READ_IDS_MAX-1:4] = '0;
  assign cpl_rsp_allowed[0][CPL_SLOTS_MAX-1:8] = '0;
  assign cpl_rsp_allowed[1][CPL_SLOTS_MAX-1:8] = '0;
  assign cpl_alloc_room[0][1] = 1'b0;
  assign cpl_res_valid[0][1] = 1'b0;

  // --------------------------------------------------------------------------
  // Stimulus
  // --------------------------------------------------------------------------
  // Inputs change after each rising edge. Phases alternate between filling
  // and draining so that rings and ID pools reach full and empty.
  task automatic clear_inputs();
    cpl_alloc_valid     = '0;
    cpl_alloc_stream    = '0;
    cpl_rsp_valid       = '0;
    cpl_rsp_slot        = '0;
    cpl_rsp_entry_valid = '0;
    cpl_rsp_extended    = '0;
    cpl_rsp_error       = '0;
    cpl_grp_ready       = '0;
    cpl_res_ready       = '0;
    rd_fl_push          = '0;
    rd_grp_valid        = '0;
    rd_upd_valid        = '0;
    rd_ar_ready         = '0;
    rd_r_valid          = '0;
    rd_r_id             = '0;
    rd_r_error          = '0;
    rd_lk_ready         = '0;
    rd_up_ready         = '0;

    // Sampled by the wrappers while reset is asserted
    for (int unsigned i = 0; i < CPL_COUNT; i++) begin
      cpl_default_valid[i] = chance(50);
      cpl_track_stream[i]  = 1'($urandom_range(1));
      cpl_track_serial[i]  = 6'($urandom_range(63));
    end
  endtask

  // A beat not taken at the last edge stays on its lane, as the scheduler
  // holds it
  always @(posedge clk) begin
    cpl_rsp_wait_q <= cpl_rsp_valid & ~cpl_rsp_ready;
    rd_r_wait_q    <= rd_r_valid & ~rd_r_ready;
  end

  // Each lane answers a different slot that waits for a read
  task automatic drive_responses(int unsigned unit, int unsigned percent);
    logic [CPL_SLOTS_MAX-1:0] open;
    open = cpl_rsp_allowed[unit];
    for (int unsigned lane = 0; lane < PORT_COUNT; lane++) begin
      if (cpl_rsp_wait_q[unit][lane]) begin
        open[cpl_rsp_slot[unit][lane]] = 1'b0;
      end
    end
    for (int unsigned lane = 0; lane < PORT_COUNT; lane++) begin
      int unsigned pick;
      if (cpl_rsp_wait_q[unit][lane]) continue;
      cpl_rsp_valid[unit][lane] = 1'b0;
      if (open != '0 && chance(percent)) begin
        do begin
          pick = $urandom_range(CPL_SLOTS[unit] - 1);
        end while (!open[pick]);
        open[pick]                      = 1'b0;
        cpl_rsp_valid[unit][lane]       = 1'b1;
        cpl_rsp_slot[unit][lane]        = 5'(pick);
        cpl_rsp_entry_valid[unit][lane] = chance(80);
        cpl_rsp_extended[unit][lane]    = chance(30);
        cpl_rsp_error[unit][lane]       = chance(3);
      end
    end
  endtask

  task automatic drive();
    int unsigned fill = fill_phase ? 80 : 30;
    int unsigned drain = fill_phase ? 30 : 80;

    // Completion buffers
    for (int unsigned i = 0; i < CPL_COUNT; i++) begin
      cpl_alloc_valid[i]  = chance(fill);
      cpl_alloc_stream[i] = (CPL_STREAMS[i] > 1) ? 1'($urandom_range(1)) : 1'b0;
      drive_responses(i, fill_phase ? 20 : 50);
      for (int unsigned port = 0; port < PORT_COUNT; port++) begin
        cpl_grp_ready[i][port] = chance(70);
      end
      for (int unsigned stream = 0; stream < 2; stream++) begin
        cpl_res_ready[i][stream] = chance(drain);
      end
    end

    // Read ports: AR taken at random, R for a random pending ID
    for (int unsigned i = 0; i < READ_COUNT; i++) begin
      rd_fl_push[i]   = rd_fl_ready[i] && chance(fill);
      rd_fl_lane[i]   = LANE_W'($urandom);
      rd_fl_name[i]   = 2'($urandom);
      rd_grp_valid[i] = chance(fill / 2);
      rd_grp_lane[i]  = LANE_W'($urandom);
      rd_grp_name[i]  = 2'($urandom);
      rd_upd_valid[i] = rd_upd_room[i] && chance(fill / 3);
      rd_upd_name[i]  = 2'($urandom);
      rd_ar_ready[i]  = chance(70);
      if (!rd_r_wait_q[i]) rd_r_valid[i] = 1'b0;
      if (!rd_r_wait_q[i] && rd_pending[i] != '0 && chance(drain)) begin
        int unsigned pick;
        do begin
          pick = $urandom_range(READ_IDS[i] - 1);
        end while (!rd_pending[i][pick]);
        rd_r_valid[i] = 1'b1;
        rd_r_id[i]    = 4'(pick);
        rd_r_error[i] = chance(5);
      end
      rd_lk_ready[i] = chance(drain);
      rd_up_ready[i] = chance(drain);
    end
  endtask

  // --------------------------------------------------------------------------
  // Run
  // --------------------------------------------------------------------------
  int unsigned resets;

  initial begin
    clear_inputs();
    rst_n      = 1'b0;
    fill_phase = 1'b1;
    resets     = 0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      #1;
      if ((cycle % PHASE_CYCLES) == 0) fill_phase = !fill_phase;
      if ($urandom_range(999_999) < RESET_PER_MILLION) begin
        rst_n = 1'b0;
        resets++;
        clear_inputs();
        repeat ($urandom_range(3, 1)) @(posedge clk);
        #1 rst_n = 1'b1;
      end else begin
        drive();
      end
    end

    $display("%0d cycles, %0d resets", CYCLES, resets);
    check_reached();
    $finish;
  end

  // --------------------------------------------------------------------------
  // Reached states
  // --------------------------------------------------------------------------
  int unsigned cpl_results     [ CPL_COUNT];
  int unsigned cpl_group_reads [ CPL_COUNT];
  int unsigned cpl_tracked     [ CPL_COUNT];
  int unsigned cpl_full_results[ CPL_COUNT];
  int unsigned read_lookups    [READ_COUNT];
  int unsigned read_updates    [READ_COUNT];
  int unsigned read_reissues   [READ_COUNT];
  int unsigned read_passes     [READ_COUNT];

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_cpl_s1.res_taken != '0) cpl_results[0]++;
      if (u_cpl_s2.res_taken != '0) cpl_results[1]++;
      if (u_cpl_s2_wide.res_taken != '0) cpl_results[2]++;
      if (u_cpl_s1.grp_sent) cpl_group_reads[0]++;
      if (u_cpl_s2.grp_sent) cpl_group_reads[1]++;
      if (u_cpl_s2_wide.grp_sent) cpl_group_reads[2]++;
      if (u_cpl_s1.track_out) cpl_tracked[0]++;
      if (u_cpl_s2.track_out) cpl_tracked[1]++;
      if (u_cpl_s2_wide.track_out) cpl_tracked[2]++;
      if (u_cpl_s1.res_taken != '0 && u_cpl_s1.alloc_room_o == '0) cpl_full_results[0]++;
      if (u_cpl_s2.res_taken != '0 && u_cpl_s2.alloc_room_o == '0) cpl_full_results[1]++;
      if (u_cpl_s2_wide.res_taken != '0 && u_cpl_s2_wide.alloc_room_o == '0) cpl_full_results[2]++;
      if (u_read_id.lk_taken) read_lookups[0]++;
      if (u_read_id_wide.lk_taken) read_lookups[1]++;
      if (u_read_id.up_taken) read_updates[0]++;
      if (u_read_id_wide.up_taken) read_updates[1]++;
      if (u_read_id.reissue_at_once) read_reissues[0]++;
      if (u_read_id_wide.reissue_at_once) read_reissues[1]++;
      if (u_read_id.lookup_passed) read_passes[0]++;
      if (u_read_id_wide.lookup_passed) read_passes[1]++;
    end
  end

  task automatic expect_reached(string what, int unsigned count, int unsigned least);
    $display("%s: %0d", what, count);
    if (count < least) begin
      $error("%s reached %0d times, fewer than %0d", what, count, least);
    end
  endtask

  task automatic check_reached();
    string names[CPL_COUNT] = '{"completion 1x8", "completion 2x4", "completion 2x16"};
    for (int unsigned i = 0; i < CPL_COUNT; i++) begin
      expect_reached({names[i], " results"}, cpl_results[i], 5000);
      expect_reached({names[i], " group reads"}, cpl_group_reads[i], 500);
      expect_reached({names[i], " tracked results"}, cpl_tracked[i], 20);
      expect_reached({names[i], " results with every ring full"}, cpl_full_results[i], 10);
    end
    expect_reached("read port 4 IDs lookup responses", read_lookups[0], 5000);
    expect_reached("read port 4 IDs update responses", read_updates[0], 1000);
    expect_reached("read port 4 IDs reissue of a just-freed ID", read_reissues[0], 10);
    expect_reached("read port 4 IDs lookup responses past update beats", read_passes[0], 500);
    expect_reached("read port 16 IDs lookup responses", read_lookups[1], 5000);
    expect_reached("read port 16 IDs update responses", read_updates[1], 1000);
    expect_reached("read port 16 IDs lookup responses past update beats", read_passes[1], 500);
  endtask

endmodule
