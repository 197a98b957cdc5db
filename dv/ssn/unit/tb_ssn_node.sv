// Host node unit testbench

module tb_ssn_node #(
    parameter int BUS_WIDTH = 16,
    parameter int MAX_PACKET_BITS = 4096,
    parameter int IN_LANES = 32,
    parameter int OUT_LANES = 32,
    parameter int NUM_HOSTS = 1,
    parameter int HOST_INDEX = 0
);
  import rlb_ssn_pkg::*;

  localparam longint WATCHDOG_CYCLES = 40_000_000;
  localparam int MAX_REPORTED = 20;
  localparam int RING = 8;

  typedef logic [BUS_WIDTH-1:0] word_t;
  typedef logic [MAX_SLICE_BITS-1:0] slice_t;
  typedef logic [MAX_LANES-1:0] lanes_t;
  typedef logic [2:0] ring_t;
  typedef logic [1:0] pipe_t;

  typedef enum {
    WALK_IDLE,
    WALK_ARMED,
    WALK_WAITING,
    WALK_ACTIVE
  } walk_e;

  typedef enum {
    PART_PATTERN,
    PART_FINAL,
    PART_TRAILER,
    PART_DONE
  } part_e;

  typedef enum {
    DRIVE_GAP,
    DRIVE_LOADED,
    DRIVE_RUNNING,
    DRIVE_RESET
  } drive_e;

  typedef enum {
    VALID_ALWAYS,
    VALID_RANDOM,
    VALID_BURSTY,
    VALID_ALTERNATE
  } valid_style_e;

  typedef enum {
    IDLE_RESET_NONE,
    IDLE_RESET_LOADED,
    IDLE_RESET_ARMED,
    IDLE_RESET_AFTER_END,
    IDLE_RESET_GAP
  } idle_reset_e;

  typedef enum {
    ABORT_NONE,
    ABORT_EARLY,
    ABORT_PACKET,
    ABORT_LATE
  } abort_plan_e;

  logic clk;
  logic rst_n;

  rlb_ssn_cfg_if #(.NUM_HOSTS(NUM_HOSTS)) cfg_bus ();
  rlb_ssn_ctl_if #(.NUM_HOSTS(NUM_HOSTS)) ctl_bus ();
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) link_in ();
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) link_out ();
  rlb_ssn_scan_if scan_bus ();

  rlb_ssn_node #(
      .HOST_INDEX(HOST_INDEX),
      .BUS_WIDTH(BUS_WIDTH),
      .MAX_PACKET_BITS(MAX_PACKET_BITS),
      .IN_LANES(IN_LANES),
      .OUT_LANES(OUT_LANES)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg_bus.host_side),
      .ctl    (ctl_bus.host_side),
      .bus_in (link_in.sink),
      .bus_out(link_out.source),
      .scan   (scan_bus.node)
  );

  // Clock and cycle count
  initial clk = 1'b0;
  always #5 clk = ~clk;

  longint cycle;
  initial cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  string test_name;
  string build_name;
  int seed;
  int errors;
  string first_error;
  string session_text;

  function automatic void report(string message);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s [%s]", cycle, message, session_text);
    if (errors <= MAX_REPORTED) $display("ERROR cycle %0d: %s [%s]", cycle, message, session_text);
  endfunction

  // Totals
  longint packets_checked;
  longint slices_checked;
  longint words_checked;
  longint sessions;
  longint aborts;
  longint aborts_in_stream;
  longint resets;
  longint idle_resets;
  longint idle_reset_kinds[idle_reset_e];
  longint armed_markers;
  longint own_markers_late;
  longint off_sessions;
  longint inserted_bits;
  longint full_slices;

  // Session configuration
  int packet_bits;
  int shift_length;
  int capture_packets;
  int patterns;
  int settle;
  int pulses;
  mode_e mode;
  int offset;
  int in_bits;
  int out_bits;
  int slice_length;
  int slice_end;
  longint total_packets;
  lanes_t sample_value[];

  // Bit-serial walk of the stream
  walk_e walk;
  part_e part;
  int packet_bit;
  longint packet_count;
  int pattern;
  int position;
  int shift_count;
  kind_e packet_kind;
  bit packet_last_shift;
  bit packet_shift_type;
  lanes_t packet_out;
  slice_t slice_buffer;

  // Expected bus words by output cycle
  bit expect_known[RING];
  bit expect_valid[RING];
  bit expect_marker[RING];
  word_t expect_data[RING];

  // Expected slice hand-over in the next cycle
  bit hand_known;
  bit hand_valid;
  kind_e hand_kind;
  bit hand_last_shift;
  slice_t hand_slice;
  int hand_bits;

  // Abort and reset plans
  abort_plan_e abort_plan;
  longint abort_packet;
  longint abort_cycle;
  longint last_abort_cycle;
  bit reset_planned;
  longint reset_packet;
  int reset_left;
  bit resets_enabled;
  bit idle_resets_enabled;
  idle_reset_e idle_reset_plan;
  longint idle_reset_cycle;

  // Markers of no session while the node waits for its own
  bit armed_markers_enabled;
  longint armed_marker_cycle;

  // Driver state
  drive_e drive;
  int gap_left;
  bit stray_markers;
  longint start_cycle;
  longint marker_cycle;
  valid_style_e valid_style;
  int valid_percent;
  int burst_left;
  bit burst_on;
  bit alternate;

  // Scan unit stand-in
  bit scan_on;
  int shifts_seen;
  bit update_pending[4];
  lanes_t update_value[4];
  lanes_t out_now;
  lanes_t out_prev;

  // Configuration text for reports
  function automatic string config_text();
    return $sformatf(
        "session %0d mode %s PACKET_BITS %0d OFFSET %0d IN_BITS %0d OUT_BITS %0d S %0d C %0d P %0d valid %s",
        sessions,
        mode.name(),
        packet_bits,
        offset,
        in_bits,
        out_bits,
        shift_length,
        capture_packets,
        patterns,
        valid_style.name()
    );
  endfunction

  // Draw a number below limit
  function automatic longint draw(int limit);
    int value = int'($urandom % 32'(limit));
    return longint'(value);
  endfunction

  // Draw a number from a small, a medium or the full range
  function automatic int draw_spread(int low, int near, int middle, int high);
    int top;
    case ($urandom % 10)
      0, 1, 2, 3: top = near;
      4, 5, 6: top = middle;
      default: top = high;
    endcase
    if (top > high) top = high;
    if (top < low) top = low;
    return low + int'($urandom % 32'(top - low + 1));
  endfunction

  // Draw lane counts of one kind
  function automatic int draw_lanes(int lanes);
    case ($urandom % 4)
      0: return 1 + int'($urandom % 32'(lanes < 3 ? lanes : 3));
      1: return lanes;
      default: return 1 + int'($urandom % 32'(lanes));
    endcase
  endfunction

  // Stretch the slice over the whole packet where the lanes allow it
  function automatic void fill_packet();
    if (mode == MODE_COMPARE) begin
      int out_top = (packet_bits - 1) / 2;
      int fill_out;
      if (out_top > OUT_LANES) out_top = OUT_LANES;
      if (out_top < 1) return;
      fill_out = 1 + int'($urandom % 32'(out_top));
      if (packet_bits - 2 * fill_out > IN_LANES) fill_out = (packet_bits - IN_LANES + 1) / 2;
      if (fill_out < 1 || fill_out > OUT_LANES || packet_bits - 2 * fill_out < 1 ||
          packet_bits - 2 * fill_out > IN_LANES)
        return;
      out_bits = fill_out;
      in_bits  = packet_bits - 2 * fill_out;
    end else if (packet_bits <= IN_LANES) begin
      in_bits = packet_bits;
      out_bits = 1 + int'($urandom % 32'(packet_bits < OUT_LANES ? packet_bits : OUT_LANES));
    end else if (packet_bits <= OUT_LANES) begin
      out_bits = packet_bits;
      in_bits  = 1 + int'($urandom % 32'(IN_LANES));
    end else return;
    slice_length = (mode == MODE_COMPARE) ? in_bits + 2 * out_bits :
        (in_bits > out_bits ? in_bits : out_bits);
    full_slices++;
  endfunction

  // Draw a session that the start check accepts
  function automatic void draw_session();
    int window;
    int minimum_capture;
    case ($urandom % 20)
      0, 1: packet_bits = BUS_WIDTH;
      2: packet_bits = MAX_PACKET_BITS;
      3, 4: packet_bits = BUS_WIDTH + int'($urandom % 32'(MAX_PACKET_BITS - BUS_WIDTH + 1));
      default: packet_bits = draw_spread(BUS_WIDTH, 2 * BUS_WIDTH + 8, 320, 1024);
    endcase

    // Slice of this host
    case ($urandom % 20)
      0, 1: mode = MODE_OFF;
      2, 3, 4, 5, 6, 7, 8, 9, 10: mode = MODE_UNLOAD;
      default: mode = MODE_COMPARE;
    endcase
    do begin
      in_bits = draw_lanes(IN_LANES);
      out_bits = draw_lanes(OUT_LANES);
      slice_length = (mode == MODE_COMPARE) ? in_bits + 2 * out_bits :
          (in_bits > out_bits ? in_bits : out_bits);
    end while (slice_length > packet_bits);
    if ($urandom % 8 == 0) fill_packet();
    case ($urandom % 4)
      0: offset = 0;
      1: offset = packet_bits - slice_length;
      default: offset = int'($urandom % 32'(packet_bits - slice_length + 1));
    endcase
    slice_end = offset + slice_length;

    // Session lengths, with capture packets that cover the capture window
    shift_length = draw_spread(1, 4, 16, 64);
    patterns = draw_spread(1, 2, 4, 6);
    settle = ($urandom % 4 == 0) ? 1 + int'($urandom % 24) : 1 + int'($urandom % 4);
    pulses = 1 + int'($urandom % 4);
    window = capture_window(settle, pulses);
    minimum_capture = (window * BUS_WIDTH + packet_bits - 1) / packet_bits - 1;
    if (minimum_capture < 0) minimum_capture = 0;
    capture_packets = minimum_capture + (($urandom % 3 == 0) ? int'($urandom % 4) : 0);
    total_packets = longint'(patterns) * (longint'(shift_length) + longint'(capture_packets)) +
        longint'(shift_length) + 1;

    // Samples of every shift, random above OUT_BITS as well
    sample_value = new[(patterns + 1) * shift_length + 1];
    foreach (sample_value[k]) sample_value[k] = lanes_t'($urandom);

    // Valid pattern
    case ($urandom % 4)
      0: valid_style = VALID_ALWAYS;
      1: valid_style = VALID_RANDOM;
      2: valid_style = VALID_BURSTY;
      default: valid_style = VALID_ALTERNATE;
    endcase
    valid_percent = 20 + int'($urandom % 80);
    burst_left = 0;
    burst_on = 1'b1;
    alternate = 1'($urandom);

    // Abort plan
    abort_cycle = -1;
    case ($urandom % 16)
      0: abort_plan = ABORT_EARLY;
      1, 2, 3: abort_plan = ABORT_PACKET;
      4: abort_plan = ABORT_LATE;
      default: abort_plan = ABORT_NONE;
    endcase
    abort_packet = longint'($urandom) % total_packets;

    // Reset plan
    reset_planned = resets_enabled && ($urandom % 3 == 0);
    reset_packet = longint'($urandom) % (total_packets + 1);

    // Plan a reset outside the stream
    idle_reset_plan = IDLE_RESET_NONE;
    idle_reset_cycle = -1;
    if (idle_resets_enabled) begin
      case ($urandom % 5)
        0: idle_reset_plan = IDLE_RESET_LOADED;
        1: idle_reset_plan = IDLE_RESET_ARMED;
        2: idle_reset_plan = IDLE_RESET_AFTER_END;
        3: idle_reset_plan = IDLE_RESET_GAP;
        default: idle_reset_plan = IDLE_RESET_NONE;
      endcase
    end

    sessions++;
    if (mode == MODE_OFF) off_sessions++;
    session_text = config_text();
  endfunction

  // Put the session on the shadow configuration, with other hosts random
  function automatic void drive_config();
    for (int h = 0; h < NUM_HOSTS; h++) begin
      cfg_bus.host[h] = host_cfg_t'({$urandom, $urandom});
    end
    cfg_bus.host[HOST_INDEX].mode = mode;
    cfg_bus.host[HOST_INDEX].offset = OFFSET_WIDTH'(offset);
    cfg_bus.host[HOST_INDEX].in_bits = LANE_COUNT_WIDTH'(in_bits);
    cfg_bus.host[HOST_INDEX].out_bits = LANE_COUNT_WIDTH'(out_bits);
    cfg_bus.session.packet_bits = PACKET_BITS_WIDTH'(packet_bits);
    cfg_bus.session.shift_length = SHIFT_LENGTH_WIDTH'(shift_length);
    cfg_bus.session.capture_packets = CAPTURE_PACKETS_WIDTH'(capture_packets);
    cfg_bus.session.patterns = PATTERNS_WIDTH'(patterns);
    cfg_bus.session.settle = SETTLE_WIDTH'(settle);
    cfg_bus.session.pulses = PULSES_WIDTH'(pulses);
  endfunction

  // Classify the packet that the walk is in
  function automatic void classify();
    packet_shift_type = 1'b1;
    packet_last_shift = 1'b0;
    case (part)
      PART_PATTERN: begin
        if (position < shift_length) begin
          packet_kind = KIND_SHIFT;
          packet_last_shift = (position == shift_length - 1);
        end else begin
          packet_kind = KIND_CAPTURE;
          packet_shift_type = 1'b0;
        end
      end
      PART_FINAL: packet_kind = KIND_SHIFT;
      PART_TRAILER: packet_kind = KIND_TRAILER;
      default: begin
        packet_kind = KIND_TRAILER;
        packet_shift_type = 1'b0;
      end
    endcase

    // Out bits of shift-type packet k are sample k - 1, zero through packet S
    if (!packet_shift_type || shift_count <= shift_length) packet_out = '0;
    else packet_out = sample_value[shift_count-1];
  endfunction

  // Step the walk to the next packet
  function automatic void next_packet();
    packets_checked++;
    packet_count++;
    if (packet_shift_type) shift_count++;
    case (part)
      PART_PATTERN: begin
        position++;
        if (position == shift_length + capture_packets) begin
          position = 0;
          pattern++;
          if (pattern == patterns) part = PART_FINAL;
        end
      end
      PART_FINAL: begin
        position++;
        if (position == shift_length) part = PART_TRAILER;
      end
      default: part = PART_DONE;
    endcase
    classify();
    if ((packets_checked % 20_000) == 0)
      $display("progress: %0d packets, %0d slices, %0d words, %0d sessions, %0d errors",
               packets_checked, slices_checked, words_checked, sessions, errors);
  endfunction

  // Start the walk at word 0
  function automatic void begin_walk();
    walk = WALK_ACTIVE;
    part = PART_PATTERN;
    packet_bit = 0;
    packet_count = 0;
    pattern = 0;
    position = 0;
    shift_count = 0;
    slice_buffer = '0;
    classify();
  endfunction

  // Walk one valid word bit by bit and return the word the node must send on
  function automatic word_t walk_word(word_t data, bit insert);
    word_t result = data;
    for (int b = 0; b < BUS_WIDTH; b++) begin
      if (part == PART_DONE) break;
      if (mode != MODE_OFF && packet_bit >= offset && packet_bit < slice_end) begin
        int index = packet_bit - offset;
        slice_buffer[index] = data[b];
        if (insert && mode == MODE_UNLOAD && packet_shift_type && index < out_bits) begin
          result[b] = packet_out[index];
          inserted_bits++;
        end
        if (index == slice_length - 1) begin
          hand_valid = 1'b1;
          hand_kind = packet_kind;
          hand_last_shift = packet_last_shift;
          hand_slice = slice_buffer;
          hand_bits = slice_length;
        end
      end
      packet_bit++;
      if (packet_bit == packet_bits) begin
        packet_bit = 0;
        next_packet();
      end
    end
    if (part == PART_DONE) begin
      walk = WALK_IDLE;
      if (packet_count != total_packets)
        report($sformatf("walk ended after %0d packets, not %0d", packet_count, total_packets));
    end
    return result;
  endfunction

  // Check the node's outputs of this cycle
  function automatic void check_outputs();
    ring_t slot = ring_t'(cycle);
    if (expect_known[slot]) begin
      if (link_out.valid !== expect_valid[slot] || link_out.marker !== expect_marker[slot]) begin
        report($sformatf("bus_out valid %b marker %b, expected %b %b", link_out.valid,
                         link_out.marker, expect_valid[slot], expect_marker[slot]));
      end else if (expect_valid[slot]) begin
        words_checked++;
        if (link_out.data !== expect_data[slot])
          report($sformatf("bus_out data %h, expected %h (bits %h differ)", link_out.data,
                           expect_data[slot], link_out.data ^ expect_data[slot]));
      end
    end
    expect_known[slot] = 1'b0;

    // Slice hand-over, free in the cycle after an abort
    if (hand_known && cycle != last_abort_cycle + 1) begin
      if (scan_bus.slice_valid !== hand_valid) begin
        report($sformatf("slice_valid %b, expected %b", scan_bus.slice_valid, hand_valid));
      end else if (hand_valid) begin
        slice_t mask = (slice_t'(1) << hand_bits) - slice_t'(1);
        slices_checked++;
        if (scan_bus.kind !== hand_kind || scan_bus.last_shift !== hand_last_shift)
          report($sformatf("slice kind %s last_shift %b, expected %s %b", scan_bus.kind.name(),
                           scan_bus.last_shift, hand_kind.name(), hand_last_shift));
        if ((scan_bus.slice & mask) !== (hand_slice & mask))
          report($sformatf("slice %h, expected %h in bits [0, %0d)", scan_bus.slice & mask,
                           hand_slice & mask, hand_bits));
      end
    end
    hand_valid = 1'b0;
  endfunction

  // Drive out_bits as the scan unit does: a shift slice seen in cycle s sets
  // out_bits from cycle s + 2 and moves the old value to out_bits_prev
  function automatic void scan_unit();
    pipe_t slot = pipe_t'(cycle);
    if (update_pending[slot]) begin
      out_prev = out_now;
      out_now = update_value[slot];
      update_pending[slot] = 1'b0;
    end
    if (scan_on && rst_n && scan_bus.slice_valid && scan_bus.kind == KIND_SHIFT) begin
      pipe_t later = pipe_t'(cycle + 2);
      update_pending[later] = 1'b1;
      if (shifts_seen < shift_length) update_value[later] = '0;
      else if (shifts_seen < sample_value.size()) update_value[later] = sample_value[shifts_seen];
      else update_value[later] = lanes_t'($urandom);
      shifts_seen++;
    end
    scan_bus.out_bits = out_now;
    scan_bus.out_bits_prev = out_prev;
  endfunction

  function automatic void clear_scan_unit();
    out_now = '0;
    out_prev = '0;
    shifts_seen = 0;
    foreach (update_pending[i]) update_pending[i] = 1'b0;
  endfunction

  // Next valid bit of the session's pattern
  function automatic bit next_valid();
    case (valid_style)
      VALID_ALWAYS: return 1'b1;
      VALID_RANDOM: return ($urandom % 100) < 32'(valid_percent);
      VALID_BURSTY: begin
        if (burst_left == 0) begin
          burst_on = !burst_on;
          burst_left = burst_on ? 1 + int'($urandom % 24) : 1 + int'($urandom % 8);
        end
        burst_left--;
        return burst_on;
      end
      default: begin
        alternate = !alternate;
        return alternate;
      end
    endcase
  endfunction

  // Start a reset of one to three cycles
  function automatic void begin_reset();
    reset_left = 1 + int'($urandom % 3);
    reset_planned = 1'b0;
    resets++;
    drive = DRIVE_RESET;
  endfunction

  // Drive every input of this cycle and walk the bus word
  function automatic void drive_cycle();
    bit valid = 1'($urandom);
    bit marker = 1'b0;
    bit insert;
    word_t data = word_t'({$urandom, $urandom});
    word_t sent;
    ring_t later = ring_t'(cycle + longint'(HOST_LATENCY));

    ctl_bus.clear = 1'b0;
    ctl_bus.start = 1'b0;
    ctl_bus.abort_session = 1'b0;
    hand_known = 1'b1;

    // Reset in mid-traffic when the walk reaches the planned packet
    if (drive == DRIVE_RUNNING && reset_planned && walk == WALK_ACTIVE &&
        packet_count >= reset_packet)
      begin_reset();

    // Reset at a planned cycle outside the stream
    if (drive != DRIVE_RESET && cycle == idle_reset_cycle) begin
      idle_reset_cycle = -1;
      idle_resets++;
      idle_reset_kinds[idle_reset_plan]++;
      begin_reset();
    end

    case (drive)
      DRIVE_RESET: begin
        rst_n = 1'b0;
        walk = WALK_IDLE;
        scan_on = 1'b0;
        clear_scan_unit();
        abort_cycle = -1;
        reset_left--;
        if (reset_left == 0) begin
          drive = DRIVE_GAP;
          gap_left = 2 + int'($urandom % 12);
          stray_markers = 1'b1;
        end
      end
      DRIVE_GAP: begin
        rst_n = 1'b1;
        marker = stray_markers && ($urandom % 12 == 0);
        gap_left--;
        if (gap_left <= 0) begin
          draw_session();
          drive_config();
          ctl_bus.clear = 1'b1;
          start_cycle = cycle + 2 + draw(5);
          drive = DRIVE_LOADED;

          // Reset between the new configuration and the start, the start cycle included
          if (idle_reset_plan == IDLE_RESET_LOADED)
            idle_reset_cycle = cycle + 1 + draw(int'(start_cycle - cycle));
        end
      end
      DRIVE_LOADED: begin
        rst_n = 1'b1;
        if (cycle == start_cycle) begin
          ctl_bus.start = 1'b1;
          walk = WALK_ARMED;
          marker_cycle = cycle + 2 + longint'(settle) + draw(20);
          if (abort_plan == ABORT_EARLY)
            abort_cycle = cycle + 1 + longint'($urandom) % (marker_cycle - cycle + 3);

          // Send a marker of no session before the session's own. The node must take it
          // as the session's marker, because it is the first after the start.
          armed_marker_cycle = -1;
          if (armed_markers_enabled && ($urandom % 2 == 0))
            armed_marker_cycle = cycle + 1 + draw(int'(marker_cycle - cycle - 1));

          // Reset while the node waits for the marker, the marker cycle included
          if (idle_reset_plan == IDLE_RESET_ARMED)
            idle_reset_cycle = cycle + 1 + draw(int'(marker_cycle - cycle));
          scan_on = 1'b1;
          clear_scan_unit();
          drive = DRIVE_RUNNING;
        end
      end
      default: begin
        rst_n = 1'b1;
        valid = next_valid();
        marker = (cycle == marker_cycle);
        if (cycle == armed_marker_cycle && walk == WALK_ARMED) begin
          marker = 1'b1;
          armed_markers++;
        end
        if (armed_marker_cycle >= 0 && marker && walk == WALK_ACTIVE) own_markers_late++;

        // Plan an abort at a packet or after the trailer
        if (abort_cycle < 0 && abort_plan == ABORT_PACKET && walk == WALK_ACTIVE &&
            packet_count >= abort_packet)
          abort_cycle = cycle + 2 + draw(4);
        if (cycle == abort_cycle) begin
          ctl_bus.abort_session = 1'b1;
          if (walk == WALK_ACTIVE) aborts_in_stream++;
          walk = WALK_IDLE;
          last_abort_cycle = cycle;
          aborts++;
        end
        if (cycle > abort_cycle + 1 && abort_cycle >= 0) scan_on = 1'b0;

        // Wait for the trailer, any planned abort and the marker, then a gap
        if (walk == WALK_IDLE && cycle > marker_cycle && (abort_cycle < 0 || cycle > abort_cycle)
            && abort_plan != ABORT_LATE) begin
          drive = DRIVE_GAP;
          gap_left = 5 + int'($urandom % 24);
          stray_markers = ($urandom % 2 == 0);
          scan_on = 1'b0;
          abort_cycle = -1;
          if (idle_reset_plan == IDLE_RESET_GAP) idle_reset_cycle = cycle + 1 + draw(gap_left);
        end
      end
    endcase

    // Walk the word
    if (rst_n && marker && walk == WALK_ARMED) walk = WALK_WAITING;
    if (rst_n && valid && walk == WALK_WAITING) begin_walk();
    insert = (abort_cycle < 0 || cycle < abort_cycle - 2);
    if (rst_n && valid && walk == WALK_ACTIVE) begin
      sent = walk_word(data, insert);

      // Reset in the cycle after the trailer's word, or while its words are in the node
      if (walk == WALK_IDLE && idle_reset_plan == IDLE_RESET_AFTER_END && abort_cycle < 0 &&
          abort_plan != ABORT_LATE)
        idle_reset_cycle = cycle + 1 + (($urandom % 2 == 0) ? 0 : draw(HOST_LATENCY + 2));
      if (walk == WALK_IDLE && abort_plan == ABORT_LATE) begin
        abort_plan = ABORT_PACKET;
        abort_packet = 0;
        abort_cycle = cycle + 3 + draw(5);
      end
    end else sent = data;

    // Record the word due at the output, or the idle slots of a reset
    if (rst_n) begin
      expect_known[later] = 1'b1;
      expect_valid[later] = valid;
      expect_marker[later] = marker;
      expect_data[later] = sent;
    end else begin
      for (int d = 1; d <= HOST_LATENCY; d++) begin
        ring_t slot = ring_t'(cycle + longint'(d));
        expect_known[slot] = 1'b1;
        expect_valid[slot] = 1'b0;
        expect_marker[slot] = 1'b0;
      end
    end

    link_in.valid  = valid;
    link_in.marker = marker;
    link_in.data   = data;

    if (cycle > WATCHDOG_CYCLES) begin
      $display("TEST FAILED %s: cycle watchdog at %0d", test_name, cycle);
      $fatal(1);
    end
  endfunction

  task automatic run_cycle();
    @(negedge clk);
    check_outputs();
    scan_unit();
    drive_cycle();
  endtask

  initial begin
    longint packet_target;
    errors = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "node_stream";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("BUILD=%s", build_name)) build_name = "unnamed";
    void'($urandom(seed));
    packet_target = 20_000;
    resets_enabled = 1'b0;
    idle_resets_enabled = 1'b0;
    armed_markers_enabled = 1'b0;
    case (test_name)
      "node_stream": ;
      "node_reset": resets_enabled = 1'b1;
      "node_idle_reset": begin
        idle_resets_enabled = 1'b1;
        packet_target = 4_000;
      end
      "node_armed_marker": begin
        armed_markers_enabled = 1'b1;
        packet_target = 4_000;
      end
      default: begin
        $display("TEST FAILED %s: unknown test name", test_name);
        $fatal(1);
      end
    endcase
    void'($value$plusargs("PACKETS=%d", packet_target));
    $display("test %s build %s: BUS_WIDTH %0d MAX_PACKET_BITS %0d lanes %0d/%0d host %0d of %0d seed %0d",
             test_name, build_name, BUS_WIDTH, MAX_PACKET_BITS, IN_LANES, OUT_LANES, HOST_INDEX,
             NUM_HOSTS, seed);

    // Drive idle inputs
    session_text = "before the first session";
    packets_checked = 0;
    slices_checked = 0;
    words_checked = 0;
    sessions = 0;
    aborts = 0;
    aborts_in_stream = 0;
    resets = 0;
    idle_resets = 0;
    armed_markers = 0;
    own_markers_late = 0;
    idle_reset_plan = IDLE_RESET_NONE;
    idle_reset_cycle = -1;
    armed_marker_cycle = -1;
    off_sessions = 0;
    inserted_bits = 0;
    full_slices = 0;
    last_abort_cycle = -10;
    abort_cycle = -1;
    abort_plan = ABORT_NONE;
    marker_cycle = -1;
    walk = WALK_IDLE;
    hand_known = 1'b0;
    foreach (expect_known[i]) expect_known[i] = 1'b0;
    clear_scan_unit();
    scan_on = 1'b0;
    rst_n = 1'b0;
    ctl_bus.clear = 1'b0;
    ctl_bus.start = 1'b0;
    ctl_bus.abort_session = 1'b0;
    ctl_bus.marker = 1'b0;
    ctl_bus.capture = '0;
    cfg_bus.shadow_load = 1'b0;
    cfg_bus.session = session_cfg_t'({$urandom, $urandom, $urandom});
    for (int h = 0; h < NUM_HOSTS; h++) cfg_bus.host[h] = host_cfg_t'({$urandom, $urandom});
    scan_bus.out_bits = '0;
    scan_bus.out_bits_prev = '0;
    link_in.valid = 1'b0;
    link_in.marker = 1'b0;
    link_in.data = '0;

    // Reset from random flop values, then run sessions up to the packet target
    drive = DRIVE_RESET;
    reset_left = 4;
    while (packets_checked < packet_target || drive != DRIVE_GAP) run_cycle();
    repeat (2 * RING) run_cycle();

    if (idle_resets_enabled)
      $display("idle resets: %0d with the configuration loaded, %0d armed, %0d after the trailer, %0d in a gap",
               idle_reset_kinds[IDLE_RESET_LOADED], idle_reset_kinds[IDLE_RESET_ARMED],
               idle_reset_kinds[IDLE_RESET_AFTER_END], idle_reset_kinds[IDLE_RESET_GAP]);
    $display(
        "NODE_SUMMARY build=%s test=%s seed=%0d packets=%0d slices=%0d words=%0d sessions=%0d off=%0d aborts=%0d in_stream=%0d resets=%0d idle_resets=%0d armed_markers=%0d own_markers_in_stream=%0d whole_packet_slices=%0d inserted_bits=%0d cycles=%0d errors=%0d",
        build_name, test_name, seed, packets_checked, slices_checked, words_checked, sessions,
        off_sessions, aborts, aborts_in_stream, resets, idle_resets, armed_markers,
        own_markers_late, full_slices, inserted_bits, cycle, errors);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $display("PASS");
      $finish;
    end else begin
      $display("%0d errors", errors);
      $display("TEST FAILED %s: %s", test_name, first_error);
      $display("FAIL");
      $fatal(1);
    end
  end

endmodule
