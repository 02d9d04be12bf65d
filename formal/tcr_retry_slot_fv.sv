// Formal harness of slot ownership and sector order in capture and the scheduler, with a free output unit.
module tcr_retry_slot_fv
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input logic                                        clk,
    input logic                                        rst_n,
    // soft symbols
    input logic                                        s_sym_valid,
    input logic       [      SYM_W-1:0]                s_sym_value,
    input logic       [      REL_W-1:0]                s_sym_score,
    input logic                                        s_sym_cand,
    input logic                                        s_sym_first,
    input logic                                        s_sym_last,
    input logic                                        s_sym_abort,
    input logic       [      SEQ_W-1:0]                s_sym_seq,
    input logic       [      CAP_W-1:0]                s_sym_cap,
    // register configuration
    input retry_cfg_t                                  cfg,
    // output unit
    input logic                                        corr_ready,
    input logic                                        write_done,
    input logic                                        crc_done,
    input logic                                        crc_match,
    input logic                                        release_valid,
    input logic       [ SLOT_IDX_W-1:0]                release_slot
);

  // RESET AT THE FIRST CYCLE
  logic first_q = 1'b1;

  always_ff @(posedge clk) begin
    first_q <= 1'b0;
  end

  always_comb begin
    if (first_q) begin
      assume (!rst_n);
    end
  end

  // DESIGN
  // The rank lists are cut to zero. The syndromes, trials and suspect orders
  // are free units, and the output unit is free within the rules that its
  // release proof asserts.
  tcr_retry_cfg_if  cfg_bus ();
  tcr_retry_rank_if rank_bus ();
  tcr_retry_slot_if slot_bus ();
  tcr_retry_wb_if   wb_bus ();
  tcr_retry_mem_if  mem_bus ();
  tcr_retry_evt_if  evt_bus ();

  assign cfg_bus.cfg            = cfg;
  assign rank_bus.list          = '0;
  assign wb_bus.corr_ready      = corr_ready;
  assign wb_bus.write_done      = write_done;
  assign wb_bus.crc_done        = crc_done;
  assign wb_bus.crc_match       = crc_match;
  assign slot_bus.release_valid = release_valid;
  assign slot_bus.release_slot  = release_slot;

  tcr_retry_capture u_capture (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_sym_valid(s_sym_valid),
      .s_sym_value(s_sym_value),
      .s_sym_score(s_sym_score),
      .s_sym_cand (s_sym_cand),
      .s_sym_first(s_sym_first),
      .s_sym_last (s_sym_last),
      .s_sym_abort(s_sym_abort),
      .s_sym_seq  (s_sym_seq),
      .s_sym_cap  (s_sym_cap),
      .cfg        (cfg_bus.capture),
      .rank       (rank_bus.capture),
      .slot       (slot_bus.capture),
      .mem        (mem_bus.capture),
      .evt        (evt_bus.capture)
  );

  tcr_retry_sched u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .rank (rank_bus.sched),
      .slot (slot_bus.sched),
      .wb   (wb_bus.sched),
      .evt  (evt_bus.sched)
  );

  // SECTOR LIFE OF EACH SLOT
  // A sector that survives its first symbol takes a free slot, is captured,
  // completes, is decoded, waits for the output and leaves with its tlast
  // beat. Only a sector in capture may be dropped, and only before its last
  // symbol. older is the slot whose sector took its slot first while both
  // hold one.
  typedef enum logic [2:0] {
    SLOT_FREE,
    SLOT_CAPTURE,
    SLOT_CAPTURED,
    SLOT_COMPLETE,
    SLOT_DECODE,
    SLOT_DECODED
  } slot_state_e;

  slot_state_e [     SLOTS-1:0] state;
  logic        [SLOT_IDX_W-1:0] older;
  logic        [     SLOTS-1:0] busy;
  logic        [     SLOTS-1:0] take;
  logic        [     SLOTS-1:0] drop;
  logic                         captured;
  logic        [SLOT_IDX_W-1:0] sector_slot;

  assign busy        = slot_bus.busy;
  assign take        = u_capture.taken;
  assign captured    = evt_bus.captured;
  assign sector_slot = u_capture.cur_slot;

  for (genvar s = 0; s < SLOTS; s++) begin : g_drop
    assign drop[s] = u_capture.drop_cur && sector_slot == SLOT_IDX_W'(s);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= {SLOTS{SLOT_FREE}};
      older <= '0;
    end else begin
      for (int s = 0; s < SLOTS; s++) begin
        case (state[s])
          SLOT_FREE: begin
            if (take[s]) begin
              state[s] <= SLOT_CAPTURE;
              older <= state[SLOTS - 1 - s] == SLOT_FREE ? SLOT_IDX_W'(s) : ~SLOT_IDX_W'(s);
            end
          end
          SLOT_CAPTURE: begin
            if (captured && sector_slot == SLOT_IDX_W'(s)) begin
              state[s] <= SLOT_CAPTURED;
            end else if (drop[s]) begin
              state[s] <= SLOT_FREE;
              older    <= ~SLOT_IDX_W'(s);
            end
          end
          SLOT_CAPTURED: begin
            if (slot_bus.complete && slot_bus.complete_slot == SLOT_IDX_W'(s)) begin
              state[s] <= SLOT_COMPLETE;
            end
          end
          SLOT_COMPLETE: begin
            if (wb_bus.decode_start && wb_bus.decode_slot == SLOT_IDX_W'(s)) begin
              state[s] <= SLOT_DECODE;
            end
          end
          SLOT_DECODE: begin
            if (wb_bus.decode_end && wb_bus.decode_slot == SLOT_IDX_W'(s)) begin
              state[s] <= SLOT_DECODED;
            end
          end
          default: begin
            if (slot_bus.release_valid && slot_bus.release_slot == SLOT_IDX_W'(s)) begin
              state[s] <= SLOT_FREE;
              older    <= ~SLOT_IDX_W'(s);
            end
          end
        endcase
      end
    end
  end

  // OUTPUT UNIT
  // The output unit finishes a write job after taking its end, a CRC pass
  // after its start, and releases the older decoded slot first.
  logic                  decoding;
  logic                  job_open;  // corr_end not yet taken
  logic                  job_wait;  // corr_end taken, write_done not yet seen
  logic                  crc_open;
  logic                  corr_take;
  logic [SLOT_IDX_W-1:0] decode_slot_q;

  assign corr_take = corr_ready && (wb_bus.corr_valid || wb_bus.corr_end);

  always_ff @(posedge clk) begin
    decode_slot_q <= wb_bus.decode_slot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding <= 1'b0;
      job_open <= 1'b0;
      job_wait <= 1'b0;
      crc_open <= 1'b0;
    end else begin
      if (wb_bus.decode_start) begin
        decoding <= 1'b1;
      end else if (wb_bus.decode_end) begin
        decoding <= 1'b0;
      end
      if (corr_take && wb_bus.corr_end) begin
        job_open <= 1'b0;
        job_wait <= 1'b1;
      end else if (wb_bus.corr_valid) begin
        job_open <= 1'b1;
      end
      if (write_done) begin
        job_wait <= 1'b0;
      end
      if (wb_bus.crc_start) begin
        crc_open <= 1'b1;
      end else if (crc_done) begin
        crc_open <= 1'b0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      if (write_done) begin
        assume (job_wait);
      end
      if (crc_done) begin
        assume (crc_open);
      end
      if (release_valid) begin
        assume (state[release_slot] == SLOT_DECODED);
        if (state[~release_slot] == SLOT_DECODED) begin
          assume (release_slot == older);
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // every event on a slot comes in its sector's own stage
      for (int s = 0; s < SLOTS; s++) begin
        if (take[s]) begin
          assert (state[s] == SLOT_FREE);
        end
        if (drop[s]) begin
          assert (state[s] == SLOT_CAPTURE);
        end
      end
      if (captured) begin
        assert (state[sector_slot] == SLOT_CAPTURE);
      end
      if (slot_bus.complete) begin
        assert (state[slot_bus.complete_slot] == SLOT_CAPTURED);
      end
      if (wb_bus.decode_start) begin
        assert (state[wb_bus.decode_slot] == SLOT_COMPLETE);
        assert (state[~wb_bus.decode_slot] != SLOT_DECODE);
      end
      if (wb_bus.decode_end) begin
        assert (state[wb_bus.decode_slot] == SLOT_DECODE);
      end
      if (slot_bus.release_valid) begin
        assert (state[slot_bus.release_slot] == SLOT_DECODED);
      end

      // a slot is busy exactly while it holds a sector
      for (int s = 0; s < SLOTS; s++) begin
        assert (busy[s] == (state[s] != SLOT_FREE));
      end

      // capture writes only its own slots
      if (mem_bus.wr_en) begin
        assert (state[mem_bus.wr_slot] == SLOT_FREE || state[mem_bus.wr_slot] == SLOT_CAPTURE
                || state[mem_bus.wr_slot] == SLOT_CAPTURED);
      end

      // decode sequence that the release proof assumes
      if (wb_bus.decode_start) begin
        assert (!decoding);
      end
      if (decoding && !wb_bus.decode_start) begin
        assert (wb_bus.decode_slot == decode_slot_q);
      end
      if (wb_bus.decode_end) begin
        assert (decoding && !job_open && !job_wait && !crc_open && !wb_bus.corr_valid
                && !wb_bus.corr_end && !wb_bus.crc_start);
      end
      if (wb_bus.corr_valid || wb_bus.corr_end) begin
        assert (decoding && !wb_bus.decode_start && !job_wait && !crc_open);
      end
      if (wb_bus.corr_end) begin
        assert (wb_bus.corr_valid);
      end
      if (job_open && !corr_take) begin
        assert (wb_bus.corr_valid);
      end
      if (wb_bus.crc_start) begin
        assert (decoding && !wb_bus.decode_start && !job_open && !job_wait && !crc_open
                && !wb_bus.corr_valid);
      end

      // sectors are decoded and leave in the order they took their slots
      if (wb_bus.decode_start && state[~wb_bus.decode_slot] == SLOT_COMPLETE) begin
        assert (wb_bus.decode_slot == older);
      end
    end
  end

  // HELPERS FOR THE INDUCTION
  // Codes of the scheduler's state enum, which cannot be named from here.
  localparam logic [4:0] SCHED_IDLE = 5'd0;
  localparam logic [4:0] SCHED_BEGIN = 5'd1;
  localparam logic [4:0] SCHED_WRITE = 5'd11;
  localparam logic [4:0] SCHED_CRC = 5'd13;
  localparam logic [4:0] SCHED_REMOVE = 5'd14;
  localparam logic [SYM_IDX_W-1:0] LAST_INDEX = SYM_IDX_W'(SECTOR_SYMS - 1);

  logic [     SLOTS-1:0] finishing;  // last symbol taken, completion on its way
  logic [           1:0] waiting;  // complete or in decode
  logic [           4:0] sched_state;
  logic                  in_job;

  assign sched_state = u_sched.state;
  assign in_job = sched_state == SCHED_WRITE || sched_state == SCHED_REMOVE;

  always_comb begin
    waiting = '0;
    for (int s = 0; s < SLOTS; s++) begin
      finishing[s] = (u_capture.s1_done && u_capture.s1_slot == SLOT_IDX_W'(s))
          || (u_capture.st_done && u_capture.st_slot == SLOT_IDX_W'(s))
          || (u_capture.u_syn.syn_valid && u_capture.done_slot == SLOT_IDX_W'(s))
          || (slot_bus.complete && slot_bus.complete_slot == SLOT_IDX_W'(s));
      waiting = waiting + 2'(state[s] == SLOT_COMPLETE || state[s] == SLOT_DECODE);
    end
  end

  always_comb begin
    if (rst_n) begin
      // capture
      if (u_capture.active && u_capture.held) begin
        assert (state[sector_slot] == SLOT_CAPTURE);
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (state[s] == SLOT_CAPTURE) begin
          assert (u_capture.active && u_capture.held && sector_slot == SLOT_IDX_W'(s));
        end
        assert ((state[s] == SLOT_CAPTURED) == finishing[s]);
      end
      assert (2'(u_capture.s1_done) + 2'(u_capture.st_done) + 2'(u_capture.u_syn.syn_valid)
              + 2'(slot_bus.complete) <= 2'd1);
      if (u_capture.s1_done) begin
        assert (!u_capture.active && u_capture.s1_valid && u_capture.s1_index == LAST_INDEX);
      end
      if (u_capture.st_done) begin
        assert ((!u_capture.active || u_capture.count <= SYM_IDX_W'(1)) && u_capture.st_valid
                && u_capture.st_index == LAST_INDEX);
      end
      if (u_capture.u_syn.syn_valid) begin
        assert (!u_capture.active || u_capture.count <= SYM_IDX_W'(2));
      end
      if (slot_bus.complete) begin
        assert (!u_capture.active || u_capture.count <= SYM_IDX_W'(3));
      end
      if (u_capture.s1_valid) begin
        assert (state[u_capture.s1_slot] == SLOT_FREE || state[u_capture.s1_slot] == SLOT_CAPTURE
                || (state[u_capture.s1_slot] == SLOT_CAPTURED && u_capture.s1_done));
      end
      if (u_capture.st_valid) begin
        assert (state[u_capture.st_slot] == SLOT_FREE || state[u_capture.st_slot] == SLOT_CAPTURE
                || (state[u_capture.st_slot] == SLOT_CAPTURED && (u_capture.st_done
                    || (u_capture.s1_done && u_capture.s1_slot == u_capture.st_slot))));
      end
      if (u_capture.u_fill.wr_pend) begin
        assert (state[mem_bus.wr_slot] == SLOT_FREE || state[mem_bus.wr_slot] == SLOT_CAPTURE
                || state[mem_bus.wr_slot] == SLOT_CAPTURED);
      end

      // scheduler queue
      assert (u_sched.queued == waiting);
      if (u_sched.queued != '0) begin
        assert (state[u_sched.queue[0]] == SLOT_COMPLETE || state[u_sched.queue[0]] == SLOT_DECODE);
      end
      if (u_sched.queued == 2'd2) begin
        assert (u_sched.queue[1] != u_sched.queue[0] && state[u_sched.queue[1]] == SLOT_COMPLETE);
        assert (older == u_sched.queue[0]);
      end
      // the sector further on in its life is the older one
      for (int s = 0; s < SLOTS; s++) begin
        if (state[s] != SLOT_FREE && state[s] < state[SLOTS - 1 - s]) begin
          assert (older == ~SLOT_IDX_W'(s));
        end
      end
      if (sched_state == SCHED_IDLE) begin
        for (int s = 0; s < SLOTS; s++) begin
          assert (state[s] != SLOT_DECODE);
        end
        assert (!decoding);
      end else begin
        assert (u_sched.queued != '0 && wb_bus.decode_slot == u_sched.queue[0]);
        assert (decoding == (sched_state != SCHED_BEGIN));
        assert (state[wb_bus.decode_slot] == (sched_state == SCHED_BEGIN ? SLOT_COMPLETE : SLOT_DECODE));
      end

      // write jobs and CRC passes
      if (u_sched.job_start || u_sched.job_busy || wb_bus.corr_valid || job_open || job_wait) begin
        assert (in_job);
      end
      if (in_job) begin
        assert (u_sched.job_start || u_sched.job_busy || wb_bus.corr_valid || job_open || job_wait);
      end
      if (u_sched.job_start) begin
        assert (!u_sched.job_busy && !wb_bus.corr_valid && !job_open && !job_wait);
      end
      if (job_wait) begin
        assert (!u_sched.job_busy && !wb_bus.corr_valid && !job_open);
      end
      if (wb_bus.corr_end) begin
        assert (!u_sched.job_busy);
      end
      if (job_open) begin
        assert (wb_bus.corr_valid);
      end
      if (wb_bus.corr_valid && !wb_bus.corr_end) begin
        assert (u_sched.job_busy);
      end
      if (u_sched.job_busy || wb_bus.corr_valid) begin
        assert (job_open || u_sched.job_start || !job_wait);
      end
      assert (crc_open == (sched_state == SCHED_CRC));
    end
  end

endmodule
