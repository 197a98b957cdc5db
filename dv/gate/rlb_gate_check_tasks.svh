// Gate-level output checks

// Report an output whose bits are not all 0 or 1
task check_known(input [8*16-1:0] name, input [255:0] value, input integer width);
  integer bit_index;
  begin
    for (bit_index = 0; bit_index < width; bit_index = bit_index + 1) begin
      if (value[bit_index] !== 1'b0 && value[bit_index] !== 1'b1) begin
        if (errors < 20 && cycle > 0) begin
          $display("[%0d] ERROR %0s[%0d] is %b, expected 0 or 1", cycle, name, bit_index,
                   value[bit_index]);
        end
        errors = errors + 1;
      end
    end
  end
endtask

// Report an output that differs from the value that the block must show
task check_value(input [8*16-1:0] name, input [255:0] value, input [255:0] expected);
  begin
    if (value !== expected) begin
      if (errors < 20) begin
        $display("[%0d] ERROR %0s is %h, expected %h", cycle, name, value, expected);
      end
      errors = errors + 1;
    end
  end
endtask

// Check the result and APB outputs that every block has for 0 or 1
task check_common_known;
  begin
    check_known("done", {255'd0, done}, 1);
    check_known("pass", {255'd0, pass}, 1);
    check_known("fail", {255'd0, fail}, 1);
    check_known("irq", {255'd0, irq}, 1);
    check_known("pready", {255'd0, pready}, 1);
    check_known("pslverr", {255'd0, pslverr}, 1);
  end
endtask

// Check the same outputs for their idle values, the APB outputs only outside an access
task check_common_idle(input apb_idle_cycle);
  begin
    check_value("done", done, 0);
    check_value("pass", pass, 0);
    check_value("fail", fail, 0);
    check_value("irq", irq, 0);
    if (apb_idle_cycle) begin
      check_value("pready", pready, 0);
      check_value("pslverr", pslverr, 0);
    end
  end
endtask

// Compare the completion of an access with the expected response
task check_completion(input write, input [15:0] address, input [31:0] expected, input error);
  begin
    if (pready !== 1'b1 || pslverr !== error || (!write && !error && prdata !== expected)) begin
      $display("[%0d] ERROR %0s 0x%03h: pready %b pslverr %b prdata %h, expected 1 %b %h", cycle,
               write ? "write" : "read", address, pready, pslverr, prdata, error, expected);
      errors = errors + 1;
    end
  end
endtask

// Stop unless some output was unknown before the first edge, then clear the count
task require_unknown_start(input [8*24-1:0] test);
  begin
    if (errors == 0) begin
      $display("TEST FAILED %0s: the outputs are known before any clock edge", test);
      $finish;
    end
    $display("[0] %0d control output bits unknown before the first edge", errors);
    errors = 0;
  end
endtask
