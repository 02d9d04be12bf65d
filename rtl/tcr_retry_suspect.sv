// Suspect order of one interleave from the corrections of the other interleaves.
module tcr_retry_suspect
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
#(
    parameter int unsigned DEG_W = $clog2(RS_PARITY + 1)
) (
    input logic clk,
    input logic rst_n,
    // request, inputs held from start to done
    input logic start,
    input logic [INTERLEAVE_W-1:0] interleave,
    input logic [WINDOW_W-1:0] window,
    input logic [INTERLEAVES-1:0] source,  // accepted or provisional
    input logic [INTERLEAVES-1:0][DEG_W-1:0] store_count,
    input logic [INTERLEAVES-1:0][CORR_MAX-1:0][RS_POS_W-1:0] store_index,
    input logic [RANK_LEN-1:0][RS_POS_W-1:0] rank,
    // suspect order, held from done to the next start
    output logic done,
    output logic [RANK_LEN-1:0][RS_POS_W-1:0] order
);

  // Each source interleave v = u + r (r = 1 to 3) feeds two streams: targets at
  // disk distance -r and 4 - r. Within |d| <= 3 no other distance reaches u.
  localparam int unsigned STREAMS = 6;
  localparam int unsigned HEAD_W = RS_POS_W + 1;
  localparam logic [HEAD_W-1:0] LAST_INDEX = HEAD_W'(RS_N - 1);
  localparam int unsigned COUNT_W = $clog2(RANK_LEN + 1);

  typedef enum logic [1:0] {
    SUS_IDLE,
    SUS_MERGE,
    SUS_FILL
  } sus_state_e;

  sus_state_e                                 state;

  // STREAM SETUP
  logic       [STREAMS-1:0][INTERLEAVE_W-1:0] stream_source;
  logic       [STREAMS-1:0]                   stream_enable;
  logic       [STREAMS-1:0]                   stream_down;  // target index is source index - 1
  logic       [STREAMS-1:0]                   stream_up;  // target index is source index + 1

  for (genvar s = 0; s < STREAMS; s++) begin : g_setup
    localparam int unsigned ROTATE = s / 2 + 1;
    localparam int unsigned DISTANCE = (s % 2 == 0) ? ROTATE : INTERLEAVES - ROTATE;
    logic [INTERLEAVE_W:0] sum;

    assign sum = {1'b0, interleave} + (INTERLEAVE_W + 1)'(ROTATE);
    assign stream_source[s] = sum[INTERLEAVE_W-1:0];
    assign stream_enable[s] = {1'b0, window} >= (WINDOW_W + 1)'(DISTANCE)
        && source[stream_source[s]];
    if (s % 2 == 0) begin : g_before
      assign stream_down[s] = sum[INTERLEAVE_W];
      assign stream_up[s]   = 1'b0;
    end else begin : g_after
      assign stream_down[s] = 1'b0;
      assign stream_up[s]   = !sum[INTERLEAVE_W];
    end
  end

  // STREAM HEADS
  // A head is empty while it waits for its first in-range entry. Targets below
  // index 0 or above 859 are skipped, and the merge waits for every head.
  logic [STREAMS-1:0][INTERLEAVE_W-1:0] source_reg;
  logic [STREAMS-1:0]                   down_reg;
  logic [STREAMS-1:0]                   up_reg;
  logic [STREAMS-1:0][       DEG_W-1:0] length;
  logic [STREAMS-1:0][       DEG_W-1:0] next;
  logic [STREAMS-1:0][      HEAD_W-1:0] head;
  logic [STREAMS-1:0]                   head_valid;
  logic [STREAMS-1:0]                   pending;
  logic [STREAMS-1:0][      HEAD_W-1:0] fetched;
  logic [STREAMS-1:0]                   available;
  logic [STREAMS-1:0]                   taken;
  logic [STREAMS-1:0]                   refill;

  for (genvar s = 0; s < STREAMS; s++) begin : g_fetch
    logic [RS_POS_W-1:0] entry;

    // Pointers stop at the store length, so the select covers only the 40 entries.
    always_comb begin
      entry = '0;
      for (int k = 0; k < CORR_MAX; k++) begin
        if (next[s] == DEG_W'(k)) begin
          entry = store_index[source_reg[s]][k];
        end
      end
    end
    assign available[s] = next[s] < length[s];
    assign fetched[s] = {1'b0, entry} + {{RS_POS_W{down_reg[s]}}, down_reg[s] | up_reg[s]};
    assign refill[s] = pending[s] || taken[s];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= '0;
      pending    <= '0;
    end else if (start) begin
      head_valid <= '0;
      pending    <= stream_enable;
    end else if (state == SUS_MERGE) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (refill[s]) begin
          head_valid[s] <= available[s] && fetched[s] <= LAST_INDEX;
          pending[s]    <= available[s] && fetched[s] > LAST_INDEX;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      for (int s = 0; s < STREAMS; s++) begin
        source_reg[s] <= stream_source[s];
        down_reg[s]   <= stream_down[s];
        up_reg[s]     <= stream_up[s];
        length[s]     <= stream_enable[s] ? store_count[stream_source[s]] : '0;
        next[s]       <= '0;
      end
    end else if (state == SUS_MERGE) begin
      for (int s = 0; s < STREAMS; s++) begin
        if (refill[s] && available[s]) begin
          head[s] <= fetched[s];
          next[s] <= next[s] + DEG_W'(1);
        end
      end
    end
  end

  // MERGE
  // Every head equal to the minimum is taken at once, so each emitted index is
  // new and the list comes out strictly ascending, one index a cycle.
  logic [ STREAMS-1:0] lowest;
  logic [  HEAD_W-1:0] minimum;
  logic [ COUNT_W-1:0] listed;
  logic                settled;
  logic                emit;
  logic                merge_end;
  logic                list_valid;
  logic [RS_POS_W-1:0] list_index;

  always_comb begin
    for (int s = 0; s < STREAMS; s++) begin
      lowest[s] = head_valid[s];
      for (int t = 0; t < STREAMS; t++) begin
        if (t != s && head_valid[t] && head[t] < head[s]) begin
          lowest[s] = 1'b0;
        end
      end
    end
    minimum = '0;
    for (int s = 0; s < STREAMS; s++) begin
      minimum = minimum | (lowest[s] ? head[s] : '0);
    end
  end

  assign settled = pending == '0;
  assign emit = state == SUS_MERGE && settled && head_valid != '0 && listed != COUNT_W'(SUSPECT_MAX);
  assign taken = emit ? lowest : '0;
  assign merge_end = state == SUS_MERGE && settled
      && (head_valid == '0 || listed == COUNT_W'(SUSPECT_MAX));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      list_valid <= 1'b0;
    end else begin
      list_valid <= emit;
    end
  end

  always_ff @(posedge clk) begin
    if (emit) begin
      list_index <= minimum[RS_POS_W-1:0];
    end
  end

  // MARKING AND COMPACTION
  // The order fills from the top, so after its 40th entry the first one sits
  // at index 0. Suspects enter first, then the unmarked rank entries.
  logic [RANK_LEN-1:0][RS_POS_W-1:0] rank_left;
  logic [RANK_LEN-1:0]               marked;
  logic [ COUNT_W-1:0]               placed;
  logic                              place;
  logic [RS_POS_W-1:0]               place_index;

  assign place = list_valid || (state == SUS_FILL && !marked[0] && placed != COUNT_W'(RANK_LEN));
  assign place_index = list_valid ? list_index : rank_left[0];

  always_ff @(posedge clk) begin
    if (start) begin
      rank_left <= rank;
      marked    <= '0;
    end else if (list_valid) begin
      for (int i = 0; i < RANK_LEN; i++) begin
        if (rank_left[i] == list_index) begin
          marked[i] <= 1'b1;
        end
      end
    end else if (state == SUS_FILL) begin
      rank_left <= {RS_POS_W'(0), rank_left[RANK_LEN-1:1]};
      marked    <= {1'b1, marked[RANK_LEN-1:1]};
    end
  end

  always_ff @(posedge clk) begin
    if (place) begin
      order <= {place_index, order[RANK_LEN-1:1]};
    end
  end

  // CONTROL
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state  <= SUS_IDLE;
      listed <= '0;
      placed <= '0;
      done   <= 1'b0;
    end else begin
      done <= 1'b0;
      if (emit) begin
        listed <= listed + COUNT_W'(1);
      end
      if (place) begin
        placed <= placed + COUNT_W'(1);
      end
      case (state)
        SUS_IDLE: begin
          if (start) begin
            state  <= SUS_MERGE;
            listed <= '0;
            placed <= '0;
          end
        end
        // The last suspect is marked in the cycle of merge_end.
        SUS_MERGE: begin
          if (merge_end) begin
            state <= SUS_FILL;
          end
        end
        default: begin
          if (placed == COUNT_W'(RANK_LEN)) begin
            state <= SUS_IDLE;
            done  <= 1'b1;
          end
        end
      endcase
    end
  end

endmodule
