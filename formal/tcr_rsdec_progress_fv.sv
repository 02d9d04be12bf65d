// Formal harness of the decode schedule: syndrome handoff, correction engine, CRC pass and first-beat timer.
module tcr_rsdec_progress_fv
  import tcr_pkg::*;
#(
    parameter int unsigned DONE_MAX = 122,  // last_ref to sector_done, at most
    parameter int unsigned MARGIN   = 32    // decode end to first beat, at least
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   found,
    input logic                   last_ref,
    input logic                   sector_done,
    input logic                   sector_abort,
    input logic                   out_release,
    input logic [SLOT_DATA_W-1:0] rd_data
);

  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS);
  localparam int unsigned AGE_W = 12;
  localparam int unsigned CORR_CYCLES = 920;

  // Cycles of the schedule, counted from st_done (dec_age) and from the
  // cycle of last_ref (lr_age).
  localparam int unsigned CORR_SPAN = CORR_CYCLES + 1;  // remaining + dec_age while running
  localparam int unsigned CRC_FIRST = CORR_CYCLES + 3;  // dec_age of the first CRC read
  localparam int unsigned POST_AGE = CRC_FIRST + SLOT_WORDS + 2;  // dec_age of dec_post
  localparam int unsigned WAIT_SPAN = LATENCY_L - LAST_REF_DELAY - 2;  // wait_count + lr_age
  localparam int unsigned DUE_AGE = WAIT_SPAN + 1;

  typedef logic [AGE_W-1:0] age_t;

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
  logic [SLOT_IDX_W-1:0] st_slot;
  logic                  st_start;
  logic                  st_done;
  logic                  st_abort;
  logic [SLOT_IDX_W-1:0] dec_slot;
  logic                  dec_post;
  logic [     SLOTS-1:0] busy;
  logic [     SLOTS-1:0] decoded;
  logic [     SLOTS-1:0] due;
  logic [SLOT_IDX_W-1:0] head;
  logic                  syn_valid;
  logic                  corr_done;
  logic [  PAD_BITS-1:0] corr_pad;
  logic                  crc_match;

  tcr_rsdec_ctrl #(
      .SLOT_IDX_W(SLOT_IDX_W)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .found         (found),
      .last_ref      (last_ref),
      .sym_valid     (1'b0),
      .sym_value     ('0),
      .sym_index     ('0),
      .sector_done   (sector_done),
      .sector_abort  (sector_abort),
      .erase_count   ('0),
      .erase_pos     ('0),
      .st_valid      (),
      .st_value      (),
      .st_index      (),
      .st_slot       (st_slot),
      .st_start      (st_start),
      .st_done       (st_done),
      .st_abort      (st_abort),
      .st_erase_count(),
      .st_erase_pos  (),
      .dec_slot      (dec_slot),
      .dec_post      (dec_post),
      .dec_fail      (1'b0),
      .dec_corrected ('0),
      .dec_erasures  ('0),
      .out_release   (out_release),
      .busy          (busy),
      .decoded       (decoded),
      .due           (due),
      .head          (head),
      .slot_fail     (),
      .slot_corrected(),
      .slot_erasures (),
      .slot_seq      (),
      .slot_overrun  (),
      .overrun       ()
  );

  tcr_rsdec_syn u_syn (
      .clk          (clk),
      .rst_n        (rst_n),
      .st_valid     (1'b0),
      .st_value     ('0),
      .st_interleave('0),
      .st_start     (st_start),
      .st_done      (st_done),
      .st_abort     (st_abort),
      .syn_valid    (syn_valid),
      .syn          ()
  );

  tcr_rsdec_corr #(
      .CORR_CYCLES(CORR_CYCLES)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (syn_valid),
      .syn        ('0),
      .erase_count('0),
      .erase_pos  ('0),
      .pad_in     ('0),
      .ram_en     (),
      .ram_we     (),
      .ram_addr   (),
      .ram_wdata  (),
      .ram_rdata  (rd_data),
      .done       (corr_done),
      .fail       (),
      .corrected  (),
      .erasures   (),
      .pad_out    (corr_pad)
  );

  tcr_rsdec_crc u_crc (
      .clk    (clk),
      .rst_n  (rst_n),
      .start  (corr_done),
      .pad    (corr_pad),
      .rd_en  (),
      .rd_addr(),
      .rd_data(rd_data),
      .done   (dec_post),
      .match  (crc_match)
  );

  // AGES
  age_t [SLOTS-1:0] lr_age_q;
  age_t [SLOTS-1:0] ready_age_q;
  age_t             dec_age_q;
  logic             decoding_q;
  logic [SLOTS-1:0] due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decoding_q <= 1'b0;
      due_q      <= '0;
    end else begin
      due_q <= due;
      if (st_done) begin
        decoding_q <= 1'b1;
      end else if (dec_post) begin
        decoding_q <= 1'b0;
      end
    end
    dec_age_q <= st_done ? age_t'(1) : (dec_age_q == '1 ? dec_age_q : dec_age_q + 1'b1);
    for (int s = 0; s < SLOTS; s++) begin
      if (u_ctrl.last_ref_take && u_ctrl.cur_slot == SLOT_IDX_W'(s)) begin
        lr_age_q[s] <= age_t'(1);
      end else if (lr_age_q[s] != '1) begin
        lr_age_q[s] <= lr_age_q[s] + 1'b1;
      end
      if (!decoded[s]) begin
        ready_age_q[s] <= '0;
      end else if (ready_age_q[s] != '1) begin
        ready_age_q[s] <= ready_age_q[s] + 1'b1;
      end
    end
  end

  // SECTOR STREAM
  // At most two sectors in the stream, sector_done with its last_ref or at
  // most DONE_MAX cycles after it and only with the engine idle, aborts only
  // before last_ref, and a tlast acceptance only for a sector already shown.
  logic cur_lr_age_ok;

  assign cur_lr_age_ok = lr_age_q[u_ctrl.cur_slot] <= age_t'(DONE_MAX);

  always_comb begin
    if (found) begin
      assume (!(u_ctrl.cur_valid && u_ctrl.next_valid));
    end
    if (sector_done || sector_abort) begin
      assume (u_ctrl.cur_valid && !(sector_done && sector_abort));
    end
    if (sector_done) begin
      assume (!decoding_q && !st_done && (!u_ctrl.cur_kept || (u_ctrl.cur_last_ref && cur_lr_age_ok)
                              || (!u_ctrl.cur_last_ref && last_ref)));
    end
    if (u_ctrl.cur_kept && u_ctrl.cur_last_ref && lr_age_q[u_ctrl.cur_slot] == age_t'(DONE_MAX)) begin
      assume (sector_done);
    end
    if (sector_abort) begin
      assume (!u_ctrl.cur_last_ref && !last_ref);
    end
    if (out_release) begin
      assume (busy[head] && decoded[head] && due[head] && due_q[head]);
    end
  end

  // FIRST BEAT AFTER THE DECODE
  always_comb begin
    if (rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        if (due[s] && !due_q[s]) begin
          assert (decoded[s] && ready_age_q[s] >= age_t'(MARGIN - 2));
        end
      end
    end
  end

  // SCHEDULE INVARIANTS
  always_comb begin
    if (rst_n) begin
      assert (!u_syn.syn_valid || (decoding_q && dec_age_q == age_t'(1)));
      assert (!u_corr.running || (decoding_q && u_corr.remaining + dec_age_q == age_t'(CORR_SPAN)));
      assert (!corr_done || (decoding_q && dec_age_q == age_t'(CORR_SPAN + 1)));
      assert (!u_crc.rd_en || (decoding_q && u_crc.rd_addr + age_t'(CRC_FIRST) == dec_age_q));
      assert (!u_crc.data_pend || (decoding_q && dec_age_q > age_t'(CRC_FIRST)
                                   && dec_age_q <= age_t'(CRC_FIRST + SLOT_WORDS)));
      assert (!u_crc.data_valid || (decoding_q && dec_age_q > age_t'(CRC_FIRST + 1)
                                    && dec_age_q <= age_t'(CRC_FIRST + SLOT_WORDS + 1)));
      assert (!u_crc.data_pend_last || (decoding_q && dec_age_q == age_t'(POST_AGE - 2)));
      assert (!u_crc.data_last || (decoding_q && dec_age_q == age_t'(POST_AGE - 1)));
      assert (!dec_post || (decoding_q && dec_age_q == age_t'(POST_AGE)));
      if (u_ctrl.cur_kept) begin
        assert (busy[u_ctrl.cur_slot] && !decoded[u_ctrl.cur_slot] && !due[u_ctrl.cur_slot]);
        assert (u_ctrl.waiting[u_ctrl.cur_slot] == u_ctrl.cur_last_ref);
        assert (!(decoding_q && dec_slot == u_ctrl.cur_slot));
      end
      if (u_ctrl.next_valid && !u_ctrl.next_drop) begin
        assert (busy[u_ctrl.next_slot] && !decoded[u_ctrl.next_slot] && !u_ctrl.waiting[u_ctrl.next_slot]);
        assert (!u_ctrl.cur_kept || u_ctrl.next_slot != u_ctrl.cur_slot);
      end
      if (decoding_q) begin
        assert (dec_age_q >= age_t'(1) && dec_age_q <= age_t'(POST_AGE));
        assert (u_syn.syn_valid || u_corr.running || corr_done || u_crc.rd_en || u_crc.data_pend
                || u_crc.data_valid || dec_post);
        assert (busy[dec_slot] && !decoded[dec_slot] && u_ctrl.waiting[dec_slot]);
        assert (lr_age_q[dec_slot] >= dec_age_q
                && lr_age_q[dec_slot] <= dec_age_q + age_t'(DONE_MAX + 1));
      end
      for (int s = 0; s < SLOTS; s++) begin
        if (u_ctrl.waiting[s]) begin
          assert (lr_age_q[s] >= age_t'(1) && lr_age_q[s] <= age_t'(WAIT_SPAN));
          assert (u_ctrl.wait_count[s] + lr_age_q[s] == age_t'(WAIT_SPAN));
          if (decoded[s]) begin
            assert (ready_age_q[s] < lr_age_q[s]
                    && (AGE_W + 1)'(ready_age_q[s]) + (AGE_W + 1)'(POST_AGE + DONE_MAX + 2)
                    >= (AGE_W + 1)'(lr_age_q[s]));
          end else if (!((decoding_q || st_done) && dec_slot == SLOT_IDX_W'(s))) begin
            assert (lr_age_q[s] <= age_t'(DONE_MAX));
            assert (u_ctrl.cur_kept && u_ctrl.cur_last_ref && u_ctrl.cur_slot == SLOT_IDX_W'(s));
          end
        end
        if (due[s]) begin
          assert (decoded[s] && lr_age_q[s] >= age_t'(DUE_AGE));
        end
      end
    end
  end

endmodule
