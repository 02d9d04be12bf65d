// Read channel data path from ADC samples to corrected sectors on AXI4-Stream.
module tcr_top
  import tcr_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    // ADC and disk sequencer
    input  logic [ LANES*ADC_W-1:0] adc_data,
    input  logic                    read_gate,
    input  logic [      ZONE_W-1:0] zone_sel,
    // AXI4-Stream master
    output logic [      AXIS_W-1:0] m_axis_tdata,
    output logic                    m_axis_tvalid,
    input  logic                    m_axis_tready,
    output logic                    m_axis_tlast,
    // status sideband
    output logic                    sts_fail,
    output logic [ STS_COUNT_W-1:0] sts_corrected,
    output logic [ STS_COUNT_W-1:0] sts_erasures,
    output logic [       SEQ_W-1:0] sts_seq,
    output logic                    sts_overrun_before,
    // events
    output logic                    evt_sync_found,
    output logic                    evt_sync_timeout,
    output logic                    evt_sector_end,
    output logic                    evt_abort,
    output logic                    evt_overrun,
    output logic                    evt_zone_error,
    // soft symbol tap
    output logic                    tap_valid,
    output logic [       SYM_W-1:0] tap_value,
    output logic [       REL_W-1:0] tap_score,
    output logic                    tap_cand,
    output logic                    tap_first,
    output logic                    tap_last,
    output logic                    tap_abort,
    output logic [       SEQ_W-1:0] tap_seq,
    output logic [ ERASE_CNT_W-1:0] tap_cap,
    // APB4 slave
    input  logic [  APB_ADDR_W-1:0] paddr,
    input  logic                    psel,
    input  logic                    penable,
    input  logic                    pwrite,
    input  logic [  APB_DATA_W-1:0] pwdata,
    input  logic [APB_DATA_W/8-1:0] pstrb,
    input  logic [             2:0] pprot,
    output logic [  APB_DATA_W-1:0] prdata,
    output logic                    pready,
    output logic                    pslverr
);

  // UNIT CONNECTIONS
  tcr_sample_if sample_bus ();
  tcr_eq_if eq_bus ();
  tcr_det_if det_bus ();
  tcr_frame_if frame_bus ();
  tcr_sym_if sym_bus ();
  tcr_syncpos_if syncpos_bus ();
  tcr_lastref_if lastref_bus ();
  tcr_snap_if snap_bus ();
  tcr_cfg_if cfg_bus ();
  tcr_evt_if evt_bus ();
  tcr_ted_if ted_bus ();
  tcr_adapt_if adapt_bus ();

  // TIMING RECOVERY
  tcr_itr u_itr (
      .clk      (clk),
      .rst_n    (rst_n),
      .adc_data (adc_data),
      .read_gate(read_gate),
      .snap     (snap_bus.requester),
      .syncpos  (syncpos_bus.sink),
      .cfg      (cfg_bus.unit),
      .ted      (ted_bus.itr),
      .out      (sample_bus.source),
      .lastref  (lastref_bus.source),
      .adapt    (adapt_bus.itr)
  );

  // EQUALIZER
  tcr_eq u_eq (
      .clk    (clk),
      .rst_n  (rst_n),
      .snap   (snap_bus.unit),
      .cfg    (cfg_bus.unit),
      .in     (sample_bus.sink),
      .det    (det_bus.sink),
      .syncpos(syncpos_bus.sink),
      .ted    (ted_bus.eq),
      .out    (eq_bus.source),
      .adapt  (adapt_bus.eq)
  );

  // DETECTOR
  tcr_det u_det (
      .clk  (clk),
      .rst_n(rst_n),
      .snap (snap_bus.unit),
      .in   (eq_bus.sink),
      .out  (det_bus.source)
  );

  // SYNC AND FRAMING
  tcr_sync u_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .snap   (snap_bus.unit),
      .cfg    (cfg_bus.unit),
      .in     (det_bus.sink),
      .out    (frame_bus.source),
      .syncpos(syncpos_bus.source),
      .evt    (evt_bus.sync)
  );

  // MODULATION DECODER
  tcr_moddec u_moddec (
      .clk  (clk),
      .rst_n(rst_n),
      .cfg  (cfg_bus.unit),
      .in   (frame_bus.sink),
      .out  (sym_bus.source)
  );

  // RS DECODER AND OUTPUT
  tcr_rsdec u_rsdec (
      .clk               (clk),
      .rst_n             (rst_n),
      .syncpos           (syncpos_bus.sink),
      .lastref           (lastref_bus.sink),
      .in                (sym_bus.sink),
      .evt               (evt_bus.rsdec),
      .m_axis_tdata      (m_axis_tdata),
      .m_axis_tvalid     (m_axis_tvalid),
      .m_axis_tready     (m_axis_tready),
      .m_axis_tlast      (m_axis_tlast),
      .sts_fail          (sts_fail),
      .sts_corrected     (sts_corrected),
      .sts_erasures      (sts_erasures),
      .sts_seq           (sts_seq),
      .sts_overrun_before(sts_overrun_before)
  );

  // SOFT SYMBOL TAP
  tcr_tap u_tap (
      .clk      (clk),
      .rst_n    (rst_n),
      .cfg      (cfg_bus.unit),
      .syncpos  (syncpos_bus.sink),
      .in       (sym_bus.sink),
      .tap_valid(tap_valid),
      .tap_value(tap_value),
      .tap_score(tap_score),
      .tap_cand (tap_cand),
      .tap_first(tap_first),
      .tap_last (tap_last),
      .tap_abort(tap_abort),
      .tap_seq  (tap_seq),
      .tap_cap  (tap_cap)
  );

  // REGISTERS AND ZONE TABLE
  tcr_regs u_regs (
      .clk     (clk),
      .rst_n   (rst_n),
      .zone_sel(zone_sel),
      .paddr   (paddr),
      .psel    (psel),
      .penable (penable),
      .pwrite  (pwrite),
      .pwdata  (pwdata),
      .pstrb   (pstrb),
      .pprot   (pprot),
      .prdata  (prdata),
      .pready  (pready),
      .pslverr (pslverr),
      .snap    (snap_bus.regs),
      .cfg     (cfg_bus.regs),
      .evt     (evt_bus.regs),
      .adapt   (adapt_bus.regs)
  );

  // EVENTS
  // Gated so that no pulse shows in the first reset cycle, before the flops clear.
  assign evt_sync_found   = evt_bus.sync_found & rst_n;
  assign evt_sync_timeout = evt_bus.sync_timeout & rst_n;
  assign evt_sector_end   = evt_bus.sector_end & rst_n;
  assign evt_abort        = evt_bus.abort & rst_n;
  assign evt_overrun      = evt_bus.overrun & rst_n;
  assign evt_zone_error   = snap_bus.error & rst_n;

endmodule
