// Streaming-scan whole-network assertions

module rlb_ssn_network_checker
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 16,
    parameter int NUM_HOSTS = 2,
    parameter host_params_t HOP_STAGES = host_params_t'(0)
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         in_valid,
    input logic                         ssn_active,
    input logic                         done,
    input logic                         abort,
    input logic                         shadow_load,
    input logic         [NUM_HOSTS-1:0] scan_en,
    input logic         [NUM_HOSTS-1:0] shift_en,
    input logic         [NUM_HOSTS-1:0] capture_en,
    // SETTLE and CAPTURE_PULSES do not move the trailer
    /* verilator lint_off UNUSEDSIGNAL */
    input session_cfg_t                 session,
    /* verilator lint_on UNUSEDSIGNAL */
    input host_cfg_t                    host_cfg   [NUM_HOSTS]
);

  // Find the stream bit that ends each host's trailer slice
  logic   [NUM_HOSTS-1:0] active;
  longint                 trailer_end[NUM_HOSTS];

  always_comb begin
    longint trailer_packet;
    trailer_packet = longint'(session.patterns) *
        (longint'(session.shift_length) + longint'(session.capture_packets)) +
        longint'(session.shift_length);
    for (int h = 0; h < NUM_HOSTS; h++) begin
      longint in_bits;
      longint out_bits;
      longint slice_length;
      in_bits   = longint'(host_cfg[h].in_bits);
      out_bits  = longint'(host_cfg[h].out_bits);
      active[h] = host_cfg[h].mode == MODE_UNLOAD || host_cfg[h].mode == MODE_COMPARE;
      if (host_cfg[h].mode == MODE_COMPARE) slice_length = in_bits + 2 * out_bits;
      else slice_length = (in_bits > out_bits) ? in_bits : out_bits;
      trailer_end[h] = trailer_packet * longint'(session.packet_bits) +
          longint'(host_cfg[h].offset) + slice_length - 1;
    end
  end

  // Count the stream bits from word 0, the first valid word in or after cycle A
  logic   active_q;
  logic   counting_q;
  logic   first;
  logic   counting;
  longint position_q;
  longint word_first;

  assign first = ssn_active && !active_q;
  assign counting = counting_q || first;
  assign word_first = first ? 0 : position_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q   <= 1'b0;
      counting_q <= 1'b0;
      position_q <= 0;
    end else begin
      active_q   <= ssn_active;
      counting_q <= ssn_active;
      if (counting && in_valid) position_q <= word_first + longint'(BUS_WIDTH);
      else if (first) position_q <= 0;
    end
  end

  // Note the word that completes each host's trailer slice, and the cycles since it entered
  logic [NUM_HOSTS-1:0] seen_q;
  int                   age_q   [NUM_HOSTS];
  logic [NUM_HOSTS-1:0] reached;

  for (genvar h = 0; h < NUM_HOSTS; h++) begin : g_trailer
    localparam int FINISH_DELAY = host_delay(HOP_STAGES, h) + HOST_LATENCY;

    logic trailer_word;

    assign trailer_word = counting && in_valid && active[h] && !seen_q[h] &&
        word_first <= trailer_end[h] && trailer_end[h] < word_first + longint'(BUS_WIDTH);
    assign reached[h] = !active[h] || (seen_q[h] && age_q[h] >= FINISH_DELAY);

    always_ff @(posedge clk) begin
      if (!rst_n || !counting) begin
        seen_q[h] <= 1'b0;
        age_q[h]  <= 0;
      end else if (trailer_word) begin
        seen_q[h] <= 1'b1;
        age_q[h]  <= 1;
      end else if (seen_q[h] && age_q[h] < FINISH_DELAY) begin
        age_q[h] <= age_q[h] + 1;
      end
    end
  end

  // Keep the core idle from an acting abort until the next accepted start
  logic halted_q;
  logic ending;

  always_ff @(posedge clk) begin
    if (!rst_n) halted_q <= 1'b0;
    else if (abort) halted_q <= 1'b1;
    else if (shadow_load) halted_q <= 1'b0;
  end

  assign ending = ssn_active && reached == '1 && !abort;

  // Session end, D(h) + 5 cycles after the word that completes the last trailer
  a_end_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) ending |=> done && !ssn_active)
  else $error("done not raised D(h) + 5 cycles after the last trailer word");

  a_end_not_early :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      done
  ) && $past(
      ssn_active
  ) |-> $past(
      ending
  ))
  else $error("done raised before D(h) + 5 cycles after the last trailer word");

  a_active_until_end :
  assert property (@(posedge clk) disable iff (!rst_n) $fell(
      ssn_active
  ) && $past(
      rst_n
  ) |-> $past(
      ending || abort
  ))
  else $error("ssn_active fell before the last trailer word or an abort");

  // Shift and capture pulses only inside a session
  a_shift_in_session :
  assert property (@(posedge clk) disable iff (!rst_n) shift_en != '0 |-> ssn_active)
  else $error("shift_en while ssn_active is low");

  a_capture_in_session :
  assert property (@(posedge clk) disable iff (!rst_n) capture_en != '0 |-> ssn_active)
  else $error("capture_en while ssn_active is low");

  a_halted_core :
  assert property (@(posedge clk) disable iff (!rst_n) halted_q |->
      scan_en == '0 && shift_en == '0 && capture_en == '0)
  else $error("core-side output active after an abort");

endmodule

bind rlb_ssn_top rlb_ssn_network_checker #(
    .BUS_WIDTH (BUS_WIDTH),
    .NUM_HOSTS (NUM_HOSTS),
    .HOP_STAGES(HOP_STAGES)
) u_network_checker (
    .clk(clk),
    .rst_n(rst_n),
    .in_valid(ssn_in_valid),
    .ssn_active(ssn_active),
    .done(done),
    .abort(ctl_bus.abort_session),
    .shadow_load(cfg_bus.shadow_load),
    .scan_en(scan_en),
    .shift_en(shift_en),
    .capture_en(capture_en),
    .session(cfg_bus.session),
    .host_cfg(cfg_bus.host)
);
