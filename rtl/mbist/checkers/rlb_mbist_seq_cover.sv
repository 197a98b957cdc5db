// March sequencer cover points

module rlb_mbist_seq_cover
  import rlb_mbist_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      halt,
    input logic                      slot,
    input logic                      access,
    input logic                      down,
    input logic [      BG_WIDTH-1:0] background,
    input logic [OP_INDEX_WIDTH-1:0] operation
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Operations under each background kind
  c_background_solid :
  cover property (access && background == BG_WIDTH'(BG_SOLID));

  c_background_checker :
  cover property (access && background == BG_WIDTH'(BG_CHECKER));

  c_background_row_stripe :
  cover property (access && background == BG_WIDTH'(BG_ROW_STRIPE));

  c_background_col_stripe :
  cover property (access && background == BG_WIDTH'(BG_COL_STRIPE));

  c_background_bit_index :
  cover property (access && background >= BG_WIDTH'(BG_BIT_INDEX));

  // Element shapes
  c_pause_slot :
  cover property (slot && !access);

  c_descending_operation :
  cover property (access && down);

  c_eighth_operation :
  cover property (access && operation == OP_INDEX_WIDTH'(MAX_OPS - 1));

  // Abort halt in each kind of slot
  c_halt_in_march_element :
  cover property (halt && access);

  c_halt_in_pause_element :
  cover property (halt && slot && !access);

endmodule

bind rlb_mbist_seq rlb_mbist_seq_cover u_seq_cover (
    .clk(clk),
    .rst_n(rst_n),
    .halt(seq.halt),
    .slot(op.slot),
    .access(op.access),
    .down(op.down),
    .background(op.tag.background),
    .operation(op.tag.operation)
);
