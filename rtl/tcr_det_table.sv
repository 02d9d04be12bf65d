// Detector fields of one sector and the per-hypothesis threshold table expanded from them.
module tcr_det_table
  import tcr_pkg::*;
#(
    parameter  int unsigned ENTRY_W = FILT_W + 1,
    localparam int unsigned CASES   = 2            // constellation cases, by the last decision
) (
    input logic clk,
    input logic rst_n,
    input logic start,  // latch the snapshot and expand
    input logic [SNAP_W-1:0] snapshot,
    output logic [LANES-1:0][FILTERS-1:0][FILTER_TAPS-1:0][DET_COEF_W-1:0] filter_coef,  // per lane
    output logic [CASES-1:0][DTAB_W-1:0] dtab,
    output logic [LANES-1:0][BOUNDARIES-1:0][REL_SCALE_W-1:0] rel_scale,  // a copy for each lane
    output logic [REL_SHIFT_W-1:0] rel_shift,
    output logic [HYPS-1:0][BOUNDARIES-1:0][ENTRY_W-1:0] threshold
);

  localparam int unsigned SPAN = 4;  // feedback decisions in a hypothesis
  localparam int unsigned HYPS_PER_STEP = 2;
  localparam int unsigned TABLE_STEPS = HYPS / HYPS_PER_STEP;
  localparam int unsigned STEP_W = $clog2(TABLE_STEPS + 1);
  localparam int unsigned PRODUCT_W = DET_COEF_W + RESP_W;
  localparam int unsigned SUM_W = FILT_W + 2;

  typedef enum logic [1:0] {
    EXPAND_IDLE,
    EXPAND_ISI,
    EXPAND_TABLE
  } expand_state_e;

  function automatic logic signed [PRODUCT_W-1:0] coef_product(
      input logic signed [DET_COEF_W-1:0] q, input logic signed [RESP_W-1:0] g);
    return PRODUCT_W'(q) * PRODUCT_W'(g);
  endfunction

  // SEQUENCER
  expand_state_e              state;
  logic          [STEP_W-1:0] step;
  logic                       busy;

  assign busy = state != EXPAND_IDLE;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= EXPAND_IDLE;
      step  <= '0;
    end else if (start) begin
      state <= EXPAND_ISI;
      step  <= '0;
    end else if (busy) begin
      if (state == EXPAND_ISI && step == STEP_W'(FILTERS)) begin
        state <= EXPAND_TABLE;
        step  <= '0;
      end else if (state == EXPAND_TABLE && step == STEP_W'(TABLE_STEPS)) begin
        state <= EXPAND_IDLE;
        step  <= '0;
      end else begin
        step <= step + 1'b1;
      end
    end
  end

  // SECTOR FIELDS
  // Every field is taken on the start word, so the snapshot may change after it. Filter 0's
  // coefficients go straight to the ISI multipliers, so only the later filters are kept here.
  logic [FILTERS-1:1][FILTER_TAPS-1:0][DET_COEF_W-1:0] coef;
  logic signed [RESP_W-1:0] response[RESP_TAPS];
  logic signed [DET_THR_W-1:0] boundary_threshold[CASES][BOUNDARIES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coef      <= '0;
      dtab      <= '0;
      rel_shift <= '0;
    end else if (start) begin
      coef      <= snapshot[F_DET_Q+FILTER_TAPS*DET_COEF_W+:(FILTERS-1)*FILTER_TAPS*DET_COEF_W];
      dtab      <= snapshot[F_DTAB+:CASES*DTAB_W];
      rel_shift <= snapshot[F_REL_SHIFT+:REL_SHIFT_W];
    end
  end

  // Each lane's boundary filters and reliability multipliers read copies of their own, because
  // one register for all eight lanes is a fan-out on the multiply paths. The keep attribute stops
  // synthesis from joining the copies again.
  (* keep *) logic [LANES-1:0][BOUNDARIES-1:0][REL_SCALE_W-1:0] scale_copy;
  (* keep *) logic [LANES-1:0][FILTERS-1:0][FILTER_TAPS-1:0][DET_COEF_W-1:0] coef_copy;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scale_copy <= '0;
      coef_copy  <= '0;
    end else if (start) begin
      for (int lane = 0; lane < LANES; lane++) begin
        scale_copy[lane] <= snapshot[F_REL_SCALE+:BOUNDARIES*REL_SCALE_W];
        coef_copy[lane]  <= snapshot[F_DET_Q+:FILTERS*FILTER_TAPS*DET_COEF_W];
      end
    end
  end

  assign rel_scale   = scale_copy;
  assign filter_coef = coef_copy;

  always_ff @(posedge clk) begin
    if (start) begin
      for (int i = 0; i < RESP_TAPS; i++) begin
        response[i] <= $signed(snapshot[F_RESP+RESP_W*i+:RESP_W]);
      end
      for (int c = 0; c < CASES; c++) begin
        for (int b = 0; b < BOUNDARIES; b++) begin
          boundary_threshold[c][b] <=
              $signed(snapshot[F_DET_THR+DET_THR_W*(BOUNDARIES*c+b)+:DET_THR_W]);
        end
      end
    end
  end

  // ISI WEIGHTS
  // isi_weight[m][i-1] is what decision a(k-i) adds to filter m, sum over j of q[m][j] * g[i+j].
  // One filter a clock through nine shared multipliers. The filter's coefficients are selected a
  // clock ahead, and the products are registered and summed in the next clock, so filter m is
  // written in step m + 1.
  logic        [FILTER_TAPS-1:0][DET_COEF_W-1:0] step_coef;
  logic signed [  PRODUCT_W-1:0]                 product_q  [   SPAN] [FILTER_TAPS];
  logic signed [     FILT_W-1:0]                 weight_next[   SPAN];
  logic signed [     FILT_W-1:0]                 isi_weight [FILTERS] [       SPAN];

  always_ff @(posedge clk) begin
    if (start) begin
      step_coef <= snapshot[F_DET_Q+:FILTER_TAPS*DET_COEF_W];
    end else begin
      for (int m = 1; m < FILTERS; m++) begin
        if (step == STEP_W'(m - 1)) begin
          step_coef <= coef[m];
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == EXPAND_ISI) begin
      for (int i = 1; i <= SPAN; i++) begin
        for (int j = 0; j < FILTER_TAPS; j++) begin
          if (i + j < RESP_TAPS) begin
            product_q[i-1][j] <= coef_product($signed(step_coef[j]), response[i+j]);
          end else begin
            product_q[i-1][j] <= '0;
          end
        end
      end
    end
  end

  always_comb begin
    for (int i = 1; i <= SPAN; i++) begin
      weight_next[i-1] = '0;
      for (int j = 0; j < FILTER_TAPS; j++) begin
        if (i + j < RESP_TAPS) begin
          weight_next[i-1] = weight_next[i-1] + FILT_W'(product_q[i-1][j]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == EXPAND_ISI) begin
      for (int m = 0; m < FILTERS; m++) begin
        if (step == STEP_W'(m + 1)) begin
          isi_weight[m] <= weight_next;
        end
      end
    end
  end

  // TABLE ENTRIES
  // Entries are kept whole, without a clamp, because the reliability needs the exact distance
  // from the filter output. Their magnitude stays below 2^20, so ENTRY_W bits hold every one.
  // The ISI of step s is registered as two half sums, one for decisions 1 and 2 and one for
  // decisions 3 and 4, and the entries they give are written in step s + 1.
  localparam int unsigned ROW_W = SPAN - 1;
  localparam int unsigned HALVES = 2;

  logic signed [SUM_W-1:0] half_isi[HYPS_PER_STEP][FILTERS][HALVES];
  logic signed [SUM_W-1:0] half_isi_q[HYPS_PER_STEP][FILTERS][HALVES];
  logic [ROW_W-1:0] row_q;  // step of the registered sums
  logic signed [SUM_W-1:0] entry[HYPS_PER_STEP][BOUNDARIES];
  logic [SPAN-1:0] hypothesis[HYPS_PER_STEP];

  always_comb begin
    for (int x = 0; x < HYPS_PER_STEP; x++) begin
      hypothesis[x] = {ROW_W'(step), 1'(x)};
      for (int m = 0; m < FILTERS; m++) begin
        for (int half = 0; half < HALVES; half++) begin
          half_isi[x][m][half] = '0;
          for (int i = half * SPAN / HALVES; i < (half + 1) * SPAN / HALVES; i++) begin
            if (hypothesis[x][i]) begin
              half_isi[x][m][half] = half_isi[x][m][half] + SUM_W'(isi_weight[m][i]);
            end else begin
              half_isi[x][m][half] = half_isi[x][m][half] - SUM_W'(isi_weight[m][i]);
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == EXPAND_TABLE) begin
      half_isi_q <= half_isi;
      row_q      <= ROW_W'(step);
    end
  end

  always_comb begin
    for (int x = 0; x < HYPS_PER_STEP; x++) begin
      for (int b = 0; b < BOUNDARIES; b++) begin
        entry[x][b] = (SUM_W'(boundary_threshold[x][b]) <<< DET_COEF_FRAC)
            + half_isi_q[x][boundary_filter(b)][0] + half_isi_q[x][boundary_filter(b)][1];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (state == EXPAND_TABLE && step != '0) begin
      for (int x = 0; x < HYPS_PER_STEP; x++) begin
        for (int b = 0; b < BOUNDARIES; b++) begin
          threshold[{row_q, 1'(x)}][b] <= ENTRY_W'(entry[x][b]);
        end
      end
    end
  end

endmodule
