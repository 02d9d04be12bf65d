// Single-port RAM wrapper mapping each shape to its PDK macro.
module tcr_ram_sp #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ce,     // access enable
    input  logic              we,     // write when ce is high
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata   // valid the cycle after a read
);

  // MACRO SELECTION
  if (DEPTH == 256 && WIDTH == 128) begin : g_ram_256x128
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else if (DEPTH == 64 && WIDTH == 256) begin : g_ram_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
  end else begin : g_no_macro
    $error("tcr_ram_sp: no macro for this shape");
  end

endmodule
