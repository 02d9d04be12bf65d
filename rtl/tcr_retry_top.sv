// Retry decoder top: flat ports, the retry units and the two slot RAMs.
module tcr_retry_top
  import tcr_pkg::*;
  import tcr_retry_pkg::*;
(
    input  logic                        clk,
    input  logic                        rst_n,
    // soft symbols
    input  logic                        s_sym_valid,
    input  logic [           SYM_W-1:0] s_sym_value,
    input  logic [           REL_W-1:0] s_sym_score,
    input  logic                        s_sym_cand,
    input  logic                        s_sym_first,
    input  logic                        s_sym_last,
    input  logic                        s_sym_abort,
    input  logic [           SEQ_W-1:0] s_sym_seq,
    input  logic [           CAP_W-1:0] s_sym_cap,
    // AXI4-Stream master
    output logic [          AXIS_W-1:0] m_axis_tdata,
    output logic                        m_axis_tvalid,
    input  logic                        m_axis_tready,
    output logic                        m_axis_tlast,
    // status sideband
    output logic                        sts_fail,
    output logic [     STS_COUNT_W-1:0] sts_corrected,
    output logic [         STS_K_W-1:0] sts_k_total,
    output logic [      STS_ITER_W-1:0] sts_iterations,
    output logic [    STS_TRIALS_W-1:0] sts_trials,
    output logic [           SEQ_W-1:0] sts_seq,
    output logic                        sts_overrun_before,
    // events
    output logic                        evt_overrun,
    output logic                        evt_protocol,
    // APB4
    input  logic [RETRY_APB_ADDR_W-1:0] paddr,
    input  logic                        psel,
    input  logic                        penable,
    input  logic                        pwrite,
    input  logic [      APB_DATA_W-1:0] pwdata,
    input  logic [                 3:0] pstrb,
    input  logic [                 2:0] pprot,
    output logic [      APB_DATA_W-1:0] prdata,
    output logic                        pready,
    output logic                        pslverr
);

  tcr_retry_cfg_if cfg_bus ();
  tcr_retry_rank_if rank_bus ();
  tcr_retry_slot_if slot_bus ();
  tcr_retry_wb_if wb_bus ();
  tcr_retry_mem_if mem_bus ();
  tcr_retry_evt_if evt_bus ();

  // CAPTURE
  tcr_retry_capture u_capture (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_sym_valid(s_sym_valid),
      .s_sym_value(s_sym_value),
      .s_sym_score(s_sym_score),
      .s_sym_cand (s_sym_cand),
      .s_sym_first(s_sym_first),
      .s_sym_last (s_sym_last),
      .s_sym_abort(s_sym_abort),
      .s_sym_seq  (s_sym_seq),
      .s_sym_cap  (s_sym_cap),
      .cfg        (cfg_bus.capture),
      .rank       (rank_bus.capture),
      .slot       (slot_bus.capture),
      .mem        (mem_bus.capture),
      .evt        (evt_bus.capture)
  );

  // RANK LISTS
  tcr_retry_rank u_rank (
      .clk  (clk),
      .rst_n(rst_n),
      .rank (rank_bus.rank)
  );

  // SCHEDULER AND ENGINE
  tcr_retry_sched u_sched (
      .clk  (clk),
      .rst_n(rst_n),
      .rank (rank_bus.sched),
      .slot (slot_bus.sched),
      .wb   (wb_bus.sched),
      .evt  (evt_bus.sched)
  );

  // OUTPUT
  tcr_retry_out u_out (
      .clk               (clk),
      .rst_n             (rst_n),
      .slot              (slot_bus.out),
      .wb                (wb_bus.out),
      .mem               (mem_bus.out),
      .evt               (evt_bus.out),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tlast      (m_axis_tlast),
      .sts_fail          (sts_fail),
      .sts_corrected     (sts_corrected),
      .sts_k_total       (sts_k_total),
      .sts_iterations    (sts_iterations),
      .sts_trials        (sts_trials),
      .sts_seq           (sts_seq),
      .sts_overrun_before(sts_overrun_before)
  );

  // REGISTERS
  tcr_retry_regs u_regs (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_bus.regs),
      .evt    (evt_bus.regs),
      .paddr  (paddr),
      .psel   (psel),
      .penable(penable),
      .pwrite (pwrite),
      .pwdata (pwdata),
      .pstrb  (pstrb),
      .pprot  (pprot),
      .prdata (prdata),
      .pready (pready),
      .pslverr(pslverr)
  );

  assign evt_overrun  = evt_bus.overrun;
  assign evt_protocol = evt_bus.protocol;

  // SLOT RAMS
  // Capture, the decode and the output never own one slot at the same time,
  // so a fill write simply takes precedence.
  for (genvar s = 0; s < SLOTS; s++) begin : g_slot
    logic                   ram_ce;
    logic                   ram_we;
    logic [SLOT_ADDR_W-1:0] ram_addr;
    logic [SLOT_DATA_W-1:0] ram_wdata;
    logic                   fill;

    assign fill      = mem_bus.wr_en && mem_bus.wr_slot == SLOT_IDX_W'(s);
    assign ram_ce    = fill | mem_bus.ce[s];
    assign ram_we    = fill | mem_bus.we[s];
    assign ram_addr  = fill ? mem_bus.wr_addr : mem_bus.addr[s];
    assign ram_wdata = fill ? mem_bus.wr_data : mem_bus.wdata[s];

    tcr_ram_sp #(
        .DEPTH(SLOT_WORDS),
        .WIDTH(SLOT_DATA_W)
    ) u_ram (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(ram_wdata),
        .rdata(mem_bus.rdata[s])
    );
  end

endmodule
