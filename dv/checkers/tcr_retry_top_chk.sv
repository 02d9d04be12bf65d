// Bound checker of the retry decoder top: slot ownership, order and decode time.
module tcr_retry_top_chk
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        m_axis_tvalid,
    input logic                        m_axis_tready,
    input logic                        m_axis_tlast,
    input logic       [     SEQ_W-1:0] sts_seq,
    // slots
    input logic       [     SLOTS-1:0] busy,
    input logic                        captured,
    input logic       [SLOT_IDX_W-1:0] captured_slot,
    input logic       [     SLOTS-1:0][SEQ_W-1:0] slot_seq,
    input logic       [SLOT_IDX_W-1:0] out_slot,
    input logic                        complete,
    input logic       [SLOT_IDX_W-1:0] complete_slot,
    input retry_cfg_t [     SLOTS-1:0] slot_cfg,
    input logic                        release_valid,
    input logic       [SLOT_IDX_W-1:0] release_slot,
    // decode
    input logic                        decode_start,
    input logic       [SLOT_IDX_W-1:0] decode_slot,
    input logic                        decode_end,
    // slot RAM ports
    input logic                        fill_en,
    input logic       [SLOT_IDX_W-1:0] fill_slot,
    input logic       [     SLOTS-1:0] out_ce
);

  localparam int unsigned TICKET_W = 32;
  localparam int unsigned WAIT_W = 20;
  localparam int unsigned SUSPECT_ORDERS_MAX = 20;
  localparam int unsigned WRITES_MAX = 3;
  localparam int unsigned CRC_PASSES_MAX = 2;

  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_CAPTURE,
    SLOT_COMPLETE,
    SLOT_DECODE,
    SLOT_DECODED
  } slot_state_e;

  default clocking cb @(posedge clk);
  endclocking

  // Decode bound of the specification for a table of the given settings
  function automatic logic [WAIT_W-1:0] decode_bound(input retry_cfg_t cfg);
    int unsigned entries;
    int unsigned suspects;
    int unsigned trials;
    entries  = cfg.count > TABLE_COUNT_W'(TABLE_ENTRIES) ? TABLE_ENTRIES : int'(cfg.count);
    suspects = 0;
    for (int i = 0; i < TABLE_ENTRIES; i++) begin
      if (i < entries && cfg.suspect[i]) begin
        suspects++;
      end
    end
    trials = 4 + 8 * entries + 12 * suspects;
    return WAIT_W'(trials * TRIAL_CYCLES_MAX + SUSPECT_ORDERS_MAX * SUSPECT_CYCLES_MAX
        + WRITES_MAX * WRITE_CYCLES_MAX + CRC_PASSES_MAX * CRC_CYCLES_MAX);
  endfunction

  // SLOT STATES
  slot_state_e [   SLOTS-1:0]               state;
  logic        [   SLOTS-1:0][TICKET_W-1:0] ticket;
  logic        [TICKET_W-1:0]               next_ticket;
  logic                                     decoding;
  logic        [  WAIT_W-1:0]               decode_cycles;
  logic        [  WAIT_W-1:0]               decode_limit;
  logic                                     start_due;
  logic        [  WAIT_W-1:0]               start_wait;
  logic                                     other;
  logic                                     taking;

  always_comb begin
    taking = 1'b0;
    for (int s = 0; s < SLOTS; s++) begin
      taking |= state[s] == SLOT_FREE && busy[s];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= '{default: SLOT_FREE};
      next_ticket <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        case (state[s])
          SLOT_FREE: begin
            if (busy[s]) begin
              state[s]  <= SLOT_CAPTURE;
              ticket[s] <= next_ticket;
            end
          end
          SLOT_CAPTURE: begin
            if (complete && complete_slot == SLOT_IDX_W'(s)) begin
              state[s] <= SLOT_COMPLETE;
            end else if (!busy[s]) begin
              state[s] <= SLOT_FREE;
            end
          end
          SLOT_COMPLETE: begin
            if (decode_start && decode_slot == SLOT_IDX_W'(s)) begin
              state[s] <= SLOT_DECODE;
            end
          end
          SLOT_DECODE: begin
            if (decode_end && decode_slot == SLOT_IDX_W'(s)) begin
              state[s] <= SLOT_DECODED;
            end
          end
          default: begin
            if (release_valid && release_slot == SLOT_IDX_W'(s)) begin
              state[s] <= SLOT_FREE;
            end
          end
        endcase
      end
      if (taking) begin
        next_ticket <= next_ticket + TICKET_W'(1);
      end
    end
  end

  // DECODE TIME
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding      <= 1'b0;
      decode_cycles <= '0;
      start_due     <= 1'b0;
      start_wait    <= '0;
    end else begin
      if (decode_start) begin
        decoding      <= 1'b1;
        decode_cycles <= '0;
        decode_limit  <= decode_bound(slot_cfg[decode_slot]);
      end else if (decode_end) begin
        decoding <= 1'b0;
      end else if (decoding) begin
        decode_cycles <= decode_cycles + WAIT_W'(1);
      end

      if (decode_start) begin
        start_due <= 1'b0;
      end else if (captured && !decoding && state[0] != SLOT_COMPLETE && state[1] != SLOT_COMPLETE) begin
        start_due  <= 1'b1;
        start_wait <= '0;
      end else if (start_due) begin
        start_wait <= start_wait + WAIT_W'(1);
      end
    end
  end

  assign other = ~decode_slot;

  // A sector whose last symbol completed it holds its slot until it is complete.
  logic [SLOTS-1:0] finishing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finishing <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        if (captured && captured_slot == SLOT_IDX_W'(s)) begin
          finishing[s] <= 1'b1;
        end else if (complete && complete_slot == SLOT_IDX_W'(s)) begin
          finishing[s] <= 1'b0;
        end
      end
    end
  end

  // RESET
  a_tvalid_reset :
  assert property (!rst_n |-> !m_axis_tvalid)
  else $error("tvalid high in reset");

  // OWNERSHIP
  a_fill_owner :
  assert property (disable iff (!rst_n) fill_en |-> state[fill_slot] == SLOT_CAPTURE
      || (state[fill_slot] == SLOT_FREE && busy[fill_slot]))
  else $error("fill write to slot %0d, which capture does not own", fill_slot);

  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    a_out_owner :
    assert property (disable iff (!rst_n) out_ce[s] |-> state[s] == SLOT_DECODE
        || state[s] == SLOT_DECODED)
    else $error("slot %0d accessed by the decode or the output before its sector is complete", s);

    a_no_shared_access :
    assert property (disable iff (!rst_n) out_ce[s] |-> !(fill_en && fill_slot == SLOT_IDX_W'(s)))
    else $error("fill and output on slot %0d in one cycle", s);

    a_busy_held :
    assert property (disable iff (!rst_n) state[s] inside {SLOT_COMPLETE, SLOT_DECODE, SLOT_DECODED}
        |-> busy[s])
    else $error("slot %0d freed before its sector left", s);
  end

  for (genvar s = 0; s < SLOTS; s++) begin : g_finishing
    a_finishing_held :
    assert property (disable iff (!rst_n) finishing[s] |-> busy[s])
    else $error("slot %0d freed between the last symbol and the completion of its sector", s);
  end

  a_captured_owner :
  assert property (disable iff (!rst_n) captured |-> state[captured_slot] == SLOT_CAPTURE
      && !finishing[captured_slot])
  else $error("sector completed in slot %0d, which holds no sector in capture", captured_slot);

  a_release_tlast :
  assert property (disable iff (!rst_n) release_valid == (m_axis_tvalid && m_axis_tready
      && m_axis_tlast))
  else $error("slot release other than with an accepted tlast beat");

  a_output_owner :
  assert property (disable iff (!rst_n) m_axis_tvalid |-> state[out_slot] == SLOT_DECODED
      && sts_seq == slot_seq[out_slot])
  else $error("beat of slot %0d, which holds no decoded sector, or with another sequence", out_slot);

  a_complete_owner :
  assert property (disable iff (!rst_n) complete |-> state[complete_slot] == SLOT_CAPTURE)
  else $error("complete for slot %0d, which holds no sector in capture", complete_slot);

  a_decode_owner :
  assert property (disable iff (!rst_n) decode_start |-> state[decode_slot] == SLOT_COMPLETE
      && !decoding)
  else
    $error("decode start on slot %0d without a complete sector, or during a decode", decode_slot);

  a_decode_end_owner :
  assert property (disable iff (!rst_n) decode_end |-> state[decode_slot] == SLOT_DECODE)
  else $error("decode end on slot %0d, which is not in decode", decode_slot);

  a_release_owner :
  assert property (disable iff (!rst_n) release_valid |-> state[release_slot] == SLOT_DECODED)
  else $error("release of slot %0d before its decode ended", release_slot);

  // ORDER
  a_decode_order :
  assert property (disable iff (!rst_n) decode_start && state[other] == SLOT_COMPLETE |->
      ticket[decode_slot] < ticket[other])
  else $error("decode of slot %0d ahead of an older sector", decode_slot);

  a_release_order :
  assert property (disable iff (!rst_n) release_valid && state[~release_slot] != SLOT_FREE |->
      ticket[release_slot] < ticket[~release_slot])
  else $error("slot %0d output ahead of an older sector", release_slot);

  // DECODE BOUNDS
  a_decode_bound :
  assert property (disable iff (!rst_n) decoding |-> decode_cycles <= decode_limit)
  else $error("decode longer than the bound of its table");

  a_decode_start_bound :
  assert property (disable iff (!rst_n) start_due |-> start_wait < WAIT_W'(DECODE_START_MAX))
  else $error("decode start later than DECODE_START_MAX after the last symbol");

  // COVERAGE
  c_both_complete :
  cover property (disable iff (!rst_n) state[0] == SLOT_DECODED && state[1] == SLOT_COMPLETE);

  c_capture_during_output :
  cover property (disable iff (!rst_n) m_axis_tvalid && (state[0] == SLOT_CAPTURE
      || state[1] == SLOT_CAPTURE));

endmodule

bind tcr_retry_top tcr_retry_top_chk u_top_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tlast (m_axis_tlast),
    .sts_seq      (sts_seq),
    .busy         (slot_bus.busy),
    .captured     (evt_bus.captured),
    .captured_slot(u_capture.cur_slot),
    .slot_seq     (slot_bus.seq),
    .out_slot     (u_out.out_slot),
    .complete     (slot_bus.complete),
    .complete_slot(slot_bus.complete_slot),
    .slot_cfg     (slot_bus.cfg),
    .release_valid(slot_bus.release_valid),
    .release_slot (slot_bus.release_slot),
    .decode_start (wb_bus.decode_start),
    .decode_slot  (wb_bus.decode_slot),
    .decode_end   (wb_bus.decode_end),
    .fill_en      (mem_bus.wr_en),
    .fill_slot    (mem_bus.wr_slot),
    .out_ce       (mem_bus.ce)
);
