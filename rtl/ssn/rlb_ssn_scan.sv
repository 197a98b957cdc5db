// Streaming-scan host scan sequencing and compare

module rlb_ssn_scan
  import rlb_ssn_pkg::*;
#(
    parameter int HOST_INDEX = 0,
    parameter int IN_LANES   = 4,
    parameter int OUT_LANES  = 4,
    parameter int IN_WIDTH   = 4,
    parameter int OUT_WIDTH  = 4
) (
    input  logic                                       clk,
    input  logic                                       rst_n,
           rlb_ssn_cfg_if.host_side                    cfg,
           rlb_ssn_ctl_if.host_side                    ctl,
           rlb_ssn_scan_if.scan                        scan,
           rlb_ssn_result_if.host_side                 result,
    output logic                       [ IN_WIDTH-1:0] chan_in,
    output logic                                       scan_en,
    output logic                                       shift_en,
    output logic                                       capture_en,
    // Lanes at or above OUT_LANES are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic                       [OUT_WIDTH-1:0] chan_out
    /* verilator lint_on UNUSEDSIGNAL */
);

  localparam int MASK_OFFSET_WIDTH = LANE_COUNT_WIDTH + 1;

  typedef enum logic [1:0] {
    WINDOW_IDLE,
    WINDOW_SETTLE,
    WINDOW_PULSE,
    WINDOW_RISE
  } window_e;

  typedef logic [IN_LANES-1:0] in_lanes_t;
  typedef logic [OUT_LANES-1:0] out_lanes_t;

  // Configuration views
  mode_e mode;
  logic [LANE_COUNT_WIDTH-1:0] in_bits;
  logic [LANE_COUNT_WIDTH-1:0] out_bits;
  logic host_active;
  logic host_compare;

  // Registered configuration decodes
  in_lanes_t in_lane_mask_q;
  out_lanes_t out_lane_mask_q;
  logic [MASK_OFFSET_WIDTH-1:0] mask_offset_q;
  logic [SHIFT_INDEX_WIDTH-1:0] shift_last_q;

  // Session state
  logic running_q;
  logic scan_en_q;
  logic shift_en_q;
  logic capture_en_q;
  logic capture_strobe_q;
  in_lanes_t chan_in_q;
  window_e window_q;
  logic [SETTLE_WIDTH-1:0] window_count_q;
  logic window_armed_q;
  logic trailer_q;
  logic finishing_q;

  // Index of the latest shift
  logic sample_any_q;
  logic sample_first_load_q;
  logic [SHIFT_INDEX_WIDTH-1:0] sample_shift_q;
  logic [PATTERN_INDEX_WIDTH-1:0] sample_pattern_q;

  // Sample and out bits
  out_lanes_t sample_q;
  out_lanes_t out_bits_q;
  out_lanes_t out_bits_prev_q;

  // Compare stage
  logic compare_valid_q;
  out_lanes_t expected_q;
  out_lanes_t mask_q;
  logic [SHIFT_INDEX_WIDTH-1:0] compare_shift_q;
  logic [PATTERN_INDEX_WIDTH-1:0] compare_pattern_q;

  // Results
  logic finished_q;
  logic fail_q;
  logic [FAIL_COUNT_WIDTH-1:0] fail_count_q;
  logic [PATTERN_INDEX_WIDTH-1:0] first_pattern_q;
  logic [SHIFT_INDEX_WIDTH-1:0] first_shift_q;
  out_lanes_t first_mask_q;

  logic taking;
  logic shift_take;
  logic compare_take;
  logic trailer_take;
  out_lanes_t expected_bits;
  out_lanes_t mask_bits;
  out_lanes_t failing_lanes;
  logic compare_fail;

  assign mode = cfg.host[HOST_INDEX].mode;
  assign in_bits = cfg.host[HOST_INDEX].in_bits;
  assign out_bits = cfg.host[HOST_INDEX].out_bits;
  assign host_active = mode == MODE_UNLOAD || mode == MODE_COMPARE;
  assign host_compare = mode == MODE_COMPARE;

  // Decode the lane counts
  always_ff @(posedge clk) begin
    for (int i = 0; i < IN_LANES; i++) begin
      in_lane_mask_q[i] <= i < int'(in_bits);
    end
    for (int i = 0; i < OUT_LANES; i++) begin
      out_lane_mask_q[i] <= i < int'(out_bits);
    end
    mask_offset_q <= MASK_OFFSET_WIDTH'(in_bits) + MASK_OFFSET_WIDTH'(out_bits);
    shift_last_q  <= SHIFT_INDEX_WIDTH'(cfg.session.shift_length - 1'b1);
  end

  // Classify the slice handed over
  assign taking = scan.slice_valid && running_q && !ctl.abort_session;
  assign shift_take = taking && scan.kind == KIND_SHIFT;
  assign trailer_take = taking && scan.kind == KIND_TRAILER;
  assign compare_take = taking && host_compare && scan.kind != KIND_CAPTURE && !sample_first_load_q;

  assign expected_bits = out_lanes_t'(scan.slice >> in_bits);
  assign mask_bits = out_lanes_t'(scan.slice >> mask_offset_q);

  // Run the session and finish after the trailer
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      running_q   <= 1'b0;
      trailer_q   <= 1'b0;
      finishing_q <= 1'b0;
    end else if (ctl.abort_session) begin
      running_q   <= 1'b0;
      trailer_q   <= 1'b0;
      finishing_q <= 1'b0;
    end else if (ctl.start) begin
      running_q   <= host_active;
      trailer_q   <= 1'b0;
      finishing_q <= 1'b0;
    end else begin
      trailer_q   <= trailer_take;
      finishing_q <= trailer_q;
      if (finishing_q) running_q <= 1'b0;
    end
  end

  // Drive the channels and the shift pulse
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chan_in_q <= '0;
      shift_en_q <= 1'b0;
      window_armed_q <= 1'b0;
    end else if (ctl.abort_session) begin
      shift_en_q <= 1'b0;
      window_armed_q <= 1'b0;
    end else if (ctl.start) begin
      chan_in_q <= '0;
      shift_en_q <= 1'b0;
      window_armed_q <= 1'b0;
    end else begin
      if (shift_take) chan_in_q <= scan.slice[IN_LANES-1:0] & in_lane_mask_q;
      shift_en_q <= shift_take;
      window_armed_q <= shift_take && scan.last_shift;
    end
  end

  // Sequence scan_en and the capture pulses
  // The window starts from the shift of the load's last packet, and the next shift is
  // kept out of it by the start check, so no shift is held back here.
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.abort_session) begin
      scan_en_q <= 1'b0;
      capture_en_q <= 1'b0;
      capture_strobe_q <= 1'b0;
      window_q <= WINDOW_IDLE;
      window_count_q <= '0;
    end else if (ctl.start) begin
      scan_en_q <= host_active;
      capture_en_q <= 1'b0;
      capture_strobe_q <= 1'b0;
      window_q <= WINDOW_IDLE;
      window_count_q <= '0;
    end else begin
      capture_strobe_q <= 1'b0;
      unique case (window_q)
        WINDOW_IDLE: begin
          if (window_armed_q) begin
            scan_en_q <= 1'b0;
            window_q <= WINDOW_SETTLE;
            window_count_q <= cfg.session.settle;
          end else if (finishing_q) begin
            scan_en_q <= 1'b0;
          end
        end
        WINDOW_SETTLE: begin
          window_count_q <= window_count_q - 1'b1;
          if (window_count_q <= SETTLE_WIDTH'(1)) begin
            capture_en_q <= 1'b1;
            capture_strobe_q <= 1'b1;
            window_q <= WINDOW_PULSE;
            window_count_q <= SETTLE_WIDTH'(cfg.session.pulses);
          end
        end
        WINDOW_PULSE: begin
          window_count_q <= window_count_q - 1'b1;
          if (window_count_q <= SETTLE_WIDTH'(1)) begin
            capture_en_q <= 1'b0;
            window_q <= WINDOW_RISE;
          end
        end
        WINDOW_RISE: begin
          scan_en_q <= 1'b1;
          window_q  <= WINDOW_IDLE;
        end
        default: window_q <= WINDOW_IDLE;
      endcase
    end
  end

  // Step the index of the latest shift
  // Samples of the first load are marked, so that their out bits are zero and their
  // compares are skipped, and the pattern count starts after them.
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      sample_any_q <= 1'b0;
      sample_first_load_q <= 1'b1;
      sample_shift_q <= '0;
      sample_pattern_q <= '0;
    end else if (shift_take) begin
      sample_any_q <= 1'b1;
      if (!sample_any_q) begin
        sample_shift_q <= '0;
      end else if (sample_shift_q == shift_last_q) begin
        sample_shift_q <= '0;
        sample_first_load_q <= 1'b0;
        if (!sample_first_load_q) sample_pattern_q <= sample_pattern_q + 1'b1;
      end else begin
        sample_shift_q <= sample_shift_q + 1'b1;
      end
    end
  end

  // Sample the scan-out lanes in the shift cycle
  always_ff @(posedge clk) begin
    if (shift_en_q) sample_q <= chan_out[OUT_LANES-1:0];
  end

  // Pass the out bits to the node
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.start) begin
      out_bits_q <= '0;
      out_bits_prev_q <= '0;
    end else if (shift_en_q) begin
      out_bits_q <= sample_first_load_q ? '0 : chan_out[OUT_LANES-1:0] & out_lane_mask_q;
      out_bits_prev_q <= out_bits_q;
    end
  end

  // Hold the expected and mask bits for the compare
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= compare_take;
    end
  end

  always_ff @(posedge clk) begin
    if (compare_take) begin
      expected_q <= expected_bits;
      mask_q <= mask_bits & out_lane_mask_q;
      compare_shift_q <= sample_shift_q;
      compare_pattern_q <= sample_pattern_q;
    end
  end

  // Compare the sample of the previous shift
  assign failing_lanes = (sample_q ^ expected_q) & mask_q;
  assign compare_fail  = compare_valid_q && failing_lanes != '0;

  // Update the results
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.clear) begin
      finished_q <= 1'b0;
      fail_q <= 1'b0;
      fail_count_q <= '0;
      first_pattern_q <= '0;
      first_shift_q <= '0;
      first_mask_q <= '0;
    end else begin
      if (finishing_q) finished_q <= 1'b1;
      if (compare_fail) begin
        fail_q <= 1'b1;
        if (fail_count_q != '1) fail_count_q <= fail_count_q + 1'b1;
        if (!fail_q) begin
          first_pattern_q <= compare_pattern_q;
          first_shift_q <= compare_shift_q;
          first_mask_q <= failing_lanes;
        end
      end
    end
  end

  // Drive the outputs
  assign chan_in = IN_WIDTH'(chan_in_q);
  assign scan_en = scan_en_q;
  assign shift_en = shift_en_q;
  assign capture_en = capture_en_q;

  assign scan.out_bits = MAX_LANES'(out_bits_q);
  assign scan.out_bits_prev = MAX_LANES'(out_bits_prev_q);

  assign result.result = '{
          first_mask: MAX_LANES'(first_mask_q),
          first_shift: first_shift_q,
          first_pattern: first_pattern_q,
          fail_count: fail_count_q,
          fail: fail_q,
          finished: finished_q
      };
  assign result.capture = capture_strobe_q;

endmodule
