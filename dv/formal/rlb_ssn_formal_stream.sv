// Streaming-scan node stream proof harness

module rlb_ssn_formal_stream
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 8,
    parameter int MAX_PACKET_BITS = 16,
    parameter int IN_LANES = 2,
    parameter int OUT_LANES = 2,
    parameter int NUM_HOSTS = 2,
    localparam int INDEX_WIDTH = $clog2(BUS_WIDTH)
) (
    input logic                           clk,
    input logic                           rst_n,
    input session_cfg_t                   session,
    input host_cfg_t                      host,
    input logic                           clear,
    input logic                           start,
    input logic                           abort,
    input logic                           leave,
    input logic         [  BUS_WIDTH-1:0] in_data,
    input logic                           in_valid,
    input logic                           in_marker,
    input logic         [  MAX_LANES-1:0] out_bits,
    input logic         [  MAX_LANES-1:0] out_bits_prev,
    input logic                           pick,
    input logic         [INDEX_WIDTH-1:0] pick_index
);

  localparam int LATENCY = HOST_LATENCY;
  localparam int SLICE_WIDTH = IN_LANES + 2 * OUT_LANES;
  localparam int POS_WIDTH = $clog2(MAX_PACKET_BITS + 2 * BUS_WIDTH + SLICE_WIDTH) + 1;
  localparam int SLICE_INDEX_WIDTH = $clog2(SLICE_WIDTH);

  typedef logic [BUS_WIDTH-1:0] word_t;
  typedef logic [POS_WIDTH-1:0] pos_t;

  localparam pos_t BUS_STEP = pos_t'(BUS_WIDTH);

  rlb_ssn_cfg_if #(.NUM_HOSTS(1)) cfg_bus ();

  rlb_ssn_ctl_if #(.NUM_HOSTS(1)) ctl_bus ();

  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) bus_in ();

  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) bus_out ();

  rlb_ssn_scan_if scan_bus ();

  rlb_ssn_node #(
      .HOST_INDEX(0),
      .BUS_WIDTH(BUS_WIDTH),
      .MAX_PACKET_BITS(MAX_PACKET_BITS),
      .IN_LANES(IN_LANES),
      .OUT_LANES(OUT_LANES)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg_bus.host_side),
      .ctl(ctl_bus.host_side),
      .bus_in(bus_in.sink),
      .bus_out(bus_out.source),
      .scan(scan_bus.node)
  );

  // Drive the interfaces from the free inputs
  assign cfg_bus.session = session;
  assign cfg_bus.host[0] = host;
  assign cfg_bus.shadow_load = clear;

  assign ctl_bus.clear = clear;
  assign ctl_bus.start = start;
  assign ctl_bus.abort_session = abort;
  assign ctl_bus.marker = 1'b0;
  assign ctl_bus.capture = '0;

  assign scan_bus.out_bits = out_bits;
  assign scan_bus.out_bits_prev = out_bits_prev;

  assign bus_in.data = in_data;
  assign bus_in.valid = in_valid;
  assign bus_in.marker = in_marker;

  // Follow the controller's session phase
  logic armed_q;
  logic checking;
  logic running;

  rlb_ssn_formal_phase #(
      .NUM_HOSTS(NUM_HOSTS)
  ) u_phase (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .start(start),
      .abort(abort),
      .leave(leave),
      .checking(checking),
      .running(running)
  );

  // Hold the shadow except at its load and at reset
  logic previous_valid;
  logic previous_reset;
  logic previous_clear;

  rlb_ssn_formal_host_shadow u_shadow (
      .clk(clk),
      .rst_n(rst_n),
      .clear(clear),
      .session(session),
      .host(host),
      .previous_valid(previous_valid),
      .previous_reset(previous_reset),
      .previous_clear(previous_clear)
  );

  // Count the cycles since the shadow last changed
  logic [1:0] stable_q = '0;

  always_ff @(posedge clk) begin
    if (!rst_n || clear) stable_q <= '0;
    else if (stable_q != 2'd2) stable_q <= stable_q + 1'b1;
  end

  // Start at least two cycles after the shadow load, and leave after the end
  always_comb begin
    start_settled : assume (!start || stable_q == 2'd2);
    leave_after_finish : assume (!(leave && running) || !armed_q);
  end

  // Start only a configuration that the check accepts
  // Positions are kept at the harness's own narrow width, which the packet
  // length assumed at start bounds.
  pos_t slice_length;
  pos_t packet_length;
  pos_t offset;
  pos_t slice_last;
  pos_t out_length;
  logic active;
  logic unload;

  assign slice_length = pos_t'(slice_bits(host));
  assign packet_length = pos_t'(session.packet_bits);
  assign offset = pos_t'(host.offset);
  assign out_length = pos_t'(host.out_bits);
  assign slice_last = offset + slice_length - 1'b1;
  assign active = host.mode == MODE_UNLOAD || host.mode == MODE_COMPARE;
  assign unload = host.mode == MODE_UNLOAD;

  rlb_ssn_formal_host_start #(
      .IN_LANES (IN_LANES),
      .OUT_LANES(OUT_LANES)
  ) u_start (
      .start(start),
      .session(session),
      .host(host)
  );

  always_comb begin
    if (start) begin
      packet_legal :
      assume (int'(session.packet_bits) >= BUS_WIDTH && int'(session.packet_bits) <= MAX_PACKET_BITS);
      slice_inside :
      assume (!active || int'(host.offset) + slice_bits(host) <= int'(session.packet_bits));
      patterns_legal : assume (session.patterns != '0 && int'(session.patterns) <= MAX_PATTERNS);
    end
  end

  // Start from reset
  // The data flops of the unit, which have no reset, start from any value.
  logic initialized = 1'b0;

  always_comb if (!initialized) assume (!rst_n);

  // Count the session's packets
  // A place is a pattern and a packet within it. Pattern P holds the final unload
  // packets, the trailer at packet S and nothing after it.
  typedef logic [PATTERNS_WIDTH-1:0] pattern_t;
  typedef logic [SHIFT_LENGTH_WIDTH:0] count_t;

  typedef struct packed {
    pattern_t pattern;
    count_t   packet;
  } place_t;

  count_t   shift_packets;
  count_t   period;
  pattern_t pattern_count;

  assign shift_packets = count_t'(session.shift_length);
  assign period = shift_packets + count_t'(session.capture_packets);
  assign pattern_count = pattern_t'(session.patterns);

  function automatic place_t place_after(place_t place);
    place_t result;
    if (place.pattern < pattern_count && place.packet == period - 1'b1) begin
      result.pattern = place.pattern + 1'b1;
      result.packet  = '0;
    end else begin
      result.pattern = place.pattern;
      result.packet  = place.packet + 1'b1;
    end
    return result;
  endfunction

  function automatic logic shift_type(place_t place);
    if (place.pattern < pattern_count) return place.packet < shift_packets;
    return place.pattern == pattern_count && place.packet <= shift_packets;
  endfunction

  function automatic logic trailer(place_t place);
    return place.pattern == pattern_count && place.packet == shift_packets;
  endfunction

  function automatic kind_e packet_kind(place_t place);
    if (trailer(place)) return KIND_TRAILER;
    if (shift_type(place)) return KIND_SHIFT;
    return KIND_CAPTURE;
  endfunction

  function automatic logic last_load_shift(place_t place);
    return place.pattern < pattern_count && place.packet == shift_packets - 1'b1;
  endfunction

  // Follow the session
  // The session ends at the word that holds the last bit of the trailer's
  // slice, found from the harness's own count of words and packets.
  logic   aligned_q;
  logic   take;
  logic   finish;
  pos_t   pos_q;
  place_t place_q;
  place_t next_place;

  assign take = initialized && armed_q && !abort && in_valid && (aligned_q || in_marker);
  assign next_place = place_after(place_q);

  always_ff @(posedge clk) begin
    initialized <= 1'b1;
    if (!rst_n || abort) begin
      armed_q   <= 1'b0;
      aligned_q <= 1'b0;
    end else if (start) begin
      armed_q   <= active;
      aligned_q <= 1'b0;
    end else begin
      if (finish) armed_q <= 1'b0;
      if (armed_q && in_marker) aligned_q <= 1'b1;
    end
  end

  // Count the packet position of each word taken, wrapping by one subtract
  always_ff @(posedge clk) begin
    if (start) begin
      pos_q   <= '0;
      place_q <= '0;
    end else if (take) begin
      if (pos_q + BUS_STEP >= packet_length) begin
        pos_q   <= pos_q + BUS_STEP - packet_length;
        place_q <= next_place;
      end else begin
        pos_q <= pos_q + BUS_STEP;
      end
    end
  end

  // Classify the packet at the word's start and the one after it
  logic  here_shift;
  logic  after_shift;
  logic  here_trailer;
  logic  after_trailer;
  kind_e here_kind;
  kind_e after_kind;
  logic  here_last_shift;
  logic  after_last_shift;

  assign here_shift = shift_type(place_q);
  assign after_shift = shift_type(next_place);
  assign here_trailer = trailer(place_q);
  assign after_trailer = trailer(next_place);
  assign here_kind = packet_kind(place_q);
  assign after_kind = packet_kind(next_place);
  assign here_last_shift = last_load_shift(place_q);
  assign after_last_shift = last_load_shift(next_place);

  // Place every word bit in its packet
  // Only the out bits of a shift-type packet of an unload host may change.
  word_t out_region;
  logic  slice_ends;
  kind_e ends_kind;
  logic  ends_last_shift;

  always_comb begin
    slice_ends = 1'b0;
    finish = 1'b0;
    ends_kind = KIND_SHIFT;
    ends_last_shift = 1'b0;
    for (int index = 0; index < BUS_WIDTH; index++) begin
      pos_t packet_bit;
      logic later;
      packet_bit = pos_q + pos_t'(index);
      later = packet_bit >= packet_length;
      if (later) packet_bit -= packet_length;
      out_region[index] = take && unload && (later ? after_shift : here_shift) &&
          packet_bit >= offset && packet_bit < offset + out_length;
      if (take && packet_bit == slice_last) begin
        slice_ends = 1'b1;
        finish = later ? after_trailer : here_trailer;
        ends_kind = later ? after_kind : here_kind;
        ends_last_shift = later ? after_last_shift : here_last_shift;
      end
    end
  end

  // Delay the words, their valid and marker and the bits that may change
  // An abort clears the bits of the words seen in the two cycles before it.
  word_t               data_line   [LATENCY];
  word_t               region_line [LATENCY];
  logic  [LATENCY-1:0] valid_line;
  logic  [LATENCY-1:0] marker_line;
  logic  [        2:0] filled = '0;

  always_ff @(posedge clk) begin
    data_line[0]   <= in_data;
    region_line[0] <= out_region;
    for (int stage = 1; stage < LATENCY; stage++) begin
      data_line[stage]   <= data_line[stage-1];
      region_line[stage] <= region_line[stage-1];
    end
    if (abort) begin
      region_line[1] <= '0;
      region_line[2] <= '0;
    end
    if (!rst_n) begin
      valid_line  <= '0;
      marker_line <= '0;
    end else begin
      valid_line  <= {valid_line[LATENCY-2:0], in_valid};
      marker_line <= {marker_line[LATENCY-2:0], in_marker};
    end
    if (filled != 3'(LATENCY)) filled <= filled + 1'b1;
  end

  // Check the fixed latency of valid and marker, and the bits outside the out bits
  always_comb begin
    if (filled == 3'(LATENCY)) begin
      valid_latency : assert (bus_out.valid == valid_line[LATENCY-1]);
      marker_latency : assert (bus_out.marker == marker_line[LATENCY-1]);
      outside_unchanged :
      assert (!valid_line[LATENCY-1] ||
              ((bus_out.data ^ data_line[LATENCY-1]) & ~region_line[LATENCY-1]) == '0);
    end
  end

  // Check that the node takes the words and hands over each slice with its kind
  logic  ends_q = 1'b0;
  kind_e ends_kind_q;
  logic  ends_last_shift_q;
  logic  initialized_q = 1'b0;

  always_ff @(posedge clk) begin
    ends_q <= slice_ends && rst_n;
    ends_kind_q <= ends_kind;
    ends_last_shift_q <= ends_last_shift;
    initialized_q <= initialized;
  end

  always_comb begin
    if (initialized_q && !previous_reset) begin
      words_taken : assert (dut.take == take);
      slice_handed : assert (scan_bus.slice_valid == ends_q);
    end
    if (ends_q) begin
      slice_kind :
      assert (scan_bus.kind == ends_kind_q && scan_bus.last_shift == ends_last_shift_q);
    end
  end

  // Track one picked slice bit to its place in the slice
  logic                         tracking_q = 1'b0;
  logic                         value_q;
  logic [SLICE_INDEX_WIDTH-1:0] lane_q;
  pos_t                         remaining_q;
  logic                         handed_q = 1'b0;
  pos_t                         pick_bit;
  pos_t                         remaining;
  logic                         picked;
  logic                         due;

  always_comb begin
    pick_bit = pos_q + pos_t'(pick_index);
    if (pick_bit >= packet_length) pick_bit -= packet_length;
    picked = take && !tracking_q && !handed_q && pick && pos_t'(pick_index) < BUS_STEP &&
        pick_bit >= offset && pick_bit <= slice_last;
    remaining = picked ? pos_t'(pick_index) + slice_last - pick_bit : remaining_q;
    due = take && (picked || tracking_q) && remaining < BUS_STEP;
  end

  always_ff @(posedge clk) begin
    if (!rst_n || abort || start) begin
      tracking_q <= 1'b0;
      handed_q   <= 1'b0;
    end else begin
      if (picked) begin
        value_q <= in_data[pick_index];
        lane_q  <= SLICE_INDEX_WIDTH'(pick_bit - offset);
      end
      if (due) begin
        tracking_q <= 1'b0;
      end else if (picked) begin
        tracking_q  <= 1'b1;
        remaining_q <= remaining - BUS_STEP;
      end else if (take && tracking_q) begin
        remaining_q <= remaining_q - BUS_STEP;
      end
      if (!armed_q || finish) tracking_q <= 1'b0;
      handed_q <= due;
    end
  end

  always_comb begin
    if (handed_q) begin
      slice_taken : assert (scan_bus.slice_valid && scan_bus.slice[lane_q] == value_q);
    end
  end

  // Tie the node's position, runs and slice buffer to the harness
  // These lemmas restate the node's own encoding of the position, so that
  // induction needs no trace back to the start of the session.
  localparam int NUM_WIDTH = $clog2(MAX_PACKET_BITS + SLICE_WIDTH + BUS_WIDTH) + 2;
  localparam int FUNNEL_SHIFT_WIDTH = $clog2(SLICE_WIDTH + BUS_WIDTH);

  typedef logic signed [NUM_WIDTH-1:0] num_t;

  num_t num_pos;
  num_t num_next;
  num_t num_offset;
  num_t num_packet;
  num_t num_slice;
  num_t num_bus;
  pos_t next_pos;

  assign next_pos = (pos_q + BUS_STEP >= packet_length) ? pos_q + BUS_STEP - packet_length :
      pos_q + BUS_STEP;
  assign num_pos = num_t'(pos_q);
  assign num_next = num_t'(next_pos);
  assign num_offset = num_t'(offset);
  assign num_packet = num_t'(packet_length);
  assign num_slice = num_t'(slice_length);
  assign num_bus = num_t'(BUS_WIDTH);

  // Encode a place as the node's packet kinds do, for the packet whose slice
  // completes next and the one after it
  place_t current_place;
  place_t following_place;

  assign current_place   = pos_q <= slice_last ? place_q : next_place;
  assign following_place = place_after(current_place);

  function automatic logic [1:0] node_phase(place_t place);
    if (place.pattern < pattern_count) return 2'd0;
    if (place.packet < shift_packets) return 2'd1;
    if (place.packet == shift_packets) return 2'd2;
    return 2'd3;
  endfunction

  function automatic logic node_capture(place_t place);
    return place.pattern < pattern_count && place.packet >= shift_packets;
  endfunction

  function automatic logic [SHIFT_LENGTH_WIDTH-1:0] node_index(place_t place);
    if (place.pattern < pattern_count || place.packet < shift_packets) begin
      return SHIFT_LENGTH_WIDTH'(place.packet);
    end
    return SHIFT_LENGTH_WIDTH'(shift_packets - 1'b1);
  endfunction

  function automatic logic [PATTERN_INDEX_WIDTH-1:0] node_pattern(place_t place);
    if (place.pattern < pattern_count) return PATTERN_INDEX_WIDTH'(place.pattern);
    return PATTERN_INDEX_WIDTH'(pattern_count - 1'b1);
  endfunction

  logic                           place_legal;
  logic                           current_matches;
  logic                           following_matches;
  logic                           current_capture;
  logic                           current_last_shift;
  logic                           following_capture;
  logic [                    1:0] current_phase;
  logic [                    1:0] following_phase;
  logic [ SHIFT_LENGTH_WIDTH-1:0] following_index;
  logic [PATTERN_INDEX_WIDTH-1:0] following_pattern;

  assign place_legal = place_q.pattern <= pattern_count &&
      (place_q.pattern == pattern_count ? place_q.packet <= shift_packets :
                                          place_q.packet < period) &&
      (!here_trailer || pos_q <= slice_last);

  assign current_phase = node_phase(current_place);
  assign current_capture = node_capture(current_place);
  assign current_last_shift = last_load_shift(current_place);
  assign following_capture = node_capture(following_place);
  assign following_phase = node_phase(following_place);
  assign following_index = node_index(following_place);
  assign following_pattern = node_pattern(following_place);

  assign current_matches = dut.current_q.phase == current_phase &&
      dut.current_q.capture == current_capture && dut.current_q.last_shift == current_last_shift;
  assign following_matches = dut.next_q.phase == following_phase &&
      dut.next_q.capture == following_capture && dut.next_q.index == following_index &&
      dut.next_q.pattern == following_pattern;

  always_comb begin
    if (initialized && !previous_reset) begin
      armed_to_trailer : assert (armed_q == dut.armed_q && aligned_q == dut.aligned_q);
    end
    if (initialized && !previous_reset && !previous_clear) begin
      lemma_session : assert (dut.session_q == dut.session_d);
    end
    if (initialized && armed_q) begin
      lemma_config :
      assert (running && active && int'(session.packet_bits) >= BUS_WIDTH &&
              int'(session.packet_bits) <= MAX_PACKET_BITS &&
              int'(host.offset) + slice_bits(
          host
      ) <= int'(session.packet_bits) && host.in_bits != '0 && int'(host.in_bits) <= IN_LANES &&
          host.out_bits != '0 && int'(host.out_bits) <= OUT_LANES && pos_q < packet_length &&
          session.shift_length != '0 && int'(session.shift_length) <= MAX_SHIFT_LENGTH &&
          session.patterns != '0 && int'(session.patterns) <= MAX_PATTERNS);
      lemma_track :
      assert (!tracking_q || (offset + pos_t'(lane_q) < pos_q && pos_q <= slice_last &&
                              remaining_q == slice_last - pos_q));
      lemma_ahead :
      assert (dut.ahead_q.pos == num_next && dut.ahead_q.a_first == num_next - num_offset &&
              dut.ahead_q.a_limit == num_next + num_bus - num_offset &&
              dut.ahead_q.b_limit == num_next + num_bus - num_offset - num_packet &&
              dut.ahead_q.a_base == num_offset - num_next &&
              dut.ahead_q.b_base == num_offset + num_packet - num_next);
      lemma_runs :
      assert (dut.runs_q.a_limit == num_pos + num_bus - num_offset &&
              dut.runs_q.b_limit == num_pos + num_bus - num_offset - num_packet &&
              dut.runs_q.a_base == num_offset - num_pos &&
              dut.runs_q.b_base == num_offset + num_packet - num_pos &&
              dut.runs_q.a_complete == (num_pos - num_offset < num_slice &&
                                        num_pos + num_bus - num_offset >= num_slice) &&
              dut.runs_q.b_complete == (num_pos + num_bus - num_offset - num_packet >= num_slice) &&
              dut.runs_q.a_shift ==
              FUNNEL_SHIFT_WIDTH'(num_offset - num_pos + num_t'(SLICE_WIDTH)) &&
              dut.runs_q.b_shift ==
              FUNNEL_SHIFT_WIDTH'(num_offset + num_packet - num_pos + num_t'(SLICE_WIDTH)));
    end
    if (initialized && armed_q) begin
      lemma_place : assert (place_legal);
      lemma_packets : assert (current_matches && following_matches);
    end
    if (initialized && tracking_q) begin
      lemma_tracking : assert (armed_q);
    end
    if (tracking_q) begin
      lemma_buffer : assert (dut.buffer_q[lane_q] == value_q);
    end
  end

  for (genvar index = 0; index < SLICE_WIDTH; index++) begin : g_mask
    always_comb begin
      if (initialized && armed_q) begin
        lemma_masks :
        assert (dut.runs_q.a_mask[index] == (num_t'(index) < num_slice &&
                                              num_t'(index) >= num_pos - num_offset &&
                                              num_t'(index) < num_pos + num_bus - num_offset) &&
                dut.runs_q.b_mask[index] == (num_t'(index) < num_slice &&
                                              num_t'(index) < num_pos + num_bus - num_offset -
                                              num_packet));
      end
    end
  end

endmodule
