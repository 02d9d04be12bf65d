// Sync mark distances and 2T preamble rule for each lane of a detector word.
module tcr_sync_corr
  import tcr_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              in_valid,
    input  logic                              in_read_start,
    input  logic [LANES-1:0]                  in_nrz,
    input  logic [LANES-1:0][     TENT_W-1:0] in_tent,
    output logic [LANES-1:0][SYNC_DIST_W-1:0] mark_dist,      // SYNC_MAX_ERR + 1 stands for more
    output logic [LANES-1:0]                  rule_ok
);

  localparam int unsigned HIST_WORDS = 3;
  localparam int unsigned HIST_W = HIST_WORDS * LANES;
  localparam int unsigned SPAN_W = HIST_W + LANES;
  localparam int unsigned GROUP_W = 4;
  localparam int unsigned GROUPS = SYNC_W / GROUP_W;

  typedef logic [SYNC_DIST_W-1:0] sat_t;  // count saturated at SAT
  localparam sat_t SAT = sat_t'(SYNC_MAX_ERR + 1);

  function automatic sat_t sat_add(input sat_t a, input sat_t b);
    logic [SYNC_DIST_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return (sum > (SYNC_DIST_W + 1)'(SAT)) ? SAT : sum[SYNC_DIST_W-1:0];
  endfunction

  function automatic sat_t group_count(input logic [GROUP_W-1:0] bits);
    logic [SYNC_DIST_W:0] sum;
    sum = '0;
    for (int m = 0; m < GROUP_W; m++) begin
      sum = sum + (SYNC_DIST_W + 1)'(bits[m]);
    end
    return (sum > (SYNC_DIST_W + 1)'(SAT)) ? SAT : sum[SYNC_DIST_W-1:0];
  endfunction

  // Mark as NRZ levels after a level of 0; the other polarity is the complement.
  function automatic logic [SYNC_W-1:0] mark_levels();
    logic [SYNC_W-1:0] levels;
    logic              level;
    level = 1'b0;
    for (int j = SYNC_W - 1; j >= 0; j--) begin
      level     = level ^ SYNC_MARK[j];
      levels[j] = level;
    end
    return levels;
  endfunction

  localparam logic [SYNC_W-1:0] MARK_NRZ = mark_levels();

  // distance forms
  localparam int unsigned FORM_NRZI = 0;
  localparam int unsigned FORM_NRZ = 1;
  localparam int unsigned FORM_NRZ_INVERTED = 2;
  localparam int unsigned FORMS = 3;

  // HISTORY OF EARLIER WORDS
  // Decisions before the read start are taken as level -1 (bit 0).
  logic [  HIST_W-1:0] nrz_hist_q;
  logic [2*TENT_W-1:0] tent_hist_q;  // last two lanes of the previous word
  logic [  HIST_W-1:0] nrz_hist;
  logic [2*TENT_W-1:0] tent_hist;

  assign nrz_hist  = in_read_start ? '0 : nrz_hist_q;
  assign tent_hist = in_read_start ? '0 : tent_hist_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nrz_hist_q  <= '0;
      tent_hist_q <= '0;
    end else if (in_valid) begin
      nrz_hist_q  <= {in_nrz, nrz_hist[HIST_W-1:LANES]};
      tent_hist_q <= {in_tent[LANES-1], in_tent[LANES-2]};
    end
  end

  // NRZI OVER THE SPAN
  // Span bit j is read bit 8w - 24 + j for the word w on the port.
  logic [SPAN_W-1:0] span;
  logic [SPAN_W-1:0] nrzi;

  assign span = {in_nrz, nrz_hist};

  always_comb begin
    nrzi[0] = 1'b0;
    for (int j = 1; j < SPAN_W; j++) begin
      nrzi[j] = span[j] ^ span[j-1];
    end
  end

  // GROUP COUNTS
  // End lane i takes span bits i + 1 to i + 24, the first against the mark's MSB. A run
  // of decision errors is two NRZI differences whatever its length, and isolated errors
  // are one NRZ difference each, so a window matches if either form is close enough.
  sat_t [LANES-1:0][FORMS-1:0][GROUPS-1:0] group_q;
  logic [LANES-1:0] rule_q;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      for (int g = 0; g < GROUPS; g++) begin
        logic [GROUP_W-1:0] diff_nrzi;
        logic [GROUP_W-1:0] diff_nrz;
        for (int m = 0; m < GROUP_W; m++) begin
          diff_nrzi[m] = nrzi[i+1+GROUP_W*g+m] ^ SYNC_MARK[SYNC_W-1-GROUP_W*g-m];
          diff_nrz[m]  = span[i+1+GROUP_W*g+m] ^ MARK_NRZ[SYNC_W-1-GROUP_W*g-m];
        end
        group_q[i][FORM_NRZI][g] <= group_count(diff_nrzi);
        group_q[i][FORM_NRZ][g] <= group_count(diff_nrz);
        group_q[i][FORM_NRZ_INVERTED][g] <= group_count(~diff_nrz);
      end
    end
  end

  // 2T RULE
  logic [(LANES+2)*TENT_W-1:0] tent_span;

  assign tent_span = {in_tent, tent_hist};

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      logic [TENT_W-1:0] now;
      logic [TENT_W-1:0] back;
      now  = tent_span[(i+2)*TENT_W+:TENT_W];
      back = tent_span[i*TENT_W+:TENT_W];
      rule_q[i] <= (now == TENT_POS && back == TENT_NEG) || (now == TENT_NEG && back == TENT_POS);
    end
  end

  // DISTANCE SUM
  // Groups are added in pairs first to keep the saturating chain short.
  localparam int unsigned PAIRS = GROUPS / 2;

  always_ff @(posedge clk) begin
    for (int i = 0; i < LANES; i++) begin
      sat_t best;
      best = SAT;
      for (int f = 0; f < FORMS; f++) begin
        sat_t total;
        total = '0;
        for (int p = 0; p < PAIRS; p++) begin
          total = sat_add(total, sat_add(group_q[i][f][2*p], group_q[i][f][2*p+1]));
        end
        if (total < best) begin
          best = total;
        end
      end
      mark_dist[i] <= best;
    end
    rule_ok <= rule_q;
  end

endmodule
