// Pass control from the controller to the sequencer

interface rlb_mbist_seq_if;
  import rlb_mbist_pkg::*;

  // Cycle P of a pass, and the abort in cycle Q + 2
  logic start;
  logic halt;

  // Pass settings, stable from cycle P - 1 to the end of the pass
  logic [WORD_COUNT_WIDTH-1:0] max_words;
  logic retest;
  logic [ROUND_WIDTH-1:0] round;

  // The op interface carries the pass's last slot
  logic last;

  modport ctrl(
      output start,
      output halt,
      output max_words,
      output retest,
      output round,
      input last
  );

  modport seq(input start, input halt, input max_words, input retest, input round, output last);

endinterface
