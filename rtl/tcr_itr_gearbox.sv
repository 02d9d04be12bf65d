// Gearbox that packs seven or eight interpolated bits a clock into full words.
module tcr_itr_gearbox
  import tcr_pkg::*;
#(
    parameter int unsigned PLAN_DELAY = 4  // plan stage to lane outputs
) (
    input logic clk,
    input logic rst_n,
    input logic clear,  // read start
    // group of the last ADC word, one cycle after the NCO
    input logic group_valid,
    input logic [LANE_COUNT_W-1:0] group_count,
    input logic group_gate,
    input logic group_final,
    // group in the NCO now
    input logic next_valid,
    input logic [LANE_COUNT_W-1:0] next_count,
    input logic next_final,
    // word plan
    input logic sector_mark,  // planned word starts a sector
    output logic [WORD_IDX_W-1:0] word_index,  // index of the next planned word
    output logic word_planned,
    // lane outputs of the planned group
    input logic [LANES-1:0][SAMPLE_W-1:0] sample,
    // output word
    output logic out_valid,
    output logic [LANES-1:0][SAMPLE_W-1:0] out_sample,
    output logic [LANES-1:0] out_gate,
    output logic out_read_start,
    output logic out_sector_start,
    output logic out_read_end
);

  localparam int unsigned LEFT_W = $clog2(LANES);
  localparam int unsigned SHIFT_W = $clog2(LANES + 1);

  typedef struct packed {
    logic              group;         // a group reaches the pack stage
    logic              emit;
    logic [LEFT_W-1:0] left;          // older bits ahead of the group
    logic              gate;
    logic              read_start;
    logic              sector_start;
    logic              read_end;
  } plan_t;

  logic  [      LEFT_W-1:0]               left_count_q;
  logic  [LANE_COUNT_W-1:0]               total;
  logic  [LANE_COUNT_W-1:0]               next_total;
  logic                                   emit;
  logic                                   next_emit;
  plan_t                                  plan;
  plan_t                                  plan_q       [PLAN_DELAY];
  plan_t                                  pack;
  logic  [     SHIFT_W-1:0]               shift;
  logic  [       LANES-2:0][SAMPLE_W-1:0] left_q;
  logic                                   left_gate_q;
  logic  [       LANES-1:0][SAMPLE_W-1:0] word;
  logic  [       LANES-1:0]               word_gate;

  // WORD PLAN
  // A final group that fills no word ends the read on the word before it, so the
  // plan looks at the group in the NCO.
  assign total      = LANE_COUNT_W'(left_count_q) + group_count;
  assign emit       = group_valid & total[LANE_COUNT_W-1];
  assign next_total = LANE_COUNT_W'(total[LEFT_W-1:0]) + next_count;
  assign next_emit  = next_total[LANE_COUNT_W-1];

  always_comb begin
    plan              = '0;
    plan.group        = group_valid;
    plan.emit         = emit;
    plan.left         = left_count_q;
    plan.gate         = group_gate;
    plan.read_start   = emit & (word_index == '0);
    plan.sector_start = emit & ((word_index == '0) | sector_mark);
    plan.read_end     = emit & (group_final | (next_valid & next_final & ~next_emit));
  end

  assign word_planned = emit;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) begin
      left_count_q <= '0;
      word_index   <= '0;
    end else if (group_valid) begin
      left_count_q <= total[LEFT_W-1:0];
      if (emit) begin
        word_index <= word_index + WORD_IDX_W'(1);
      end
    end
  end

  // PLAN DELAY
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < PLAN_DELAY; s++) begin
        plan_q[s] <= '0;
      end
    end else begin
      plan_q[0] <= plan;
      for (int s = 1; s < PLAN_DELAY; s++) begin
        plan_q[s] <= plan_q[s-1];
      end
    end
  end

  assign pack = plan_q[PLAN_DELAY-1];

  // PACK
  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (LEFT_W'(i) < pack.left) begin
        word[i]      = left_q[i];
        word_gate[i] = left_gate_q;
      end else begin
        word[i]      = sample[LEFT_W'(i)-pack.left];
        word_gate[i] = pack.gate;
      end
    end
  end

  // Bits not packed now move to the front of the leftover.
  assign shift = pack.emit ? SHIFT_W'(LANES) - SHIFT_W'(pack.left) : '0;

  always_ff @(posedge clk) begin
    if (pack.group) begin
      for (int i = 0; i < LANES - 1; i++) begin
        left_q[i] <= sample[LEFT_W'(SHIFT_W'(i)+shift)];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      left_gate_q <= 1'b0;
    end else if (pack.group) begin
      left_gate_q <= pack.gate;
    end
  end

  // OUTPUT WORD
  always_ff @(posedge clk) begin
    out_sample <= word;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid        <= 1'b0;
      out_gate         <= '0;
      out_read_start   <= 1'b0;
      out_sector_start <= 1'b0;
      out_read_end     <= 1'b0;
    end else begin
      out_valid        <= pack.emit;
      out_gate         <= word_gate;
      out_read_start   <= pack.read_start;
      out_sector_start <= pack.sector_start;
      out_read_end     <= pack.read_end;
    end
  end

endmodule
