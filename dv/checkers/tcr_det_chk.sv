// Assertions on the detector, bound into every tcr_det.
module tcr_det_chk
  import tcr_pkg::*;
#(
    localparam int unsigned CASES = 2
) (
    input logic                             clk,
    input logic                             rst_n,
    input logic                             in_valid,
    input logic [LANES-1:0][    TENT_W-1:0] in_tent,
    input logic [LANES-1:0]                 in_gate,
    input logic                             in_read_start,
    input logic                             in_sector_start,
    input logic                             in_read_end,
    input logic                             out_valid,
    input logic                             out_ready,
    input logic [LANES-1:0]                 out_nrz,
    input logic [LANES-1:0][     REL_W-1:0] out_rel,
    input logic [LANES-1:0][    TENT_W-1:0] out_tent,
    input logic [LANES-1:0]                 out_gate,
    input logic                             out_read_start,
    input logic                             out_sector_start,
    input logic                             out_read_end,
    input logic                             expand_start,
    input logic                             table_busy,
    input logic                             pend_valid,
    input logic                             pend_ready,
    input logic                             pend_read_end,
    input logic                             s1_valid,
    input logic                             s1_ready,
    input logic                             s2_valid,
    input logic                             s2_ready,
    input logic [CASES-1:0][    DTAB_W-1:0] dtab,
    // reliability stages
    input logic                             r1_valid,
    input logic                             r1_ready,
    input logic                             r2_valid,
    input logic                             r2_ready,
    input logic [LANES-1:0]                 r2_nrz,
    input logic [LANES-1:0]                 r2_case,
    input logic [LANES-1:0][BOUNDARIES-1:0] r2_above,
    input logic                             rp_valid,
    input logic                             rp_ready,
    input logic                             r3_valid,
    input logic                             r3_ready,
    input logic [LANES-1:0]                 r3_limited,
    input logic [LANES-1:0][(1<<REL_W)-2:0] unlimited_thermo   // bit j set above j
);

  localparam int unsigned END_LATENCY = 8;  // clocks from the read_end word in to out
  localparam int unsigned EXPAND_CYCLES = 13;  // four weight clocks and nine table clocks
  localparam int unsigned DEPTH = 16;  // words in flight, at most eight
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned MARKS = 3;  // read start, sector start, read end
  localparam int unsigned SIDE_W = LANES * TENT_W + LANES + MARKS;
  localparam int unsigned COUNT_W = 32;
  localparam int unsigned INDEX_W = 8;

  // WORDS IN FLIGHT
  // A queue of every word's tentative decisions and sideband checks the order of the words out.
  logic [SIDE_W-1:0] side_queue[DEPTH];
  logic [ PTR_W-1:0] write_ptr;
  logic [ PTR_W-1:0] read_ptr;
  logic [   PTR_W:0] in_flight;
  logic [SIDE_W-1:0] side_in;
  logic [SIDE_W-1:0] side_out;

  assign side_in  = {in_tent, in_gate, in_read_start, in_sector_start, in_read_end};
  assign side_out = {out_tent, out_gate, out_read_start, out_sector_start, out_read_end};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr  <= '0;
      in_flight <= '0;
    end else begin
      if (in_valid) begin
        side_queue[write_ptr] <= side_in;
        write_ptr             <= write_ptr + 1'b1;
      end
      if (out_valid) begin
        read_ptr <= read_ptr + 1'b1;
      end
      in_flight <= in_flight + (PTR_W + 1)'(in_valid) - (PTR_W + 1)'(out_valid);
    end
  end

  // WORD COUNTS
  logic [COUNT_W-1:0] words_in;
  logic [COUNT_W-1:0] words_out;
  logic [COUNT_W-1:0] words_in_at_end;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      words_in        <= '0;
      words_out       <= '0;
      words_in_at_end <= '0;
    end else begin
      if (in_valid) begin
        words_in <= words_in + 1'b1;
      end
      if (in_valid && in_read_end) begin
        words_in_at_end <= words_in + 1'b1;
      end
      if (out_valid) begin
        words_out <= words_out + 1'b1;
      end
    end
  end

  // SECTOR POSITION OF THE WORDS OUT
  logic [INDEX_W-1:0] out_index;
  logic [INDEX_W-1:0] sector_words;
  logic               sector_read;
  logic               was_ready;

  assign out_index = out_read_start || out_sector_start ? '0 : sector_words;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sector_words <= '0;
      sector_read  <= 1'b0;
      was_ready    <= 1'b0;
    end else if (out_valid) begin
      if (out_index != '1) begin
        sector_words <= out_index + 1'b1;
      end
      if (out_read_start || out_sector_start) begin
        sector_read <= out_read_start;
      end
      was_ready <= out_ready;
    end
  end

  // RELIABILITY REFERENCE
  // The limit is checked lane by lane against the unlimited values of the last stage, so the
  // prefix form in the design is compared with the plain recurrence.
  logic [LANES-1:0][REL_W-1:0] unlimited_q;
  logic [LANES-1:0]            limited_q;
  logic [REL_W-1:0]            out_last_rel;
  logic [LANES-1:0][REL_W-1:0] limit_expected;
  logic                        rel_within;
  logic                        hypothesis_match;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      unlimited_q[lane] <= REL_W'($countones(unlimited_thermo[lane]));
    end
    limited_q <= r3_limited;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_last_rel <= '0;
    end else if (out_valid) begin
      out_last_rel <= out_rel[LANES-1];
    end
  end

  always_comb begin
    rel_within = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      logic [REL_W-1:0] previous;
      previous = lane == 0 ? out_last_rel : out_rel[lane-1];
      limit_expected[lane] = unlimited_q[lane];
      if (limited_q[lane] && previous < unlimited_q[lane]) begin
        limit_expected[lane] = previous;
      end
      if (out_rel[lane] > unlimited_q[lane]) begin
        rel_within = 1'b0;
      end
    end
  end

  // The comparator code rebuilt from the selected hypothesis must give the chain's decision.
  always_comb begin
    hypothesis_match = 1'b1;
    for (int lane = 0; lane < LANES; lane++) begin
      if (dtab[r2_case[lane]][r2_above[lane]] != r2_nrz[lane]) begin
        hypothesis_match = 1'b0;
      end
    end
  end

  // STREAM
  logic [MARKS-1:0] out_marks;
  logic [MARKS-1:0] out_marks_q;

  assign out_marks = {out_read_start, out_sector_start, out_read_end};

  always_ff @(posedge clk) begin
    out_marks_q <= out_marks;
  end

  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) in_flight < (PTR_W + 1)'(DEPTH))
  else $error("detector holds too many words");

  // Marks are held between words, but a new one only comes with its word.
  a_mark_with_word :
  assert property (@(posedge clk) disable iff (!rst_n) (out_marks & ~out_marks_q) != '0 |-> out_valid)
  else $error("detector word mark raised without a word");

  a_word_from_input :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> in_flight != '0)
  else $error("detector word out of nothing");

  a_sideband :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |->
      side_out == side_queue[read_ptr])
  else $error("detector sideband or tentative decisions out of order");

  a_read_words :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_read_end |->
      words_out + 1'b1 == words_in_at_end)
  else $error("detector words out differ from words in at the read end");

  a_read_drains :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_read_end |->
      ##END_LATENCY out_valid && out_read_end)
  else $error("detector read end did not drain");

  a_read_after_end :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid && in_read_start |->
      !pend_valid || pend_read_end)
  else $error("read start while the previous read has not ended");

  // READY
  a_ready_after_expansion :
  assert property (@(posedge clk) disable iff (!rst_n) s1_valid && s1_ready |-> !table_busy)
  else $error("ready word compared while the table expands");

  a_rel_stage_after_expansion :
  assert property (@(posedge clk) disable iff (!rst_n) r1_valid && r1_ready |-> !table_busy)
  else $error("ready word takes its margins while the table expands");

  // The reliability stages read the table fields four clocks after the mux chain, so this
  // needs the next read's first word at least eight clocks after the last word of a read.
  a_expand_no_ready_word :
  assert property (@(posedge clk) disable iff (!rst_n) expand_start |->
      !(pend_valid && pend_ready) && !(s1_valid && s1_ready) && !(s2_valid && s2_ready)
      && !(r1_valid && r1_ready) && !(r2_valid && r2_ready) && !(rp_valid && rp_ready)
      && !(r3_valid && r3_ready))
  else $error("table expansion started under a ready word");

  // A new start restarts the expansion and is checked on its own.
  a_expand_time :
  assert property (@(posedge clk) disable iff (!rst_n) expand_start |->
      ##[1:EXPAND_CYCLES + 1] !table_busy || expand_start)
  else $error("table expansion too long");

  a_ready_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |->
      out_index >= INDEX_W'(sector_read && !out_sector_start || out_read_start
                            ? DET_READY_READ : DET_READY_B2B))
  else $error("detector word ready too early in its sector");

  a_ready_holds :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && was_ready && !out_read_start && !out_sector_start |-> out_ready)
  else $error("detector ready dropped inside a sector");

  a_not_ready_zero :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |-> out_nrz == '0)
  else $error("decision of a word that is not ready");

  // RELIABILITY
  a_rel_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && !out_ready |-> out_rel == '0)
  else $error("reliability of a word that is not ready");

  a_rel_within_unlimited :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |-> rel_within)
  else $error("reliability above the smallest bounding margin");

  a_rel_limit :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid && out_ready |->
      out_rel == limit_expected)
  else $error("error-propagation limit misapplied");

  a_rel_hypothesis :
  assert property (@(posedge clk) disable iff (!rst_n) r2_valid && r2_ready |-> hypothesis_match)
  else $error("reliability stages took another hypothesis than the mux chain");

  // OUTPUT VALUES
  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_ready, out_nrz, out_rel, side_out}
  ))
  else $error("detector output unknown");

