// Streaming-scan whole-network proof harness

module rlb_ssn_formal_network
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 8,
    parameter int NUM_HOSTS = 1,
    parameter host_params_t HOST_IN_LANES = host_params_t'(8'h01),
    parameter host_params_t HOST_OUT_LANES = host_params_t'(8'h01),
    parameter host_params_t HOP_STAGES = host_params_t'(0),
    parameter int MAX_PACKET_BITS = 16,
    localparam int IN_WIDTH = max_lane(HOST_IN_LANES, NUM_HOSTS),
    localparam int OUT_WIDTH = max_lane(HOST_OUT_LANES, NUM_HOSTS)
) (
    input logic                                   clk,
    input logic                                   rst_n,
    input logic                                   apb_start,
    input logic                                   apb_abort,
    input session_cfg_t                           session,
    input host_cfg_t                              host     [NUM_HOSTS],
    input logic         [          BUS_WIDTH-1:0] in_data,
    input logic                                   in_valid,
    input logic         [NUM_HOSTS*OUT_WIDTH-1:0] chan_out
);

  localparam int NETWORK_LATENCY = network_latency(HOP_STAGES, NUM_HOSTS);

  // Session limits of the harness, which keep its places in narrow fields
  localparam int PATTERNS_LIMIT = 3;
  localparam int SHIFT_LENGTH_LIMIT = 3;
  localparam int CAPTURE_PACKETS_LIMIT = 7;
  localparam int SETTLE_LIMIT = 3;
  localparam int AGE_WIDTH = 6;
  localparam int DRAIN_WIDTH = $clog2(NETWORK_LATENCY + 3);

  typedef logic [AGE_WIDTH-1:0] age_t;

  logic         [NUM_HOSTS*IN_WIDTH-1:0] chan_in;
  logic         [         NUM_HOSTS-1:0] scan_en;
  logic         [         NUM_HOSTS-1:0] shift_en;
  logic         [         NUM_HOSTS-1:0] capture_en;
  logic         [         NUM_HOSTS-1:0] finished;
  logic         [         NUM_HOSTS-1:0] host_fail;
  logic         [         NUM_HOSTS-1:0] capture;
  host_result_t                          result     [NUM_HOSTS];
  logic                                  ssn_active;
  logic                                  done;

  // Controller with the shadow held as the register file holds it
  rlb_ssn_formal_ctrl_unit #(
      .BUS_WIDTH(BUS_WIDTH),
      .NUM_HOSTS(NUM_HOSTS),
      .HOST_IN_LANES(HOST_IN_LANES),
      .HOST_OUT_LANES(HOST_OUT_LANES),
      .MAX_PACKET_BITS(MAX_PACKET_BITS),
      .NETWORK_LATENCY(NETWORK_LATENCY)
  ) unit (
      .clk(clk),
      .rst_n(rst_n),
      .apb_start(apb_start),
      .apb_abort(apb_abort),
      .session(session),
      .host(host),
      .finished(finished),
      .host_fail(host_fail),
      .capture(capture)
  );

  assign ssn_active = unit.ssn_active;
  assign done = unit.done;

  // Network as the top connects it: input stage, hosts and their repeater stages
  rlb_ssn_cfg_if #(.NUM_HOSTS(NUM_HOSTS)) cfg_bus ();
  rlb_ssn_ctl_if #(.NUM_HOSTS(NUM_HOSTS)) ctl_bus ();
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) net_in ();
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) link[2*NUM_HOSTS+1] ();

  assign cfg_bus.session = session;
  assign cfg_bus.shadow_load = unit.cfg_bus.shadow_load;
  assign ctl_bus.clear = unit.ctl_bus.clear;
  assign ctl_bus.start = unit.ctl_bus.start;
  assign ctl_bus.marker = unit.ctl_bus.marker;
  assign ctl_bus.abort_session = unit.ctl_bus.abort_session;
  assign ctl_bus.capture = capture;

  assign net_in.data = in_data;
  assign net_in.valid = in_valid;
  assign net_in.marker = ctl_bus.marker;

  rlb_ssn_hop #(
      .BUS_WIDTH(BUS_WIDTH),
      .STAGES(INPUT_LATENCY)
  ) u_input (
      .clk(clk),
      .rst_n(rst_n),
      .bus_in(net_in.sink),
      .bus_out(link[0].source)
  );

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
    rlb_ssn_result_if result_bus ();

    assign cfg_bus.host[h] = host[h];
    assign result[h] = result_bus.result;
    assign finished[h] = result_bus.result.finished;
    assign host_fail[h] = result_bus.result.fail;
    assign capture[h] = result_bus.capture;

    rlb_ssn_host #(
        .HOST_INDEX(h),
        .NUM_HOSTS(NUM_HOSTS),
        .BUS_WIDTH(BUS_WIDTH),
        .MAX_PACKET_BITS(MAX_PACKET_BITS),
        .IN_LANES(lane(HOST_IN_LANES, h)),
        .OUT_LANES(lane(HOST_OUT_LANES, h)),
        .IN_WIDTH(IN_WIDTH),
        .OUT_WIDTH(OUT_WIDTH)
    ) u_host (
        .clk(clk),
        .rst_n(rst_n),
        .cfg(cfg_bus.host_side),
        .ctl(ctl_bus.host_side),
        .bus_in(link[2*h].sink),
        .bus_out(link[2*h+1].source),
        .result(result_bus.host_side),
        .chan_in(chan_in[h*IN_WIDTH+:IN_WIDTH]),
        .scan_en(scan_en[h]),
        .shift_en(shift_en[h]),
        .capture_en(capture_en[h]),
        .chan_out(chan_out[h*OUT_WIDTH+:OUT_WIDTH])
    );

    rlb_ssn_hop #(
        .BUS_WIDTH(BUS_WIDTH),
        .STAGES(lane(HOP_STAGES, h))
    ) u_hop (
        .clk(clk),
        .rst_n(rst_n),
        .bus_in(link[2*h+1].sink),
        .bus_out(link[2*h+2].source)
    );
  end

  logic initialized;

  assign initialized = unit.initialized;

  // Keep the shadow small
  // The start check accepts up to 2^24 patterns, so the harness bounds the counts. The
  // bounds on the packet, the offset and the lanes only remove starts that the check refuses.
  always_comb begin
    packet_bits_small : assume (int'(session.packet_bits) <= MAX_PACKET_BITS);
    patterns_small : assume (int'(session.patterns) <= PATTERNS_LIMIT);
    shift_length_small : assume (int'(session.shift_length) <= SHIFT_LENGTH_LIMIT);
    capture_packets_small : assume (int'(session.capture_packets) <= CAPTURE_PACKETS_LIMIT);
    settle_small : assume (int'(session.settle) <= SETTLE_LIMIT);
  end

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_small
    always_comb begin
      offset_small : assume (int'(host[h].offset) < MAX_PACKET_BITS);
      in_bits_small : assume (int'(host[h].in_bits) <= lane(HOST_IN_LANES, h));
      out_bits_small : assume (int'(host[h].out_bits) <= lane(HOST_OUT_LANES, h));
    end
  end

  // Place the words of the session in their packets
  // A place is a phase, a pattern and a packet within the pattern, counted as the
  // specification numbers the packets of a session.
  typedef enum logic [1:0] {
    PLACE_PATTERN,
    PLACE_UNLOAD,
    PLACE_TRAILER,
    PLACE_END
  } place_phase_e;

  typedef struct packed {
    place_phase_e phase;
    logic [1:0]   pattern;
    logic [3:0]   packet;
  } place_t;

  localparam place_t FIRST_PLACE = '{phase: PLACE_PATTERN, pattern: '0, packet: '0};

  typedef logic [5:0] bit_t;

  bit_t packet_length;
  bit_t period;
  bit_t shift_packets;

  assign packet_length = bit_t'(session.packet_bits[4:0]);
  assign shift_packets = bit_t'(session.shift_length[1:0]);
  assign period = shift_packets + bit_t'(session.capture_packets[2:0]);

  function automatic logic place_valid(place_t place);
    unique case (place.phase)
      PLACE_PATTERN: return place.pattern < session.patterns[1:0] && bit_t'(place.packet) < period;
      PLACE_UNLOAD: return bit_t'(place.packet) < shift_packets;
      default: return 1'b1;
    endcase
  endfunction

  function automatic place_t place_after(place_t place);
    place_t result;
    result = place;
    unique case (place.phase)
      PLACE_PATTERN: begin
        if (bit_t'(place.packet) + 1'b1 == period) begin
          result.packet = '0;
          if (place.pattern + 1'b1 == session.patterns[1:0]) result.phase = PLACE_UNLOAD;
          else result.pattern = place.pattern + 1'b1;
        end else begin
          result.packet = place.packet + 1'b1;
        end
      end
      PLACE_UNLOAD: begin
        if (bit_t'(place.packet) + 1'b1 == shift_packets) result.phase = PLACE_TRAILER;
        else result.packet = place.packet + 1'b1;
      end
      default: result.phase = PLACE_END;
    endcase
    return result;
  endfunction

  // Follow word 0, the first valid word in or after cycle A, and the words after it
  logic   active_q;
  logic   counting_q;
  logic   first;
  logic   counting;
  bit_t   position_q;
  place_t place_q;
  bit_t   position;
  place_t place;
  place_t next_place;
  bit_t   word_end;
  logic   crossing;

  assign first = ssn_active && !active_q;
  assign counting = counting_q || first;
  assign position = first ? '0 : position_q;
  assign place = first ? FIRST_PLACE : place_q;
  assign next_place = place_after(place);
  assign word_end = position + bit_t'(BUS_WIDTH);
  assign crossing = word_end >= packet_length;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      counting_q <= 1'b0;
      position_q <= '0;
      place_q    <= FIRST_PLACE;
    end else begin
      active_q   <= ssn_active;
      counting_q <= ssn_active;
      if (counting && in_valid) begin
        position_q <= crossing ? word_end - packet_length : word_end;
        place_q    <= crossing ? next_place : place;
      end else if (first) begin
        position_q <= '0;
        place_q    <= place;
      end
    end
  end

  // Note the word that completes each host's trailer slice, and the cycles since it entered
  logic [NUM_HOSTS-1:0] active;
  logic [NUM_HOSTS-1:0] trailer_word;
  logic [NUM_HOSTS-1:0] seen_q;
  age_t                 age_q        [NUM_HOSTS];
  logic [NUM_HOSTS-1:0] reached;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_trailer
    localparam int FINISH_DELAY = host_delay(HOP_STAGES, h) + HOST_LATENCY;

    bit_t in_bits;
    bit_t out_bits;
    bit_t slice_length;
    bit_t slice_last;
    logic here;
    logic after;

    assign in_bits = bit_t'(host[h].in_bits);
    assign out_bits = bit_t'(host[h].out_bits);
    assign slice_length = host[h].mode == MODE_COMPARE ? in_bits + 2 * out_bits :
        (in_bits > out_bits ? in_bits : out_bits);
    assign slice_last = bit_t'(host[h].offset[4:0]) + slice_length - 1'b1;
    assign active[h] = host[h].mode == MODE_UNLOAD || host[h].mode == MODE_COMPARE;

    // The slice ends in this word within its packet, or in the part of the next packet
    assign here = place.phase == PLACE_TRAILER && slice_last >= position && slice_last < word_end;
    assign after = next_place.phase == PLACE_TRAILER && crossing &&
        slice_last < word_end - packet_length;
    assign trailer_word[h] = counting && in_valid && active[h] && !seen_q[h] && (here || after);
    assign reached[h] = !active[h] || (seen_q[h] && int'(age_q[h]) >= FINISH_DELAY);

    always_ff @(posedge clk) begin
      if (!rst_n || !counting) begin
        seen_q[h] <= 1'b0;
        age_q[h]  <= '0;
      end else if (trailer_word[h]) begin
        seen_q[h] <= 1'b1;
        age_q[h]  <= age_t'(1);
      end else if (seen_q[h] && age_q[h] != '1) begin
        age_q[h] <= age_q[h] + 1'b1;
      end
    end
  end

  // Follow the abort and its drain
  logic                   abort_acting;
  logic                   halted_q;
  logic                   draining_q;
  logic [DRAIN_WIDTH-1:0] drain_q;

  assign abort_acting = ctl_bus.abort_session;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      halted_q   <= 1'b0;
      draining_q <= 1'b0;
      drain_q    <= '0;
    end else begin
      if (abort_acting) halted_q <= 1'b1;
      else if (cfg_bus.shadow_load) halted_q <= 1'b0;
      if (abort_acting) begin
        draining_q <= 1'b1;
        drain_q    <= '0;
      end else if (draining_q) begin
        drain_q <= drain_q + 1'b1;
        if (int'(drain_q) == NETWORK_LATENCY) draining_q <= 1'b0;
      end
    end
  end

  // Check the session end against the trailer words
  logic ending;
  logic ending_q;
  logic done_q;
  logic abort_q;
  logic reset_q;

  assign ending = ssn_active && reached == '1 && !abort_acting;

  always_ff @(posedge clk) begin
    ending_q <= ending;
    done_q   <= done;
    abort_q  <= abort_acting;
    reset_q  <= !rst_n;
  end

  // Check the session end against the trailer words, and the core side against the session
  always_comb begin
    if (initialized && rst_n && !reset_q) begin
      end_on_time : assert (!ending_q || (done && !ssn_active));
      end_not_early : assert (!(done && !done_q && active_q) || ending_q);
      active_until_end : assert (!(active_q && !ssn_active) || ending_q || abort_q);
      shift_in_session : assert (shift_en == '0 || ssn_active);
      capture_in_session : assert (capture_en == '0 || ssn_active);
      halted_core : assert (!halted_q || (scan_en == '0 && shift_en == '0 && capture_en == '0));
      drain_busy :
      assert (!draining_q || unit.stat_bus.status.busy == (int'(drain_q) < NETWORK_LATENCY));
    end
  end

  // Tie the units' session state to the harness, so that induction needs no long trace
  // Each host's lemmas take the harness's place of the word that the host sees, D(h) cycles
  // after the network input.
  localparam int STATE_IDLE = 0;
  localparam int STATE_CHECK = 1;
  localparam int STATE_SETTLE = 2;
  localparam int STATE_RUN = 3;
  localparam int STATE_DRAIN = 4;

  bit_t   position_seen;
  place_t place_seen;
  bit_t   since_q;
  bit_t   since;

  assign position_seen = counting ? position : '0;
  assign place_seen = counting ? place : FIRST_PLACE;
  assign since = first ? '0 : since_q;

  always_ff @(posedge clk) begin
    if (!rst_n) since_q <= '1;
    else if (since != '1) since_q <= since + 1'b1;
  end

  // Measure the capture window against the stream, in narrow fields
  typedef logic [11:0] span_t;

  span_t window_room;
  span_t window_bits;

  assign window_room = (span_t'(session.capture_packets[2:0]) + 1'b1) * span_t'(packet_length);
  assign window_bits = (2 * span_t'(session.settle[1:0]) + span_t'(session.pulses) + 2) *
      span_t'(BUS_WIDTH);

  // Count the packets from the packet of a word to the next shift-type packet whose slice
  // has not completed, given the packet whose slice completes next
  function automatic span_t packets_to_shift(place_t word, place_t slice);
    span_t result;
    result = span_t'(slice != word);
    if (slice.phase == PLACE_PATTERN && bit_t'(slice.packet) >= shift_packets) begin
      result = result + span_t'(period) - span_t'(slice.packet);
    end
    return result;
  endfunction

  begin : g_lemma
    int ctrl_state;

    assign ctrl_state = int'(unit.dut.state_q);

    always_comb begin
      if (initialized && rst_n) begin
        lemma_marker : assert (ctl_bus.marker == first);
        lemma_active : assert (ssn_active == (ctrl_state == STATE_RUN));
        lemma_counting : assert (counting_q == active_q);
        lemma_busy : assert (unit.stat_bus.status.busy == (ctrl_state != STATE_IDLE));
        lemma_state : assert (ctrl_state <= STATE_DRAIN);
        lemma_done : assert (!(done && unit.stat_bus.status.busy));
        lemma_place : assert (!counting_q || (position_q < packet_length && place_valid(place_q)));
        lemma_halted : assert (!halted_q || ctrl_state == STATE_IDLE || ctrl_state == STATE_DRAIN);
        lemma_drain :
        assert ((ctrl_state == STATE_DRAIN) == (draining_q && int'(drain_q) < NETWORK_LATENCY));
        if (ctrl_state == STATE_DRAIN) begin
          lemma_drain_count :
          assert (int'(unit.dut.drain_q) == NETWORK_LATENCY - 1 - int'(drain_q) && halted_q);
        end
        if (ctrl_state == STATE_SETTLE || ctrl_state == STATE_RUN) begin
          lemma_hosts : assert (unit.dut.active_q == active);
          lemma_legal :
          assert (session.patterns != '0 && session.shift_length != '0 && session.settle != '0 &&
                  session.pulses != '0 && int'(session.pulses) <= MAX_PULSES &&
                  int'(session.packet_bits) >= BUS_WIDTH && active != '0 &&
                  window_room >= window_bits);
        end
      end
    end

    for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_host
      localparam int SEEN_DELAY = host_delay(HOP_STAGES, h);

      bit_t   position_line  [SEEN_DELAY];
      place_t place_line     [SEEN_DELAY];
      logic   started_q;
      bit_t   word_position;
      place_t word_place;
      place_t slice_place;
      place_t slice_next;
      bit_t   slice_last;
      bit_t   word_limit;
      bit_t   after_position;
      logic   live;
      int     age;

      // Delay the harness's place to the host
      // A start empties the line, because every word in it entered before cycle A.
      always_ff @(posedge clk) begin
        for (int stage = 0; stage < SEEN_DELAY; stage++) begin
          if (ctl_bus.start) begin
            position_line[stage] <= '0;
            place_line[stage] <= FIRST_PLACE;
          end else if (stage == 0) begin
            position_line[stage] <= position_seen;
            place_line[stage] <= place_seen;
          end else begin
            position_line[stage] <= position_line[stage-1];
            place_line[stage] <= place_line[stage-1];
          end
        end
      end

      // Note the host's session from ctl.start to the end or an abort
      always_ff @(posedge clk) begin
        if (!rst_n || abort_acting || ending) started_q <= 1'b0;
        else if (ctl_bus.start) started_q <= active[h];
      end

      assign word_position = position_line[SEEN_DELAY-1];
      assign word_place = place_line[SEEN_DELAY-1];
      assign slice_last = g_trailer[h].slice_last;
      assign slice_place = slice_last >= word_position ? word_place : place_after(word_place);
      assign slice_next = place_after(slice_place);
      assign word_limit = word_position + bit_t'(BUS_WIDTH);
      assign after_position = word_limit >= packet_length ? word_limit - packet_length : word_limit;
      assign age = seen_q[h] ? int'(age_q[h]) : 0;
      assign live = started_q && !(seen_q[h] && age >= SEEN_DELAY + 1);

      // Take the node's and the scan unit's session state
      logic node_armed;
      logic node_aligned;
      logic node_complete_a;
      logic node_complete_b;
      int   ahead_position;
      int   ahead_first;
      int   ahead_limit_a;
      int   ahead_limit_b;
      int   current_phase;
      logic current_capture;
      logic current_last_shift;
      int   next_phase;
      int   next_index;
      int   next_pattern;
      logic next_capture;
      logic scan_running;
      logic scan_trailer;
      logic scan_finishing;
      logic scan_finished;
      logic scan_quiet;

      assign node_armed = g_host[h].u_host.u_node.armed_q;
      assign node_aligned = g_host[h].u_host.u_node.aligned_q;
      assign node_complete_a = g_host[h].u_host.u_node.runs_q.a_complete;
      assign node_complete_b = g_host[h].u_host.u_node.runs_q.b_complete;
      assign ahead_position = int'(g_host[h].u_host.u_node.ahead_q.pos);
      assign ahead_first = int'(g_host[h].u_host.u_node.ahead_q.a_first);
      assign ahead_limit_a = int'(g_host[h].u_host.u_node.ahead_q.a_limit);
      assign ahead_limit_b = int'(g_host[h].u_host.u_node.ahead_q.b_limit);
      assign current_phase = int'(g_host[h].u_host.u_node.current_q.phase);
      assign current_capture = g_host[h].u_host.u_node.current_q.capture;
      assign current_last_shift = g_host[h].u_host.u_node.current_q.last_shift;
      assign next_phase = int'(g_host[h].u_host.u_node.next_q.phase);
      assign next_index = int'(g_host[h].u_host.u_node.next_q.index);
      assign next_pattern = int'(g_host[h].u_host.u_node.next_q.pattern);
      assign next_capture = g_host[h].u_host.u_node.next_q.capture;
      assign scan_running = g_host[h].u_host.u_scan.running_q;
      assign scan_trailer = g_host[h].u_host.u_scan.trailer_q;
      assign scan_finishing = g_host[h].u_host.u_scan.finishing_q;
      assign scan_finished = g_host[h].u_host.u_scan.finished_q;
      assign scan_quiet = !g_host[h].u_host.u_scan.window_armed_q &&
          int'(g_host[h].u_host.u_scan.window_q) == 0 && !g_host[h].u_host.u_scan.scan_en_q &&
          !g_host[h].u_host.u_scan.capture_en_q && !g_host[h].u_host.u_scan.shift_en_q;

      // Follow the scan unit's capture window
      // left is the number of cycles until the window is idle again, and the trailer's
      // slice must lie more than left - 1 words ahead of the next word the host takes.
      localparam int WINDOW_IDLE = 0;
      localparam int WINDOW_SETTLE = 1;
      localparam int WINDOW_PULSE = 2;
      localparam int WINDOW_RISE = 3;

      int    window_state;
      int    window_count;
      logic  window_armed;
      logic  window_open;
      span_t left;
      span_t shift_distance;
      logic  capture_pulse;

      assign window_state = int'(g_host[h].u_host.u_scan.window_q);
      assign window_count = int'(g_host[h].u_host.u_scan.window_count_q);
      assign window_armed = g_host[h].u_host.u_scan.window_armed_q;
      assign capture_pulse = g_host[h].u_host.u_scan.capture_en_q;
      assign window_open = window_armed || window_state != WINDOW_IDLE;
      assign shift_distance = packets_to_shift(
          word_place, slice_place
      ) * span_t'(packet_length) + span_t'(slice_last) + 1'b1 - span_t'(word_position);

      always_comb begin
        unique case (window_state)
          WINDOW_SETTLE: left = span_t'(window_count) + span_t'(session.pulses) + 1'b1;
          WINDOW_PULSE: left = span_t'(window_count) + 1'b1;
          WINDOW_RISE: left = span_t'(1);
          default:
          left = window_armed ? span_t'(session.settle[1:0]) + span_t'(session.pulses) + 2 : '0;
        endcase
      end

      always_comb begin
        if (initialized && rst_n) begin
          lemma_pulse : assert (capture_pulse == (window_state == WINDOW_PULSE));
          lemma_window_armed : assert (!window_armed || window_state == WINDOW_IDLE);
          if (window_state == WINDOW_SETTLE) begin
            lemma_settle_count : assert (window_count >= 1 && window_count <= int'(session.settle));
          end
          if (window_state == WINDOW_PULSE) begin
            lemma_pulse_count : assert (window_count >= 1 && window_count <= int'(session.pulses));
          end
          lemma_window_session : assert (!window_open || (live && ssn_active));
          if (window_open) begin
            lemma_window_room :
            assert (shift_distance > (left - 1'b1) * span_t'(BUS_WIDTH) &&
                    slice_place.phase != PLACE_TRAILER && slice_place.phase != PLACE_END);
          end
        end
      end

      always_comb begin
        if (initialized && rst_n) begin
          lemma_started :
          assert (!started_q || ctrl_state == STATE_SETTLE || ctrl_state == STATE_RUN);
          if (ctrl_state == STATE_SETTLE || ctrl_state == STATE_RUN) begin
            lemma_slice_legal :
            assert (!active[h] || (host[h].in_bits != '0 && host[h].out_bits != '0 &&
                                   slice_last < packet_length));
            lemma_started_all : assert (started_q == active[h]);
          end
          lemma_word :
          assert (!started_q || (word_position < packet_length && place_valid(word_place)));
          lemma_marker_seen : assert (link[2*h].marker == (int'(since) == SEEN_DELAY));
          lemma_armed : assert (node_armed == live);
          lemma_running :
          assert (scan_running == (started_q && !(seen_q[h] && age >= SEEN_DELAY + 4)));
          lemma_trailer :
          assert (scan_trailer == (started_q && seen_q[h] && age == SEEN_DELAY + 2));
          lemma_finishing :
          assert (scan_finishing == (started_q && seen_q[h] && age == SEEN_DELAY + 3));
          lemma_seen : assert (!seen_q[h] || started_q || !ssn_active);
          if (halted_q) begin
            lemma_halted_host : assert (!started_q && !node_armed && !scan_running && scan_quiet);
          end
          if (started_q) begin
            lemma_finished : assert (scan_finished == (seen_q[h] && age >= SEEN_DELAY + 4));
          end
          if (live) begin
            lemma_aligned : assert (node_aligned == (counting && int'(since) > SEEN_DELAY));
            lemma_complete_a :
            assert (node_complete_a == (slice_last >= word_position && slice_last < word_limit));
            lemma_complete_b :
            assert (node_complete_b ==
                    (word_limit > packet_length && slice_last < word_limit - packet_length));
            lemma_position : assert (ahead_position == int'(after_position));
            lemma_first : assert (ahead_first == int'(after_position) - int'(host[h].offset));
            lemma_limit_a :
            assert (ahead_limit_a == int'(after_position) + BUS_WIDTH - int'(host[h].offset));
            lemma_limit_b : assert (ahead_limit_b == ahead_limit_a - int'(packet_length));
            lemma_phase : assert (current_phase == int'(slice_place.phase));
            lemma_last_shift :
            assert (current_last_shift == (slice_place.phase == PLACE_PATTERN &&
                                           bit_t'(slice_place.packet) + 1'b1 == shift_packets));
            lemma_next_phase : assert (next_phase == int'(slice_next.phase));
            if (slice_place.phase == PLACE_PATTERN) begin
              lemma_capture :
              assert (current_capture == (bit_t'(slice_place.packet) >= shift_packets));
            end
            if (slice_next.phase == PLACE_PATTERN || slice_next.phase == PLACE_UNLOAD) begin
              lemma_index : assert (next_index == int'(slice_next.packet));
            end
            if (slice_next.phase == PLACE_PATTERN) begin
              lemma_pattern : assert (next_pattern == int'(slice_next.pattern));
              lemma_next_capture :
              assert (next_capture == (bit_t'(slice_next.packet) >= shift_packets));
            end
          end
        end
      end
    end
  end

  // Reach a session end of every host, and the end of a drain
  always_comb begin
    if (initialized && rst_n && !reset_q) begin
      cover (ending_q && active == '1);
      cover (draining_q && int'(drain_q) == NETWORK_LATENCY);
    end
  end

endmodule
