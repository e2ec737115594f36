// Lane words to the spy, played words back

interface tcj_spy_lane_if;
  import tcj_pkg::*;

  // Live words as the datapath takes them, with the lane masks of the event
  // and the CRC result one edge after the last word
  logic valid;
  logic last;
  logic [ETA_BITS-1:0] index;
  lane_word_t [N_LANES-1:0] word;
  logic [N_LANES-1:0] masked;
  logic [N_LANES-1:0] crc_error;

  // Played event: play is high over its whole word sequence, and play_ready
  // says that an event starting now will be played. Each played word is
  // given in the cycle before the one in which rx delivers it.
  logic play;
  logic play_ready;
  lane_word_t [N_LANES-1:0] play_word;

  modport rx(
      output valid, last, index, word, masked, crc_error,
      input play, play_ready, play_word
  );
  modport spy(
      input valid, last, index, word, masked, crc_error,
      output play, play_ready, play_word
  );
endinterface
