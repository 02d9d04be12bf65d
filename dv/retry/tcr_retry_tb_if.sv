interface tcr_retry_tb_if (
    input logic clk
);
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  logic                        rst_n;

  // SYMBOLS
  logic                        s_sym_valid;
  logic [           SYM_W-1:0] s_sym_value;
  logic [           REL_W-1:0] s_sym_score;
  logic                        s_sym_cand;
  logic                        s_sym_first;
  logic                        s_sym_last;
  logic                        s_sym_abort;
  logic [           SEQ_W-1:0] s_sym_seq;
  logic [           CAP_W-1:0] s_sym_cap;
  int                          source;  // model handle of the sector being played, bench only
  longint                      cycle;  // bench only

  // OUTPUT
  logic [          AXIS_W-1:0] m_axis_tdata;
  logic                        m_axis_tvalid;
  logic                        m_axis_tready;
  logic                        m_axis_tlast;
  logic                        sts_fail;
  logic [     STS_COUNT_W-1:0] sts_corrected;
  logic [         STS_K_W-1:0] sts_k_total;
  logic [      STS_ITER_W-1:0] sts_iterations;
  logic [    STS_TRIALS_W-1:0] sts_trials;
  logic [           SEQ_W-1:0] sts_seq;
  logic                        sts_overrun_before;
  logic                        evt_overrun;
  logic                        evt_protocol;

  // APB
  logic [RETRY_APB_ADDR_W-1:0] paddr;
  logic                        psel;
  logic                        penable;
  logic                        pwrite;
  logic [      APB_DATA_W-1:0] pwdata;
  logic [                 3:0] pstrb;
  logic [                 2:0] pprot;
  logic [      APB_DATA_W-1:0] prdata;
  logic                        pready;
  logic                        pslverr;
endinterface
