// Free stand-ins for the retry data path units in the formal harnesses.

// Syndromes: the handoff timing of the real unit, with free values.
module tcr_rsdec_syn
  import tcr_pkg::*;
#(
    parameter int unsigned INTERLEAVE_W = $clog2(INTERLEAVES)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              st_valid,
    input  logic [       SYM_W-1:0]                           st_value,
    input  logic [INTERLEAVE_W-1:0]                           st_interleave,
    input  logic                                              st_start,
    input  logic                                              st_done,
    input  logic                                              st_abort,
    output logic                                              syn_valid,
    output logic [ INTERLEAVES-1:0][RS_PARITY-1:0][SYM_W-1:0] syn
);

  (* anyseq *) logic [INTERLEAVES-1:0][RS_PARITY-1:0][SYM_W-1:0] free_syn;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      syn_valid <= 1'b0;
    end else begin
      syn_valid <= st_done;
    end
  end

  assign syn = free_syn;

endmodule

// Trial engine: a verdict any time after the start, with free corrections.
module tcr_retry_engine
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
#(
    parameter int unsigned DEG_W = $clog2(RS_PARITY + 1)
) (
    input  logic                                 clk,
    input  logic                                 rst_n,
    input  logic                                 start,
    input  logic [  RS_PARITY-1:0][   SYM_W-1:0] syn,
    input  logic [ERASE_CNT_W-1:0]               erase_count,
    input  logic [  ERASE_MAX-1:0][RS_POS_W-1:0] erase_pos,
    input  logic                                 fixed,
    input  logic [ERASE_CNT_W-1:0]               slack,
    output logic                                 done,
    output logic                                 accept,
    output logic                                 provisional,
    output logic [      DEG_W-1:0]               corr_count,
    output logic [   CORR_MAX-1:0][RS_POS_W-1:0] corr_index,
    output logic [   CORR_MAX-1:0][   SYM_W-1:0] corr_value
);

  (* anyseq *) logic                             free_done;
  (* anyseq *) logic                             free_accept;
  (* anyseq *) logic                             free_provisional;
  (* anyseq *) logic [   DEG_W-1:0]              free_count;
  (* anyseq *) logic [CORR_MAX-1:0][RS_POS_W-1:0] free_index;
  (* anyseq *) logic [CORR_MAX-1:0][   SYM_W-1:0] free_value;

  logic             verdict;
  logic [DEG_W-1:0] count;

  assign verdict = free_accept;
  assign count   = free_count;

  logic running;
  logic finish;

  assign finish = running && free_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      done    <= 1'b0;
    end else begin
      done <= finish;
      if (start) begin
        running <= 1'b1;
      end else if (finish) begin
        running <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      accept      <= verdict;
      provisional <= verdict && free_provisional && fixed;
      corr_count  <= count > DEG_W'(CORR_MAX) ? DEG_W'(CORR_MAX) : count;
      corr_index  <= free_index;
      corr_value  <= free_value;
    end
  end

endmodule

// Suspect order: done any time after the start, with a free order.
module tcr_retry_suspect
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
#(
    parameter int unsigned DEG_W = $clog2(RS_PARITY + 1)
) (
    input  logic                                              clk,
    input  logic                                              rst_n,
    input  logic                                              start,
    input  logic [INTERLEAVE_W-1:0]                           interleave,
    input  logic [    WINDOW_W-1:0]                           window,
    input  logic [ INTERLEAVES-1:0]                           source,
    input  logic [ INTERLEAVES-1:0][      DEG_W-1:0]          store_count,
    input  logic [ INTERLEAVES-1:0][   CORR_MAX-1:0][RS_POS_W-1:0] store_index,
    input  logic [    RANK_LEN-1:0][   RS_POS_W-1:0]          rank,
    output logic                                              done,
    output logic [    RANK_LEN-1:0][   RS_POS_W-1:0]          order
);

  (* anyseq *) logic                              free_done;
  (* anyseq *) logic [RANK_LEN-1:0][RS_POS_W-1:0] free_order;

  logic running;
  logic finish;

  assign finish = running && free_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      done    <= 1'b0;
    end else begin
      done <= finish;
      if (start) begin
        running <= 1'b1;
      end else if (finish) begin
        running <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      order <= free_order;
    end
  end

endmodule

// CRC pass: reads the slot until a free verdict.
module tcr_rsdec_crc
  import tcr_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic [   PAD_BITS-1:0] pad,
    output logic                   rd_en,
    output logic [SLOT_ADDR_W-1:0] rd_addr,
    input  logic [SLOT_DATA_W-1:0] rd_data,
    output logic                   done,
    output logic                   match
);

  (* anyseq *) logic                   free_done;
  (* anyseq *) logic                   free_match;
  (* anyseq *) logic [SLOT_ADDR_W-1:0] free_addr;

  logic running;
  logic finish;

  assign finish = running && free_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running <= 1'b0;
      done    <= 1'b0;
    end else begin
      done <= finish;
      if (start) begin
        running <= 1'b1;
      end else if (finish) begin
        running <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (finish) begin
      match <= free_match;
    end
  end

  assign rd_en   = running;
  assign rd_addr = free_addr;

endmodule
