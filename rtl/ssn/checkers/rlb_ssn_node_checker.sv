// Streaming-scan node assertions

module rlb_ssn_node_checker #(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_WIDTH = 12
) (
    input logic                                                            clk,
    input logic                                                            rst_n,
    input logic                   [    rlb_ssn_pkg::PACKET_BITS_WIDTH-1:0] packet_bits,
    input logic                   [   rlb_ssn_pkg::SHIFT_LENGTH_WIDTH-1:0] shift_length,
    input logic                   [rlb_ssn_pkg::CAPTURE_PACKETS_WIDTH-1:0] capture_packets,
    input logic                   [       rlb_ssn_pkg::PATTERNS_WIDTH-1:0] patterns,
    input rlb_ssn_pkg::host_cfg_t                                          host,
    input logic                                                            ctl_start,
    input logic                                                            ctl_abort,
    input logic                   [                         BUS_WIDTH-1:0] in_data,
    input logic                                                            in_valid,
    input logic                                                            in_marker,
    input logic                   [                         BUS_WIDTH-1:0] out_data,
    input logic                                                            out_valid,
    input logic                                                            out_marker,
    input logic                                                            slice_valid,
    input logic                                                            armed,
    input logic                                                            take,
    input logic                                                            a_complete,
    input logic                                                            b_complete,
    input logic signed            [                         NUM_WIDTH-1:0] position,
    input logic                   [                         BUS_WIDTH-1:0] insert_a,
    input logic                   [                         BUS_WIDTH-1:0] insert_b,
    input logic                   [       rlb_ssn_pkg::MAX_SLICE_BITS-1:0] slice,
    input rlb_ssn_pkg::kind_e                                              kind,
    input logic                                                            last_shift,
    input logic                   [            rlb_ssn_pkg::MAX_LANES-1:0] out_bits,
    input logic                   [            rlb_ssn_pkg::MAX_LANES-1:0] out_bits_prev
);

  localparam int LATENCY = rlb_ssn_pkg::HOST_LATENCY;
  localparam int SLICE_LIMIT = rlb_ssn_pkg::MAX_SLICE_BITS;

  typedef logic [BUS_WIDTH-1:0] word_t;
  typedef logic [SLICE_LIMIT-1:0] slice_t;
  typedef logic [rlb_ssn_pkg::MAX_LANES-1:0] lanes_t;
  typedef logic [$clog2(rlb_ssn_pkg::MAX_LANES)-1:0] lane_t;

  // Session constants
  int                 packet_length;
  int                 slice_length;
  int                 slice_last;
  int                 out_start;
  int                 out_end;
  int                 shift_packets;
  int                 period;
  int                 pattern_count;
  logic               active;
  logic               unload;

  // Own session, alignment and packet count
  logic               own_armed_q;
  logic               own_aligned_q;
  int                 own_position_q;
  int                 own_packet_q;
  int                 own_pattern_q;
  int                 next_packet;
  int                 next_pattern;
  logic               current_shift_type;
  logic               next_shift_type;
  logic               current_trailer;
  logic               next_trailer;
  logic               current_first_load;
  logic               next_first_load;
  logic               current_completes;
  logic               next_completes;
  logic               current_last_shift;
  logic               next_last_shift;
  rlb_ssn_pkg::kind_e current_kind;
  rlb_ssn_pkg::kind_e next_kind;
  logic               own_take;
  logic               own_finish;

  // Bits that may change, and the words of the last four cycles
  word_t              out_region;
  word_t              first_load;
  word_t              from_prev;
  lane_t              out_lane           [BUS_WIDTH];
  word_t              data_history_q     [  LATENCY];
  word_t              region_history_q   [  LATENCY];
  word_t              first_history_q    [  LATENCY];
  word_t              prev_history_q     [  LATENCY];
  lane_t              lane_history_q     [  LATENCY] [BUS_WIDTH];
  lanes_t             out_bits_q;
  lanes_t             out_bits_prev_q;
  word_t              unchanged_bits;
  word_t              expected_out;
  logic               inserting;

  // Own slices
  slice_t             slice_mask;
  slice_t             own_buffer_q;
  slice_t             own_buffer;
  slice_t             own_slice_q;
  slice_t             own_slice;
  logic               own_end_q;
  logic               own_end;
  rlb_ssn_pkg::kind_e own_kind;
  rlb_ssn_pkg::kind_e own_kind_q;
  logic               own_last_shift;
  logic               own_last_shift_q;

  assign packet_length = int'(packet_bits);
  assign slice_length = rlb_ssn_pkg::slice_bits(host);
  assign slice_last = int'(host.offset) + slice_length - 1;
  assign out_start = int'(host.offset);
  assign out_end = int'(host.offset) + int'(host.out_bits);
  assign shift_packets = int'(shift_length);
  assign period = shift_packets + int'(capture_packets);
  assign pattern_count = int'(patterns);
  assign active = host.mode == rlb_ssn_pkg::MODE_UNLOAD || host.mode == rlb_ssn_pkg::MODE_COMPARE;
  assign unload = host.mode == rlb_ssn_pkg::MODE_UNLOAD;

  // Classify a packet by its pattern and its place in the pattern
  // Pattern P holds the final unload packets and the trailer at S.
  function automatic logic shift_type(input int pattern, input int packet);
    if (pattern < pattern_count) return packet < shift_packets;
    return pattern == pattern_count && packet <= shift_packets;
  endfunction

  function automatic logic trailer(input int pattern, input int packet);
    return pattern == pattern_count && packet == shift_packets;
  endfunction

  // Packets 0 to S, whose out bits leave as zero
  function automatic logic first_load_packet(input int pattern, input int packet);
    return (pattern == 0 && packet < shift_packets) || (pattern == 1 && packet == 0);
  endfunction

  function automatic logic last_shift_packet(input int pattern, input int packet);
    return pattern < pattern_count && packet == shift_packets - 1;
  endfunction

  function automatic rlb_ssn_pkg::kind_e packet_kind(input int pattern, input int packet);
    if (trailer(pattern, packet)) return rlb_ssn_pkg::KIND_TRAILER;
    if (shift_type(pattern, packet)) return rlb_ssn_pkg::KIND_SHIFT;
    return rlb_ssn_pkg::KIND_CAPTURE;
  endfunction

  // Find the packet after the one in progress
  always_comb begin
    if (own_pattern_q < pattern_count && own_packet_q == period - 1) begin
      next_packet  = 0;
      next_pattern = own_pattern_q + 1;
    end else begin
      next_packet  = own_packet_q + 1;
      next_pattern = own_pattern_q;
    end
    current_shift_type = shift_type(own_pattern_q, own_packet_q);
    next_shift_type = shift_type(next_pattern, next_packet);
    current_trailer = trailer(own_pattern_q, own_packet_q);
    next_trailer = trailer(next_pattern, next_packet);
    current_first_load = first_load_packet(own_pattern_q, own_packet_q);
    next_first_load = first_load_packet(next_pattern, next_packet);
    current_completes = own_position_q <= slice_last && own_position_q + BUS_WIDTH > slice_last;
    next_completes = own_position_q + BUS_WIDTH - packet_length > slice_last;
    current_last_shift = last_shift_packet(own_pattern_q, own_packet_q);
    next_last_shift = last_shift_packet(next_pattern, next_packet);
    current_kind = packet_kind(own_pattern_q, own_packet_q);
    next_kind = packet_kind(next_pattern, next_packet);
  end

  // Take every valid word from the session marker's slot on
  assign own_take = own_armed_q && !ctl_abort && in_valid && (own_aligned_q || in_marker);

  // Place each word bit in its packet
  // Out bits of shift-type packets 0 to S are zero. A later packet takes the scan
  // unit's out_bits, or out_bits_prev in the word that completes its slice when
  // that completion starts a shift.
  always_comb begin
    own_finish = 1'b0;
    own_kind = rlb_ssn_pkg::KIND_SHIFT;
    own_last_shift = 1'b0;
    for (int index = 0; index < BUS_WIDTH; index++) begin
      int   packet_bit;
      logic later;
      packet_bit = own_position_q + index;
      later = packet_bit >= packet_length;
      if (later) packet_bit -= packet_length;
      out_region[index] = own_take && unload && (later ? next_shift_type : current_shift_type) &&
          packet_bit >= out_start && packet_bit < out_end;
      first_load[index] = later ? next_first_load : current_first_load;
      from_prev[index] = later ? next_completes && !next_trailer :
          current_completes && !current_trailer;
      out_lane[index] = lane_t'(packet_bit - out_start);
      if (own_take && packet_bit == slice_last) begin
        own_finish = later ? next_trailer : current_trailer;
        own_kind = later ? next_kind : current_kind;
        own_last_shift = later ? next_last_shift : current_last_shift;
      end
    end
  end

  // Arm at start and stop after the trailer's slice or an abort
  always_ff @(posedge clk) begin
    if (!rst_n || ctl_abort) begin
      own_armed_q   <= 1'b0;
      own_aligned_q <= 1'b0;
    end else if (ctl_start) begin
      own_armed_q   <= active;
      own_aligned_q <= 1'b0;
    end else begin
      if (own_finish) own_armed_q <= 1'b0;
      if (own_armed_q && in_marker) own_aligned_q <= 1'b1;
    end
  end

  // Count packet positions per word taken
  always_ff @(posedge clk) begin
    if (ctl_start) begin
      own_position_q <= 0;
      own_packet_q   <= 0;
      own_pattern_q  <= 0;
    end else if (own_take) begin
      if (own_position_q + BUS_WIDTH >= packet_length) begin
        own_position_q <= own_position_q + BUS_WIDTH - packet_length;
        own_packet_q   <= next_packet;
        own_pattern_q  <= next_pattern;
      end else begin
        own_position_q <= own_position_q + BUS_WIDTH;
      end
    end
  end

  // Collect the slice bits of each packet from the words taken
  always_comb begin
    own_buffer = own_buffer_q;
    own_slice = own_slice_q;
    own_end = 1'b0;
    for (int index = 0; index < SLICE_LIMIT; index++) slice_mask[index] = index < slice_length;
    for (int index = 0; index < BUS_WIDTH; index++) begin
      int packet_bit;
      packet_bit = own_position_q + index;
      if (packet_bit >= packet_length) packet_bit -= packet_length;
      if (own_take && packet_bit >= out_start && packet_bit <= slice_last) begin
        own_buffer[packet_bit-out_start] = in_data[index];
        if (packet_bit == slice_last) begin
          own_end   = 1'b1;
          own_slice = own_buffer;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    own_buffer_q <= own_buffer;
    own_slice_q <= own_slice;
    own_kind_q <= own_kind;
    own_last_shift_q <= own_last_shift;
    if (!rst_n) own_end_q <= 1'b0;
    else own_end_q <= own_end;
  end

  // Keep the words of the last four cycles
  // An abort in cycle Q + 1 drops the bits of the words seen in Q - 1 and Q.
  always_ff @(posedge clk) begin
    data_history_q[0]   <= in_data;
    region_history_q[0] <= out_region;
    first_history_q[0]  <= first_load;
    prev_history_q[0]   <= from_prev;
    lane_history_q[0]   <= out_lane;
    for (int stage = 1; stage < LATENCY; stage++) begin
      data_history_q[stage]   <= data_history_q[stage-1];
      region_history_q[stage] <= region_history_q[stage-1];
      first_history_q[stage]  <= first_history_q[stage-1];
      prev_history_q[stage]   <= prev_history_q[stage-1];
      lane_history_q[stage]   <= lane_history_q[stage-1];
    end
    if (ctl_abort) begin
      region_history_q[1] <= '0;
      region_history_q[2] <= '0;
    end
  end

  // Keep the out bits that the insertion stage saw
  always_ff @(posedge clk) begin
    out_bits_q <= out_bits;
    out_bits_prev_q <= out_bits_prev;
  end

  always_comb begin
    for (int index = 0; index < BUS_WIDTH; index++) begin
      lane_t lane;
      lane = lane_history_q[LATENCY-1][index];
      if (prev_history_q[LATENCY-1][index]) expected_out[index] = out_bits_prev_q[lane];
      else expected_out[index] = out_bits_q[lane];
    end
  end

  assign unchanged_bits = ~(out_data ^ data_history_q[LATENCY-1]);
  assign inserting = (insert_a | insert_b) != '0;

  // Check the fixed latency of valid and marker
  property p_valid_latency;
    @(posedge clk) disable iff (!rst_n) 1'b1 |-> ##LATENCY out_valid == $past(
        in_valid, LATENCY
    );
  endproperty
  a_valid_latency :
  assert property (p_valid_latency)
  else $error("bus_out.valid differs from bus_in.valid four cycles before");

  property p_marker_latency;
    @(posedge clk) disable iff (!rst_n) 1'b1 |-> ##LATENCY out_marker == $past(
        in_marker, LATENCY
    );
  endproperty
  a_marker_latency :
  assert property (p_marker_latency)
  else $error("bus_out.marker differs from bus_in.marker four cycles before");

  // Check that only the out bits of a shift-type packet's unload slice change,
  // and that those of shift-type packets 0 to S leave as zero
  property p_outside_unchanged;
    @(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY
        (unchanged_bits | region_history_q[LATENCY-1]) == '1 &&
        (out_data & region_history_q[LATENCY-1] & first_history_q[LATENCY-1]) == '0;
  endproperty
  a_outside_unchanged :
  assert property (p_outside_unchanged)
  else $error("bit outside the unload out bits changed, or a first-load out bit not zero");

  // Check that the out bits of later packets come from the scan unit
  property p_out_bits_source;
    @(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY
        ((out_data ^ expected_out) & region_history_q[LATENCY-1] &
         ~first_history_q[LATENCY-1]) == '0;
  endproperty
  a_out_bits_source :
  assert property (p_out_bits_source)
  else $error("out bit other than the scan unit's out_bits or out_bits_prev");

  // Check that a word completes at most one slice
  property p_one_slice;
    @(posedge clk) disable iff (!rst_n) take |-> !(a_complete && b_complete);
  endproperty
  a_one_slice :
  assert property (p_one_slice)
  else $error("word completes a slice in both runs");

  // Check that the node takes exactly the valid words from the marker to the trailer's slice
  property p_take_rule;
    @(posedge clk) disable iff (!rst_n) take == own_take;
  endproperty
  a_take_rule :
  assert property (p_take_rule)
  else $error("node took a word other than a valid word from the marker to the trailer's slice");

  // Check that a slice is handed over exactly after the word holding its last bit
  property p_slice_at_end;
    @(posedge clk) disable iff (!rst_n) slice_valid == own_end_q;
  endproperty
  a_slice_at_end :
  assert property (p_slice_at_end)
  else $error("slice_valid not in the cycle after the word holding the slice's last bit");

  // Check the packet kind of every slice handed over
  property p_slice_kind;
    @(posedge clk) disable iff (!rst_n) slice_valid |-> kind == own_kind_q &&
        last_shift == own_last_shift_q;
  endproperty
  a_slice_kind :
  assert property (p_slice_kind)
  else $error("slice handed over with the wrong kind or last_shift");

  // Check that every slice bit comes from its packet bit
  property p_slice_bits;
    @(posedge clk) disable iff (!rst_n) slice_valid |-> (slice & slice_mask) == (own_slice_q & slice_mask);
  endproperty
  a_slice_bits :
  assert property (p_slice_bits)
  else $error("slice bit lost, duplicated or out of place");

  // Check that slices come only from an armed node
  property p_slice_armed;
    @(posedge clk) disable iff (!rst_n) slice_valid |-> $past(
        armed
    );
  endproperty
  a_slice_armed :
  assert property (p_slice_armed)
  else $error("slice_valid from a node that was not armed");

  // Check that an abort stops insertion and slices until the next start
  property p_abort_insert;
    @(posedge clk) disable iff (!rst_n) ctl_abort |=> !inserting until ctl_start;
  endproperty
  a_abort_insert :
  assert property (p_abort_insert)
  else $error("out bits inserted after an abort");

  property p_abort_words;
    @(posedge clk) disable iff (!rst_n) ctl_abort ##2 1'b1 |->
        (!out_valid || unchanged_bits == '1) until ctl_start;
  endproperty
  a_abort_words :
  assert property (p_abort_words)
  else $error("word seen in or after the cycle before an abort request changed");

  property p_abort_slice;
    @(posedge clk) disable iff (!rst_n) ctl_abort |=> !slice_valid until ctl_start;
  endproperty
  a_abort_slice :
  assert property (p_abort_slice)
  else $error("slice_valid after an abort");

  // Check that the position stays inside the packet
  property p_position;
    @(posedge clk) disable iff (!rst_n) armed |-> position >= 0 && int'(position) < packet_length;
  endproperty
  a_position :
  assert property (p_position)
  else $error("packet position outside the packet while armed");

endmodule

bind rlb_ssn_node rlb_ssn_node_checker #(
    .BUS_WIDTH(BUS_WIDTH),
    .NUM_WIDTH(NUM_WIDTH)
) u_node_checker (
    .clk(clk),
    .rst_n(rst_n),
    .packet_bits(cfg.session.packet_bits),
    .shift_length(cfg.session.shift_length),
    .capture_packets(cfg.session.capture_packets),
    .patterns(cfg.session.patterns),
    .host(cfg.host[HOST_INDEX]),
    .ctl_start(ctl.start),
    .ctl_abort(ctl.abort_session),
    .in_data(bus_in.data),
    .in_valid(bus_in.valid),
    .in_marker(bus_in.marker),
    .out_data(bus_out.data),
    .out_valid(bus_out.valid),
    .out_marker(bus_out.marker),
    .slice_valid(scan.slice_valid),
    .armed(armed_q),
    .take(take),
    .a_complete(runs_q.a_complete),
    .b_complete(runs_q.b_complete),
    .position(ahead_q.pos),
    .insert_a(mask_a_q),
    .insert_b(mask_b_q),
    .slice(scan.slice),
    .kind(scan.kind),
    .last_shift(scan.last_shift),
    .out_bits(scan.out_bits),
    .out_bits_prev(scan.out_bits_prev)
);
