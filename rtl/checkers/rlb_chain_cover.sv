// Chain interface cover points

module rlb_chain_cover (
    input logic                                clk,
    input logic                                rst_n,
    input logic                                shift_adv,
    input logic [rlb_pkg::SHIFT_DIV_WIDTH-1:0] shift_div
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Shift pulses at every divider from 1/1 to 1/8
  c_shift_divider_1 :
  cover property (shift_adv && shift_div == 0);

  c_shift_divider_2 :
  cover property (shift_adv && shift_div == 1);

  c_shift_divider_3 :
  cover property (shift_adv && shift_div == 2);

  c_shift_divider_4 :
  cover property (shift_adv && shift_div == 3);

  c_shift_divider_5 :
  cover property (shift_adv && shift_div == 4);

  c_shift_divider_6 :
  cover property (shift_adv && shift_div == 5);

  c_shift_divider_7 :
  cover property (shift_adv && shift_div == 6);

  c_shift_divider_8 :
  cover property (shift_adv && shift_div == 7);

endmodule

bind rlb_chain_if rlb_chain_cover u_chain_cover (
    .clk(clk),
    .rst_n(rst_n),
    .shift_adv(shift_adv),
    .shift_div(shift_div)
);
