// Internal types and constants of the ingress pacer and encapsulator
package bl_encap_pace_pkg;
  import bl_pkg::*;

  // Container words are four bytes, the grain of every header position
  localparam int unsigned WORD_BYTES = 4;
  localparam int unsigned BEAT_WORDS = BEAT_BYTES / WORD_BYTES;
  localparam int unsigned BEAT_WORD_IDX_W = $clog2(BEAT_WORDS);
  localparam int unsigned CONT_WORD_W = 8 * WORD_BYTES;

  typedef logic [BEAT_WORDS-1:0][CONT_WORD_W-1:0] beat_words_t;

  // Stored beats per packet and byte index within a beat
  localparam int unsigned PKT_MAX_BEATS = PKT_MAX_BYTES / BEAT_BYTES;
  localparam int unsigned PKT_BEATS_W = $clog2(PKT_MAX_BEATS + 1);
  localparam int unsigned BYTE_IDX_W = $clog2(BEAT_BYTES);

  // Idle units carry 120 bytes of fill, so one idle unit is 31 words
  localparam int unsigned IDLE_FILL_BYTES = 120;
  localparam int unsigned IDLE_UNIT_WORDS = (HDR_BYTES + IDLE_FILL_BYTES) / WORD_BYTES;
  localparam int unsigned MIN_UNIT_WORDS = (HDR_BYTES + IDLE_MIN_FILL_BYTES) / WORD_BYTES;

  typedef struct packed {
    logic [31:0]            hdr;
    logic [PKT_BEATS_W-1:0] beats;
    logic [BYTE_IDX_W-1:0]  last_m1;
  } desc_t;

  localparam int unsigned DESC_W = $bits(desc_t);

  // Header word as it sits in the container: byte 0 in bits 7:0
  function automatic logic [31:0] hdr_word(input hdr_len_t len_field);
    logic [31:0] wire_hdr;
    wire_hdr = hdr_encode(len_field);
    return {wire_hdr[7:0], wire_hdr[15:8], wire_hdr[23:16], wire_hdr[31:24]};
  endfunction

  localparam hdr_len_t IDLE_LEN_FIELD = '{idle: 1'b1, rsv: 1'b0, len: 14'(IDLE_FILL_BYTES)};

endpackage
