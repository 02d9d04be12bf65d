// Loop marks and tracking errors between the timing recovery and the equalizer.
interface tcr_ted_if;
  import tcr_pkg::*;

  // timing recovery to equalizer
  logic                          detect;  // one cycle, 2T preamble detected
  logic        [ WORD_IDX_W-1:0] detect_word;
  // equalizer to timing recovery
  logic                          track_set;  // one cycle, first tracking word known
  logic        [ WORD_IDX_W-1:0] track_word;
  logic                          error_valid;
  logic        [  TED_TAG_W-1:0] error_tag;
  logic signed [TED_ERROR_W-1:0] error;
  logic                          error_hold;  // the word's residual reached TRACK_HOLD

  modport itr(
      output detect, detect_word,
      input track_set, track_word, error_valid, error_tag, error, error_hold
  );
  modport eq(
      input detect, detect_word,
      output track_set, track_word, error_valid, error_tag, error, error_hold
  );
endinterface
