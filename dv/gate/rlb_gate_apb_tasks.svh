// Gate-level APB signals and tasks

reg         clk;
reg  [15:0] paddr;
reg         psel;
reg         penable;
reg         pwrite;
reg  [31:0] pwdata;
reg  [ 3:0] pstrb;
reg  [ 2:0] pprot;
wire [31:0] prdata;
wire        pready;
wire        pslverr;

// Leave the APB idle with its other fields undriven
task apb_idle;
  begin
    psel = 1'b0;
    penable = 1'b0;
    paddr = 'x;
    pwrite = 1'bx;
    pwdata = 'x;
    pstrb = 'x;
    pprot = 'x;
  end
endtask

// Drive the setup phase of one access
task apb_setup(input write, input [15:0] address, input [31:0] data);
  begin
    psel = 1'b1;
    penable = 1'b0;
    paddr = address;
    pwrite = write;
    pwdata = write ? data : 32'hx;
    pstrb = write ? 4'hF : 4'h0;
    pprot = 3'h0;
  end
endtask

// Advance to the next cycle's low phase
task next_cycle;
  begin
    @(posedge clk);
    cycle = cycle + 1;
    @(negedge clk);
  end
endtask
