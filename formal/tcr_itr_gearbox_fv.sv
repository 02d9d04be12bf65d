// Formal harness of the gearbox: every sample carries its index in the read.
module tcr_itr_gearbox_fv
  import tcr_pkg::*;
#(
    parameter int unsigned PLAN_DELAY = 4
) (
    input logic                                  clk,
    input logic                                  rst_n,
    input logic                                  clear,
    input logic                                  next_valid,
    input logic [LANE_COUNT_W-1:0]               next_count,
    input logic                                  next_final,
    input logic                                  next_gate,
    input logic                                  sector_mark,
    input logic [       LANES-1:0][SAMPLE_W-1:0] filler
);


  // Bit indices are kept modulo 16, which exceeds the 15 bits that can be in
  // flight between the lane outputs and an output word.
  localparam int unsigned INDEX_W = 4;

  typedef logic [INDEX_W-1:0] index_t;

  function automatic logic [SAMPLE_W-1:0] tag(input index_t base, input int unsigned lane);
    index_t index;
    index = base + index_t'(lane);
    return SAMPLE_W'(index);
  endfunction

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

  // GROUP STAGE
  logic                    group_valid;
  logic [LANE_COUNT_W-1:0] group_count;
  logic                    group_gate;
  logic                    group_final;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_valid <= 1'b0;
      group_count <= '0;
      group_gate  <= 1'b0;
      group_final <= 1'b0;
    end else begin
      group_valid <= next_valid;
      group_count <= next_count;
      group_gate  <= next_gate;
      group_final <= next_final;
    end
  end

  // READ ENVIRONMENT
  // A read start arms the next group stream. Groups then come every cycle
  // from the first to the final one. A read start comes after the final
  // group has left the NCO, possibly with it in the group stage, and the
  // first group of the new read comes no earlier than QUIET cycles after it.
  // The first group of a read holds three or four bits, every later one seven
  // or eight.
  localparam int unsigned QUIET = PLAN_DELAY + 2;

  logic                       armed_q;
  logic                       streaming_q;
  logic [$clog2(QUIET+1)-1:0] since_clear_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      armed_q       <= 1'b0;
      streaming_q   <= 1'b0;
      since_clear_q <= '0;
    end else begin
      if (clear) begin
        armed_q       <= 1'b1;
        since_clear_q <= '0;
      end else begin
        if (next_valid) begin
          armed_q <= 1'b0;
        end
        if (since_clear_q != QUIET) begin
          since_clear_q <= since_clear_q + 1'b1;
        end
      end
      if (next_valid) begin
        streaming_q <= !next_final;
      end
    end
  end

  always_comb begin
    if (streaming_q) begin
      assume (next_valid);
    end
    if (clear) begin
      assume (!streaming_q && !next_valid);
    end
    if (next_valid) begin
      assume (streaming_q || (armed_q && !clear && since_clear_q == QUIET));
      if (streaming_q) begin
        assume (next_count == LANE_COUNT_W'(LANES - 1) || next_count == LANE_COUNT_W'(LANES));
      end else begin
        assume (next_count == LANE_COUNT_W'(LANES / 2 - 1) || next_count == LANE_COUNT_W'(LANES / 2));
      end
    end
  end

  // SAMPLE SOURCE
  // The lane outputs of a group arrive PLAN_DELAY cycles after its group
  // stage, numbered from the read's first bit. Lanes past the count carry
  // filler.
  index_t next_index_q;
  logic [PLAN_DELAY-1:0] line_valid_q;
  logic [PLAN_DELAY-1:0][LANE_COUNT_W-1:0] line_count_q;
  index_t [PLAN_DELAY-1:0] line_base_q;
  logic [PLAN_DELAY-1:0] line_final_q;
  logic [PLAN_DELAY-1:0] line_first_q;
  logic [LANES-1:0][SAMPLE_W-1:0] sample;

  logic group_first_q;  // the group stage holds a read's first group
  index_t group_base;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      group_first_q <= 1'b0;
    end else begin
      group_first_q <= next_valid & ~streaming_q;
    end
  end

  assign group_base = group_first_q ? '0 : next_index_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_index_q <= '0;
    end else if (group_valid) begin
      next_index_q <= group_base + index_t'(group_count);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_valid_q <= '0;
      line_final_q <= '0;
      line_first_q <= '0;
    end else begin
      line_first_q <= {line_first_q[PLAN_DELAY-2:0], group_valid & group_first_q};
      line_valid_q <= {line_valid_q[PLAN_DELAY-2:0], group_valid};
      line_final_q <= {line_final_q[PLAN_DELAY-2:0], group_valid & group_final};
    end
    line_count_q <= {line_count_q[PLAN_DELAY-2:0], group_count};
    line_base_q  <= {line_base_q[PLAN_DELAY-2:0], group_base};
  end

  always_comb begin
    for (int i = 0; i < LANES; i++) begin
      if (LANE_COUNT_W'(i) < line_count_q[PLAN_DELAY-1]) begin
        sample[i] = tag(line_base_q[PLAN_DELAY-1], i);
      end else begin
        sample[i] = filler[i];
      end
    end
  end

  // DESIGN
  logic                                out_valid;
  logic [     LANES-1:0][SAMPLE_W-1:0] out_sample;
  logic [     LANES-1:0]               out_gate;
  logic                                out_read_start;
  logic                                out_sector_start;
  logic                                out_read_end;
  logic [WORD_IDX_W-1:0]               word_index;
  logic                                word_planned;

  tcr_itr_gearbox #(
      .PLAN_DELAY(PLAN_DELAY)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .group_valid     (group_valid),
      .group_count     (group_count),
      .group_gate      (group_gate),
      .group_final     (group_final),
      .next_valid      (next_valid),
      .next_count      (next_count),
      .next_final      (next_final),
      .sector_mark     (sector_mark),
      .word_index      (word_index),
      .word_planned    (word_planned),
      .sample          (sample),
      .out_valid       (out_valid),
      .out_sample      (out_sample),
      .out_gate        (out_gate),
      .out_read_start  (out_read_start),
      .out_sector_start(out_sector_start),
      .out_read_end    (out_read_end)
  );

  // OUTPUT CHECK
  // expect_q is the index of the next word's first sample, and packed_q the
  // bits that the packed groups have brought so far.
  index_t expect_q;
  index_t packed_q;
  logic   pack_q;
  logic   pack_final_q;
  logic   ended_q;
  logic   words_q;

  // The counts restart when a read's first group is packed, which no word of
  // the previous read can follow.
  logic   pack_first;

  assign pack_first = line_first_q[PLAN_DELAY-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_q     <= '0;
      packed_q     <= '0;
      pack_q       <= 1'b0;
      pack_final_q <= 1'b0;
      ended_q      <= 1'b0;
      words_q      <= 1'b0;
    end else begin
      pack_q       <= line_valid_q[PLAN_DELAY-1];
      pack_final_q <= line_final_q[PLAN_DELAY-1];
      if (pack_first) begin
        packed_q <= index_t'(line_count_q[PLAN_DELAY-1]);
        expect_q <= '0;
        ended_q  <= 1'b0;
        words_q  <= 1'b0;
      end else begin
        if (line_valid_q[PLAN_DELAY-1]) begin
          packed_q <= packed_q + index_t'(line_count_q[PLAN_DELAY-1]);
        end
        if (out_valid) begin
          expect_q <= expect_q + index_t'(LANES);
          words_q  <= 1'b1;
          if (out_read_end) begin
            ended_q <= 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      // in order, each sample once
      if (out_valid) begin
        for (int i = 0; i < LANES; i++) begin
          assert (out_sample[i] == tag(expect_q, i));
        end
      end

      // none held back
      if (pack_q) begin
        assert (index_t'(packed_q - expect_q - index_t'(out_valid ? LANES : 0)) < index_t'(LANES));
      end

      // the flush marks the read's last word and emits nothing after it
      assert (!(out_valid && ended_q));
      if (pack_final_q) begin
        assert (!(words_q || out_valid) || ended_q || (out_valid && out_read_end));
      end
      assert (!out_read_end || out_valid);
    end
  end

endmodule
