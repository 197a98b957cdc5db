// APB master assumptions for the proofs

module rlb_formal_apb_master (
    input logic        clk,
    input logic        rst_n,
    input logic        psel,
    input logic        penable,
    input logic        pready,
    input logic [15:0] paddr,
    input logic        pwrite,
    input logic [31:0] pwdata,
    input logic [ 3:0] pstrb
);

  logic        psel_prev;
  logic        penable_prev;
  logic        pready_prev;
  logic [15:0] paddr_prev;
  logic        pwrite_prev;
  logic [31:0] pwdata_prev;
  logic [ 3:0] pstrb_prev;

  always_ff @(posedge clk) begin
    psel_prev <= rst_n && psel;
    penable_prev <= rst_n && penable;
    pready_prev <= pready;
    paddr_prev <= paddr;
    pwrite_prev <= pwrite;
    pwdata_prev <= pwdata;
    pstrb_prev <= pstrb;
  end

  logic transfer_open;
  logic same_transfer;

  assign transfer_open = psel_prev && !(penable_prev && pready_prev);
  assign same_transfer = paddr == paddr_prev && pwrite == pwrite_prev &&
      pwdata == pwdata_prev && pstrb == pstrb_prev;

  // Hold each transfer from setup to completion, with the master reset by rst_n
  always_comb begin
    if (!rst_n) assume (!psel);
    if (!psel) assume (!penable);
    if (transfer_open) assume (psel && penable && same_transfer);
    if (penable) assume (transfer_open);
  end

endmodule