endmodule

bind tcr_det tcr_det_chk u_det_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .in_valid        (in.valid),
    .in_tent         (in.tent),
    .in_gate         (in.gate),
    .in_read_start   (in.read_start),
    .in_sector_start (in.sector_start),
    .in_read_end     (in.read_end),
    .out_valid       (out.valid),
    .out_ready       (out.ready),
    .out_nrz         (out.nrz),
    .out_rel         (out.rel),
    .out_tent        (out.tent),
    .out_gate        (out.gate),
    .out_read_start  (out.read_start),
    .out_sector_start(out.sector_start),
    .out_read_end    (out.read_end),
    .expand_start    (expand_start),
    .table_busy      (u_table.busy),
    .pend_valid      (pend_valid),
    .pend_ready      (pend_ready),
    .pend_read_end   (pend_read_end),
    .s1_valid        (s1_valid),
    .s1_ready        (s1_ready),
    .s2_valid        (s2_valid),
    .s2_ready        (s2_ready),
    .dtab            (dtab),
    .r1_valid        (u_rel.r1_valid),
    .r1_ready        (u_rel.r1_ready),
    .r2_valid        (u_rel.r2_valid),
    .r2_ready        (u_rel.r2_ready),
    .r2_nrz          (u_rel.r2_nrz),
    .r2_case         (u_rel.r2_case),
    .r2_above        (u_rel.r2_above),
    .rp_valid        (u_rel.rp_valid),
    .rp_ready        (u_rel.rp_ready),
    .r3_valid        (u_rel.r3_valid),
    .r3_ready        (u_rel.r3_ready),
    .r3_limited      (u_rel.r3_limited),
    .unlimited_thermo(u_rel.unlimited_thermo)
);
