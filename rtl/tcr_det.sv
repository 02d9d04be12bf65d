// Whitening signal space detector, eight hard decisions a clock.
module tcr_det
  import tcr_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
          tcr_snap_if.unit  snap,
          tcr_eq_if.sink    in,
          tcr_det_if.source out
);

  localparam int unsigned SPAN = 4;  // feedback decisions in a hypothesis
  localparam int unsigned CASES = 2;  // constellation cases, by the last decision
  localparam int unsigned LOOKAHEAD = FILTER_TAPS - 1;  // bits taken from the next word
  localparam int unsigned WINDOW = LANES + LOOKAHEAD;
  localparam int unsigned PRODUCT_W = DET_COEF_W + EQ_W;
  localparam int unsigned ENTRY_W = FILT_W + 1;  // threshold table entries, kept exact
  localparam int unsigned MARGIN_W = ENTRY_W + 1;
  localparam int unsigned INDEX_W = $clog2(DET_READY_B2B + 1);
  // The back-to-back expansion starts on the equalizer's change-over word, by which the snapshot
  // is ready, and ends well before word DET_READY_B2B.
  localparam int unsigned EXPAND_WORD_B2B = EQ_SWITCH_WORDS;

  function automatic logic signed [PRODUCT_W-1:0] filter_product(
      input logic signed [DET_COEF_W-1:0] q, input logic signed [EQ_W-1:0] z);
    return PRODUCT_W'(q) * PRODUCT_W'(z);
  endfunction

  // The earliest decision selects first, so each lane adds one mux level after the lane before.
  function automatic logic select_candidate(input logic [HYPS-1:0] candidate,
                                            input logic [SPAN-1:0] hypothesis);
    logic [HYPS/2-1:0] by_bit3;
    logic [HYPS/4-1:0] by_bit2;
    logic [HYPS/8-1:0] by_bit1;
    by_bit3 = hypothesis[3] ? candidate[HYPS-1:HYPS/2] : candidate[HYPS/2-1:0];
    by_bit2 = hypothesis[2] ? by_bit3[HYPS/2-1:HYPS/4] : by_bit3[HYPS/4-1:0];
    by_bit1 = hypothesis[1] ? by_bit2[HYPS/4-1:HYPS/8] : by_bit2[HYPS/8-1:0];
    return hypothesis[0] ? by_bit1[1] : by_bit1[0];
  endfunction

  // SECTOR WORD INDEX AND READY
  logic [INDEX_W-1:0] word_index;
  logic               sector_read;  // current sector began at a read start
  logic               table_valid;  // table expanded, or being expanded, for the current sector
  logic               in_first;
  logic [INDEX_W-1:0] in_index;
  logic               in_read;
  logic               in_ready;
  logic               expand_start;

  assign in_first = in.read_start || in.sector_start;
  assign in_index = in_first ? '0 : word_index;
  assign in_read = in.read_start || (!in.sector_start && sector_read);
  assign expand_start = in.valid && snap.ready
      && (in.read_start || (!in_read && in_index == INDEX_W'(EXPAND_WORD_B2B)));
  assign in_ready = table_valid
      && (in_read ? in_index >= INDEX_W'(DET_READY_READ) : in_index >= INDEX_W'(DET_READY_B2B));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      word_index  <= '0;
      sector_read <= 1'b0;
      table_valid <= 1'b0;
    end else if (in.valid) begin
      if (in_index != '1) begin
        word_index <= in_index + 1'b1;
      end else begin
        word_index <= in_index;
      end
      sector_read <= in_read;
      if (expand_start) begin
        table_valid <= 1'b1;
      end else if (in_first) begin
        table_valid <= 1'b0;
      end
    end
  end

  // THRESHOLD TABLE
  logic [      LANES-1:0][   FILTERS-1:0][FILTER_TAPS-1:0][DET_COEF_W-1:0] coef;
  logic [      CASES-1:0][    DTAB_W-1:0]                                  dtab;
  logic [      LANES-1:0][BOUNDARIES-1:0][REL_SCALE_W-1:0]                 rel_scale;
  logic [REL_SHIFT_W-1:0]                                                  rel_shift;
  logic [       HYPS-1:0][BOUNDARIES-1:0][    ENTRY_W-1:0]                 threshold;

  tcr_det_table #(
      .ENTRY_W(ENTRY_W)
  ) u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (expand_start),
      .snapshot   (snap.data),
      .filter_coef(coef),
      .dtab       (dtab),
      .rel_scale  (rel_scale),
      .rel_shift  (rel_shift),
      .threshold  (threshold)
  );

  // LOOK-AHEAD
  // A word waits for the next one, whose first bits its filters need. The read's last word
  // goes on in the following clock with zeros in their place.
  logic                                pend_valid;
  logic                                pend_ready;
  logic                                pend_read_start;
  logic                                pend_sector_start;
  logic                                pend_read_end;
  logic        [LANES-1:0]             pend_gate;
  logic        [LANES-1:0][TENT_W-1:0] pend_tent;
  logic        [LANES-1:0][  EQ_W-1:0] pend_z;
  logic                                launch;
  logic signed [ EQ_W-1:0]             window            [WINDOW];

  assign launch = pend_valid && (in.valid || pend_read_end);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_valid        <= 1'b0;
      pend_ready        <= 1'b0;
      pend_read_start   <= 1'b0;
      pend_sector_start <= 1'b0;
      pend_read_end     <= 1'b0;
      pend_gate         <= '0;
    end else begin
      pend_valid <= in.valid || (pend_valid && !launch);
      if (in.valid) begin
        pend_ready        <= in_ready;
        pend_read_start   <= in.read_start;
        pend_sector_start <= in.sector_start;
        pend_read_end     <= in.read_end;
        pend_gate         <= in.gate;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (in.valid) begin
      pend_tent <= in.tent;
      pend_z    <= in.z;
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      window[lane] = $signed(pend_z[lane]);
    end
    for (int j = 0; j < LOOKAHEAD; j++) begin
      window[LANES+j] = pend_read_end ? '0 : $signed(in.z[j]);
    end
  end

  // BOUNDARY FILTERS
  logic                                 s1_valid;
  logic                                 s1_ready;
  logic                                 s1_read_start;
  logic                                 s1_sector_start;
  logic                                 s1_read_end;
  logic        [ LANES-1:0]             s1_gate;
  logic        [ LANES-1:0][TENT_W-1:0] s1_tent;
  logic signed [FILT_W-1:0]             filter_sum      [LANES][FILTERS];
  logic signed [FILT_W-1:0]             s1_filter       [LANES][FILTERS];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int m = 0; m < FILTERS; m++) begin
        filter_sum[lane][m] = '0;
        for (int j = 0; j < FILTER_TAPS; j++) begin
          filter_sum[lane][m] = filter_sum[lane][m] +
              FILT_W'(filter_product($signed(coef[lane][m][j]), window[lane+j]));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s1_valid        <= 1'b0;
      s1_ready        <= 1'b0;
      s1_read_start   <= 1'b0;
      s1_sector_start <= 1'b0;
      s1_read_end     <= 1'b0;
      s1_gate         <= '0;
    end else begin
      s1_valid <= launch;
      // Load the sideband only with its word. A word held in pend through an input gap
      // would otherwise show its marks a clock ahead of it.
      if (launch) begin
        s1_ready        <= pend_ready;
        s1_read_start   <= pend_read_start;
        s1_sector_start <= pend_sector_start;
        s1_read_end     <= pend_read_end;
        s1_gate         <= pend_gate;
      end
    end
  end

  always_ff @(posedge clk) begin
    s1_tent   <= pend_tent;
    s1_filter <= filter_sum;
  end

  // COMPARATORS AND CASE TABLES
  logic                                     s2_valid;
  logic                                     s2_ready;
  logic                                     s2_read_start;
  logic                                     s2_sector_start;
  logic                                     s2_read_end;
  logic        [     LANES-1:0]             s2_gate;
  logic        [     LANES-1:0][TENT_W-1:0] s2_tent;
  logic signed [  MARGIN_W-1:0]             margin          [LANES] [HYPS] [BOUNDARIES];
  logic        [BOUNDARIES-1:0]             region          [LANES] [HYPS];
  logic        [      HYPS-1:0]             candidate       [LANES];
  logic        [      HYPS-1:0]             s2_candidate    [LANES];

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int h = 0; h < HYPS; h++) begin
        for (int b = 0; b < BOUNDARIES; b++) begin
          margin[lane][h][b] = MARGIN_W'(s1_filter[lane][boundary_filter(b)]) -
              MARGIN_W'($signed(threshold[h][b]));
          region[lane][h][b] = !margin[lane][h][b][MARGIN_W-1];
        end
        candidate[lane][h] = dtab[h&1][region[lane][h]];  // case is the last decision
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      s2_valid        <= 1'b0;
      s2_ready        <= 1'b0;
      s2_read_start   <= 1'b0;
      s2_sector_start <= 1'b0;
      s2_read_end     <= 1'b0;
      s2_gate         <= '0;
    end else begin
      s2_valid        <= s1_valid;
      s2_ready        <= s1_ready;
      s2_read_start   <= s1_read_start;
      s2_sector_start <= s1_sector_start;
      s2_read_end     <= s1_read_end;
      s2_gate         <= s1_gate;
    end
  end

  logic [LANES-1:0][FILTERS-1:0][FILT_W-1:0] s2_filter;  // for the reliability margins

  always_ff @(posedge clk) begin
    s2_tent      <= s1_tent;
    s2_candidate <= candidate;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int m = 0; m < FILTERS; m++) begin
        s2_filter[lane][m] <= s1_filter[lane][m];
      end
    end
  end

  // MUX CHAIN
  // The detector's only single-cycle loop: prior and the eight lanes resolve in one clock.
  // prior holds the decisions of the previous word's last SPAN lanes, the earliest in bit 0.
  logic [ SPAN-1:0] prior;
  logic [ SPAN-1:0] prior_used;
  logic [LANES-1:0] decision;

  assign prior_used = s2_read_start ? '0 : prior;

  always_comb begin
    logic [LANES-1:0] chain;
    logic [ SPAN-1:0] hypothesis;
    chain = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      for (int i = 1; i <= SPAN; i++) begin
        if (lane >= i) begin
          hypothesis[i-1] = chain[lane-i];
        end else begin
          hypothesis[i-1] = prior_used[SPAN+lane-i];
        end
      end
      chain[lane] = select_candidate(s2_candidate[lane], hypothesis);
    end
    decision = chain;
  end

  // Words that are not ready decide -1 everywhere and feed -1 back.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prior <= '0;
    end else if (s2_valid) begin
      prior <= s2_ready ? decision[LANES-1-:SPAN] : '0;
    end
  end

  // PREVIOUS-DECISION SENSITIVITY
  // Hypotheses 2g and 2g + 1 differ in the previous decision alone. Worked out beside the
  // chain, so the reliability stages only select one bit per lane.
  logic [LANES-1:0][HYPS/2-1:0] sensitive;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      for (int g = 0; g < HYPS / 2; g++) begin
        sensitive[lane][g] = s2_candidate[lane][2*g] ^ s2_candidate[lane][2*g+1];
      end
    end
  end

  // RELIABILITY AND OUTPUT
  tcr_det_rel #(
      .ENTRY_W(ENTRY_W)
  ) u_rel (
      .clk              (clk),
      .rst_n            (rst_n),
      .word_valid       (s2_valid),
      .word_ready       (s2_ready),
      .word_read_start  (s2_read_start),
      .word_sector_start(s2_sector_start),
      .word_read_end    (s2_read_end),
      .word_gate        (s2_gate),
      .word_tent        (s2_tent),
      .decision         (decision),
      .prior            (prior_used),
      .filter           (s2_filter),
      .sensitive        (sensitive),
      .threshold        (threshold),
      .dtab             (dtab),
      .rel_scale        (rel_scale),
      .rel_shift        (rel_shift),
      .out              (out)
  );

endmodule
