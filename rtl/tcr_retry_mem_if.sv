// Slot RAM ports of capture (fill) and of the output unit (corrections, CRC pass, beats).
interface tcr_retry_mem_if;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  logic                                    wr_en;
  logic [ SLOT_IDX_W-1:0]                  wr_slot;
  logic [SLOT_ADDR_W-1:0]                  wr_addr;
  logic [SLOT_DATA_W-1:0]                  wr_data;
  logic [      SLOTS-1:0]                  ce;
  logic [      SLOTS-1:0]                  we;
  logic [      SLOTS-1:0][SLOT_ADDR_W-1:0] addr;
  logic [      SLOTS-1:0][SLOT_DATA_W-1:0] wdata;
  logic [      SLOTS-1:0][SLOT_DATA_W-1:0] rdata;  // the cycle after a read

  modport capture(output wr_en, wr_slot, wr_addr, wr_data);
  modport out(output ce, we, addr, wdata, input rdata);
  modport ram(input wr_en, wr_slot, wr_addr, wr_data, ce, we, addr, wdata, output rdata);
endinterface
