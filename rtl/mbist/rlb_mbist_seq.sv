// March sequencer

module rlb_mbist_seq
  import rlb_mbist_pkg::*;
(
    input logic clk,
    input logic rst_n,
    rlb_mbist_cfg_if.seq cfg,
    rlb_mbist_seq_if.seq seq,
    rlb_mbist_op_if.seq op
);

  typedef logic [ELEMENT_WIDTH-1:0] element_index_t;
  typedef logic [OP_INDEX_WIDTH-1:0] op_index_t;
  typedef logic [WORD_COUNT_WIDTH-1:0] step_count_t;
  typedef logic [PAUSE_WIDTH-1:0] pause_count_t;
  typedef logic [BG_WIDTH-1:0] bg_index_t;
  typedef logic [NUM_BACKGROUNDS-1:0] bg_mask_t;

  // The state is the kind of slot on op_if in this cycle
  typedef enum logic [1:0] {
    SEQ_IDLE,
    SEQ_MARCH,
    SEQ_PAUSE
  } seq_state_e;

  // Pass setup, a function of the configuration and max_words
  typedef struct packed {
    element_index_t last_index;
    logic first_final;
    element_t second;
    element_index_t second_index;
    logic second_final;
    element_index_t third_index;
    logic third_final;
    bg_index_t bg_index;
    logic bg_final;
    bg_index_t bg_ahead_index;
    logic bg_ahead_final;
    bg_mask_t bg_rest;
    pause_count_t pause_count;
    logic pause_last;
    step_count_t step_count;
    logic step_last;
  } setup_t;

  // Lowest set bit of a background mask
  function automatic bg_mask_t lowest_bit(input bg_mask_t mask);
    return mask & (~mask + bg_mask_t'(1));
  endfunction

  // Index of a one-hot background mask
  function automatic bg_index_t bg_index_of(input bg_mask_t one_hot);
    bg_index_t index = '0;
    for (int bg = 0; bg < NUM_BACKGROUNDS; bg++) begin
      if (one_hot[bg]) index = index | bg_index_t'(bg);
    end
    return index;
  endfunction

  setup_t setup;
  setup_t setup_next;
  bg_mask_t setup_first_bg;
  bg_mask_t setup_rest_bg;
  bg_mask_t setup_second_bg;

  seq_state_e state;
  seq_state_e state_next;
  logic element_end;
  logic element_end_next;
  logic pass_last;
  logic pass_last_next;
  logic element_first;
  logic element_first_next;

  op_index_t op_index;
  op_index_t op_index_next;
  op_index_t op_index_inc;
  logic op_last;
  logic op_last_next;
  step_count_t step_count;
  step_count_t step_count_next;
  logic step_last;
  logic step_last_next;
  pause_count_t pause_count;
  pause_count_t pause_count_next;

  element_t current;
  element_t current_next;
  element_index_t element_index;
  element_index_t element_index_next;
  logic element_final;
  logic element_final_next;

  element_t ahead;
  element_t ahead_next;
  element_index_t ahead_index;
  element_index_t ahead_index_next;
  logic ahead_final;
  logic ahead_final_next;
  element_index_t fetch_index;
  element_index_t fetch_index_next;
  element_index_t fetch_index_inc;
  logic fetch_final;
  logic fetch_final_next;

  bg_index_t bg_index;
  bg_index_t bg_index_next;
  logic bg_final;
  logic bg_final_next;
  bg_index_t bg_ahead_index;
  bg_index_t bg_ahead_index_next;
  logic bg_ahead_final;
  logic bg_ahead_final_next;
  bg_mask_t bg_rest;
  bg_mask_t bg_rest_next;
  bg_mask_t bg_rest_lowest;

  logic op_down;
  logic op_down_next;
  logic op_write;
  logic op_write_next;
  logic op_invert;
  logic op_invert_next;
  logic retest;
  logic [ROUND_WIDTH-1:0] round;

  logic running;
  logic load_entry;
  element_t entry;

  // Decode the first elements and backgrounds of a pass
  always_comb begin
    setup_first_bg = lowest_bit(cfg.cfg.background);
    setup_rest_bg = cfg.cfg.background & ~setup_first_bg;
    setup_second_bg = lowest_bit(setup_rest_bg);

    setup_next.bg_index = bg_index_of(setup_first_bg);
    setup_next.bg_final = (setup_rest_bg == '0);
    setup_next.bg_ahead_index = bg_index_of(setup_second_bg);
    setup_next.bg_rest = setup_rest_bg & ~setup_second_bg;
    setup_next.bg_ahead_final = (setup_next.bg_rest == '0);

    setup_next.last_index = element_index_t'(cfg.cfg.algo_length - ALGO_LENGTH_WIDTH'(1));
    setup_next.first_final = (setup_next.last_index == '0);
    setup_next.second_index = setup_next.first_final ? '0 : element_index_t'(1);
    setup_next.second_final = (setup_next.second_index == setup_next.last_index);
    setup_next.second = cfg.algorithm[setup_next.second_index];
    setup_next.third_index = setup_next.second_final ? '0
        : setup_next.second_index + element_index_t'(1);
    setup_next.third_final = (setup_next.third_index == setup_next.last_index);

    setup_next.pause_count = cfg.cfg.pause_cycles - pause_count_t'(1);
    setup_next.pause_last = (cfg.cfg.pause_cycles == pause_count_t'(1));
    setup_next.step_count = seq.max_words - step_count_t'(1);
    setup_next.step_last = (seq.max_words == step_count_t'(1));
  end

  // Refresh the setup every cycle, in reset too, so a start in the first cycle
  // after reset finds it loaded. It lags cfg and max_words by one cycle, so both
  // must hold their pass values from the cycle before the start.
  always_ff @(posedge clk) begin
    setup <= setup_next;
  end

  // Pick the element and background that a new element takes
  assign running = (state != SEQ_IDLE);
  assign load_entry = seq.start || (running && element_end && !pass_last);
  assign entry = seq.start ? cfg.algorithm[0] : ahead;
  assign op_index_inc = op_index + op_index_t'(1);
  assign fetch_index_inc = fetch_final ? '0 : fetch_index + element_index_t'(1);
  assign bg_rest_lowest = lowest_bit(bg_rest);

  // Step through the pass
  always_comb begin
    state_next = state;
    element_end_next = element_end;
    element_first_next = 1'b0;
    op_index_next = op_index;
    op_last_next = op_last;
    step_count_next = step_count;
    step_last_next = step_last;
    pause_count_next = pause_count;
    current_next = current;
    element_index_next = element_index;
    element_final_next = element_final;
    ahead_next = ahead;
    ahead_index_next = ahead_index;
    ahead_final_next = ahead_final;
    fetch_index_next = fetch_index;
    fetch_final_next = fetch_final;
    bg_index_next = bg_index;
    bg_final_next = bg_final;
    bg_ahead_index_next = bg_ahead_index;
    bg_ahead_final_next = bg_ahead_final;
    bg_rest_next = bg_rest;
    op_down_next = op_down;
    op_write_next = op_write;
    op_invert_next = op_invert;

    if (load_entry) begin
      current_next = entry;

      // Move the element lookahead on
      if (seq.start) begin
        element_index_next = '0;
        element_final_next = setup.first_final;
        ahead_next = setup.second;
        ahead_index_next = setup.second_index;
        ahead_final_next = setup.second_final;
        fetch_index_next = setup.third_index;
        fetch_final_next = setup.third_final;
      end else begin
        element_index_next = ahead_index;
        element_final_next = ahead_final;
        ahead_next = cfg.algorithm[fetch_index];
        ahead_index_next = fetch_index;
        ahead_final_next = fetch_final;
        fetch_index_next = fetch_index_inc;
        fetch_final_next = (fetch_index_inc == setup.last_index);
      end

      // Move the background lookahead on after the last element
      if (seq.start) begin
        bg_index_next = setup.bg_index;
        bg_final_next = setup.bg_final;
        bg_ahead_index_next = setup.bg_ahead_index;
        bg_ahead_final_next = setup.bg_ahead_final;
        bg_rest_next = setup.bg_rest;
      end else if (element_final) begin
        bg_index_next = bg_ahead_index;
        bg_final_next = bg_ahead_final;
        bg_ahead_index_next = bg_index_of(bg_rest_lowest);
        bg_rest_next = bg_rest & ~bg_rest_lowest;
        bg_ahead_final_next = (bg_rest_next == '0);
      end

      // Open the element
      op_index_next = '0;
      if (entry.pause) begin
        state_next = SEQ_PAUSE;
        pause_count_next = setup.pause_count;
        element_end_next = setup.pause_last;
        op_last_next = 1'b0;
        op_down_next = 1'b0;
        op_write_next = 1'b0;
        op_invert_next = 1'b0;
      end else begin
        state_next = SEQ_MARCH;
        element_first_next = 1'b1;
        op_last_next = (entry.nops == '0);
        step_count_next = setup.step_count;
        step_last_next = setup.step_last;
        element_end_next = op_last_next && setup.step_last;
        op_down_next = entry.down;
        op_write_next = entry.write[0];
        op_invert_next = entry.invert[0];
      end
    end else if (running && element_end) begin
      state_next = SEQ_IDLE;
      element_end_next = 1'b0;
      op_last_next = 1'b0;
    end else if (state == SEQ_MARCH && !op_last) begin
      op_index_next = op_index_inc;
      op_last_next = (op_index_inc == current.nops);
      element_end_next = op_last_next && step_last;
      op_write_next = current.write[op_index_inc];
      op_invert_next = current.invert[op_index_inc];
    end else if (state == SEQ_MARCH) begin
      op_index_next = '0;
      op_last_next = (current.nops == '0);
      step_count_next = step_count - step_count_t'(1);
      step_last_next = (step_count == step_count_t'(1));
      element_end_next = op_last_next && step_last_next;
      op_write_next = current.write[0];
      op_invert_next = current.invert[0];
    end else if (state == SEQ_PAUSE) begin
      pause_count_next = pause_count - pause_count_t'(1);
      element_end_next = (pause_count == pause_count_t'(1));
    end

    // Stop at once on an abort, even against a start in the same cycle
    if (seq.halt) begin
      state_next = SEQ_IDLE;
      element_end_next = 1'b0;
      element_first_next = 1'b0;
      op_last_next = 1'b0;
    end

    pass_last_next = (state_next != SEQ_IDLE) && element_end_next && element_final_next
        && bg_final_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= SEQ_IDLE;
      element_end <= 1'b0;
      pass_last <= 1'b0;
      element_first <= 1'b0;
      op_index <= '0;
      op_last <= 1'b0;
      step_count <= '0;
      step_last <= 1'b0;
      pause_count <= '0;
      current <= '0;
      element_index <= '0;
      element_final <= 1'b0;
      ahead <= '0;
      ahead_index <= '0;
      ahead_final <= 1'b0;
      fetch_index <= '0;
      fetch_final <= 1'b0;
      bg_index <= '0;
      bg_final <= 1'b0;
      bg_ahead_index <= '0;
      bg_ahead_final <= 1'b0;
      bg_rest <= '0;
      op_down <= 1'b0;
      op_write <= 1'b0;
      op_invert <= 1'b0;
    end else begin
      state <= state_next;
      element_end <= element_end_next;
      pass_last <= pass_last_next;
      element_first <= element_first_next;
      op_index <= op_index_next;
      op_last <= op_last_next;
      step_count <= step_count_next;
      step_last <= step_last_next;
      pause_count <= pause_count_next;
      current <= current_next;
      element_index <= element_index_next;
      element_final <= element_final_next;
      ahead <= ahead_next;
      ahead_index <= ahead_index_next;
      ahead_final <= ahead_final_next;
      fetch_index <= fetch_index_next;
      fetch_final <= fetch_final_next;
      bg_index <= bg_index_next;
      bg_final <= bg_final_next;
      bg_ahead_index <= bg_ahead_index_next;
      bg_ahead_final <= bg_ahead_final_next;
      bg_rest <= bg_rest_next;
      op_down <= op_down_next;
      op_write <= op_write_next;
      op_invert <= op_invert_next;
    end
  end

  // Hold the pass tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retest <= 1'b0;
      round  <= '0;
    end else if (seq.start) begin
      retest <= seq.retest;
      round  <= seq.round;
    end
  end

  // Drive the operation stream
  assign op.slot = running;
  assign op.access = (state == SEQ_MARCH);
  assign op.element_first = element_first;
  assign op.step = op_last;
  assign op.down = op_down;
  assign op.write = op_write;
  assign op.invert = op_invert;
  assign op.tag.retest = retest;
  assign op.tag.round = round;
  assign op.tag.background = bg_index;
  assign op.tag.element = element_index;
  assign op.tag.operation = op_index;
  assign seq.last = pass_last;

endmodule
