// MISR assertions

module rlb_misr_checker #(
    parameter int NUM_CHANNELS = 4,
    parameter int MISR_WIDTH   = 32
) (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic clear,
    input logic comp_valid,
    input logic [NUM_CHANNELS-1:0] comp_data,
    input logic [rlb_pkg::POLY_SELECT_WIDTH-1:0] misr_poly,
    input logic [MISR_WIDTH-1:0] golden,
    input logic [MISR_WIDTH-1:0] signature,
    input logic match
);

  typedef logic [MISR_WIDTH-1:0] misr_t;

  misr_t fold;
  misr_t shifted;
  misr_t expected_next;

  // Fold the channels and step the register with the selected polynomial
  always_comb begin
    fold = '0;
    for (int channel = 0; channel < NUM_CHANNELS; channel++) begin
      fold[channel%MISR_WIDTH] ^= comp_data[channel];
    end
    shifted = signature << 1;
    if (signature[MISR_WIDTH-1]) begin
      shifted ^= misr_t'(rlb_pkg::poly_mask(MISR_WIDTH, misr_poly));
    end
    expected_next = shifted ^ fold;
  end

  // Check every step against the checker's own step
  property p_step;
    misr_t next;
    @(posedge clk) disable iff (!rst_n) (comp_valid && !start && !clear,
    next = expected_next
    ) |=> signature == next;
  endproperty
  a_step :
  assert property (p_step)
  else $error("MISR step differs from the polynomial step of comp.data");

  // Check that the state part of a step never maps a nonzero signature to zero
  // The difference between a run and the same run with one error bit steps this way, so
  // this keeps a single-bit error in the signature.
  property p_error_kept;
    misr_t input_part;
    @(posedge clk) disable iff (!rst_n) (comp_valid && !start && !clear && signature != '0,
    input_part = fold
    ) |=> signature != input_part;
  endproperty
  a_error_kept :
  assert property (p_error_kept)
  else $error("MISR step maps a nonzero state to zero");

  // Check that the MISR steps only on valid compactor data
  property p_hold;
    logic [MISR_WIDTH-1:0] held;
    @(posedge clk) disable iff (!rst_n) (!comp_valid && !start && !clear,
    held = signature
    ) |=> signature == held;
  endproperty
  a_hold :
  assert property (p_hold)
  else $error("MISR changed without comp.valid, start or clear");

  // Check that start and clear zero the register
  property p_start_zero;
    @(posedge clk) disable iff (!rst_n) start || clear |=> signature == '0;
  endproperty
  a_start_zero :
  assert property (p_start_zero)
  else $error("MISR not zero after start or clear");

  // Check the compare, one cycle behind the signature
  property p_match;
    logic equal;
    @(posedge clk) disable iff (!rst_n) (1'b1,
    equal = signature == golden
    ) |=> match == equal;
  endproperty
  a_match :
  assert property (p_match)
  else $error("match does not follow the golden compare");

  // Check the reset values
  property p_reset_zero;
    @(posedge clk) !rst_n |=> signature == '0 && !match;
  endproperty
  a_reset_zero :
  assert property (p_reset_zero)
  else $error("MISR or match set after reset");

endmodule

bind rlb_misr rlb_misr_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .MISR_WIDTH  (MISR_WIDTH)
) u_misr_checker (
    .clk(clk),
    .rst_n(rst_n),
    .start(ctl.start),
    .clear(ctl.clear),
    .comp_valid(comp.valid),
    .comp_data(comp.data),
    .misr_poly(cfg.cfg.misr_poly),
    .golden(cfg.cfg.golden[MISR_WIDTH-1:0]),
    .signature(sig.signature),
    .match(sig.match)
);
