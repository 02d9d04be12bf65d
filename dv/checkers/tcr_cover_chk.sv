// Cover points of the test plan, bound into tcr_top.
module tcr_cover_chk
  import tcr_pkg::*;
#(
    localparam int unsigned DEG_W = $clog2(RS_PARITY + 1)
) (
    input logic                                                          clk,
    input logic                                                          rst_n,
    // ports
    input logic                                                          read_gate,
    input logic        [      ZONE_W-1:0]                                zone_sel,
    input logic                                                          m_axis_tvalid,
    input logic                                                          m_axis_tready,
    input logic                                                          evt_overrun,
    input logic                                                          evt_abort,
    // unit connections
    input logic                                                          pos_found,
    input logic        [   BIT_IDX_W-1:0]                                pos_first_bit,
    input logic                                                          snap_req,
    input logic                                                          snap_error,
    input sync_state_e                                                   sync_state,
    input logic                                                          sym_done,
    input logic        [ INTERLEAVES-1:0][ERASE_CNT_W-1:0]               erase_count,
    input logic        [ INTERLEAVES-1:0][  ERASE_MAX-1:0][RS_POS_W-1:0] erase_pos,
    input logic        [ ERASE_CNT_W-1:0]                                erase_cap,
    input logic        [SYNC_LIMIT_W-1:0]                                search_window,
    // timing recovery probes
    input logic                                                          itr_busy,
    input logic        [             1:0]                                itr_state,
    input logic        [             3:0]                                since_fall,
    input logic                                                          start_req,
    input logic signed [   NCO_POS_W-1:0]                                step,
    input logic        [     OMEGA_W-1:0]                                kick,
    input logic                                                          group_valid,
    input logic        [      LANE_W-1:0]                                left_count,
    // sync probes
    input logic                                                          sync_found,
    input logic                                                          sync_qualified,
    input logic        [   BIT_IDX_W-1:0]                                sync_first_bit,
    input logic        [       LANES-1:0][SYNC_DIST_W-1:0]               mark_dist,
    input logic        [SYNC_LIMIT_W-1:0]                                window_left,
    input logic        [       LANES-1:0]                                qual_lane_word,
    input logic        [       LANES-1:0]                                qual_lane_field_end,
    input sync_state_e                                                   sync_state_q,
    // RS decoder probes
    input logic                                                          verdict,
    input logic                                                          verdict_pass,
    input logic        [       DEG_W-1:0]                                verdict_degree,
    input logic        [ ERASE_CNT_W-1:0]                                verdict_erasures,
    // zone table probes
    input logic        [       ZONES-1:0]                                pending,
    input logic        [       ZONES-1:0]                                in_use
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  localparam logic [NCO_POS_W-1:0] STEP_MIN = NCO_POS_W'(1) << NCO_FRAC_W;
  localparam logic [NCO_POS_W-1:0] STEP_MAX = NCO_POS_W'(LOOP_STEP_MAX);
  localparam int unsigned PAD_INDEX = RS_K - 1;

  // tcr_itr state encoding
  localparam logic [1:0] ITR_SNAP = 2'd1;
  localparam logic [1:0] ITR_RUN = 2'd2;
  localparam logic [1:0] ITR_ZONE_ERROR = 2'd3;

  // SYNC MARK
  logic [LANE_W-1:0] found_lane;
  logic [LANE_W-1:0] mark_lane;
  logic [LANES-1:0] qual_lane;
  int qual_bit;
  logic mark_on_last_bit;

  assign found_lane = LANE_W'(pos_first_bit - 1'b1);
  assign mark_lane  = LANE_W'(sync_first_bit - 1'b1);
  assign qual_lane  = (sync_state_q == SYNC_DATA) ? qual_lane_field_end : qual_lane_word;

  always_comb begin
    qual_bit = 0;
    for (int i = 0; i < LANES; i++) if (qual_lane[i]) qual_bit = i;
    if (sync_qualified) mark_on_last_bit = int'(mark_lane) == qual_bit + int'(search_window);
    else mark_on_last_bit = int'(window_left) == int'(mark_lane) + 1;
  end

  // Points inside a generate loop are merged into one in the coverage data,
  // so every lane, count and value has a cover property of its own.
  c_sync_lane_0 :
  cover property (pos_found && found_lane == 3'd0);
  c_sync_lane_1 :
  cover property (pos_found && found_lane == 3'd1);
  c_sync_lane_2 :
  cover property (pos_found && found_lane == 3'd2);
  c_sync_lane_3 :
  cover property (pos_found && found_lane == 3'd3);
  c_sync_lane_4 :
  cover property (pos_found && found_lane == 3'd4);
  c_sync_lane_5 :
  cover property (pos_found && found_lane == 3'd5);
  c_sync_lane_6 :
  cover property (pos_found && found_lane == 3'd6);
  c_sync_lane_7 :
  cover property (pos_found && found_lane == 3'd7);

  c_mark_errors_0 :
  cover property (sync_found && mark_dist[mark_lane] == 2'd0);
  c_mark_errors_1 :
  cover property (sync_found && mark_dist[mark_lane] == 2'd1);
  c_mark_errors_2 :
  cover property (sync_found && mark_dist[mark_lane] == 2'd2);

  c_mark_window_last_bit :
  cover property (sync_found && mark_on_last_bit);

  // READ END IN EACH SECTOR PHASE
  c_end_in_acquire :
  cover property (sync_state == SYNC_ACQUIRE ##1 sync_state == SYNC_IDLE);
  c_end_in_search :
  cover property (sync_state == SYNC_SEARCH ##1 sync_state == SYNC_IDLE);
  c_abort_in_data :
  cover property (evt_abort);
  c_end_after_wait :
  cover property (sync_state == SYNC_WAIT_GATE_LOW ##1 sync_state == SYNC_IDLE);

  // GATE FALL AND FLUSH
  logic gate_fall;

  assign gate_fall = itr_busy && since_fall == '0 && !read_gate;

  c_fall_in_start :
  cover property (gate_fall && itr_state == ITR_SNAP);
  c_fall_in_run :
  cover property (gate_fall && itr_state == ITR_RUN);
  c_fall_after_zone_error :
  cover property (gate_fall && itr_state == ITR_ZONE_ERROR);

  logic gate_back;

  assign gate_back = itr_busy && read_gate;

  c_gate_back_1 :
  cover property (gate_back && since_fall == 4'd1);
  c_gate_back_2 :
  cover property (gate_back && since_fall == 4'd2);
  c_gate_back_3 :
  cover property (gate_back && since_fall == 4'd3);
  c_gate_back_4 :
  cover property (gate_back && since_fall == 4'd4);
  c_gate_back_5 :
  cover property (gate_back && since_fall == 4'd5);
  c_gate_back_6 :
  cover property (gate_back && since_fall == 4'd6);
  c_gate_back_7 :
  cover property (gate_back && since_fall == 4'd7);
  c_gate_back_8 :
  cover property (gate_back && since_fall == 4'd8);

  // TIMING LOOP AND GEARBOX
  c_step_at_min :
  cover property (itr_state == ITR_RUN && NCO_POS_W'(step) == STEP_MIN);
  c_step_at_max :
  cover property (itr_state == ITR_RUN && NCO_POS_W'(step) + NCO_POS_W'(kick) == STEP_MAX);

  c_leftover_0 :
  cover property (group_valid && left_count == 3'd0);
  c_leftover_1 :
  cover property (group_valid && left_count == 3'd1);
  c_leftover_2 :
  cover property (group_valid && left_count == 3'd2);
  c_leftover_3 :
  cover property (group_valid && left_count == 3'd3);
  c_leftover_4 :
  cover property (group_valid && left_count == 3'd4);
  c_leftover_5 :
  cover property (group_valid && left_count == 3'd5);
  c_leftover_6 :
  cover property (group_valid && left_count == 3'd6);
  c_leftover_7 :
  cover property (group_valid && left_count == 3'd7);

  // ERASURE LISTS
  logic [ERASE_CNT_W-1:0] cap;
  logic list_full;
  logic pad_listed;

  assign cap = (erase_cap > ERASE_CNT_W'(ERASE_MAX)) ? ERASE_CNT_W'(ERASE_MAX) : erase_cap;

  always_comb begin
    list_full  = 1'b0;
    pad_listed = 1'b0;
    for (int i = 0; i < INTERLEAVES; i++) begin
      if (cap != '0 && erase_count[i] == cap) list_full = 1'b1;
      for (int j = 0; j < ERASE_MAX; j++) begin
        if (j < int'(erase_count[i]) && erase_pos[i][j] == RS_POS_W'(PAD_INDEX)) pad_listed = 1'b1;
      end
    end
  end

  c_list_cap :
  cover property (sym_done && list_full);
  c_pad_erasure :
  cover property (sym_done && pad_listed);

  // RS OUTCOME PER INTERLEAVE
  int errors_found;

  assign errors_found = int'(verdict_degree) - int'(verdict_erasures);

  c_rs_clean :
  cover property (verdict && verdict_pass && verdict_degree == '0 && verdict_erasures == '0);
  c_rs_errors_only :
  cover property (verdict && verdict_pass && verdict_erasures == '0 && errors_found > 0);
  c_rs_erasures_only :
  cover property (verdict && verdict_pass && verdict_erasures != '0 && errors_found == 0);
  c_rs_errors_and_erasures :
  cover property (verdict && verdict_pass && verdict_erasures != '0 && errors_found > 0);
  c_rs_at_limit :
  cover property (verdict && verdict_pass && 2 * errors_found + int'(verdict_erasures) == RS_PARITY);
  c_rs_failed :
  cover property (verdict && !verdict_pass);

  // OUTPUT
  c_overrun :
  cover property (evt_overrun);
  c_backpressure :
  cover property (m_axis_tvalid && !m_axis_tready);

  // ZONE TABLE
  logic [ZONE_W-1:0] last_zone;

  always_ff @(posedge clk) begin
    if (!rst_n) last_zone <= '0;
    else if (snap_req) last_zone <= zone_sel;
  end

  c_zone_switch_b2b :
  cover property (snap_req && !start_req && zone_sel != last_zone ##1 !snap_error);
  c_commit_held :
  cover property ((pending & in_use) != '0);
  c_commit_at_snapshot :
  cover property (snap_req && pending[zone_sel] ##1 !snap_error);

endmodule

bind tcr_top tcr_cover_chk u_cover_chk (
    .clk                (clk),
    .rst_n              (rst_n),
    .read_gate          (read_gate),
    .zone_sel           (zone_sel),
    .m_axis_tvalid      (m_axis_tvalid),
    .m_axis_tready      (m_axis_tready),
    .evt_overrun        (evt_overrun),
    .evt_abort          (evt_abort),
    .pos_found          (syncpos_bus.found),
    .pos_first_bit      (syncpos_bus.first_bit),
    .snap_req           (snap_bus.req),
    .snap_error         (snap_bus.error),
    .sync_state         (evt_bus.sync_state),
    .sym_done           (sym_bus.sector_done),
    .erase_count        (sym_bus.erase_count),
    .erase_pos          (sym_bus.erase_pos),
    .erase_cap          (cfg_bus.erase_cap),
    .search_window      (cfg_bus.search_window),
    .itr_busy           (u_itr.busy),
    .itr_state          (u_itr.state_q),
    .since_fall         (4'(u_itr.since_fall_q)),
    .start_req          (u_itr.start_req_q),
    .step               (u_itr.step_mult[1]),
    .kick               (u_itr.kick),
    .group_valid        (u_itr.u_gearbox.group_valid),
    .left_count         (u_itr.u_gearbox.left_count_q),
    .sync_found         (u_sync.found),
    .sync_qualified     (u_sync.qualified),
    .sync_first_bit     (u_sync.first_bit),
    .mark_dist          (u_sync.p2_dist),
    .window_left        (u_sync.window_remaining_q),
    .qual_lane_word     (u_sync.acq_word.lane),
    .qual_lane_field_end(u_sync.acq_field_end.lane),
    .sync_state_q       (u_sync.state_q),
    .verdict            (u_rsdec.u_corr.chien_finish),
    .verdict_pass       (u_rsdec.u_corr.pass),
    .verdict_degree     (u_rsdec.u_corr.search_degree),
    .verdict_erasures   (u_rsdec.u_corr.search_erasures),
    .pending            (u_regs.u_zone.pending_q),
    .in_use             (u_regs.u_zone.in_use)
);
