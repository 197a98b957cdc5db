// Streaming-scan host node

module rlb_ssn_node
  import rlb_ssn_pkg::*;
#(
    parameter int HOST_INDEX = 0,
    parameter int BUS_WIDTH = 16,
    parameter int MAX_PACKET_BITS = 256,
    parameter int IN_LANES = 4,
    parameter int OUT_LANES = 4
) (
    input logic                    clk,
    input logic                    rst_n,
          rlb_ssn_cfg_if.host_side cfg,
          rlb_ssn_ctl_if.host_side ctl,
          rlb_ssn_bus_if.sink      bus_in,
          rlb_ssn_bus_if.source    bus_out,
          rlb_ssn_scan_if.node     scan
);

  // Own widths
  localparam int SLICE_WIDTH = IN_LANES + 2 * OUT_LANES;
  localparam int NUM_WIDTH = $clog2(MAX_PACKET_BITS + SLICE_WIDTH + BUS_WIDTH) + 2;
  localparam int FUNNEL_SHIFT_WIDTH = $clog2(SLICE_WIDTH + BUS_WIDTH);
  localparam int INSERT_SHIFT_WIDTH = $clog2(OUT_LANES + BUS_WIDTH);

  // Build checks
  if (IN_LANES < 1 || IN_LANES > MAX_LANES || OUT_LANES < 1 || OUT_LANES > MAX_LANES) begin : g_bad_lanes
    $error("IN_LANES or OUT_LANES out of range");
  end
  if (BUS_WIDTH < MIN_BUS_WIDTH || BUS_WIDTH > MAX_BUS_WIDTH) begin : g_bad_bus_width
    $error("BUS_WIDTH out of range");
  end
  if (MAX_PACKET_BITS < BUS_WIDTH || MAX_PACKET_BITS > PACKET_LIMIT) begin : g_bad_packet
    $error("MAX_PACKET_BITS out of range");
  end

  typedef logic signed [NUM_WIDTH-1:0] num_t;
  typedef logic [SLICE_WIDTH-1:0] slice_t;
  typedef logic [BUS_WIDTH-1:0] word_t;
  typedef logic [OUT_LANES-1:0] out_t;
  typedef logic [SHIFT_LENGTH_WIDTH-1:0] packet_index_t;
  typedef logic [PATTERN_INDEX_WIDTH-1:0] pattern_index_t;

  localparam num_t BUS_STEP = num_t'(BUS_WIDTH);
  localparam num_t BUS_STEP_DOWN = num_t'(-BUS_WIDTH);
  localparam num_t SLICE_SPAN = num_t'(SLICE_WIDTH);

  // Word position. Every field is the packet position plus or minus a
  // session constant, so that the next word's runs come from compares alone.
  typedef struct packed {
    num_t pos;      // packet bit of word bit 0
    num_t a_first;  // slice bit at word bit 0 in run A
    num_t a_limit;  // first slice bit past run A
    num_t b_limit;  // first slice bit past run B
    num_t a_base;   // word bit of slice bit 0 in run A
    num_t b_base;   // word bit of slice bit 0 in run B
  } position_t;

  // Runs of one word, registered a word ahead
  typedef struct packed {
    slice_t                        a_mask;
    slice_t                        b_mask;
    logic                          a_complete;
    logic                          b_complete;
    logic [FUNNEL_SHIFT_WIDTH-1:0] a_shift;
    logic [FUNNEL_SHIFT_WIDTH-1:0] b_shift;
    num_t                          a_limit;
    num_t                          b_limit;
    num_t                          a_base;
    num_t                          b_base;
  } runs_t;

  // Packet kinds in session order
  typedef enum logic [1:0] {
    PHASE_PATTERN = 2'd0,
    PHASE_UNLOAD  = 2'd1,
    PHASE_TRAILER = 2'd2,
    PHASE_END     = 2'd3
  } phase_e;

  typedef struct packed {
    phase_e         phase;
    logic           capture;
    packet_index_t  index;
    pattern_index_t pattern;
  } packet_t;

  localparam packet_t FIRST_PACKET = '{
      phase: PHASE_PATTERN,
      capture: 1'b0,
      index: '0,
      pattern: '0
  };

  // Kind of the packet whose slice completes next
  typedef struct packed {
    phase_e phase;
    logic   capture;
    logic   last_shift;
  } current_t;

  // Session constants from the shadow configuration
  typedef struct packed {
    logic           active;
    logic           unload;
    num_t           slice_bits;
    num_t           out_bits;
    num_t           wrap_limit;
    num_t           wrap_step;
    slice_t         slice_mask;
    position_t      first;
    packet_index_t  last_shift;
    packet_index_t  last_packet;
    pattern_index_t last_pattern;
  } session_t;

  host_cfg_t                          host;
  session_t                           session_d;
  session_t                           session_q;

  // Position and runs
  logic                               armed_q;
  logic                               aligned_q;
  logic                               take;
  position_t                          position_source;
  position_t                          position_next;
  position_t                          ahead_q;
  runs_t                              runs_d;
  runs_t                              runs_q;
  logic                               wrap;
  num_t                               step_up;
  num_t                               step_down;

  // Packet kinds
  packet_t                            packet_source;
  packet_t                            packet_after;
  current_t                           current_q;
  packet_t                            next_q;
  logic                               current_shift_type;
  logic                               current_starts_shift;
  logic                               next_shift_type;
  logic                               complete;
  logic                               finish;

  // Funnel
  slice_t                             funnel_a;
  slice_t                             funnel_b;
  slice_t                             out_select_a;
  slice_t                             out_select_b;
  slice_t                             keep_select_a;
  slice_t                             keep_select_b;
  slice_t                             slice_value;
  slice_t                             buffer_value;
  slice_t                             buffer_q;
  logic                               slice_valid_q;
  kind_e                              kind_q;
  logic                               last_shift_q;
  slice_t                             slice_q;

  // Bus stages and insertion
  word_t                              data_q               [3];
  logic      [                   2:0] valid_q;
  logic      [                   2:0] marker_q;
  logic      [                   1:0] insert_a_q;
  logic      [                   1:0] insert_b_q;
  logic      [                   2:0] prev_a_q;
  logic      [                   2:0] prev_b_q;
  num_t      [                   1:0] base_a_q;
  num_t      [                   1:0] base_b_q;
  num_t      [                   1:0] limit_a_q;
  num_t      [                   1:0] limit_b_q;
  num_t                               end_a_q;
  num_t                               end_b_q;
  word_t                              mask_a_q;
  word_t                              mask_b_q;
  logic      [INSERT_SHIFT_WIDTH-1:0] shift_a_q;
  logic      [INSERT_SHIFT_WIDTH-1:0] shift_b_q;
  word_t                              mask_a;
  word_t                              mask_b;
  // Out bits above the host's lanes are never inserted
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [         MAX_LANES-1:0] sample_bits;
  logic      [         MAX_LANES-1:0] sample_bits_prev;
  /* verilator lint_on UNUSEDSIGNAL */
  out_t                               source_a;
  out_t                               source_b;
  word_t                              placed_a;
  word_t                              placed_b;
  word_t                              out_data_q;
  logic                               out_valid_q;
  logic                               out_marker_q;

  // Register the session constants
  // The shadow is loaded at least two cycles before ctl.start, so these free
  // running copies are settled whenever the node is started.
  assign host = cfg.host[HOST_INDEX];

  always_comb begin
    num_t offset;
    session_d.active = host.mode == MODE_UNLOAD || host.mode == MODE_COMPARE;
    session_d.unload = host.mode == MODE_UNLOAD;
    session_d.slice_bits = num_t'(slice_bits(host));
    session_d.out_bits = num_t'(host.out_bits);
    session_d.wrap_limit = num_t'(cfg.session.packet_bits) - BUS_STEP;
    session_d.wrap_step = BUS_STEP - num_t'(cfg.session.packet_bits);
    for (int index = 0; index < SLICE_WIDTH; index++) begin
      session_d.slice_mask[index] = index < slice_bits(host);
    end
    offset = num_t'(host.offset);
    session_d.first.pos = '0;
    session_d.first.a_first = -offset;
    session_d.first.a_limit = BUS_STEP - offset;
    session_d.first.b_limit = BUS_STEP - offset - num_t'(cfg.session.packet_bits);
    session_d.first.a_base = offset;
    session_d.first.b_base = offset + num_t'(cfg.session.packet_bits);
    session_d.last_shift = packet_index_t'(cfg.session.shift_length - 1'b1);
    session_d.last_packet = packet_index_t'(cfg.session.shift_length +
                                            SHIFT_LENGTH_WIDTH'(cfg.session.capture_packets) - 1'b1);
    session_d.last_pattern = pattern_index_t'(cfg.session.patterns - 1'b1);
  end

  always_ff @(posedge clk) session_q <= session_d;

  // Arm at start and align to the first marker
  assign take = armed_q && !ctl.abort_session && bus_in.valid && (aligned_q || bus_in.marker);
  assign complete = take && (runs_q.a_complete || runs_q.b_complete);
  assign finish = complete && current_q.phase == PHASE_TRAILER;

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.abort_session) begin
      armed_q   <= 1'b0;
      aligned_q <= 1'b0;
    end else if (ctl.start) begin
      armed_q   <= session_q.active;
      aligned_q <= 1'b0;
    end else begin
      if (finish) armed_q <= 1'b0;
      if (armed_q && bus_in.marker) aligned_q <= 1'b1;
    end
  end

  // Step the position by one word, wrapping with one compare
  assign position_source = ctl.start ? session_q.first : ahead_q;
  assign wrap = position_source.pos >= session_q.wrap_limit;
  assign step_up = wrap ? session_q.wrap_step : BUS_STEP;
  assign step_down = wrap ? session_q.wrap_limit : BUS_STEP_DOWN;

  always_comb begin
    position_next.pos = position_source.pos + step_up;
    position_next.a_first = position_source.a_first + step_up;
    position_next.a_limit = position_source.a_limit + step_up;
    position_next.b_limit = position_source.b_limit + step_up;
    position_next.a_base = position_source.a_base + step_down;
    position_next.b_base = position_source.b_base + step_down;
  end

  // Find the runs of the word at the source position
  always_comb begin
    for (int index = 0; index < SLICE_WIDTH; index++) begin
      runs_d.a_mask[index] = session_q.slice_mask[index] && num_t'(index) >= position_source.a_first &&
          num_t'(index) < position_source.a_limit;
      runs_d.b_mask[index] = session_q.slice_mask[index] && num_t'(index) < position_source.b_limit;
    end
    runs_d.a_complete = position_source.a_first < session_q.slice_bits &&
        position_source.a_limit >= session_q.slice_bits;
    runs_d.b_complete = position_source.b_limit >= session_q.slice_bits;
    runs_d.a_shift = FUNNEL_SHIFT_WIDTH'(position_source.a_base + SLICE_SPAN);
    runs_d.b_shift = FUNNEL_SHIFT_WIDTH'(position_source.b_base + SLICE_SPAN);
    runs_d.a_limit = position_source.a_limit;
    runs_d.b_limit = position_source.b_limit;
    runs_d.a_base = position_source.a_base;
    runs_d.b_base = position_source.b_base;
  end

  // Preset word 0 at start and advance once per word taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ahead_q <= '0;
    end else if (ctl.start || take) begin
      ahead_q <= position_next;
    end
  end

  always_ff @(posedge clk) begin
    if (ctl.start || take) runs_q <= runs_d;
  end

  // Step the packet kinds once per completed slice
  assign packet_source = ctl.start ? FIRST_PACKET : next_q;

  always_comb begin
    packet_after = packet_source;
    unique case (packet_source.phase)
      PHASE_PATTERN: begin
        if (packet_source.index == session_q.last_packet) begin
          packet_after.index   = '0;
          packet_after.capture = 1'b0;
          if (packet_source.pattern == session_q.last_pattern) begin
            packet_after.phase = PHASE_UNLOAD;
          end else begin
            packet_after.pattern = packet_source.pattern + 1'b1;
          end
        end else begin
          packet_after.index = packet_source.index + 1'b1;
          if (packet_source.index == session_q.last_shift) packet_after.capture = 1'b1;
        end
      end
      PHASE_UNLOAD: begin
        if (packet_source.index == session_q.last_shift) begin
          packet_after.phase = PHASE_TRAILER;
        end else begin
          packet_after.index = packet_source.index + 1'b1;
        end
      end
      PHASE_TRAILER: packet_after.phase = PHASE_END;
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      current_q <= '{phase: PHASE_PATTERN, capture: 1'b0, last_shift: 1'b0};
      next_q    <= FIRST_PACKET;
    end else if (ctl.start || complete) begin
      current_q.phase <= packet_source.phase;
      current_q.capture <= packet_source.capture;
      current_q.last_shift <= packet_source.phase == PHASE_PATTERN && !packet_source.capture &&
          packet_source.index == session_q.last_shift;
      next_q <= packet_after;
    end
  end

  // Classify the current and the next packet
  assign current_shift_type = current_q.phase != PHASE_END &&
      !(current_q.phase == PHASE_PATTERN && current_q.capture);
  assign current_starts_shift = current_q.phase == PHASE_UNLOAD ||
      (current_q.phase == PHASE_PATTERN && !current_q.capture);
  assign next_shift_type = next_q.phase != PHASE_END &&
      !(next_q.phase == PHASE_PATTERN && next_q.capture);

  // Funnel both runs of the word into the slice
  assign funnel_a = slice_t'({bus_in.data, slice_t'(0)} >> runs_q.a_shift);
  assign funnel_b = slice_t'({bus_in.data, slice_t'(0)} >> runs_q.b_shift);

  // Run A ends the slice in progress when it completes, and run B then starts the next
  assign out_select_a = runs_q.a_mask;
  assign out_select_b = runs_q.a_complete ? '0 : runs_q.b_mask;
  assign keep_select_a = runs_q.a_complete ? '0 : runs_q.a_mask;
  assign keep_select_b = runs_q.b_mask;

  assign slice_value = (funnel_a & out_select_a) | (funnel_b & out_select_b) |
      (buffer_q & ~(out_select_a | out_select_b));
  assign buffer_value = (funnel_a & keep_select_a) | (funnel_b & keep_select_b) |
      (buffer_q & ~(keep_select_a | keep_select_b));

  // Clear the buffer at start, so that bits past the slice stay zero
  always_ff @(posedge clk) begin
    if (ctl.start) begin
      buffer_q <= '0;
    end else if (take) begin
      buffer_q <= buffer_value;
    end
  end

  // Hand the completed slice to the scan unit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slice_valid_q <= 1'b0;
    end else begin
      slice_valid_q <= complete;
    end
  end

  always_ff @(posedge clk) begin
    if (complete) begin
      slice_q      <= slice_value;
      last_shift_q <= current_q.last_shift;
      if (current_q.phase == PHASE_TRAILER) begin
        kind_q <= KIND_TRAILER;
      end else if (current_shift_type) begin
        kind_q <= KIND_SHIFT;
      end else begin
        kind_q <= KIND_CAPTURE;
      end
    end
  end

  assign scan.slice_valid = slice_valid_q;
  assign scan.kind = kind_q;
  assign scan.last_shift = last_shift_q;
  assign scan.slice = MAX_SLICE_BITS'(slice_q);

  // Carry the word through three stages
  always_ff @(posedge clk) begin
    data_q[0] <= bus_in.data;
    data_q[1] <= data_q[0];
    data_q[2] <= data_q[1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= '0;
      marker_q <= '0;
    end else begin
      valid_q  <= {valid_q[1:0], bus_in.valid};
      marker_q <= {marker_q[1:0], bus_in.marker};
    end
  end

  // Decide per run whether it takes out bits and which of the two
  // An abort clears every decision still in the stages, so that no word seen
  // from the cycle before the abort request on is changed.
  always_ff @(posedge clk) begin
    if (!rst_n || ctl.abort_session) begin
      insert_a_q <= '0;
      insert_b_q <= '0;
    end else begin
      insert_a_q[0] <= take && session_q.unload && current_shift_type;
      insert_b_q[0] <= take && session_q.unload &&
          (runs_q.a_complete ? next_shift_type : current_shift_type);
      insert_a_q[1] <= insert_a_q[0];
      insert_b_q[1] <= insert_b_q[0];
    end
  end

  always_ff @(posedge clk) begin
    prev_a_q[0]  <= runs_q.a_complete && current_starts_shift;
    prev_b_q[0]  <= runs_q.b_complete && current_starts_shift;
    base_a_q[0]  <= runs_q.a_base;
    base_b_q[0]  <= runs_q.b_base;
    limit_a_q[0] <= runs_q.a_limit;
    limit_b_q[0] <= runs_q.b_limit;
    prev_a_q[1]  <= prev_a_q[0];
    prev_b_q[1]  <= prev_b_q[0];
    base_a_q[1]  <= base_a_q[0];
    base_b_q[1]  <= base_b_q[0];
    limit_a_q[1] <= limit_a_q[0];
    limit_b_q[1] <= limit_b_q[0];
    prev_a_q[2]  <= prev_a_q[1];
    prev_b_q[2]  <= prev_b_q[1];
  end

  // Find the word bits that take out bits, one stage before the insertion
  always_ff @(posedge clk) begin
    end_a_q <= base_a_q[0] + session_q.out_bits;
    end_b_q <= base_b_q[0] + session_q.out_bits;
  end

  always_comb begin
    for (int index = 0; index < BUS_WIDTH; index++) begin
      mask_a[index] = insert_a_q[1] && num_t'(index) >= base_a_q[1] && num_t'(index) < end_a_q;
      mask_b[index] = insert_b_q[1] && num_t'(index) >= base_b_q[1] && num_t'(index) < end_b_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || ctl.abort_session) begin
      mask_a_q <= '0;
      mask_b_q <= '0;
    end else begin
      mask_a_q <= mask_a;
      mask_b_q <= mask_b;
    end
  end

  always_ff @(posedge clk) begin
    shift_a_q <= INSERT_SHIFT_WIDTH'(limit_a_q[1]);
    shift_b_q <= INSERT_SHIFT_WIDTH'(limit_b_q[1]);
  end

  // Insert the out bits
  assign sample_bits = scan.out_bits;
  assign sample_bits_prev = scan.out_bits_prev;
  assign source_a = prev_a_q[2] ? sample_bits_prev[OUT_LANES-1:0] : sample_bits[OUT_LANES-1:0];
  assign source_b = prev_b_q[2] ? sample_bits_prev[OUT_LANES-1:0] : sample_bits[OUT_LANES-1:0];
  assign placed_a = word_t'({source_a, word_t'(0)} >> shift_a_q);
  assign placed_b = word_t'({source_b, word_t'(0)} >> shift_b_q);

  always_ff @(posedge clk) begin
    out_data_q <= (data_q[2] & ~(mask_a_q | mask_b_q)) | (placed_a & mask_a_q) |
        (placed_b & mask_b_q);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid_q  <= 1'b0;
      out_marker_q <= 1'b0;
    end else begin
      out_valid_q  <= valid_q[2];
      out_marker_q <= marker_q[2];
    end
  end

  assign bus_out.data   = out_data_q;
  assign bus_out.valid  = out_valid_q;
  assign bus_out.marker = out_marker_q;

endmodule
