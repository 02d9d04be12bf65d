// Decode jobs from the scheduler to the output unit: corrections, CRC pass and status.
interface tcr_retry_wb_if;
  import tcr_pkg::*;
  import tcr_retry_pkg::*;

  logic                             decode_start;  // working pad loads from the slot's pad
  logic          [  SLOT_IDX_W-1:0] decode_slot;  // held from decode_start to decode_end
  // Corrections in ascending interleave and index, each XORed into the slot
  // or the pad. A job ends with corr_end; a zero value changes nothing.
  logic                             corr_valid;
  logic                             corr_ready;
  logic          [INTERLEAVE_W-1:0] corr_interleave;
  logic          [    RS_POS_W-1:0] corr_index;
  logic          [       SYM_W-1:0] corr_value;
  logic                             corr_end;
  logic                             write_done;  // the job is in the slot and the pad
  logic                             crc_start;
  logic                             crc_done;
  logic                             crc_match;
  logic                             decode_end;  // status of decode_slot, one cycle
  retry_status_t                    status;

  modport sched(
      output decode_start, decode_slot, corr_valid, corr_interleave, corr_index, corr_value,
      output corr_end, crc_start, decode_end, status,
      input corr_ready, write_done, crc_done, crc_match
  );
  modport out(
      input decode_start, decode_slot, corr_valid, corr_interleave, corr_index, corr_value,
      input corr_end, crc_start, decode_end, status,
      output corr_ready, write_done, crc_done, crc_match
  );
endinterface
