// Streaming-scan node assertions

module rlb_ssn_node_checker #(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_WIDTH = 12
) (
    input logic                                                        clk,
    input logic                                                        rst_n,
    input logic                   [rlb_ssn_pkg::PACKET_BITS_WIDTH-1:0] packet_bits,
    input logic                   [     rlb_ssn_pkg::OFFSET_WIDTH-1:0] offset,
    input logic                   [ rlb_ssn_pkg::LANE_COUNT_WIDTH-1:0] out_bits,
    input logic                                                        unload,
    input logic                                                        ctl_start,
    input logic                                                        ctl_abort,
    input logic                   [                     BUS_WIDTH-1:0] in_data,
    input logic                                                        in_valid,
    input logic                                                        in_marker,
    input logic                   [                     BUS_WIDTH-1:0] out_data,
    input logic                                                        out_valid,
    input logic                                                        out_marker,
    input logic                                                        slice_valid,
    input logic                                                        armed,
    input logic                                                        take,
    input logic                                                        a_complete,
    input logic                                                        b_complete,
    input logic signed            [                     NUM_WIDTH-1:0] position,
    input logic                   [                     BUS_WIDTH-1:0] insert_a,
    input logic                   [                     BUS_WIDTH-1:0] insert_b,
    input rlb_ssn_pkg::host_cfg_t                                      host,
    input logic                   [   rlb_ssn_pkg::MAX_SLICE_BITS-1:0] slice
);

  localparam int LATENCY = rlb_ssn_pkg::HOST_LATENCY;
  localparam int SLICE_LIMIT = rlb_ssn_pkg::MAX_SLICE_BITS;

  typedef logic [BUS_WIDTH-1:0] word_t;
  typedef logic [SLICE_LIMIT-1:0] slice_t;

  int     packet_length;
  int     out_start;
  int     out_end;
  int     own_position_q;
  word_t  out_region;
  word_t  data_history_q  [LATENCY];
  word_t  region_history_q[LATENCY];
  word_t  unchanged_bits;
  logic   inserting;

  int     slice_length;
  slice_t slice_mask;
  slice_t own_buffer_q;
  slice_t own_buffer;
  slice_t own_slice_q;
  slice_t own_slice;
  logic   own_end_q;
  logic   own_end;
  logic   own_aligned_q;

  assign packet_length = int'(packet_bits);
  assign slice_length = rlb_ssn_pkg::slice_bits(host);
  assign out_start = int'(offset);
  assign out_end = int'(offset) + int'(out_bits);

  // Track the packet position of each word taken, on its own
  always_ff @(posedge clk) begin
    if (ctl_start) begin
      own_position_q <= 0;
    end else if (take) begin
      own_position_q <= (own_position_q + BUS_WIDTH >= packet_length) ?
          own_position_q + BUS_WIDTH - packet_length : own_position_q + BUS_WIDTH;
    end
  end

  // Mark the word bits that may take out bits
  always_comb begin
    for (int index = 0; index < BUS_WIDTH; index++) begin
      int packet_bit;
      packet_bit = own_position_q + index;
      if (packet_bit >= packet_length) packet_bit -= packet_length;
      out_region[index] = take && unload && packet_bit >= out_start && packet_bit < out_end;
    end
  end

  // Collect the slice bits of each packet from the words taken, on their own
  always_comb begin
    own_buffer = own_buffer_q;
    own_slice = own_slice_q;
    own_end = 1'b0;
    for (int index = 0; index < SLICE_LIMIT; index++) slice_mask[index] = index < slice_length;
    for (int index = 0; index < BUS_WIDTH; index++) begin
      int packet_bit;
      packet_bit = own_position_q + index;
      if (packet_bit >= packet_length) packet_bit -= packet_length;
      if (take && packet_bit >= out_start && packet_bit < out_start + slice_length) begin
        own_buffer[packet_bit-out_start] = in_data[index];
        if (packet_bit == out_start + slice_length - 1) begin
          own_end   = 1'b1;
          own_slice = own_buffer;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    own_buffer_q <= own_buffer;
    own_slice_q  <= own_slice;
    if (!rst_n) own_end_q <= 1'b0;
    else own_end_q <= own_end;
  end

  // Follow the alignment to the marker
  always_ff @(posedge clk) begin
    if (!rst_n || ctl_abort || ctl_start) own_aligned_q <= 1'b0;
    else if (armed && in_marker) own_aligned_q <= 1'b1;
  end

  // Keep the words of the last four cycles
  always_ff @(posedge clk) begin
    data_history_q[0]   <= in_data;
    region_history_q[0] <= out_region;
    for (int stage = 1; stage < LATENCY; stage++) begin
      data_history_q[stage]   <= data_history_q[stage-1];
      region_history_q[stage] <= region_history_q[stage-1];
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

  // Check that only the out bits of an unload slice change
  property p_outside_unchanged;
    @(posedge clk) disable iff (!rst_n) in_valid |-> ##LATENCY
        (unchanged_bits | region_history_q[LATENCY-1]) == '1;
  endproperty
  a_outside_unchanged :
  assert property (p_outside_unchanged)
  else $error("word bit outside the out bits of an unload slice changed");

  // Check that a word completes at most one slice
  property p_one_slice;
    @(posedge clk) disable iff (!rst_n) take |-> !(a_complete && b_complete);
  endproperty
  a_one_slice :
  assert property (p_one_slice)
  else $error("word completes a slice in both runs");

  // Check that an armed node takes every valid word from the marker's on
  property p_take_rule;
    @(posedge clk) disable iff (!rst_n)
        take == (armed && !ctl_abort && in_valid && (own_aligned_q || in_marker));
  endproperty
  a_take_rule :
  assert property (p_take_rule)
  else $error("node took a word other than a valid word from the marker on");

  // Check that a slice is handed over exactly after the word holding its last bit
  property p_slice_at_end;
    @(posedge clk) disable iff (!rst_n) slice_valid == own_end_q;
  endproperty
  a_slice_at_end :
  assert property (p_slice_at_end)
  else $error("slice_valid not in the cycle after the word holding the slice's last bit");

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
    .offset(cfg.host[HOST_INDEX].offset),
    .out_bits(cfg.host[HOST_INDEX].out_bits),
    .unload(cfg.host[HOST_INDEX].mode == MODE_UNLOAD),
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
    .host(cfg.host[HOST_INDEX]),
    .slice(scan.slice)
);
