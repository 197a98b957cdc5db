// Streaming-scan host node cover points

module rlb_ssn_node_cover
  import rlb_ssn_pkg::*;
#(
    parameter int BUS_WIDTH = 16,
    parameter int MAX_PACKET_BITS = 256
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic [PACKET_BITS_WIDTH-1:0] packet_bits,
    input logic [     OFFSET_WIDTH-1:0] offset,
    input int                           slice_length,
    input logic                         unload,
    input logic                         ctl_abort,
    input logic                         armed,
    input logic                         aligned,
    input logic                         in_valid,
    input logic                         in_marker,
    input logic                         take,
    input logic                         finish,
    input logic                         a_complete,
    input logic                         b_complete,
    input logic                         a_run,
    input logic                         b_run,
    input logic                         first_pattern,
    input logic                         loading,
    input logic                         capturing,
    input logic                         final_unload,
    input logic                         trailer,
    input logic                         insert_a,
    input logic                         insert_b,
    input logic                         insert_prev
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Sessions that end with packets and slices at their limits
  c_packet_equals_bus :
  cover property (finish && int'(packet_bits) == BUS_WIDTH);

  c_packet_at_max :
  cover property (finish && int'(packet_bits) == MAX_PACKET_BITS);

  c_slice_at_packet_start :
  cover property (finish && offset == '0);

  c_slice_at_packet_end :
  cover property (finish && int'(offset) + slice_length == int'(packet_bits));

  c_slice_longer_than_word :
  cover property (finish && slice_length > BUS_WIDTH);

  // Words that end one slice and start the next, or complete a slice in run B
  c_two_runs_in_word :
  cover property (take && a_complete && b_run);

  c_complete_in_run_b :
  cover property (take && b_complete && !a_run);

  c_word_inside_slice :
  cover property (take && a_run && !a_complete && !b_run);

  // Out bits inserted in two runs of one word, and from the shift before
  c_insert_two_runs :
  cover property (insert_a && insert_b);

  c_insert_previous_sample :
  cover property (unload && insert_prev);

  // Gaps in the stream, at the marker and inside a session
  c_marker_on_idle_slot :
  cover property (armed && in_marker && !in_valid);

  c_gap_in_session :
  cover property (armed && aligned && !in_valid);

  c_gap_run :
  cover property (armed && aligned && !in_valid && $past(!in_valid) && $past(aligned));

  // Aborts in each part of the stream
  c_abort_before_word_0 :
  cover property (ctl_abort && armed && !aligned);

  c_abort_in_first_load :
  cover property (ctl_abort && armed && aligned && loading && first_pattern);

  c_abort_in_later_load :
  cover property (ctl_abort && armed && loading && !first_pattern);

  c_abort_in_capture_packets :
  cover property (ctl_abort && armed && capturing);

  c_abort_in_final_unload :
  cover property (ctl_abort && armed && final_unload);

  c_abort_in_trailer :
  cover property (ctl_abort && armed && trailer);

endmodule

bind rlb_ssn_node rlb_ssn_node_cover #(
    .BUS_WIDTH(BUS_WIDTH),
    .MAX_PACKET_BITS(MAX_PACKET_BITS)
) u_node_cover (
    .clk(clk),
    .rst_n(rst_n),
    .packet_bits(cfg.session.packet_bits),
    .offset(cfg.host[HOST_INDEX].offset),
    .slice_length(int'(session_q.slice_bits)),
    .unload(session_q.unload),
    .ctl_abort(ctl.abort_session),
    .armed(armed_q),
    .aligned(aligned_q),
    .in_valid(bus_in.valid),
    .in_marker(bus_in.marker),
    .take(take),
    .finish(finish),
    .a_complete(runs_q.a_complete),
    .b_complete(runs_q.b_complete),
    .a_run(runs_q.a_mask != '0),
    .b_run(runs_q.b_mask != '0),
    .first_pattern(next_q.pattern == '0 && current_q.phase == PHASE_PATTERN),
    .loading(current_q.phase == PHASE_PATTERN && !current_q.capture),
    .capturing(current_q.phase == PHASE_PATTERN && current_q.capture),
    .final_unload(current_q.phase == PHASE_UNLOAD),
    .trailer(current_q.phase == PHASE_TRAILER),
    .insert_a(mask_a_q != '0),
    .insert_b(mask_b_q != '0),
    .insert_prev((prev_a_q[2] && mask_a_q != '0) || (prev_b_q[2] && mask_b_q != '0))
);
