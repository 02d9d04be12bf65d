// Register unit with the APB4 slave, counters and the shadowed zone table.
module tcr_regs
  import tcr_pkg::*;
(
    input  logic                                clk,
    input  logic                                rst_n,
    input  logic             [      ZONE_W-1:0] zone_sel,
    // APB4 slave
    input  logic             [  APB_ADDR_W-1:0] paddr,
    input  logic                                psel,
    input  logic                                penable,
    input  logic                                pwrite,
    input  logic             [  APB_DATA_W-1:0] pwdata,
    input  logic             [APB_DATA_W/8-1:0] pstrb,
    // Protection attributes carry no meaning here: every access is allowed.
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic             [             2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic             [  APB_DATA_W-1:0] prdata,
    output logic                                pready,
    output logic                                pslverr,
    // units
           tcr_snap_if.regs                     snap,
           tcr_cfg_if.regs                      cfg,
           tcr_evt_if.regs                      evt,
           tcr_adapt_if.regs                    adapt
);

  localparam int unsigned PART_W = $clog2(ZONE_WORD_W / APB_DATA_W);

  logic                       zone_req;
  logic                       zone_write;
  logic                       zone_bank_active;
  logic [ZONE_RAM_ADDR_W-1:0] zone_addr;
  logic [         PART_W-1:0] zone_part;
  logic                       zone_done;
  logic [     APB_DATA_W-1:0] zone_rdata;
  logic                       init_done;
  logic [          ZONES-1:0] pending;
  logic [          ZONES-1:0] commit_set;
  logic [          ZONES-1:0] zone_valid;

  // REGISTER FILE
  tcr_regs_apb u_apb (
      .clk             (clk),
      .rst_n           (rst_n),
      .paddr           (paddr),
      .psel            (psel),
      .penable         (penable),
      .pwrite          (pwrite),
      .pwdata          (pwdata),
      .pstrb           (pstrb),
      .prdata          (prdata),
      .pready          (pready),
      .pslverr         (pslverr),
      .zone_req        (zone_req),
      .zone_write      (zone_write),
      .zone_bank_active(zone_bank_active),
      .zone_addr       (zone_addr),
      .zone_part       (zone_part),
      .zone_done       (zone_done),
      .zone_rdata      (zone_rdata),
      .init_done       (init_done),
      .pending         (pending),
      .commit_set      (commit_set),
      .zone_valid      (zone_valid),
      .zone_error      (snap.error),
      .cfg             (cfg),
      .evt             (evt),
      .adapt           (adapt)
  );

  // ZONE TABLE
  tcr_regs_zone u_zone (
      .clk            (clk),
      .rst_n          (rst_n),
      .zone_sel       (zone_sel),
      .apb_req        (zone_req),
      .apb_write      (zone_write),
      .apb_bank_active(zone_bank_active),
      .apb_addr       (zone_addr),
      .apb_part       (zone_part),
      .apb_wdata      (pwdata),
      .apb_strb       (pstrb),
      .apb_done       (zone_done),
      .apb_rdata      (zone_rdata),
      .commit_set     (commit_set),
      .zone_valid     (zone_valid),
      .pending        (pending),
      .init_done      (init_done),
      .snap           (snap)
  );

endmodule
