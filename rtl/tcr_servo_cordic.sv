// Vectoring CORDIC shared by the block pairs and the bursts.
module tcr_servo_cordic
  import tcr_pkg::*;
  import tcr_servo_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
          tcr_servo_vec_if.sink          block,
          tcr_servo_vec_if.sink          burst,
          tcr_servo_vec_if.result_source result
);

  localparam int unsigned STAGES = CORDIC_ITER;
  localparam int unsigned TAG_W = 3;
  localparam int unsigned EXT_W = CORDIC_W - VEC_W;
  localparam logic [ANGLE_W-1:0] HALF_TURN = ANGLE_W'(1) << (ANGLE_W - 1);

  // arctangent of 2^-i, a full turn is 2^ANGLE_W
  localparam logic [ANGLE_W-1:0] ATAN[CORDIC_ITER] = '{
      8192,
      4836,
      2555,
      1297,
      651,
      326,
      163,
      81,
      41,
      20,
      10,
      5,
      3,
      1,
      1,
      0
  };

  typedef struct packed {
    logic [CORDIC_W-1:0] x;
    logic [CORDIC_W-1:0] y;
    logic [ANGLE_W-1:0]  z;
  } vector_t;

  // One micro-rotation. Both updates use the values before the step.
  function automatic vector_t rotate(vector_t v, int unsigned i);
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic signed [CORDIC_W-1:0] x_shift;
    logic signed [CORDIC_W-1:0] y_shift;
    vector_t                    r;
    x       = v.x;
    y       = v.y;
    x_shift = x >>> i;
    y_shift = y >>> i;
    if (!y[CORDIC_W-1]) begin
      r.x = x + y_shift;
      r.y = y - x_shift;
      r.z = v.z + ATAN[i];
    end else begin
      r.x = x - y_shift;
      r.y = y + x_shift;
      r.z = v.z - ATAN[i];
    end
    return r;
  endfunction

  // INPUT MERGE
  // The two sources never present in one clock. The burst is taken if they do.
  logic                   in_valid;
  logic    [   TAG_W-1:0] in_tag;
  logic    [   VEC_W-1:0] in_x;
  logic    [   VEC_W-1:0] in_y;
  logic    [CORDIC_W-1:0] ext_x;
  logic    [CORDIC_W-1:0] ext_y;
  vector_t                pre;

  assign in_valid = block.valid || burst.valid;
  assign in_tag   = burst.valid ? burst.tag : TAG_BLOCK;
  assign in_x     = burst.valid ? burst.x : block.x;
  assign in_y     = burst.valid ? burst.y : block.y;

  // PRE-ROTATION
  assign ext_x    = {{EXT_W{in_x[VEC_W-1]}}, in_x};
  assign ext_y    = {{EXT_W{in_y[VEC_W-1]}}, in_y};

  always_comb begin
    if (in_x[VEC_W-1]) begin
      pre.x = -ext_x;
      pre.y = -ext_y;
      pre.z = HALF_TURN;
    end else begin
      pre.x = ext_x;
      pre.y = ext_y;
      pre.z = '0;
    end
  end

  // PIPELINE
  // Stage 0 holds the pre-rotated vector, stage s the vector after s
  // iterations. Two iterations in one stage are two 22-bit adds in series,
  // which synthesis missed the clock with, so each stage does one.
  logic    [STAGES:0]            stage_valid;
  logic    [STAGES:0][TAG_W-1:0] stage_tag;
  vector_t [STAGES:0]            stage_vec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid[0] <= 1'b0;
    end else begin
      stage_valid[0] <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    stage_tag[0] <= in_tag;
    stage_vec[0] <= pre;
  end

  for (genvar s = 1; s <= STAGES; s++) begin : g_stage
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        stage_valid[s] <= 1'b0;
      end else begin
        stage_valid[s] <= stage_valid[s-1];
      end
    end

    always_ff @(posedge clk) begin
      stage_tag[s] <= stage_tag[s-1];
      stage_vec[s] <= rotate(stage_vec[s-1], s - 1);
    end
  end

  // OUTPUT
  assign result.valid     = stage_valid[STAGES];
  assign result.tag       = stage_tag[STAGES];
  assign result.magnitude = stage_vec[STAGES].x;
  assign result.phase     = stage_vec[STAGES].z;

endmodule
