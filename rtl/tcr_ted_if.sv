// Loop marks and tracking errors between the timing recovery and the equalizer.
interface tcr_ted_if;
  import tcr_pkg::*;

  localparam int unsigned ERROR_W = EQ_W + RESP_W + 6;  // eight lanes of z times expected z
  localparam int unsigned TAG_W = 8;  // low bits of a word index

  // timing recovery to equalizer
  logic                         detect;  // one cycle, 2T preamble detected
  logic        [WORD_IDX_W-1:0] detect_word;
  // equalizer to timing recovery
  logic                         track_set;  // one cycle, first tracking word known
  logic        [WORD_IDX_W-1:0] track_word;
  logic                         error_valid;
  logic        [     TAG_W-1:0] error_tag;
  logic signed [   ERROR_W-1:0] error;

  modport itr(
      output detect, detect_word,
      input track_set, track_word, error_valid, error_tag, error
  );
  modport eq(
      input detect, detect_word,
      output track_set, track_word, error_valid, error_tag, error
  );
endinterface
