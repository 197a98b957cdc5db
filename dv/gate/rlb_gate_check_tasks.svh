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
