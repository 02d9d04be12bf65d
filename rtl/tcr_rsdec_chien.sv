// Eight-way Chien search and Forney division of one interleave.
module tcr_rsdec_chien
  import tcr_pkg::*;
  import tcr_rsdec_gf_pkg::*;
#(
    parameter int unsigned COUNT_W = $clog2(RS_PARITY + 1)
) (
    input  logic                            clk,
    input  logic                            rst_n,
    // solver result, sampled with load
    input  logic                            load,
    input  logic [  RS_PARITY:0][SYM_W-1:0] lambda,
    input  logic [RS_PARITY-1:0][SYM_W-1:0] omega,
    // pass state
    output logic                            busy,        // load to the last division
    output logic                            finish,      // one cycle, pass complete
    output logic [  COUNT_W-1:0]            root_count,  // held from finish to the next load
    output logic                            flat,        // a root with Lambda' = 0
    // error values in index order
    output logic                            err_valid,
    output logic [ RS_POS_W-1:0]            err_pos,
    output logic [    SYM_W-1:0]            err_value
);

  localparam int unsigned WAYS = 8;
  localparam int unsigned WAY_W = $clog2(WAYS);
  localparam int unsigned GROUPS = (RS_N + WAYS - 1) / WAYS;
  localparam int unsigned GROUP_W = $clog2(GROUPS);
  localparam int unsigned ROOTS = RS_PARITY;  // at most deg Lambda
  localparam int unsigned ENTRY_W = $clog2(ROOTS);
  localparam int unsigned DIV_STAGES = 5;
  // Index j is the coefficient of x^(859 - j), so position j is tested at
  // alpha^-(859 - j) = alpha^(164 + j).
  localparam int unsigned FIRST_EXP = GF_GROUP - (RS_N - 1);

  typedef logic [RS_PARITY:0][SYM_W-1:0] coef_t;
  typedef logic [WAYS-1:0][RS_PARITY:0][SYM_W-1:0] way_coef_t;

  // Entry i is alpha^(base (i + shift)), built as a running product.
  function automatic coef_t power_table(input int unsigned base, input int unsigned shift);
    logic [SYM_W-1:0] ratio;
    ratio = gf_alpha(base);
    power_table[0] = gf_alpha(base * shift);
    for (int unsigned i = 1; i <= RS_PARITY; i++) begin
      power_table[i] = gf_mul(power_table[i-1], ratio);
    end
  endfunction

  function automatic way_coef_t way_table(input int unsigned shift);
    for (int unsigned k = 0; k < WAYS; k++) begin
      way_table[k] = power_table(k, shift);
    end
  endfunction

  // Lambda term i carries alpha^(i(164 + 8c)), Omega term i alpha^((i+1)(164 + 8c)).
  localparam coef_t LAMBDA_START = power_table(FIRST_EXP, 0);
  localparam coef_t OMEGA_START = power_table(FIRST_EXP, 1);
  localparam coef_t LAMBDA_STEP = power_table(WAYS, 0);
  localparam coef_t OMEGA_STEP = power_table(WAYS, 1);
  localparam way_coef_t LAMBDA_WAY = way_table(0);
  localparam way_coef_t OMEGA_WAY = way_table(1);

  // SCAN
  logic                            scanning;
  logic [  GROUP_W-1:0]            group;
  logic [  RS_PARITY:0][SYM_W-1:0] lambda_term;
  logic [RS_PARITY-1:0][SYM_W-1:0] omega_term;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      scanning <= 1'b0;
      group    <= '0;
    end else if (load) begin
      scanning <= 1'b1;
      group    <= '0;
    end else if (scanning) begin
      scanning <= group != GROUP_W'(GROUPS - 1);
      group    <= group + GROUP_W'(1);
    end
  end

  always_ff @(posedge clk) begin
    if (load) begin
      for (int i = 0; i <= RS_PARITY; i++) begin
        lambda_term[i] <= gf_mul(lambda[i], LAMBDA_START[i]);
      end
      for (int i = 0; i < RS_PARITY; i++) begin
        omega_term[i] <= gf_mul(omega[i], OMEGA_START[i]);
      end
    end else if (scanning) begin
      for (int i = 0; i <= RS_PARITY; i++) begin
        lambda_term[i] <= gf_mul(lambda_term[i], LAMBDA_STEP[i]);
      end
      for (int i = 0; i < RS_PARITY; i++) begin
        omega_term[i] <= gf_mul(omega_term[i], OMEGA_STEP[i]);
      end
    end
  end

  // WAY SUMS
  // Lambda splits into its even and odd parts: a root has them equal, and the
  // odd part is x Lambda'(x). The Omega sum is x Omega(x), so the error value
  // is the Omega sum over the odd part.
  logic [WAYS-1:0][SYM_W-1:0] even_sum;
  logic [WAYS-1:0][SYM_W-1:0] odd_sum;
  logic [WAYS-1:0][SYM_W-1:0] omega_sum;
  logic [WAYS-1:0]            in_code;

  always_comb begin
    for (int k = 0; k < WAYS; k++) begin
      even_sum[k]  = '0;
      odd_sum[k]   = '0;
      omega_sum[k] = '0;
      for (int i = 0; i <= RS_PARITY; i++) begin
        if (!i[0]) begin
          even_sum[k] = even_sum[k] ^ gf_mul(lambda_term[i], LAMBDA_WAY[k][i]);
        end else begin
          odd_sum[k] = odd_sum[k] ^ gf_mul(lambda_term[i], LAMBDA_WAY[k][i]);
        end
      end
      for (int i = 0; i < RS_PARITY; i++) begin
        omega_sum[k] = omega_sum[k] ^ gf_mul(omega_term[i], OMEGA_WAY[k][i]);
      end
      in_code[k] = {group, WAY_W'(k)} < (GROUP_W + WAY_W)'(RS_N);
    end
  end

  // ROOT DETECTION
  logic                          way_valid;
  logic [GROUP_W-1:0]            way_group;
  logic [   WAYS-1:0]            way_root;
  logic [   WAYS-1:0][SYM_W-1:0] way_odd;
  logic [   WAYS-1:0][SYM_W-1:0] way_omega;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_valid <= 1'b0;
    end else begin
      way_valid <= scanning;
    end
  end

  always_ff @(posedge clk) begin
    if (scanning) begin
      way_group <= group;
      way_omega <= omega_sum;
      way_odd   <= odd_sum;
      for (int k = 0; k < WAYS; k++) begin
        way_root[k] <= in_code[k] && even_sum[k] == odd_sum[k];
      end
    end
  end

  // ROOT FIFO
  // The FIFO is empty at every load, so entries are written from index 0 in
  // the order of the ways and read in the same order.
  logic [  ROOTS-1:0][RS_POS_W-1:0] entry_pos;
  logic [  ROOTS-1:0][   SYM_W-1:0] entry_omega;
  logic [  ROOTS-1:0][   SYM_W-1:0] entry_odd;
  logic [COUNT_W-1:0]               fill;
  logic [COUNT_W-1:0]               drain;
  logic [   WAYS-1:0][   COUNT_W:0] slot;
  logic [COUNT_W-1:0]               fill_next;

  // Each way's slot adds the roots of the ways ahead of it to the fill as one sum, rather than
  // through a chain of increments. The sums are used only while way_valid is high, so it enables
  // the writes alone.
  always_comb begin
    for (int k = 0; k <= WAYS; k++) begin
      logic [COUNT_W:0] earlier;
      earlier = '0;
      for (int i = 0; i < k; i++) begin
        earlier = earlier + (COUNT_W + 1)'(way_root[i]);
      end
      if (k < WAYS) begin
        slot[k] = {1'b0, fill} + earlier;
      end else begin
        fill_next = COUNT_W'({1'b0, fill} + earlier);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill <= '0;
      flat <= 1'b0;
    end else if (load) begin
      fill <= '0;
      flat <= 1'b0;
    end else if (way_valid) begin
      fill <= fill_next;
      for (int k = 0; k < WAYS; k++) begin
        if (way_root[k] && way_odd[k] == '0) begin
          flat <= 1'b1;
        end
      end
    end
  end

  assign root_count = fill;

  always_ff @(posedge clk) begin
    for (int k = 0; k < WAYS; k++) begin
      if (way_valid && way_root[k] && slot[k] < (COUNT_W + 1)'(ROOTS)) begin
        entry_pos[ENTRY_W'(slot[k])]   <= {way_group, WAY_W'(k)};
        entry_omega[ENTRY_W'(slot[k])] <= way_omega[k];
        entry_odd[ENTRY_W'(slot[k])]   <= way_odd[k];
      end
    end
  end

  // FORNEY DIVISION
  // e = omega / odd, with the inverse as a^1022 = ((a^511)^2) built from
  // a^3, a^15 and a^255, one product per stage.
  logic                                pop;
  logic [DIV_STAGES-1:0]               div_valid;
  logic [DIV_STAGES-1:0][RS_POS_W-1:0] div_pos;
  logic [DIV_STAGES-1:0][   SYM_W-1:0] div_omega;
  logic [DIV_STAGES-1:0][   SYM_W-1:0] div_base;
  logic [DIV_STAGES-1:0][   SYM_W-1:0] div_power;

  assign pop = drain != fill;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      drain     <= '0;
      div_valid <= '0;
    end else begin
      div_valid <= {div_valid[DIV_STAGES-2:0], pop};
      if (load) begin
        drain <= '0;
      end else if (pop) begin
        drain <= drain + COUNT_W'(1);
      end
    end
  end

  logic [RS_POS_W-1:0] head_pos;
  logic [   SYM_W-1:0] head_omega;
  logic [   SYM_W-1:0] head_odd;

  always_comb begin
    head_pos   = entry_pos[0];
    head_omega = entry_omega[0];
    head_odd   = entry_odd[0];
    for (int k = 1; k < ROOTS; k++) begin
      if (drain == COUNT_W'(k)) begin
        head_pos   = entry_pos[k];
        head_omega = entry_omega[k];
        head_odd   = entry_odd[k];
      end
    end
  end

  always_ff @(posedge clk) begin
    div_pos[0]   <= head_pos;
    div_omega[0] <= head_omega;
    div_base[0]  <= head_odd;
    div_power[0] <= gf_mul(gf_square(head_odd), head_odd);
    for (int s = 1; s < DIV_STAGES; s++) begin
      div_pos[s]   <= div_pos[s-1];
      div_omega[s] <= div_omega[s-1];
      div_base[s]  <= div_base[s-1];
    end
    div_power[1] <= gf_mul(gf_square_n(div_power[0], 2), div_power[0]);
    div_power[2] <= gf_mul(gf_square_n(div_power[1], 4), div_power[1]);
    div_power[3] <= gf_mul(gf_square(div_power[2]), div_base[2]);
    div_power[4] <= gf_mul(gf_square(div_power[3]), div_omega[3]);
  end

  assign err_valid = div_valid[DIV_STAGES-1];
  assign err_pos   = div_pos[DIV_STAGES-1];
  assign err_value = div_power[DIV_STAGES-1];

  // PASS END
  logic idle_next;

  assign idle_next = !scanning && !way_valid && !pop && div_valid == '0;
  assign finish = busy && !load && idle_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
    end else if (load) begin
      busy <= 1'b1;
    end else if (finish) begin
      busy <= 1'b0;
    end
  end

endmodule
