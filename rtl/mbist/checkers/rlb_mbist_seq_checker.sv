// March sequencer checker

module rlb_mbist_seq_checker
  import rlb_mbist_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input session_cfg_t cfg,
    input element_t algorithm[ALGO_ENTRIES],
    input logic start,
    input logic halt,
    input logic [WORD_COUNT_WIDTH-1:0] max_words,
    input logic retest,
    input logic [ROUND_WIDTH-1:0] round,
    input logic last,
    input logic slot,
    input logic access,
    input logic element_first,
    input logic step,
    input logic down,
    input logic write,
    input logic invert,
    input tag_t tag
);

  localparam int ELEMENT_BITS = $bits(element_t);

  logic [ALGO_ENTRIES*ELEMENT_BITS-1:0] algorithm_bits;
  element_t element;
  longint expected_slots;
  longint slot_count;
  longint steps_before;
  longint steps_seen;
  longint pause_before;
  longint pause_seen;
  logic pause_prev;
  logic [ELEMENT_WIDTH-1:0] element_prev;
  logic [BG_WIDTH-1:0] background_prev;
  logic pass_retest;
  logic [ROUND_WIDTH-1:0] pass_round;
  logic first_cycle_done;
  logic pause_used;

  // Flatten the table for the stability checks
  always_comb begin
    for (int e = 0; e < ALGO_ENTRIES; e++) begin
      algorithm_bits[e*ELEMENT_BITS+:ELEMENT_BITS] = algorithm[e];
    end
  end

  assign element = algorithm[tag.element];

  // Count the slots of a pass from the configuration
  always_comb begin
    longint per_background;
    per_background = 0;
    for (int e = 0; e < ALGO_ENTRIES; e++) begin
      if (e < int'(cfg.algo_length)) begin
        if (algorithm[e].pause) begin
          per_background += longint'(cfg.pause_cycles);
        end else begin
          per_background += (longint'(algorithm[e].nops) + 1) * longint'(max_words);
        end
      end
    end
    expected_slots = per_background * longint'($countones(cfg.background));
  end

  always_comb begin
    pause_used = 1'b0;
    for (int e = 0; e < ALGO_ENTRIES; e++) begin
      if (e < int'(cfg.algo_length) && algorithm[e].pause) pause_used = 1'b1;
    end
  end

  // Count the earlier steps of this element and the earlier slots of this pause
  assign steps_before = element_first ? 0 : steps_seen;
  assign pause_before = (pause_prev && tag.element == element_prev
      && tag.background == background_prev) ? pause_seen : 0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_cycle_done <= 1'b0;
      slot_count <= 0;
      steps_seen <= 0;
      pause_seen <= 0;
      pause_prev <= 1'b0;
      element_prev <= '0;
      background_prev <= '0;
      pass_retest <= 1'b0;
      pass_round <= '0;
    end else begin
      first_cycle_done <= 1'b1;
      if (start) begin
        pass_retest <= retest;
        pass_round  <= round;
        slot_count  <= 0;
      end else if (slot) begin
        slot_count <= slot_count + 1;
      end
      steps_seen <= steps_before + (step ? 1 : 0);
      pause_seen <= pause_before + 1;
      pause_prev <= slot && !access;
      element_prev <= tag.element;
      background_prev <= tag.background;
    end
  end

  // Inputs from the controller
  a_start_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !slot);

  a_settings_stable_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) start && first_cycle_done |-> $stable(
      cfg
  ) && $stable(
      algorithm_bits
  ) && $stable(
      max_words
  ));

  a_start_config_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
    start |-> cfg.algo_length >= 1 && int'(cfg.algo_length) <= ALGO_ENTRIES
      && cfg.background != '0 && (cfg.pause_cycles != '0 || !pause_used) && max_words != '0);

  // The settings in the cycle of the last slot may already be those of the next pass
  a_settings_stable_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) slot && !last |-> $stable(
      cfg
  ) && $stable(
      algorithm_bits
  ) && $stable(
      max_words
  ));

  // Pass start, gapless slots and pass end
  a_start_first_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
    start && !halt |=> slot && tag.element == '0 && tag.operation == '0
      && (access == !algorithm[0].pause) && (element_first == !algorithm[0].pause)
      && (cfg.background & ((NUM_BACKGROUNDS'(1) << tag.background) - 1'b1)) == '0);

  a_no_gap :
  assert property (@(posedge clk) disable iff (!rst_n) slot && !last && !halt |=> slot);

  a_stop_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) last && !start |=> !slot);

  a_stop_on_abort :
  assert property (@(posedge clk) disable iff (!rst_n) halt |=> !slot && !last);

  a_reset_stops :
  assert property (@(posedge clk) !rst_n |=> !slot && !last);

  a_quiet_between_passes :
  assert property (@(posedge clk) disable iff (!rst_n)
    !slot |-> !access && !element_first && !step && !last);

  // Pass length
  a_pass_length :
  assert property (@(posedge clk) disable iff (!rst_n) last |-> slot_count + 1 == expected_slots);

  a_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) slot |-> slot_count < expected_slots);

  // Tags against the algorithm
  a_tag_in_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot |-> int'(tag.element) < int'(cfg.algo_length) && cfg.background[tag.background]
      && tag.retest == pass_retest && tag.round == pass_round);

  a_access_matches_element :
  assert property (@(posedge clk) disable iff (!rst_n)
    access |-> !element.pause && tag.operation <= element.nops && down == element.down
      && write == element.write[tag.operation] && invert == element.invert[tag.operation]);

  a_pause_matches_element :
  assert property (@(posedge clk) disable iff (!rst_n) slot && !access |-> element.pause);

  a_step_on_last_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
    access |-> step == (tag.operation == element.nops));

  a_first_on_operation_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    element_first |-> access && tag.operation == '0);

  // Order inside an element
  a_next_operation :
  assert property (@(posedge clk) disable iff (!rst_n)
    access && !step && !halt |=> access && !element_first
      && tag.operation == $past(
      tag.operation
  ) + 1'b1 && tag.element == $past(
      tag.element
  ) && tag.background == $past(
      tag.background
  ));

  a_next_step :
  assert property (@(posedge clk) disable iff (!rst_n)
    step && steps_before + 1 < longint'(max_words) && !halt
    |=> access && !element_first && tag.operation == '0 && tag.element == $past(
      tag.element
  ) && tag.background == $past(
      tag.background
  ));

  a_steps_per_element :
  assert property (@(posedge clk) disable iff (!rst_n)
    step |-> steps_before + 1 <= longint'(max_words));

  a_element_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
    step && steps_before + 1 == longint'(max_words) && !last && !halt
    |=> !access || element_first);

  // Pause length
  a_pause_not_longer :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot && !access |-> pause_before < longint'(cfg.pause_cycles));

  a_pause_not_shorter :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot && !access && pause_before + 1 < longint'(cfg.pause_cycles) && !halt
    |=> slot && !access && tag.element == $past(
      tag.element
  ) && tag.background == $past(
      tag.background
  ));

  a_pause_closes :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot && !access && pause_before + 1 == longint'(cfg.pause_cycles) && !last && !halt
    |=> access || tag.element != $past(
      tag.element
  ) || tag.background != $past(
      tag.background
  ));

  // Element and background order
  a_element_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot && !last && !halt |=> (tag.element == $past(
      tag.element
  ) && tag.background == $past(
      tag.background
  )) || (tag.element == $past(
      tag.element
  ) + 1'b1 && tag.background == $past(
      tag.background
  )) || (tag.element == '0 && tag.background > $past(
      tag.background
  )));

  a_no_skipped_background :
  assert property (@(posedge clk) disable iff (!rst_n)
    slot && !last && !halt |=> tag.background == $past(
      tag.background
  ) || (cfg.background & ((NUM_BACKGROUNDS'(1) << tag.background) - (NUM_BACKGROUNDS'(2) << $past(
      tag.background
  )))) == '0);

endmodule

bind rlb_mbist_seq rlb_mbist_seq_checker u_seq_checker (
    .clk(clk),
    .rst_n(rst_n),
    .cfg(cfg.cfg),
    .algorithm(cfg.algorithm),
    .start(seq.start),
    .halt(seq.halt),
    .max_words(seq.max_words),
    .retest(seq.retest),
    .round(seq.round),
    .last(seq.last),
    .slot(op.slot),
    .access(op.access),
    .element_first(op.element_first),
    .step(op.step),
    .down(op.down),
    .write(op.write),
    .invert(op.invert),
    .tag(op.tag)
);
