// Streaming-scan session phase for the host proofs

module rlb_ssn_formal_phase #(
    parameter int NUM_HOSTS = 2
) (
    input  logic clk,
    input  logic rst_n,
    input  logic clear,
    input  logic start,
    input  logic abort,
    input  logic leave,
    output logic checking,
    output logic running
);

  // Cycles from the clear of an accepted start to its ctl.start
  localparam int CHECK_CYCLES = NUM_HOSTS + 2;
  localparam int CHECK_WIDTH = $clog2(CHECK_CYCLES + 1);

  typedef enum logic [1:0] {
    PHASE_IDLE,
    PHASE_CHECK,
    PHASE_RUN,
    PHASE_DRAIN
  } phase_e;

  // Follow the controller's session phase
  phase_e                   phase_q;
  logic   [CHECK_WIDTH-1:0] check_count_q;
  logic                     decide;

  assign decide   = phase_q == PHASE_CHECK && check_count_q == '0;
  assign checking = phase_q == PHASE_CHECK;
  assign running  = phase_q == PHASE_RUN;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      phase_q <= PHASE_IDLE;
      check_count_q <= '0;
    end else begin
      unique case (phase_q)
        PHASE_IDLE: begin
          if (clear) begin
            phase_q <= PHASE_CHECK;
            check_count_q <= CHECK_WIDTH'(CHECK_CYCLES - 1);
          end
        end
        PHASE_CHECK: begin
          check_count_q <= check_count_q - CHECK_WIDTH'(check_count_q != '0);
          if (abort) phase_q <= PHASE_DRAIN;
          else if (start) phase_q <= PHASE_RUN;
          else if (decide) phase_q <= PHASE_IDLE;
        end
        PHASE_RUN: begin
          if (abort) phase_q <= PHASE_DRAIN;
          else if (leave) phase_q <= PHASE_IDLE;
        end
        PHASE_DRAIN: begin
          if (leave) phase_q <= PHASE_IDLE;
        end
        default: phase_q <= PHASE_IDLE;
      endcase
    end
  end

  // Pulse ctl as the controller does
  always_comb begin
    clear_when_idle : assume (!clear || phase_q == PHASE_IDLE);
    start_at_decision : assume (!start || decide);
    abort_when_busy : assume (!abort || phase_q == PHASE_CHECK || phase_q == PHASE_RUN);
    start_not_aborted : assume (!(start && abort));
  end

endmodule
