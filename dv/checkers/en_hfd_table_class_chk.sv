module en_hfd_table_class_chk (
    input logic        clk,
    input logic        rst_n,
    input logic        build_clear,
    input logic        build_prefix,
    input logic        build_place,
    input logic [ 3:0] build_step,
    input logic [ 3:0] check_rej,
    input logic [ 8:0] class_symbols,
    input logic [12:0] code_end,
    input logic        place_write,
    input logic [ 7:0] place_pos
);

  `include "en_defs.vh"

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_one_step :
  assert property ($onehot0({build_clear, build_prefix, build_place}));
  a_step_range :
  assert property (build_prefix |-> build_step >= 4'd1 && build_step <= 4'd11);

  // a code that passed its checks ends exactly at 2^11, or at 2^10 for its one symbol
  a_code_end :
  assert property (build_prefix && build_step == 4'd11 && check_rej == EN_HFD_REJ_NONE |->
                   code_end == ((class_symbols == 9'd1) ? 13'd1024 :
                                (class_symbols == 9'd0) ? 13'd0 : 13'd2048));

  // every position of a good code is written once per build
  logic [255:0] written;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) written <= '0;
    else if (build_clear) written <= '0;
    else if (place_write) written[place_pos] <= 1'b1;
  end

  a_place_once :
  assert property (place_write && check_rej == EN_HFD_REJ_NONE |-> !written[place_pos]);
  a_place_below :
  assert property (place_write && check_rej == EN_HFD_REJ_NONE |-> {1'b0, place_pos} < class_symbols);

endmodule

bind en_hfd_table_class en_hfd_table_class_chk u_en_hfd_table_class_chk (.*);
