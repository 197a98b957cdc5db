// Repeater hop unit testbench

module tb_ssn_hop #(
    parameter int BUS_WIDTH = 13,
    parameter int STAGES = 2
);
  localparam int HISTORY = 4;
  localparam int MAX_REPORTED = 20;

  typedef logic [BUS_WIDTH-1:0] word_t;

  logic clk;
  logic rst_n;

  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) link_in ();
  rlb_ssn_bus_if #(.BUS_WIDTH(BUS_WIDTH)) link_out ();

  rlb_ssn_hop #(
      .BUS_WIDTH(BUS_WIDTH),
      .STAGES(STAGES)
  ) dut (
      .clk    (clk),
      .rst_n  (rst_n),
      .bus_in (link_in.sink),
      .bus_out(link_out.source)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  string test_name;
  string build_name;
  int seed;
  int cycles;
  int errors;
  string first_error;

  // Inputs and reset seen at each of the last edges, newest first
  bit seen_valid[HISTORY];
  bit seen_marker[HISTORY];
  bit seen_reset[HISTORY];
  word_t seen_data[HISTORY];
  int edges;

  longint words_checked;
  longint markers_checked;
  longint resets;

  function automatic void report(int cycle, string message);
    errors++;
    if (errors == 1) first_error = $sformatf("cycle %0d: %s", cycle, message);
    if (errors <= MAX_REPORTED) $display("ERROR cycle %0d: %s", cycle, message);
  endfunction

  // Record the inputs that the coming edge takes
  function automatic void record_edge();
    for (int k = HISTORY - 1; k > 0; k--) begin
      seen_valid[k] = seen_valid[k-1];
      seen_marker[k] = seen_marker[k-1];
      seen_reset[k] = seen_reset[k-1];
      seen_data[k] = seen_data[k-1];
    end
    seen_valid[0] = link_in.valid;
    seen_marker[0] = link_in.marker;
    seen_reset[0] = !rst_n;
    seen_data[0] = link_in.data;
    edges++;
  endfunction

  // Expect the word of STAGES edges ago, or nothing where a reset edge came since
  function automatic void check_output(int cycle);
    bit valid;
    bit marker;
    word_t data;
    if (STAGES == 0) begin
      valid = link_in.valid;
      marker = link_in.marker;
      data = link_in.data;
    end else begin
      if (edges < STAGES) return;
      valid = seen_valid[STAGES-1];
      marker = seen_marker[STAGES-1];
      data = seen_data[STAGES-1];
      for (int k = 0; k < STAGES; k++) begin
        if (seen_reset[k]) begin
          valid  = 1'b0;
          marker = 1'b0;
        end
      end
    end
    if (link_out.valid !== valid || link_out.marker !== marker) begin
      report(cycle, $sformatf("valid %b marker %b, expected %b %b", link_out.valid,
                              link_out.marker, valid, marker));
    end else if (valid) begin
      words_checked++;
      if (marker) markers_checked++;
      if (link_out.data !== data)
        report(cycle, $sformatf("data %h, expected %h", link_out.data, data));
    end
  endfunction

  initial begin
    int reset_left;
    errors = 0;
    edges = 0;
    words_checked = 0;
    markers_checked = 0;
    resets = 0;
    if (!$value$plusargs("TEST=%s", test_name)) test_name = "hop_stream";
    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    if (!$value$plusargs("BUILD=%s", build_name)) build_name = "unnamed";
    if (!$value$plusargs("CYCLES=%d", cycles)) cycles = 100_000;
    void'($urandom(seed));
    if (test_name != "hop_stream") begin
      $display("TEST FAILED %s: unknown test name", test_name);
      $fatal(1);
    end
    $display("test %s build %s: BUS_WIDTH %0d STAGES %0d seed %0d", test_name, build_name,
             BUS_WIDTH, STAGES, seed);

    // Start in reset from random flop values
    rst_n = 1'b0;
    reset_left = 3;
    link_in.valid = 1'b0;
    link_in.marker = 1'b0;
    link_in.data = '0;

    for (int cycle = 0; cycle < cycles; cycle++) begin
      // Drive random words, with resets of one to three cycles in mid-traffic
      @(negedge clk);
      if (reset_left == 0 && $urandom % 400 == 0) begin
        reset_left = 1 + int'($urandom % 3);
        resets++;
      end
      rst_n = (reset_left == 0);
      if (reset_left > 0) reset_left--;
      link_in.valid = ($urandom % 4) != 0;
      link_in.marker = ($urandom % 16) == 0;
      link_in.data = word_t'({$urandom, $urandom});
      #1;
      check_output(cycle);
      @(posedge clk);
      record_edge();
      if ((cycle + 1) % 25_000 == 0)
        $display("progress: %0d cycles, %0d words, %0d errors", cycle + 1, words_checked,
                 errors);
    end

    $display("HOP_SUMMARY build=%s test=%s seed=%0d cycles=%0d words=%0d markers=%0d resets=%0d errors=%0d",
             build_name, test_name, seed, cycles, words_checked, markers_checked, resets, errors);
    if (errors == 0) begin
      $display("TEST PASSED %s", test_name);
      $finish;
    end else begin
      $display("TEST FAILED %s: %s", test_name, first_error);
      $fatal(1);
    end
  end

endmodule
