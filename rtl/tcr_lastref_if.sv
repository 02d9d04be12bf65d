// Last-bit timing reference from the timing recovery to the RS decoder.
interface tcr_lastref_if;
  logic last_ref;  // one cycle, LAST_REF_DELAY after the last data bit's last-tap cycle

  modport source(output last_ref);
  modport sink(input last_ref);
endinterface
